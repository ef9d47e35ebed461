// Result write-back and the completion ring.
module cfec_jobq_cpl
  import cfec_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  regs_cfg_t                    i_cfg,                  // completion ring fields only
    /* verilator lint_on UNUSEDSIGNAL */
    // decoder results and payload beats
    input  logic                         i_dec_res_valid,
    output logic                         o_dec_res_ready,
    input  dec_result_t                  i_dec_res,
    input  logic                         i_pay_valid,
    output logic                         o_pay_ready,
    input  logic        [AXI_DATA_W-1:0] i_pay_data,
    // encode completions
    input  logic                         i_enc_cpl_valid,
    output logic                         o_enc_cpl_ready,
    input  cpl_t                         i_enc_cpl,
    // job write client
    output logic                         o_wr_req_valid,
    input  logic                         i_wr_req_ready,
    output logic        [AXI_ADDR_W-1:0] o_wr_req_addr,
    output logic        [ DMA_LEN_W-1:0] o_wr_req_bytes,
    output logic                         o_wr_data_valid,
    input  logic                         i_wr_data_ready,
    output logic        [AXI_DATA_W-1:0] o_wr_data,
    input  logic                         i_wr_done_valid,
    input  logic                         i_wr_done_err,
    // completion ring state and events
    output logic        [RING_IDX_W-1:0] o_cpl_prod,
    output logic                         o_cpl_halted,
    output cpl_t                         o_err_rec,
    output logic        [RING_IDX_W-1:0] o_err_slot,
    output logic                         o_stat_job,
    output logic                         o_stat_crc_fail,
    output logic                         o_stat_error,
    output logic                         o_cpl_written,
    output logic                         o_job_err_event,
    output logic                         o_cpl_write_err_event,
    output logic                         o_idle
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned BEATS_W = 5;  // up to 16 payload beats
  localparam int unsigned LANE_W = $clog2(AXI_DATA_W);
  localparam int unsigned BYTE_SHIFT = 3;
  localparam int unsigned CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int unsigned SOURCES = 2;
  localparam int unsigned SRC_W = 1;
  localparam logic [SRC_W-1:0] SRC_DEC = 1'd0;  // decode jobs and blind candidates
  localparam logic [SRC_W-1:0] SRC_ENC = 1'd1;
  localparam int unsigned PEND_DEPTH = 2;
  localparam int unsigned RESULT_DEPTH = 4;  // jobs with payload writes outstanding
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ENTRY_BEATS = RESULT_BYTES / BYTES_PER_BEAT;
  localparam int unsigned HEADER_W = AXI_DATA_W / 2;  // result entry words 0 and 1
  localparam int unsigned PASS_W = CAND_COUNT_W;
  localparam logic KIND_PAYLOAD = 1'b0;
  localparam logic KIND_RECORD = 1'b1;

  typedef struct packed {
    cpl_t rec;
    logic pay;
  } pend_t;

  typedef struct packed {
    logic kind;
    logic last;  // last payload write of its job
  } order_t;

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

  // CPL_EN low holds new jobs out of write-back, payload writes included.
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
  logic                  take_blind;
  logic                  take_first;
  logic [    PASS_W-1:0] pass_r;
  logic [    PASS_W-1:0] pass_nxt;
  logic                  cand_err_r;
  logic                  cand_err_nxt;
  logic [          15:0] cycles_r;
  logic [          15:0] cycles_nxt;
  logic [          16:0] cycles_sum;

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
  cpl_t                  take_rec;
  entry_head_t           take_head;
  logic                  take_pay;
  logic                  take_push;
  logic                  take_entry;
  logic [   BEATS_W-1:0] take_in_beats;
  logic [         A_W:0] take_a_round;
  logic                  p_req_r;
  logic                  pay_issue;
  cpl_t                  p_rec_r;
  logic [  HEADER_W-1:0] p_head_r;
  logic                  p_pay_r;
  logic                  p_push_r;
  logic                  p_entry_r;
  logic [   BEATS_W-1:0] p_in_left_r;
  logic [   BEATS_W-1:0] p_fill_left_r;
  logic [   BEATS_W-1:0] p_beats_r;
  logic [AXI_ADDR_W-1:0] p_addr_r;
  logic [ DMA_LEN_W-1:0] p_bytes_r;
  logic [    LANE_W-1:0] p_a_low_r;
  logic                  pend_full;
  logic                  fill_push;

  always_comb begin
    take_rec = '0;
    take_head = '0;
    take_pay = 1'b0;
    take_push = 1'b1;
    take_entry = 1'b0;
    take_a_round = (A_W + 1)'(i_dec_res.job.a) + (A_W + 1)'(AXI_DATA_W - 1);
    take_in_beats = '0;
    if ((pick == SRC_DEC) && (i_dec_res.status == ST_OK)) begin
      take_in_beats = BEATS_W'(take_a_round >> LANE_W);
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
          p_fill_left_r <= BEATS_W'(ENTRY_BEATS);
        end else begin
          p_fill_left_r <= take_pay ? take_in_beats : '0;
        end
      end else begin
        if (p_leave) begin
          p_valid_r <= 1'b0;
        end
        if (pay_issue) begin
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
        p_beats_r <= BEATS_W'(ENTRY_BEATS);
        p_bytes_r <= DMA_LEN_W'(RESULT_BYTES);
      end else begin
        p_beats_r <= BEATS_W'(take_a_round >> LANE_W);
        p_bytes_r <= (DMA_LEN_W'(i_dec_res.job.a) + DMA_LEN_W'(7)) >> BYTE_SHIFT;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD BEATS
  // ---------------------------------------------------------------------------
  logic                  payq_full;
  logic                  payq_empty;
  logic                  payq_pop;
  logic [AXI_DATA_W-1:0] payq_head;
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
    if ((p_in_left_r == BEATS_W'(1)) && (p_a_low_r != '0)) begin
      pay_masked = i_pay_data & ((AXI_DATA_W'(1) << p_a_low_r) - 1'b1);
    end
  end

  // A result entry places the payload 8 bytes in, so each entry beat takes the low half of the
  // next payload beat and the high half of the one before. The header fills the first gap.
  always_comb begin
    fill_data = pay_masked;
    if (p_entry_r) begin
      fill_data[HEADER_W-1:0] = (p_fill_left_r == BEATS_W'(ENTRY_BEATS)) ? p_head_r : carry_r;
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
      .i_pop      (payq_pop),
      .o_pop_data (payq_head),
      .o_empty    (payq_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // PENDING RECORDS
  // ---------------------------------------------------------------------------
  pend_t pend_push_data;
  pend_t pend_head;
  logic  pend_empty;
  logic  pend_pop;

  always_comb begin
    pend_push_data.rec = p_rec_r;
    pend_push_data.pay = p_pay_r;
  end

  cfec_fifo #(
      .WIDTH($bits(pend_t)),
      .DEPTH(PEND_DEPTH)
  ) u_pend_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (p_leave && p_push_r),
      .i_push_data(pend_push_data),
      .o_full     (pend_full),
      .i_pop      (pend_pop),
      .o_pop_data (pend_head),
      .o_empty    (pend_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // WRITE CHANNEL
  // ---------------------------------------------------------------------------
  logic                  wr_req_valid_r;
  logic [AXI_ADDR_W-1:0] wr_req_addr_r;
  logic [ DMA_LEN_W-1:0] wr_req_bytes_r;
  logic [   BEATS_W-1:0] owed_r;
  logic [   BEATS_W-1:0] owed_after;
  logic                  owed_rec_r;
  logic                  data_fire;
  logic                  chan_free;
  logic                  orderq_full;
  logic                  orderq_empty;
  order_t                order_push;
  order_t                order_head;
  cpl_t                  rec_r;

  assign o_wr_data_valid = (owed_r != '0) && (owed_rec_r || !payq_empty);
  assign o_wr_data = owed_rec_r ? AXI_DATA_W'(rec_r) : payq_head;
  assign data_fire = o_wr_data_valid && i_wr_data_ready;
  assign payq_pop = data_fire && !owed_rec_r;
  assign owed_after = owed_r - BEATS_W'(data_fire);
  assign chan_free = (!wr_req_valid_r || i_wr_req_ready) && (owed_after == '0) && !orderq_full;

  // Records go first so that the oldest job reaches the ring without waiting behind a payload.
  assign pay_issue = !rec_issue && p_valid_r && p_req_r && chan_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_req_valid_r <= 1'b0;
      owed_r <= '0;
      owed_rec_r <= 1'b0;
    end else begin
      if (rec_issue || pay_issue) begin
        wr_req_valid_r <= 1'b1;
        owed_r <= rec_issue ? BEATS_W'(1) : p_beats_r;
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
      wr_req_addr_r  <= p_addr_r;
      wr_req_bytes_r <= p_bytes_r;
    end
  end

  assign o_wr_req_valid = wr_req_valid_r;
  assign o_wr_req_addr  = wr_req_addr_r;
  assign o_wr_req_bytes = wr_req_bytes_r;

  always_comb begin
    order_push.kind = rec_issue ? KIND_RECORD : KIND_PAYLOAD;
    order_push.last = p_push_r;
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
  logic                        write_err_event_r;
  logic                        rec_stale_r;  // outstanding write went to a cleared ring
  logic                        rec_discard;

  assign cpl_mask   = ring_mask(i_cfg.ring_log2[RING_CPL]);
  assign ring_full  = (((prod_r + 1'b1) & cpl_mask) == (i_cfg.cpl_cons & cpl_mask));
  assign rec_room   = cpl_en && !ring_full && !i_cfg.ring_clear[RING_CPL] && chan_free;
  assign head_ready = !pend_empty && (!pend_head.pay || !payres_empty);

  always_comb begin
    rec_issue = 1'b0;
    if (rec_state_r == REC_IDLE) begin
      rec_issue = head_ready && rec_room;
    end else if (rec_state_r == REC_RETRY) begin
      rec_issue = rec_room;
    end
  end

  assign payres_pop = rec_issue && (rec_state_r == REC_IDLE) && pend_head.pay;
  // A ring clear while a record write is outstanding leaves that write in the old ring, so its
  // response is dropped and the record is written again at slot 0 of the cleared ring.
  assign rec_discard = rec_done && (rec_stale_r || i_cfg.ring_clear[RING_CPL]);
  assign pend_pop = rec_done && !i_wr_done_err && !rec_discard;

  always_comb begin
    head_rec = pend_head.rec;
    head_rec.phase = phase_r;
    if (pend_head.pay && payres_err) begin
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
      write_err_event_r <= 1'b0;
    end else begin
      stat_job_r <= 1'b0;
      stat_crc_fail_r <= 1'b0;
      stat_error_r <= 1'b0;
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
          end
        end
        default: begin
          if (i_cfg.err_ack) begin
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
  assign o_cpl_written = stat_job_r;
  assign o_job_err_event = stat_error_r;
  assign o_cpl_write_err_event = write_err_event_r;

  assign o_idle = !p_valid_r && pend_empty && (rec_state_r == REC_IDLE) && !wr_req_valid_r &&
      (owed_r == '0) && orderq_empty && payres_empty && payq_empty;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [REQ_RINGS-1:0]                 order_known_r;
  logic [REQ_RINGS-1:0]                 order_known_nxt;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] order_next_r;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] order_next_nxt;

  // Ring order model, advanced by the job that queues the record. A ring clear forgets the
  // expected index.
  always_comb begin
    order_known_nxt = order_known_r;
    order_next_nxt  = order_next_r;
    if (p_take && take_push) begin
      order_known_nxt[take_rec.ring] = 1'b1;
      order_next_nxt[take_rec.ring] = (take_rec.index + 1'b1) &
          ring_mask(i_cfg.ring_log2[take_rec.ring]);
    end
    order_known_nxt = order_known_nxt & ~i_cfg.ring_clear[REQ_RINGS-1:0];
  end

  logic [CAND_IDX_W-1:0] cand_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_known_r <= '0;
      order_next_r  <= '0;
      cand_next_r   <= '0;
    end else begin
      order_known_r <= order_known_nxt;
      order_next_r  <= order_next_nxt;
      if (p_take && take_blind) begin
        cand_next_r <= i_dec_res.job.cand_last ? '0 : i_dec_res.job.cand_index + 1'b1;
      end
    end
  end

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

  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_take && order_known_r[take_rec.ring] |-> (take_rec.index == order_next_r[take_rec.ring]));

  a_take_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_take |-> ((take_rec.ring == RING_ENC) == (pick == SRC_ENC)));

  a_candidates_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_take && take_blind |-> (i_dec_res.job.cand_index == cand_next_r));

  a_entry_payload_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_take && take_entry |-> (take_in_beats <= BEATS_W'(ENTRY_BEATS)));

  a_fill_covers_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_in_left_r <= p_fill_left_r);

  a_record_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_issue |-> !ring_full && cpl_en);

  a_record_after_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_issue && (rec_state_r == REC_IDLE) && pend_head.pay |-> !payres_empty);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done_valid |-> !orderq_empty);

  a_cleared_record_rewritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_done && (rec_old_ring_r || i_cfg.ring_clear[RING_CPL]) |=>
      (rec_state_r == REC_RETRY) && (prod_r == '0) && phase_r && !stat_job_r &&
      !write_err_event_r && !halted_r);

  a_record_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_issue |=> (rec_r.phase == phase_r));

  a_clear_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg.ring_clear[RING_CPL] |-> !cpl_en);

  a_record_done_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_done |-> rec_state_r == REC_WAIT);

  a_payres_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pay_done |-> !payres_full);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=>
      o_wr_req_valid && $stable(
      o_wr_req_addr
  ) && $stable(
      o_wr_req_bytes
  ));

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));

  a_dec_res_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_res_valid && !o_dec_res_ready |=> i_dec_res_valid && $stable(
      i_dec_res
  ));
`endif

endmodule
