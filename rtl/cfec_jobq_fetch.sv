// Request ring descriptor prefetch and descriptor checks.
module cfec_jobq_fetch
  import cfec_pkg::*;
#(
    parameter bit TAIL = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input regs_cfg_t i_cfg,  // request ring fields only
    /* verilator lint_on UNUSEDSIGNAL */
    // descriptor read client
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output logic [AXI_ADDR_W-1:0] o_rd_req_addr,
    output logic [DMA_LEN_W-1:0] o_rd_req_bytes,
    input logic i_rd_data_valid,
    output logic o_rd_data_ready,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_data_last,
    input logic i_rd_data_err,
    // consumer indices
    output logic [REQ_RINGS-1:0][RING_IDX_W-1:0] o_req_cons,
    // decode jobs and blind-search descriptors
    output logic o_dec_job_valid,
    input logic i_dec_job_ready,
    output job_t o_dec_job,
    output logic o_blind_valid,
    input logic i_blind_ready,
    output blind_desc_t o_blind,
    // encode jobs
    output logic o_enc_job_valid,
    input logic i_enc_job_ready,
    output job_t o_enc_job,
    output logic o_idle
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned HELD_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned OUTSTANDING = 8;  // power of two above REQ_RINGS * PREFETCH_DEPTH
  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned RING_SEL_W = 2;

  typedef struct packed {
    ring_e                 ring;
    logic [RING_IDX_W-1:0] index;
  } fetch_tag_t;

  // ---------------------------------------------------------------------------
  // RING STATE
  // ---------------------------------------------------------------------------
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] mask;  // registered ring_mask of SIZE
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] fetch_r;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] fetch_nxt;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] cons_r;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] cons_nxt;
  logic [REQ_RINGS-1:0][    HELD_W-1:0] held_r;
  logic [REQ_RINGS-1:0][    HELD_W-1:0] held_nxt;
  logic [REQ_RINGS-1:0][    HELD_W-1:0] reads_r;  // descriptor reads in flight
  logic [REQ_RINGS-1:0][    HELD_W-1:0] reads_nxt;
  logic [REQ_RINGS-1:0][    HELD_W-1:0] stale_r;  // of those, issued before the last clear
  logic [REQ_RINGS-1:0][    HELD_W-1:0] stale_nxt;
  logic [REQ_RINGS-1:0]                 eligible;
  logic [REQ_RINGS-1:0]                 posted;
  logic [REQ_RINGS-1:0]                 job_pop;

  // SIZE changes only while its ring is disabled, so the registered mask is
  // settled before the ring can fetch again. It loads through reset too.
  always_ff @(posedge i_clk) begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      mask[ring] <= ring_mask(i_cfg.ring_log2[ring]);
    end
  end

  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      posted[ring] = i_cfg.ring_en[ring] && ((i_cfg.req_prod[ring] & mask[ring]) != fetch_r[ring]);
      eligible[ring] = posted[ring] && !i_cfg.ring_clear[ring] &&
          (held_r[ring] < HELD_W'(PREFETCH_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST ARBITER
  // ---------------------------------------------------------------------------
  logic                        req_valid_r;
  logic       [AXI_ADDR_W-1:0] req_addr_r;
  logic       [RING_SEL_W-1:0] rr_r;
  logic                        pick_valid;
  logic       [RING_SEL_W-1:0] pick;
  logic                        req_load;
  logic                        tag_full;
  logic                        tag_empty;
  fetch_tag_t                  tag_push;
  fetch_tag_t                  tag_head;
  logic                        tag_pop;

  always_comb begin
    pick_valid = 1'b0;
    pick = rr_r;
    for (int step = REQ_RINGS - 1; step >= 0; step--) begin
      logic [RING_SEL_W-1:0] candidate;
      candidate = RING_SEL_W'((32'(rr_r) + 32'(step)) % REQ_RINGS);
      if (eligible[candidate]) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
  end

  assign req_load = pick_valid && !tag_full && (!req_valid_r || i_rd_req_ready);

  always_comb begin
    tag_push.ring  = ring_e'(pick);
    tag_push.index = '0;
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      if (pick == RING_SEL_W'(ring)) begin
        tag_push.index = fetch_r[ring];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      rr_r <= '0;
    end else begin
      if (req_load) begin
        req_valid_r <= 1'b1;
        rr_r <= (pick == RING_SEL_W'(REQ_RINGS - 1)) ? '0 : pick + 1'b1;
      end else if (i_rd_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  // Descriptor addresses at the fetch index and one past it, computed from registers only. A
  // ring fetched in the last cycle takes the second, because the first still trails its index.
  // This keeps the pick, which starts at the doorbell inputs, off the adders.
  logic [REQ_RINGS-1:0][AXI_ADDR_W-1:0] addr_now_r;
  logic [REQ_RINGS-1:0][AXI_ADDR_W-1:0] addr_after_r;
  logic [REQ_RINGS-1:0]                 advanced_r;
  logic [REQ_RINGS-1:0][AXI_ADDR_W-1:0] fetch_addr;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] fetch_after;

  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      fetch_after[ring] = (fetch_r[ring] + 1'b1) & mask[ring];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      addr_now_r[ring] <= i_cfg.ring_base[ring] +
          (AXI_ADDR_W'(i_rst_n ? fetch_r[ring] : '0) << DESC_SHIFT);
      addr_after_r[ring] <= i_cfg.ring_base[ring] +
          (AXI_ADDR_W'(fetch_after[ring]) << DESC_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advanced_r <= '0;
    end else begin
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        advanced_r[ring] <= req_load && (pick == RING_SEL_W'(ring));
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      fetch_addr[ring] = advanced_r[ring] ? addr_after_r[ring] : addr_now_r[ring];
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_addr_r <= fetch_addr[pick];
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req_addr  = req_addr_r;
  assign o_rd_req_bytes = DMA_LEN_W'(DESC_BYTES);

  // Reads in flight, in request order
  cfec_fifo #(
      .WIDTH($bits(fetch_tag_t)),
      .DEPTH(OUTSTANDING)
  ) u_tag_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (req_load),
      .i_push_data(tag_push),
      .o_full     (tag_full),
      .i_pop      (tag_pop),
      .o_pop_data (tag_head),
      .o_empty    (tag_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic                   beat_r;
  logic  [AXI_DATA_W-1:0] low_r;
  logic                   low_err_r;
  logic                   desc_valid_r;
  desc_t                  desc_r;
  logic                   desc_err_r;
  ring_e                  desc_ring_r;
  logic  [RING_IDX_W-1:0] desc_index_r;

  assign o_rd_data_ready = 1'b1;
  assign tag_pop = i_rd_data_valid && beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
      desc_valid_r <= 1'b0;
    end else begin
      if (i_rd_data_valid) begin
        beat_r <= !beat_r;
      end
      desc_valid_r <= tag_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_data_valid && !beat_r) begin
      low_r <= i_rd_data;
      low_err_r <= i_rd_data_err;
    end
    if (tag_pop) begin
      desc_r <= desc_t'({i_rd_data, low_r});
      desc_err_r <= low_err_r || i_rd_data_err;
      desc_ring_r <= tag_head.ring;
      desc_index_r <= tag_head.index;
    end
  end

  // ---------------------------------------------------------------------------
  // TAIL ENTRY AND LLR SCALE
  // ---------------------------------------------------------------------------
  tail_entry_t               desc_tail;  // entry of desc_r, 0 without TAIL_EN
  logic        [SCALE_W-1:0] scale_factor_r;
  logic        [SHIFT_W-1:0] scale_shift_r;

  // Both are copied at the edge that takes the second beat, which is the edge that moves CONS past
  // the descriptor. CONS then tells software which descriptors a rewrite can still reach, and the
  // five registers of the tail entry are taken in one cycle.
  always_ff @(posedge i_clk) begin
    if (tag_pop) begin
      scale_factor_r <= i_cfg.scale_factor;
      scale_shift_r  <= i_cfg.scale_shift;
    end
  end

  if (TAIL) begin : g_tail_copy
    /* verilator lint_off UNUSEDSIGNAL */
    desc_w0_t    first_w0;  // only TAIL_EN and TAIL_IDX are used here
    /* verilator lint_on UNUSEDSIGNAL */
    tail_entry_t copy_r;

    assign first_w0 = desc_w0_t'(low_r[31:0]);

    always_ff @(posedge i_clk) begin
      if (tag_pop) begin
        copy_r <= first_w0.tail_en ? tail_entry_t'(i_cfg.tail[first_w0.tail_idx]) : '0;
      end
    end

    assign desc_tail = copy_r;
  end else begin : g_no_tail_copy
    assign desc_tail = '0;
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR CHECKS
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  code_t                          code;  // only the range flag is used here
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           is_blind;
  logic                           is_encode;
  logic        [CAND_COUNT_W-1:0] count;
  logic                           reserved_set;
  logic                           address_bad;
  logic                           param_bad;
  logic                           unsupported;
  job_t                           job_fields;
  logic                           chk_valid_r;
  ring_e                          chk_ring_r;
  job_t                           chk_job_r;
  logic        [CAND_COUNT_W-1:0] chk_count_r;
  logic                           chk_read_err_r;
  logic                           chk_param_err_r;
  logic                           chk_unsupported_r;

  // A blind descriptor holds the candidate count in word 1 [6:0], and the rest of that word is
  // reserved. Its table is always read from memory, so both addresses are checked. RETRIES belongs
  // to decode descriptors, and its bits stay reserved in the other two rings.
  always_comb begin
    is_blind = (desc_ring_r == RING_BLIND);
    is_encode = (desc_ring_r == RING_ENC);
    count = desc_r.w1.a[CAND_COUNT_W-1:0];
    code = code_params(desc_r.w0.link, desc_r.w1.a, desc_r.w1.e);
    reserved_set = (desc_r.w1.rsvd0 != '0) || (desc_r.w1.rsvd1 != '0) ||
        (desc_r.w2.rsvd != '0) || (desc_r.w3 != '0);
    if (is_blind || is_encode) begin
      reserved_set = reserved_set || (desc_r.w1.retries != '0);
    end
    if (is_blind) begin
      reserved_set = reserved_set || (desc_r.w1.e != '0) ||
          (desc_r.w1.a[A_W-1:CAND_COUNT_W] != '0);
    end
    // Word 0 of an encode descriptor holds only TAG and LINK, and word 2 only the RNTI.
    if (is_encode) begin
      reserved_set = reserved_set || (desc_r.w0.stream_tag != '0) || desc_r.w0.src_stream ||
          desc_r.w0.tail_en || desc_r.w0.scale_ovr || (desc_r.w0.tail_idx != '0) ||
          (desc_r.w2.shift != '0);
    end
    address_bad = (desc_r.out_addr[63:AXI_ADDR_W] != '0) || (desc_r.out_addr[3:0] != '0);
    if (!desc_r.w0.src_stream || is_blind) begin
      address_bad = address_bad || (desc_r.in_addr[63:AXI_ADDR_W] != '0) ||
          (desc_r.in_addr[3:0] != '0);
    end

    unsupported = desc_r.w0.tail_en && !TAIL;
    if (is_blind) begin
      param_bad = reserved_set || address_bad || (count == '0) ||
          (count > CAND_COUNT_W'(BLIND_CAND_MAX));
    end else begin
      param_bad = reserved_set || address_bad || !code.valid ||
          (desc_r.w1.retries > RETRY_W'(RETRIES_MAX));
    end

    // The encoder runs both code blocks of a segmented job itself.
    if (is_encode) begin
      unsupported = 1'b0;
    end
  end

  // A failed read leaves only the ring and the index, as the descriptor bytes mean nothing.
  // Blind candidates are downlink jobs from memory whatever word 0 says.
  always_comb begin
    job_fields = '0;
    job_fields.ring = desc_ring_r;
    job_fields.index = desc_index_r;
    job_fields.cand_last = 1'b1;
    if (!desc_err_r) begin
      job_fields.tag = desc_r.w0.tag;
      job_fields.tail_en = desc_r.w0.tail_en;
      job_fields.tail = desc_tail;
      job_fields.rnti_mask = desc_r.w2.rnti_mask;
      job_fields.factor = desc_r.w0.scale_ovr ? desc_r.w2.factor : scale_factor_r;
      job_fields.shift = desc_r.w0.scale_ovr ? desc_r.w2.shift : scale_shift_r;
      job_fields.in_addr = desc_r.in_addr[AXI_ADDR_W-1:0];
      job_fields.out_addr = desc_r.out_addr[AXI_ADDR_W-1:0];
      job_fields.scale_ovr = desc_r.w0.scale_ovr;
      if (!is_blind) begin
        job_fields.link = desc_r.w0.link;
        job_fields.src_stream = desc_r.w0.src_stream;
        job_fields.stream_tag = desc_r.w0.stream_tag;
        job_fields.a = desc_r.w1.a;
        job_fields.e = desc_r.w1.e;
      end
      if (!is_blind && !is_encode) begin
        job_fields.retries = desc_r.w1.retries;
      end
      if (is_encode) begin
        job_fields.rnti = {desc_r.w2.factor, desc_r.w2.rnti_mask};  // word 2 [15:0]
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
    end else begin
      chk_valid_r <= desc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_valid_r) begin
      chk_ring_r <= desc_ring_r;
      chk_job_r <= job_fields;
      chk_count_r <= count;
      chk_read_err_r <= desc_err_r;
      chk_param_err_r <= param_bad;
      chk_unsupported_r <= unsupported;
    end
  end

  // ---------------------------------------------------------------------------
  // JOB STATUS
  // ---------------------------------------------------------------------------
  job_t        dec_push_data;
  blind_desc_t blind_push_data;

  always_comb begin
    dec_push_data = chk_job_r;
    if (chk_read_err_r) begin
      dec_push_data.status = ST_DESC_READ_ERR;
    end else if (chk_param_err_r) begin
      dec_push_data.status = ST_PARAM_ERR;
    end else if (chk_unsupported_r) begin
      dec_push_data.status = ST_UNSUPPORTED;
    end else begin
      dec_push_data.status = ST_OK;
    end
    blind_push_data.job = dec_push_data;
    blind_push_data.count = chk_count_r;
  end

  // ---------------------------------------------------------------------------
  // PREFETCH QUEUES
  // ---------------------------------------------------------------------------
  logic [REQ_RINGS-1:0] queue_push;
  logic [REQ_RINGS-1:0] queue_full;
  logic [REQ_RINGS-1:0] queue_empty;

  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      queue_push[ring] = chk_valid_r && (chk_ring_r == ring_e'(ring));
    end
  end

  cfec_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_dec_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (queue_push[RING_DEC]),
      .i_push_data(dec_push_data),
      .o_full     (queue_full[RING_DEC]),
      .i_pop      (job_pop[RING_DEC]),
      .o_pop_data (o_dec_job),
      .o_empty    (queue_empty[RING_DEC]),
      .o_count    ()
  );

  cfec_fifo #(
      .WIDTH($bits(blind_desc_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_blind_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (queue_push[RING_BLIND]),
      .i_push_data(blind_push_data),
      .o_full     (queue_full[RING_BLIND]),
      .i_pop      (job_pop[RING_BLIND]),
      .o_pop_data (o_blind),
      .o_empty    (queue_empty[RING_BLIND]),
      .o_count    ()
  );

  cfec_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_enc_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (queue_push[RING_ENC]),
      .i_push_data(dec_push_data),
      .o_full     (queue_full[RING_ENC]),
      .i_pop      (job_pop[RING_ENC]),
      .o_pop_data (o_enc_job),
      .o_empty    (queue_empty[RING_ENC]),
      .o_count    ()
  );

  assign o_dec_job_valid = !queue_empty[RING_DEC];
  assign o_blind_valid = !queue_empty[RING_BLIND];
  assign o_enc_job_valid = !queue_empty[RING_ENC];

  assign job_pop[RING_DEC] = o_dec_job_valid && i_dec_job_ready;
  assign job_pop[RING_BLIND] = o_blind_valid && i_blind_ready;
  assign job_pop[RING_ENC] = o_enc_job_valid && i_enc_job_ready;

  // ---------------------------------------------------------------------------
  // INDICES AND CREDITS
  // ---------------------------------------------------------------------------
  // Reads return in request order, so the reads of a ring still in flight at a clear are the next
  // of that ring to return. Counting them keeps them off the new indices however many clears
  // follow, and their descriptors still go on as jobs of the old ring.
  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      logic issued;
      logic returned;
      issued = req_load && (pick == RING_SEL_W'(ring));
      returned = tag_pop && (tag_head.ring == ring_e'(ring));

      fetch_nxt[ring] = fetch_r[ring];
      cons_nxt[ring] = cons_r[ring];
      held_nxt[ring] = held_r[ring];
      reads_nxt[ring] = reads_r[ring] + HELD_W'(issued) - HELD_W'(returned);
      stale_nxt[ring] = stale_r[ring];

      if (issued) begin
        fetch_nxt[ring] = (fetch_r[ring] + 1'b1) & mask[ring];
        held_nxt[ring]  = held_nxt[ring] + 1'b1;
      end

      if (job_pop[ring]) begin
        held_nxt[ring] = held_nxt[ring] - 1'b1;
      end

      if (returned && (stale_r[ring] != '0)) begin
        stale_nxt[ring] = stale_r[ring] - 1'b1;
      end else if (returned) begin
        cons_nxt[ring] = (tag_head.index + 1'b1) & mask[ring];
      end

      if (i_cfg.ring_clear[ring]) begin
        fetch_nxt[ring] = '0;
        cons_nxt[ring]  = '0;
        stale_nxt[ring] = reads_nxt[ring];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r <= '0;
      cons_r  <= '0;
      held_r  <= '0;
      reads_r <= '0;
      stale_r <= '0;
    end else begin
      fetch_r <= fetch_nxt;
      cons_r  <= cons_nxt;
      held_r  <= held_nxt;
      reads_r <= reads_nxt;
      stale_r <= stale_nxt;
    end
  end

  assign o_req_cons = cons_r;

  assign o_idle = !req_valid_r && tag_empty && !desc_valid_r && !chk_valid_r &&
      (&queue_empty) && !(|posted);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  localparam int unsigned SHADOW_PTR_W = $clog2(OUTSTANDING);

  logic [ OUTSTANDING-1:0]                 shadow_stale_r;
  logic [ OUTSTANDING-1:0][RING_SEL_W-1:0] shadow_ring_r;
  logic [SHADOW_PTR_W-1:0]                 shadow_head_r;
  logic [SHADOW_PTR_W-1:0]                 shadow_tail_r;
  logic [   REQ_RINGS-1:0][RING_IDX_W-1:0] cons_after_head;

  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      cons_after_head[ring] = (tag_head.index + 1'b1) & mask[ring];
    end
  end

  // Reads in flight, each marked when its ring is cleared behind it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_stale_r <= '0;
      shadow_ring_r  <= '0;
      shadow_head_r  <= '0;
      shadow_tail_r  <= '0;
    end else begin
      for (int entry = 0; entry < OUTSTANDING; entry++) begin
        if (i_cfg.ring_clear[shadow_ring_r[entry]]) begin
          shadow_stale_r[entry] <= 1'b1;
        end
      end
      if (req_load) begin
        shadow_stale_r[shadow_tail_r] <= 1'b0;
        shadow_ring_r[shadow_tail_r] <= pick;
        shadow_tail_r <= shadow_tail_r + 1'b1;
      end
      if (tag_pop) begin
        shadow_head_r <= shadow_head_r + 1'b1;
      end
    end
  end

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req_addr
  ));

  a_dec_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dec_job_valid && !i_dec_job_ready |=> o_dec_job_valid && $stable(
      o_dec_job
  ));

  a_enc_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_enc_job_valid && !i_enc_job_ready |=> o_enc_job_valid && $stable(
      o_enc_job
  ));

  a_blind_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_blind_valid && !i_blind_ready |=> o_blind_valid && $stable(
      o_blind
  ));

  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_rd_data_valid |-> !tag_empty);

  a_dec_retries_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dec_job_valid && (o_dec_job.status == ST_OK) |->
      (o_dec_job.retries <= RETRY_W'(RETRIES_MAX)));

  a_blind_no_retries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_blind_valid |-> (o_blind.job.retries == '0));

  a_last_on_second_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rd_data_valid |-> (i_rd_data_last == beat_r));

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) (queue_push & queue_full) == '0);

  for (genvar ring = 0; ring < REQ_RINGS; ring++) begin : g_ring_assert
    a_fetch_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        req_load && (pick == RING_SEL_W'(ring)) && $stable(
        i_cfg.ring_base[ring]
    ) && $stable(
        mask[ring]
    ) |->
        (fetch_addr[ring] == i_cfg.ring_base[ring] + (AXI_ADDR_W'(fetch_r[ring]) << DESC_SHIFT)));

    a_mask_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) $stable(
        i_cfg.ring_log2[ring]
    ) |-> (mask[ring] == ring_mask(
        i_cfg.ring_log2[ring]
    )));

    a_held_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        held_r[ring] <= HELD_W'(PREFETCH_DEPTH));

    a_fetch_below_prod :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        req_load && (pick == RING_SEL_W'(ring)) |->
        i_cfg.ring_en[ring] && ((i_cfg.req_prod[ring] & mask[ring]) != fetch_r[ring]));

    a_reads_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (reads_r[ring] <= held_r[ring]) && (stale_r[ring] <= reads_r[ring]));

    a_stale_keeps_cons :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        tag_pop && (tag_head.ring == ring_e'(ring)) && shadow_stale_r[shadow_head_r] &&
        !i_cfg.ring_clear[ring] |=> $stable(
        cons_r[ring]
    ));

    a_fresh_moves_cons :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        tag_pop && (tag_head.ring == ring_e'(ring)) && !shadow_stale_r[shadow_head_r] &&
        !i_cfg.ring_clear[ring] |=> (cons_r[ring] == $past(
        cons_after_head[ring]
    )));
  end

  // The copy matches the table whenever the table held still over the fetch edge.
  if (TAIL) begin : g_tail_assert
    a_tail_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        desc_valid_r && desc_r.w0.tail_en && $stable(
        i_cfg.tail
    ) |-> (desc_tail == tail_entry_t'(i_cfg.tail[desc_r.w0.tail_idx])));
  end
`endif

endmodule
