// Decode results and encode completions, staged as payload writes and pending records.
module cfec_jobq_result
  import cfec_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  regs_cfg_t                     i_cfg,              // ring enables and sizes only
    /* verilator lint_on UNUSEDSIGNAL */
    // decoder results and payload beats
    input  logic                          i_dec_res_valid,
    output logic                          o_dec_res_ready,
    input  dec_result_t                   i_dec_res,
    input  logic                          i_pay_valid,
    output logic                          o_pay_ready,
    input  logic         [AXI_DATA_W-1:0] i_pay_data,
    // encode completions
    input  logic                          i_enc_cpl_valid,
    output logic                          o_enc_cpl_ready,
    input  cpl_t                          i_enc_cpl,
    // payload write of the job in the stage
    output logic                          o_pay_write_valid,
    input  logic                          i_pay_write_issue,
    output pay_write_t                    o_pay_write,
    // payload beats for the write channel
    output logic                          o_beat_valid,
    input  logic                          i_beat_pop,
    output logic         [AXI_DATA_W-1:0] o_beat,
    // records in job order
    output logic                          o_record_valid,
    input  logic                          i_record_pop,
    output pend_record_t                  o_record,
    output logic                          o_idle
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned LANE_W = $clog2(AXI_DATA_W);
  localparam int unsigned BYTE_SHIFT = 3;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned SRC_W = 1;
  localparam logic [SRC_W-1:0] SRC_DEC = 1'd0;  // decode jobs and blind candidates
  localparam logic [SRC_W-1:0] SRC_ENC = 1'd1;
  localparam int unsigned PEND_DEPTH = 2;
  localparam int unsigned ENTRY_BEATS = RESULT_BYTES / BYTES_PER_BEAT;
  localparam int unsigned HEADER_W = AXI_DATA_W / 2;  // result entry words 0 and 1
  localparam int unsigned PASS_W = CAND_COUNT_W;

  // Words 0 and 1 of a result entry
  typedef struct packed {
    logic [15:0] rsvd1;
    logic [15:0] rnti;
    logic [5:0]  rsvd0;
    metric_t     metric;
    logic        rsvd0b;
    logic [2:0]  path;
    logic        rnti_hit;
    logic [2:0]  rnti_idx;
    status_e     status;
  } entry_head_t;

  logic cpl_en;

  assign cpl_en = i_cfg.ring_en[RING_CPL];

  // ---------------------------------------------------------------------------
  // SOURCE SELECT
  // ---------------------------------------------------------------------------
  logic [SOURCES-1:0] src_valid;
  logic [  SRC_W-1:0] rr_r;
  logic               pick_valid;
  logic [  SRC_W-1:0] pick;
  logic               p_take;
  logic               p_leave;
  logic               p_valid_r;

  assign src_valid = {i_enc_cpl_valid, i_dec_res_valid};

  always_comb begin
    pick_valid = 1'b0;
    pick = rr_r;
    for (int step = SOURCES - 1; step >= 0; step--) begin
      logic [SRC_W-1:0] candidate;
      candidate = SRC_W'((32'(rr_r) + 32'(step)) % SOURCES);
      if (src_valid[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  // CPL_EN low holds new jobs out of write-back.
  assign p_take = cpl_en && pick_valid && (!p_valid_r || p_leave);

  assign o_dec_res_ready = p_take && (pick == SRC_DEC);
  assign o_enc_cpl_ready = p_take && (pick == SRC_ENC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
    end else if (p_take) begin
      rr_r <= (pick == SRC_W'(SOURCES - 1)) ? '0 : SRC_W'(pick + 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // BLIND-SEARCH TOTALS
  // ---------------------------------------------------------------------------
  logic              take_blind;
  logic              take_first;
  logic [PASS_W-1:0] pass_r;
  logic [PASS_W-1:0] pass_nxt;
  logic              cand_err_r;
  logic              cand_err_nxt;
  logic [      15:0] cycles_r;
  logic [      15:0] cycles_nxt;
  logic [      16:0] cycles_sum;

  // Totals restart with the first candidate of every descriptor, and the record of the last
  // candidate carries them.
  always_comb begin
    take_blind = (pick == SRC_DEC) && (i_dec_res.job.ring == RING_BLIND);
    take_first = (i_dec_res.job.cand_index == '0);
    pass_nxt = take_first ? '0 : pass_r;
    cand_err_nxt = take_first ? 1'b0 : cand_err_r;
    cycles_sum = 17'(take_first ? 16'd0 : cycles_r) + 17'(i_dec_res.cycles);
    cycles_nxt = cycles_sum[16] ? 16'hFFFF : cycles_sum[15:0];
    if (i_dec_res.job.cand_entry) begin
      if (i_dec_res.status == ST_OK) begin
        pass_nxt = pass_nxt + 1'b1;
      end else if (i_dec_res.status != ST_CRC_FAIL) begin
        cand_err_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_take && take_blind) begin
      pass_r <= pass_nxt;
      cand_err_r <= cand_err_nxt;
      cycles_r <= cycles_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD STAGE
  // ---------------------------------------------------------------------------
  cpl_t                         take_rec;
  entry_head_t                  take_head;
  logic                         take_pay;
  logic                         take_push;
  logic                         take_entry;
  logic        [WB_BEATS_W-1:0] take_in_beats;
  logic        [         A_W:0] take_a_round;
  logic                         p_req_r;
  cpl_t                         p_rec_r;
  logic        [  HEADER_W-1:0] p_head_r;
  logic                         p_pay_r;
  logic                         p_push_r;
  logic                         p_entry_r;
  logic        [WB_BEATS_W-1:0] p_in_left_r;
  logic        [WB_BEATS_W-1:0] p_fill_left_r;
  logic        [WB_BEATS_W-1:0] p_beats_r;
  logic        [AXI_ADDR_W-1:0] p_addr_r;
  logic        [ DMA_LEN_W-1:0] p_bytes_r;
  logic        [    LANE_W-1:0] p_a_low_r;
  logic                         pend_full;
  logic                         fill_push;

  always_comb begin
    take_rec = '0;
    take_head = '0;
    take_pay = 1'b0;
    take_push = 1'b1;
    take_entry = 1'b0;
    take_a_round = (A_W + 1)'(i_dec_res.job.a) + (A_W + 1)'(AXI_DATA_W - 1);
    take_in_beats = '0;
    if ((pick == SRC_DEC) && (i_dec_res.status == ST_OK)) begin
      take_in_beats = WB_BEATS_W'(take_a_round >> LANE_W);
    end

    if (pick == SRC_ENC) begin
      take_rec = i_enc_cpl;
    end else if (take_blind) begin
      take_rec.tag = i_dec_res.job.tag;
      take_rec.index = i_dec_res.job.index;
      take_rec.ring = RING_BLIND;
      take_push = i_dec_res.job.cand_last;
      take_entry = i_dec_res.job.cand_entry;
      take_pay = i_dec_res.job.cand_entry;
      if (!i_dec_res.job.cand_entry) begin
        take_rec.status = i_dec_res.status;
      end else begin
        take_rec.status = cand_err_nxt ? ST_CAND_ERR : ST_OK;
        take_rec.cand_pass = pass_nxt;
        take_rec.cycles = cycles_nxt;
      end
      take_head.status = i_dec_res.status;
      if (i_dec_res.status == ST_OK) begin
        take_head.rnti_idx = i_dec_res.rnti_idx;
        take_head.rnti_hit = i_dec_res.rnti_hit;
        take_head.rnti = i_dec_res.rnti;
        take_head.path = i_dec_res.path;
        take_head.metric = i_dec_res.metric;
      end
    end else begin
      take_rec.tag = i_dec_res.job.tag;
      take_rec.index = i_dec_res.job.index;
      take_rec.ring = RING_DEC;
      take_rec.status = i_dec_res.status;
      take_rec.cycles = i_dec_res.cycles;
      take_rec.attempt = i_dec_res.attempt;
      if (i_dec_res.status == ST_OK) begin
        take_rec.rnti_idx = i_dec_res.rnti_idx;
        take_rec.rnti_hit = i_dec_res.rnti_hit;
        take_rec.rnti = i_dec_res.rnti;
        take_rec.path = i_dec_res.path;
        take_rec.metric = i_dec_res.metric;
        take_pay = 1'b1;
      end
    end
  end

  // A blind candidate that holds no decode job leaves once its entry beats are queued, and only
  // the last candidate of a descriptor queues a record.
  assign p_leave = p_valid_r && !p_req_r && (p_fill_left_r == '0) && (!p_push_r || !pend_full);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
      p_req_r <= 1'b0;
      p_in_left_r <= '0;
      p_fill_left_r <= '0;
    end else begin
      if (p_take) begin
        p_valid_r <= 1'b1;
        p_req_r <= take_pay;
        p_in_left_r <= take_in_beats;
        if (take_entry) begin
          p_fill_left_r <= WB_BEATS_W'(ENTRY_BEATS);
        end else begin
          p_fill_left_r <= take_pay ? take_in_beats : '0;
        end
      end else begin
        if (p_leave) begin
          p_valid_r <= 1'b0;
        end
        if (i_pay_write_issue) begin
          p_req_r <= 1'b0;
        end
        if (i_pay_valid && o_pay_ready) begin
          p_in_left_r <= p_in_left_r - 1'b1;
        end
        if (fill_push) begin
          p_fill_left_r <= p_fill_left_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_take) begin
      p_rec_r   <= take_rec;
      p_head_r  <= HEADER_W'(take_head);
      p_pay_r   <= take_pay;
      p_push_r  <= take_push;
      p_entry_r <= take_entry;
      p_addr_r  <= i_dec_res.job.out_addr;
      p_a_low_r <= LANE_W'(i_dec_res.job.a);
      if (take_entry) begin
        p_beats_r <= WB_BEATS_W'(ENTRY_BEATS);
        p_bytes_r <= DMA_LEN_W'(RESULT_BYTES);
      end else begin
        p_beats_r <= WB_BEATS_W'(take_a_round >> LANE_W);
        p_bytes_r <= (DMA_LEN_W'(i_dec_res.job.a) + DMA_LEN_W'(7)) >> BYTE_SHIFT;
      end
    end
  end

  assign o_pay_write_valid = p_valid_r && p_req_r;

  always_comb begin
    o_pay_write.addr  = p_addr_r;
    o_pay_write.bytes = p_bytes_r;
    o_pay_write.beats = p_beats_r;
    o_pay_write.last  = p_push_r;
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD BEATS
  // ---------------------------------------------------------------------------
  logic                  payq_full;
  logic                  payq_empty;
  logic [AXI_DATA_W-1:0] pay_masked;
  logic [AXI_DATA_W-1:0] fill_data;
  logic [  HEADER_W-1:0] carry_r;
  logic                  pay_take;

  assign o_pay_ready = p_valid_r && (p_in_left_r != '0) && !payq_full;
  assign pay_take = i_pay_valid && o_pay_ready;
  assign fill_push = p_valid_r && (p_fill_left_r != '0) && !payq_full &&
      ((p_in_left_r == '0) ? p_entry_r : i_pay_valid);

  // Bits past A in the last beat are cleared here rather than trusted from upstream.
  always_comb begin
    pay_masked = i_pay_data;
    if ((p_in_left_r == WB_BEATS_W'(1)) && (p_a_low_r != '0)) begin
      pay_masked = i_pay_data & ((AXI_DATA_W'(1) << p_a_low_r) - 1'b1);
    end
  end

  // A result entry places the payload 8 bytes in, so each entry beat takes the low half of the
  // next payload beat and the high half of the one before. The header fills the first gap.
  always_comb begin
    fill_data = pay_masked;
    if (p_entry_r) begin
      fill_data[HEADER_W-1:0] = (p_fill_left_r == WB_BEATS_W'(ENTRY_BEATS)) ? p_head_r : carry_r;
      fill_data[AXI_DATA_W-1:HEADER_W] = pay_take ? pay_masked[HEADER_W-1:0] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_push) begin
      carry_r <= pay_take ? pay_masked[AXI_DATA_W-1:HEADER_W] : '0;
    end
  end

  cfec_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(2)
  ) u_pay_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (fill_push),
      .i_push_data(fill_data),
      .o_full     (payq_full),
      .i_pop      (i_beat_pop),
      .o_pop_data (o_beat),
      .o_empty    (payq_empty),
      .o_count    ()
  );

  assign o_beat_valid = !payq_empty;

  // ---------------------------------------------------------------------------
  // PENDING RECORDS
  // ---------------------------------------------------------------------------
  pend_record_t pend_push_data;
  logic         pend_empty;

  always_comb begin
    pend_push_data.rec = p_rec_r;
    pend_push_data.pay = p_pay_r;
  end

  cfec_fifo #(
      .WIDTH($bits(pend_record_t)),
      .DEPTH(PEND_DEPTH)
  ) u_pend_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (p_leave && p_push_r),
      .i_push_data(pend_push_data),
      .o_full     (pend_full),
      .i_pop      (i_record_pop),
      .o_pop_data (o_record),
      .o_empty    (pend_empty),
      .o_count    ()
  );

  assign o_record_valid = !pend_empty;

  assign o_idle = !p_valid_r && pend_empty && payq_empty;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic [REQ_RINGS-1:0]                 order_known_r;
  logic [REQ_RINGS-1:0]                 order_known_nxt;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] order_next_r;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] order_next_nxt;
  logic [REQ_RINGS-1:0][           1:0] order_restarts_r;  // clears not yet followed by slot 0
  logic [REQ_RINGS-1:0][           1:0] order_restarts_nxt;
  logic                                 order_ok;

  // Ring order model, advanced by the job that queues the record. Descriptors read before a ring
  // clear still complete, so after a clear the order either goes on or starts again at slot 0.
  always_comb begin
    order_known_nxt = order_known_r;
    order_next_nxt = order_next_r;
    order_restarts_nxt = order_restarts_r;
    order_ok = (take_rec.index == order_next_r[take_rec.ring]) ||
        ((take_rec.index == '0) && (order_restarts_r[take_rec.ring] != '0));
    if (p_take && take_push) begin
      if ((take_rec.index != order_next_r[take_rec.ring]) &&
          (order_restarts_r[take_rec.ring] != '0)) begin
        order_restarts_nxt[take_rec.ring] = order_restarts_r[take_rec.ring] - 1'b1;
      end
      order_known_nxt[take_rec.ring] = 1'b1;
      order_next_nxt[take_rec.ring] = (take_rec.index + 1'b1) &
          ring_mask(i_cfg.ring_log2[take_rec.ring]);
    end
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      if (i_cfg.ring_clear[ring] && (order_restarts_nxt[ring] != '1)) begin
        order_restarts_nxt[ring] = order_restarts_nxt[ring] + 1'b1;
      end
    end
  end

  logic [CAND_IDX_W-1:0] cand_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_known_r <= '0;
      order_next_r <= '0;
      order_restarts_r <= '0;
      cand_next_r <= '0;
    end else begin
      order_known_r <= order_known_nxt;
      order_next_r <= order_next_nxt;
      order_restarts_r <= order_restarts_nxt;
      if (p_take && take_blind) begin
        cand_next_r <= i_dec_res.job.cand_last ? '0 : i_dec_res.job.cand_index + 1'b1;
      end
    end
  end

  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p_take && order_known_r[take_rec.ring] |-> order_ok);

  a_take_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p_take |-> ((take_rec.ring == RING_ENC) == (pick == SRC_ENC)));

  a_candidates_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p_take && take_blind |-> (i_dec_res.job.cand_index == cand_next_r));

  a_entry_payload_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p_take && take_entry |-> (take_in_beats <= WB_BEATS_W'(ENTRY_BEATS)));

  a_fill_covers_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) p_in_left_r <= p_fill_left_r);

  a_pay_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_pay_write_valid && !i_pay_write_issue |=> o_pay_write_valid && $stable(
      o_pay_write
  ));

  a_issue_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_pay_write_issue |-> o_pay_write_valid);

  a_beat_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_beat_pop |-> o_beat_valid);

  a_record_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_record_pop |-> o_record_valid);

  a_blind_first_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      p_take && take_blind |-> (i_dec_res.attempt == '0));

  a_dec_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_dec_res_valid && !o_dec_res_ready |=> i_dec_res_valid && $stable(
      i_dec_res
  ));
`endif

endmodule
