// Write channel of the job write client and the completion ring.
module cfec_jobq_cpl
  import cfec_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  regs_cfg_t                     i_cfg,                  // completion ring fields only
    /* verilator lint_on UNUSEDSIGNAL */
    // payload writes, beats and records from the result stage
    input  logic                          i_pay_write_valid,
    output logic                          o_pay_write_issue,
    input  pay_write_t                    i_pay_write,
    input  logic                          i_beat_valid,
    output logic                          o_beat_pop,
    input  logic         [AXI_DATA_W-1:0] i_beat,
    input  logic                          i_record_valid,
    output logic                          o_record_pop,
    input  pend_record_t                  i_record,
    // job write client
    output logic                          o_wr_req_valid,
    input  logic                          i_wr_req_ready,
    output logic         [AXI_ADDR_W-1:0] o_wr_req_addr,
    output logic         [ DMA_LEN_W-1:0] o_wr_req_bytes,
    output logic                          o_wr_data_valid,
    input  logic                          i_wr_data_ready,
    output logic         [AXI_DATA_W-1:0] o_wr_data,
    input  logic                          i_wr_done_valid,
    input  logic                          i_wr_done_err,
    // completion ring state and events
    output logic         [RING_IDX_W-1:0] o_cpl_prod,
    output logic                          o_cpl_halted,
    output cpl_t                          o_err_rec,
    output logic         [RING_IDX_W-1:0] o_err_slot,
    output logic                          o_stat_job,
    output logic                          o_stat_crc_fail,
    output logic                          o_stat_error,
    output logic                          o_stat_retry_ok,
    output logic                          o_cpl_written,
    output logic                          o_job_err_event,
    output logic                          o_cpl_write_err_event,
    output logic                          o_idle
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int unsigned RESULT_DEPTH = 4;  // jobs with payload writes outstanding
  localparam int unsigned ORDER_DEPTH = 4;
  localparam logic KIND_PAYLOAD = 1'b0;
  localparam logic KIND_RECORD = 1'b1;

  typedef struct packed {
    logic kind;
    logic last;  // last payload write of its job
  } order_t;

  typedef enum logic [1:0] {
    REC_IDLE  = 2'd0,
    REC_WAIT  = 2'd1,
    REC_HALT  = 2'd2,
    REC_RETRY = 2'd3
  } rec_state_e;

  logic                  cpl_en;
  logic                  rec_issue;
  logic [RING_IDX_W-1:0] prod_r;

  assign cpl_en = i_cfg.ring_en[RING_CPL];

  // ---------------------------------------------------------------------------
  // WRITE CHANNEL
  // ---------------------------------------------------------------------------
  logic                    wr_req_valid_r;
  logic   [AXI_ADDR_W-1:0] wr_req_addr_r;
  logic   [ DMA_LEN_W-1:0] wr_req_bytes_r;
  logic   [WB_BEATS_W-1:0] owed_r;
  logic   [WB_BEATS_W-1:0] owed_after;
  logic                    owed_rec_r;
  logic                    data_fire;
  logic                    chan_free;
  logic                    orderq_full;
  logic                    orderq_empty;
  order_t                  order_push;
  order_t                  order_head;
  cpl_t                    rec_r;
  logic                    pay_issue;

  assign o_wr_data_valid = (owed_r != '0) && (owed_rec_r || i_beat_valid);
  assign o_wr_data = owed_rec_r ? AXI_DATA_W'(rec_r) : i_beat;
  assign data_fire = o_wr_data_valid && i_wr_data_ready;
  assign o_beat_pop = data_fire && !owed_rec_r;
  assign owed_after = owed_r - WB_BEATS_W'(data_fire);
  assign chan_free = (!wr_req_valid_r || i_wr_req_ready) && (owed_after == '0) && !orderq_full;

  // Records go first so that the oldest job reaches the ring without waiting behind a payload.
  // CPL_EN low holds payload writes as it holds records, and a request already made completes.
  assign pay_issue = cpl_en && !rec_issue && i_pay_write_valid && chan_free;
  assign o_pay_write_issue = pay_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_valid_r <= 1'b0;
      owed_r <= '0;
      owed_rec_r <= 1'b0;
    end else begin
      if (rec_issue || pay_issue) begin
        wr_req_valid_r <= 1'b1;
        owed_r <= rec_issue ? WB_BEATS_W'(1) : i_pay_write.beats;
        owed_rec_r <= rec_issue;
      end else begin
        if (i_wr_req_ready) begin
          wr_req_valid_r <= 1'b0;
        end
        owed_r <= owed_after;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_issue) begin
      wr_req_addr_r  <= i_cfg.ring_base[RING_CPL] + (AXI_ADDR_W'(prod_r) << CPL_SHIFT);
      wr_req_bytes_r <= DMA_LEN_W'(CPL_BYTES);
    end else if (pay_issue) begin
      wr_req_addr_r  <= i_pay_write.addr;
      wr_req_bytes_r <= i_pay_write.bytes;
    end
  end

  assign o_wr_req_valid = wr_req_valid_r;
  assign o_wr_req_addr  = wr_req_addr_r;
  assign o_wr_req_bytes = wr_req_bytes_r;

  always_comb begin
    order_push.kind = rec_issue ? KIND_RECORD : KIND_PAYLOAD;
    order_push.last = i_pay_write.last;
  end

  // Done responses return in request order
  cfec_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rec_issue || pay_issue),
      .i_push_data(order_push),
      .o_full     (orderq_full),
      .i_pop      (i_wr_done_valid),
      .o_pop_data (order_head),
      .o_empty    (orderq_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // PAYLOAD RESULTS
  // ---------------------------------------------------------------------------
  logic payres_full;
  logic payres_empty;
  logic payres_err;
  logic payres_pop;
  logic pay_done;
  logic rec_done;
  logic pay_err_r;  // error on an earlier entry write of the descriptor
  logic job_done;

  assign pay_done = i_wr_done_valid && (order_head.kind == KIND_PAYLOAD);
  assign rec_done = i_wr_done_valid && (order_head.kind == KIND_RECORD);
  assign job_done = pay_done && order_head.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pay_err_r <= 1'b0;
    end else if (pay_done) begin
      pay_err_r <= !order_head.last && (pay_err_r || i_wr_done_err);
    end
  end

  cfec_fifo #(
      .WIDTH(1),
      .DEPTH(RESULT_DEPTH)
  ) u_payres_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (job_done),
      .i_push_data(pay_err_r || i_wr_done_err),
      .o_full     (payres_full),
      .i_pop      (payres_pop),
      .o_pop_data (payres_err),
      .o_empty    (payres_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // COMPLETION RING
  // ---------------------------------------------------------------------------
  rec_state_e                  rec_state_r;
  logic                        phase_r;
  logic       [RING_IDX_W-1:0] cpl_mask;
  logic                        ring_full;
  logic                        rec_room;
  logic                        head_ready;
  cpl_t                        head_rec;
  logic                        halted_r;
  cpl_t                        err_rec_r;
  logic       [RING_IDX_W-1:0] err_slot_r;
  logic                        stat_job_r;
  logic                        stat_crc_fail_r;
  logic                        stat_error_r;
  logic                        stat_retry_ok_r;
  logic                        write_err_event_r;
  logic                        rec_stale_r;  // outstanding write went to a cleared ring
  logic                        rec_discard;

  assign cpl_mask   = ring_mask(i_cfg.ring_log2[RING_CPL]);
  assign ring_full  = (((prod_r + 1'b1) & cpl_mask) == (i_cfg.cpl_cons & cpl_mask));
  assign rec_room   = cpl_en && !ring_full && !i_cfg.ring_clear[RING_CPL] && chan_free;
  assign head_ready = i_record_valid && (!i_record.pay || !payres_empty);

  always_comb begin
    rec_issue = 1'b0;
    if (rec_state_r == REC_IDLE) begin
      rec_issue = head_ready && rec_room;
    end else if (rec_state_r == REC_RETRY) begin
      rec_issue = rec_room;
    end
  end

  assign payres_pop   = rec_issue && (rec_state_r == REC_IDLE) && i_record.pay;
  // A ring clear while a record write is outstanding leaves that write in the old ring, so its
  // response is dropped and the record is written again at slot 0 of the cleared ring.
  assign rec_discard  = rec_done && (rec_stale_r || i_cfg.ring_clear[RING_CPL]);
  assign o_record_pop = rec_done && !i_wr_done_err && !rec_discard;

  always_comb begin
    head_rec = i_record.rec;
    head_rec.phase = phase_r;
    if (i_record.pay && payres_err) begin
      head_rec.status = ST_WRITE_ERR;
      head_rec.rnti_idx = '0;
      head_rec.rnti_hit = 1'b0;
      head_rec.rnti = '0;
      head_rec.path = '0;
      head_rec.metric = '0;
    end
  end

  // A retry takes the phase of the ring as it stands, which a clear may have reset
  always_ff @(posedge i_clk) begin
    if (rec_issue && (rec_state_r == REC_IDLE)) begin
      rec_r <= head_rec;
    end else if (rec_issue) begin
      rec_r.phase <= phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_state_r <= REC_IDLE;
      prod_r <= '0;
      phase_r <= 1'b1;
      halted_r <= 1'b0;
      rec_stale_r <= 1'b0;
      err_rec_r <= '0;
      err_slot_r <= '0;
      stat_job_r <= 1'b0;
      stat_crc_fail_r <= 1'b0;
      stat_error_r <= 1'b0;
      stat_retry_ok_r <= 1'b0;
      write_err_event_r <= 1'b0;
    end else begin
      stat_job_r <= 1'b0;
      stat_crc_fail_r <= 1'b0;
      stat_error_r <= 1'b0;
      stat_retry_ok_r <= 1'b0;
      write_err_event_r <= 1'b0;

      case (rec_state_r)
        REC_IDLE, REC_RETRY: begin
          if (rec_issue) begin
            rec_state_r <= REC_WAIT;
          end
        end
        REC_WAIT: begin
          if (rec_discard) begin
            rec_state_r <= REC_RETRY;
          end else if (rec_done && i_wr_done_err) begin
            rec_state_r <= REC_HALT;
            halted_r <= 1'b1;
            err_rec_r <= rec_r;
            err_slot_r <= prod_r;
            write_err_event_r <= 1'b1;
          end else if (rec_done) begin
            rec_state_r <= REC_IDLE;
            prod_r <= (prod_r + 1'b1) & cpl_mask;
            if (prod_r == cpl_mask) begin
              phase_r <= !phase_r;
            end
            stat_job_r <= 1'b1;
            stat_crc_fail_r <= (rec_r.status == ST_CRC_FAIL);
            stat_error_r <= (rec_r.status != ST_OK) && (rec_r.status != ST_CRC_FAIL);
            stat_retry_ok_r <= (rec_r.status == ST_OK) && (rec_r.attempt != '0);
          end
        end
        // A clear ends the halt as ERR_ACK does, and the retry then goes to slot 0 of the new ring
        default: begin
          if (i_cfg.err_ack || i_cfg.ring_clear[RING_CPL]) begin
            rec_state_r <= REC_RETRY;
            halted_r <= 1'b0;
          end
        end
      endcase

      if (rec_done) begin
        rec_stale_r <= 1'b0;
      end else if (i_cfg.ring_clear[RING_CPL] && (rec_state_r == REC_WAIT)) begin
        rec_stale_r <= 1'b1;
      end

      if (i_cfg.ring_clear[RING_CPL]) begin
        prod_r  <= '0;
        phase_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_cpl_prod = prod_r;
  assign o_cpl_halted = halted_r;
  assign o_err_rec = err_rec_r;
  assign o_err_slot = err_slot_r;
  assign o_stat_job = stat_job_r;
  assign o_stat_crc_fail = stat_crc_fail_r;
  assign o_stat_error = stat_error_r;
  assign o_stat_retry_ok = stat_retry_ok_r;
  assign o_cpl_written = stat_job_r;
  assign o_job_err_event = stat_error_r;
  assign o_cpl_write_err_event = write_err_event_r;

  assign o_idle = (rec_state_r == REC_IDLE) && !wr_req_valid_r && (owed_r == '0) && orderq_empty &&
      payres_empty;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic rec_owed_r;
  logic rec_old_ring_r;

  // Outstanding record write and whether the ring was cleared behind it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_owed_r <= 1'b0;
      rec_old_ring_r <= 1'b0;
    end else if (rec_issue) begin
      rec_owed_r <= 1'b1;
      rec_old_ring_r <= 1'b0;
    end else if (rec_done) begin
      rec_owed_r <= 1'b0;
      rec_old_ring_r <= 1'b0;
    end else if (i_cfg.ring_clear[RING_CPL] && rec_owed_r) begin
      rec_old_ring_r <= 1'b1;
    end
  end

  a_record_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) rec_issue |-> !ring_full && cpl_en);

  a_record_after_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      rec_issue && (rec_state_r == REC_IDLE) && i_record.pay |-> !payres_empty);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_wr_done_valid |-> !orderq_empty);

  a_cleared_record_rewritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      rec_done && (rec_old_ring_r || i_cfg.ring_clear[RING_CPL]) |=>
      (rec_state_r == REC_RETRY) && (prod_r == '0) && phase_r && !stat_job_r &&
      !write_err_event_r && !halted_r);

  a_halt_left_by_ack_or_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (rec_state_r == REC_HALT) && !i_cfg.err_ack && !i_cfg.ring_clear[RING_CPL] |=>
      (rec_state_r == REC_HALT) && halted_r);

  a_halted_ring_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (rec_state_r == REC_HALT) && i_cfg.ring_clear[RING_CPL] |=>
      (rec_state_r == REC_RETRY) && !halted_r && (prod_r == '0) && phase_r && !write_err_event_r);

  a_halted_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) halted_r == (rec_state_r == REC_HALT));

  a_no_request_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      !cpl_en && (!o_wr_req_valid || i_wr_req_ready) |=> !o_wr_req_valid);

  a_record_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) rec_issue |=> (rec_r.phase == phase_r));

  a_clear_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_cfg.ring_clear[RING_CPL] |-> !cpl_en);

  a_record_done_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) rec_done |-> rec_state_r == REC_WAIT);

  a_attempt_on_decode_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_record_valid && (i_record.rec.attempt != '0) |-> (i_record.rec.ring == RING_DEC));

  a_payres_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) pay_done |-> !payres_full);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=>
      o_wr_req_valid && $stable(
      o_wr_req_addr
  ) && $stable(
      o_wr_req_bytes
  ));

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));
`endif

endmodule
