// Decoder job pipeline: dispatch, load, decode and decision in ring order.
module cfec_dec_ctl
  import cfec_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // jobs from the queues
    input  logic                       i_job_valid,
    output logic                       o_job_ready,
    input  job_t                       i_job,
    // ingress
    output logic                       o_load_valid,
    input  logic                       i_load_ready,
    output load_cmd_t                  o_load,
    input  logic                       i_load_done_valid,
    input  load_done_t                 i_load_done,
    output logic                       o_half_release_valid,
    output logic       [   HALF_W-1:0] o_half_release,
    // code construction
    output logic                       o_build_valid,
    input  logic                       i_build_ready,
    output build_cmd_t                 o_build,
    // decoder core
    output logic                       o_dec_start_valid,
    input  logic                       i_dec_start_ready,
    output dec_start_t                 o_dec_start,
    input  logic                       i_dec_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The cycle count reaches the decision unit with the end capture.
    input  logic       [         15:0] i_dec_done_cycles,
    /* verilator lint_on UNUSEDSIGNAL */
    // decision
    output logic                       o_dcs_start_valid,
    input  logic                       i_dcs_start_ready,
    output dcs_start_t                 o_dcs_start,
    input  logic                       i_ctx_release_valid,
    input  logic       [    CTX_W-1:0] i_ctx_release,
    input  logic                       i_dm_release_valid,
    input  logic       [DM_SLOT_W-1:0] i_dm_release,
    output logic                       o_busy
);

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOTS = 4;  // jobs between dispatch and decision start
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned STARTED_DEPTH = 2;

  // ---------------------------------------------------------------------------
  // DISPATCH REGISTER
  // ---------------------------------------------------------------------------
  logic  ds_valid_r;
  job_t  ds_job_r;
  logic  ds_fire;
  code_t ds_code_r;
  logic  ds_empty;
  logic  ds_drain;
  logic  ds_split;  // segmented job, dispatched once per code block
  logic  ds_second_r;

  assign o_job_ready = !ds_valid_r || (ds_fire && (!ds_split || ds_second_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_valid_r <= 1'b0;
    end else if (o_job_ready) begin
      ds_valid_r <= i_job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      ds_job_r <= i_job;
    end
  end

  // The code parameters take two cycles of their own, the block sizes and then the mother-code
  // length, because the whole rule does not fit in one cycle.
  code_part_t ds_part_r;
  logic       ds_part_valid_r;
  logic       ds_code_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_part_valid_r <= 1'b0;
      ds_code_valid_r <= 1'b0;
    end else if (o_job_ready) begin
      ds_part_valid_r <= 1'b0;
      ds_code_valid_r <= 1'b0;
    end else begin
      ds_part_valid_r <= ds_valid_r;
      ds_code_valid_r <= ds_part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_valid_r && !ds_part_valid_r) begin
      ds_part_r <= code_params_part(ds_job_r.link, ds_job_r.a, ds_job_r.e);
    end
    if (ds_part_valid_r && !ds_code_valid_r) begin
      ds_code_r <= code_params_finish(ds_part_r);
    end
  end

  // Stream jobs that fail early still take their frame off the stream.
  always_comb begin
    ds_empty = (ds_job_r.status != ST_OK);
    ds_drain = ds_empty && ds_job_r.src_stream &&
        ((ds_job_r.status == ST_PARAM_ERR) || (ds_job_r.status == ST_UNSUPPORTED));
    ds_split = !ds_empty && ds_code_r.segmented;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_second_r <= 1'b0;
    end else if (ds_fire) begin
      ds_second_r <= ds_split && !ds_second_r;
    end
  end

  // ---------------------------------------------------------------------------
  // RESOURCES
  // ---------------------------------------------------------------------------
  logic [  DEC_CTX-1:0] ctx_busy_r;
  logic [  DEC_CTX-1:0] ctx_busy_nxt;
  logic [CH_HALVES-1:0] half_busy_r;
  logic [CH_HALVES-1:0] half_busy_nxt;
  logic [  DM_JOBS-1:0] dm_busy_r;
  logic [  DM_JOBS-1:0] dm_busy_nxt;
  logic [CH_HALVES-1:0] half_pend_r;
  logic [CH_HALVES-1:0] half_pend_nxt;
  logic [    CTX_W-1:0] ctx_alloc;
  logic [   HALF_W-1:0] half_alloc;
  logic [DM_SLOT_W-1:0] dm_alloc;
  logic                 resources_free;
  logic                 dm_free;

  always_comb begin
    ctx_alloc = '0;
    for (int slot = DEC_CTX - 1; slot >= 0; slot--) begin
      if (!ctx_busy_r[slot]) ctx_alloc = CTX_W'(slot);
    end
    half_alloc = '0;
    for (int slot = CH_HALVES - 1; slot >= 0; slot--) begin
      if (!half_busy_r[slot]) half_alloc = HALF_W'(slot);
    end
    dm_alloc = '0;
    for (int slot = DM_JOBS - 1; slot >= 0; slot--) begin
      if (!dm_busy_r[slot]) dm_alloc = DM_SLOT_W'(slot);
    end
    resources_free = !(&ctx_busy_r) && !(&half_busy_r);
    dm_free = !(&dm_busy_r);
  end

  // ---------------------------------------------------------------------------
  // JOB TABLE
  // ---------------------------------------------------------------------------
  job_t                        ent_job_r                                           [SLOTS];
  code_t                       ent_code_r                                          [SLOTS];
  logic       [     CTX_W-1:0] ent_ctx_r                                           [SLOTS];
  logic       [    HALF_W-1:0] ent_half_r                                          [SLOTS];
  logic       [ DM_SLOT_W-1:0] ent_dm_r                                            [SLOTS];
  status_e                     ent_status_r                                        [SLOTS];
  logic       [     SLOTS-1:0] ent_full_r;  // holds a context and a half
  logic       [     SLOTS-1:0] ent_load_wait_r;
  logic       [     SLOTS-1:0] ent_built_r;
  logic       [     SLOTS-1:0] ent_ready_r;  // may start its decision
  logic       [     SLOTS-1:0] ent_pair_r;  // first code block, the second is the next entry
  logic       [SLOT_IDX_W-1:0] head_r;
  logic       [SLOT_IDX_W-1:0] tail_r;
  logic       [SLOT_IDX_W-1:0] start_r;
  logic       [SLOT_CNT_W-1:0] count_r;
  logic       [SLOT_CNT_W-1:0] waiting_r;  // entries not yet past the decode stage

  // ---------------------------------------------------------------------------
  // LOAD AND BUILD ISSUE
  // ---------------------------------------------------------------------------
  logic                        load_valid_r;
  load_cmd_t                   load_r;
  logic                        build_valid_r;
  build_cmd_t                  build_r;
  logic       [SLOT_IDX_W-1:0] build_slot_r;
  logic                        load_free;
  logic                        build_free;
  logic                        loadq_full;
  logic                        loadq_empty;
  logic       [SLOT_IDX_W-1:0] loadq_head;
  logic                        ds_load;

  assign load_free = !load_valid_r || i_load_ready;
  assign build_free = !build_valid_r || i_build_ready;
  assign ds_load = !ds_empty || ds_drain;

  always_comb begin
    ds_fire = 1'b0;
    if (ds_valid_r && ds_code_valid_r && (count_r != SLOT_CNT_W'(SLOTS)) && !loadq_full) begin
      if (!ds_empty) begin
        ds_fire = resources_free && load_free && build_free;
      end else if (ds_drain) begin
        ds_fire = load_free;
      end else begin
        ds_fire = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r  <= 1'b0;
      build_valid_r <= 1'b0;
    end else begin
      if (ds_fire && ds_load) begin
        load_valid_r <= 1'b1;
      end else if (i_load_ready) begin
        load_valid_r <= 1'b0;
      end

      if (ds_fire && !ds_empty) begin
        build_valid_r <= 1'b1;
      end else if (i_build_ready) begin
        build_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_fire && ds_load) begin
      load_r.job <= ds_job_r;
      load_r.code <= ds_code_r;
      load_r.half <= ds_empty ? '0 : half_alloc;
      load_r.drain_only <= ds_empty;
      load_r.block <= ds_second_r;
    end
    if (ds_fire && !ds_empty) begin
      build_r.slot <= ctx_alloc;
      build_r.code <= ds_code_r;
      build_r.tail_en <= ds_job_r.tail_en;
      build_r.tail <= ds_job_r.tail;
      build_slot_r <= tail_r;
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load = load_r;
  assign o_build_valid = build_valid_r;
  assign o_build = build_r;

  // Loads complete in command order
  cfec_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(SLOTS)
  ) u_load_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ds_fire && ds_load),
      .i_push_data(tail_r),
      .o_full     (loadq_full),
      .i_pop      (i_load_done_valid),
      .o_pop_data (loadq_head),
      .o_empty    (loadq_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // DECODE STAGE
  // ---------------------------------------------------------------------------
  logic                        dec_start_valid_r;
  dec_start_t                  dec_start_r;
  logic                        pass;
  logic                        start_issue;
  logic                        startq_full;
  logic                        startq_empty;
  logic       [SLOT_IDX_W-1:0] startq_head;
  logic                        load_error;

  assign load_error = i_load_done_valid && ent_full_r[loadq_head] && (i_load_done.status != ST_OK);

  always_comb begin
    pass = 1'b0;
    start_issue = 1'b0;
    if ((waiting_r != '0) && !ent_load_wait_r[start_r]) begin
      if (!ent_full_r[start_r]) begin
        pass = 1'b1;
      end else if (ent_built_r[start_r] && dm_free && (!dec_start_valid_r || i_dec_start_ready) &&
                   !startq_full) begin
        pass = 1'b1;
        start_issue = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_start_valid_r <= 1'b0;
    end else if (start_issue) begin
      dec_start_valid_r <= 1'b1;
    end else if (i_dec_start_ready) begin
      dec_start_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_issue) begin
      dec_start_r.ctx <= ent_ctx_r[start_r];
      dec_start_r.half <= ent_half_r[start_r];
      dec_start_r.dm_slot <= dm_alloc;
      dec_start_r.log2n <= ent_code_r[start_r].log2n;
    end
  end

  assign o_dec_start_valid = dec_start_valid_r;
  assign o_dec_start = dec_start_r;

  // Decodes finish in start order
  cfec_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(STARTED_DEPTH)
  ) u_start_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (start_issue),
      .i_push_data(start_r),
      .o_full     (startq_full),
      .i_pop      (i_dec_done_valid),
      .o_pop_data (startq_head),
      .o_empty    (startq_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // DECISION STAGE
  // ---------------------------------------------------------------------------
  logic       dcs_valid_r;
  dcs_start_t dcs_r;
  logic       dcs_issue;
  logic       ent_head_full;

  // Both code blocks of a segmented job go to the decision together.
  logic    [SLOT_IDX_W-1:0] head_second;
  logic                     head_pair;
  logic                     ent_second_full;
  status_e                  head_status;

  assign head_second = head_r + 1'b1;
  assign head_pair = ent_pair_r[head_r];
  assign ent_second_full = head_pair && ent_full_r[head_second];
  assign head_status = (head_pair && (ent_status_r[head_r] == ST_OK)) ?
      ent_status_r[head_second] : ent_status_r[head_r];
  assign dcs_issue = (count_r != '0) && ent_ready_r[head_r] &&
      (!head_pair || ((count_r >= SLOT_CNT_W'(2)) && ent_ready_r[head_second])) &&
      (!dcs_valid_r || i_dcs_start_ready);
  assign ent_head_full = ent_full_r[head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dcs_valid_r <= 1'b0;
    end else if (dcs_issue) begin
      dcs_valid_r <= 1'b1;
    end else if (i_dcs_start_ready) begin
      dcs_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dcs_issue) begin
      dcs_r.job <= ent_job_r[head_r];
      dcs_r.job.status <= head_status;
      dcs_r.code <= ent_code_r[head_r];
      dcs_r.ctx <= ent_head_full ? ent_ctx_r[head_r] : '0;
      dcs_r.dm_slot <= ent_head_full ? ent_dm_r[head_r] : '0;
      dcs_r.status <= head_status;
      dcs_r.split <= head_pair;
      dcs_r.decoded <= {ent_second_full, ent_head_full};
      dcs_r.ctx_second <= ent_second_full ? ent_ctx_r[head_second] : '0;
      dcs_r.dm_second <= ent_second_full ? ent_dm_r[head_second] : '0;
    end
  end

  assign o_dcs_start_valid = dcs_valid_r;
  assign o_dcs_start = dcs_r;

  // ---------------------------------------------------------------------------
  // DECISION RELEASES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             full;
    logic [CTX_W-1:0] slot;
    logic             pair;
    logic             full_second;
    logic [CTX_W-1:0] slot_second;
  } ctx_owed_t;

  typedef struct packed {
    logic                 full;
    logic [DM_SLOT_W-1:0] slot;
    logic                 pair;
    logic                 full_second;
    logic [DM_SLOT_W-1:0] slot_second;
  } dm_owed_t;

  logic      dcs_fire;
  logic      dcs_full_r;
  logic      dcs_full_second_r;
  ctx_owed_t ctx_owed_push;
  ctx_owed_t ctx_owed_head;
  dm_owed_t  dm_owed_push;
  dm_owed_t  dm_owed_head;
  logic      ctx_owed_full;
  logic      ctx_owed_empty;
  logic      dm_owed_full;
  logic      dm_owed_empty;

  // The decision releases the slots named in every start, empty jobs included, and only the
  // releases of jobs that hold slots are applied. A segmented job is released once per code
  // block, first block first.
  assign dcs_fire = o_dcs_start_valid && i_dcs_start_ready;

  always_ff @(posedge i_clk) begin
    if (dcs_issue) begin
      dcs_full_r <= ent_head_full;
      dcs_full_second_r <= ent_second_full;
    end
  end

  always_comb begin
    ctx_owed_push.full = dcs_full_r;
    ctx_owed_push.slot = dcs_r.ctx;
    dm_owed_push.full  = dcs_full_r;
    dm_owed_push.slot  = dcs_r.dm_slot;

    ctx_owed_push.pair = dcs_r.split;
    ctx_owed_push.full_second = dcs_full_second_r;
    ctx_owed_push.slot_second = dcs_r.ctx_second;
    dm_owed_push.pair = dcs_r.split;
    dm_owed_push.full_second = dcs_full_second_r;
    dm_owed_push.slot_second = dcs_r.dm_second;
  end

  // Release of each code block of the owed job at the FIFO head
  logic                 ctx_owed_second_r;
  logic                 dm_owed_second_r;
  logic                 ctx_owed_pop;
  logic                 dm_owed_pop;
  logic                 ctx_owed_held;
  logic                 dm_owed_held;
  logic [    CTX_W-1:0] ctx_owed_slot;
  logic [DM_SLOT_W-1:0] dm_owed_slot;

  always_comb begin
    ctx_owed_held = ctx_owed_second_r ? ctx_owed_head.full_second : ctx_owed_head.full;
    ctx_owed_slot = ctx_owed_second_r ? ctx_owed_head.slot_second : ctx_owed_head.slot;
    ctx_owed_pop = i_ctx_release_valid && (!ctx_owed_head.pair || ctx_owed_second_r);
    dm_owed_held = dm_owed_second_r ? dm_owed_head.full_second : dm_owed_head.full;
    dm_owed_slot = dm_owed_second_r ? dm_owed_head.slot_second : dm_owed_head.slot;
    dm_owed_pop = i_dm_release_valid && (!dm_owed_head.pair || dm_owed_second_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_owed_second_r <= 1'b0;
      dm_owed_second_r  <= 1'b0;
    end else begin
      if (i_ctx_release_valid) ctx_owed_second_r <= ctx_owed_head.pair && !ctx_owed_second_r;
      if (i_dm_release_valid) dm_owed_second_r <= dm_owed_head.pair && !dm_owed_second_r;
    end
  end

  cfec_fifo #(
      .WIDTH($bits(ctx_owed_t)),
      .DEPTH(STARTED_DEPTH)
  ) u_ctx_owed_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (dcs_fire),
      .i_push_data(ctx_owed_push),
      .o_full     (ctx_owed_full),
      .i_pop      (ctx_owed_pop),
      .o_pop_data (ctx_owed_head),
      .o_empty    (ctx_owed_empty),
      .o_count    ()
  );

  cfec_fifo #(
      .WIDTH($bits(dm_owed_t)),
      .DEPTH(STARTED_DEPTH)
  ) u_dm_owed_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (dcs_fire),
      .i_push_data(dm_owed_push),
      .o_full     (dm_owed_full),
      .i_pop      (dm_owed_pop),
      .o_pop_data (dm_owed_head),
      .o_empty    (dm_owed_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // TABLE UPDATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_full_r <= '0;
      ent_load_wait_r <= '0;
      ent_built_r <= '0;
      ent_ready_r <= '0;
      ent_pair_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      start_r <= '0;
      count_r <= '0;
      waiting_r <= '0;
    end else begin
      if (o_build_valid && i_build_ready) begin
        ent_built_r[build_slot_r] <= 1'b1;
      end

      if (i_load_done_valid) begin
        ent_load_wait_r[loadq_head] <= 1'b0;
      end

      if (load_error) begin
        ent_full_r[loadq_head] <= 1'b0;
      end

      if (pass && !ent_full_r[start_r]) begin
        ent_ready_r[start_r] <= 1'b1;
      end

      if (i_dec_done_valid) begin
        ent_ready_r[startq_head] <= 1'b1;
      end

      if (pass) begin
        start_r <= start_r + 1'b1;
      end

      if (dcs_issue) begin
        head_r <= head_pair ? (head_r + SLOT_IDX_W'(2)) : head_second;
      end

      // A new entry overrides any late flag update of the entry that last used its place.
      if (ds_fire) begin
        ent_full_r[tail_r] <= !ds_empty;
        ent_load_wait_r[tail_r] <= ds_load;
        ent_built_r[tail_r] <= ds_empty;
        ent_ready_r[tail_r] <= 1'b0;
        ent_pair_r[tail_r] <= ds_split && !ds_second_r;
        tail_r <= tail_r + 1'b1;
      end

      count_r   <= count_r + SLOT_CNT_W'(ds_fire) -
          (dcs_issue ? (head_pair ? SLOT_CNT_W'(2) : SLOT_CNT_W'(1)) : '0);
      waiting_r <= waiting_r + SLOT_CNT_W'(ds_fire) - SLOT_CNT_W'(pass);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_fire) begin
      ent_job_r[tail_r]  <= ds_job_r;
      ent_code_r[tail_r] <= ds_code_r;
      ent_ctx_r[tail_r]  <= ctx_alloc;
      ent_half_r[tail_r] <= half_alloc;
    end
    if (start_issue) begin
      ent_dm_r[start_r] <= dm_alloc;
    end
    if (load_error) begin
      ent_status_r[loadq_head] <= i_load_done.status;
    end
    if (ds_fire) begin
      ent_status_r[tail_r] <= ds_job_r.status;
    end
  end

  // ---------------------------------------------------------------------------
  // RESOURCE UPDATE
  // ---------------------------------------------------------------------------
  logic                 half_release_valid_r;
  logic [   HALF_W-1:0] half_release_r;
  logic [CH_HALVES-1:0] half_emit;
  logic [   HALF_W-1:0] half_emit_index;

  always_comb begin
    ctx_busy_nxt = ctx_busy_r;
    half_busy_nxt = half_busy_r;
    dm_busy_nxt = dm_busy_r;
    half_pend_nxt = half_pend_r;
    half_emit = '0;
    half_emit_index = '0;

    if (ds_fire && !ds_empty) begin
      ctx_busy_nxt[ctx_alloc]   = 1'b1;
      half_busy_nxt[half_alloc] = 1'b1;
    end

    if (start_issue) begin
      dm_busy_nxt[dm_alloc] = 1'b1;
    end

    // A failed load gives back its context and half at once, as no decode or decision will use
    // them. The ingress frees the half of a failed load by itself, so no release is sent.
    if (load_error) begin
      ctx_busy_nxt[ent_ctx_r[loadq_head]]   = 1'b0;
      half_busy_nxt[ent_half_r[loadq_head]] = 1'b0;
    end

    if (i_dec_done_valid) begin
      half_pend_nxt[ent_half_r[startq_head]] = 1'b1;
    end

    if (i_ctx_release_valid && ctx_owed_held) begin
      ctx_busy_nxt[i_ctx_release] = 1'b0;
    end

    if (i_dm_release_valid && dm_owed_held) begin
      dm_busy_nxt[i_dm_release] = 1'b0;
    end

    // One half release per cycle, lowest first
    for (int half = CH_HALVES - 1; half >= 0; half--) begin
      if (half_pend_r[half]) begin
        half_emit = CH_HALVES'(1) << half;
        half_emit_index = HALF_W'(half);
      end
    end
    half_pend_nxt = half_pend_nxt & ~half_emit;
    half_busy_nxt = half_busy_nxt & ~half_emit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_busy_r <= '0;
      half_busy_r <= '0;
      dm_busy_r <= '0;
      half_pend_r <= '0;
      half_release_valid_r <= 1'b0;
      half_release_r <= '0;
    end else begin
      ctx_busy_r <= ctx_busy_nxt;
      half_busy_r <= half_busy_nxt;
      dm_busy_r <= dm_busy_nxt;
      half_pend_r <= half_pend_nxt;
      half_release_valid_r <= (half_emit != '0);
      half_release_r <= half_emit_index;
    end
  end

  assign o_half_release_valid = half_release_valid_r;
  assign o_half_release = half_release_r;

  assign o_busy = ds_valid_r || (count_r != '0) || (ctx_busy_r != '0) || (half_busy_r != '0) ||
      (dm_busy_r != '0) || load_valid_r || build_valid_r || dec_start_valid_r || dcs_valid_r ||
      !ctx_owed_empty || !dm_owed_empty ||
      half_release_valid_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load
  ));

  a_build_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_build_valid && !i_build_ready |=> o_build_valid && $stable(
      o_build
  ));

  a_dec_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dec_start_valid && !i_dec_start_ready |=> o_dec_start_valid && $stable(
      o_dec_start
  ));

  a_dcs_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dcs_start_valid && !i_dcs_start_ready |=> o_dcs_start_valid && $stable(
      o_dcs_start
  ));

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));

  a_ctx_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      ds_fire && !ds_empty |-> !ctx_busy_r[ctx_alloc] && !half_busy_r[half_alloc] &&
      !half_pend_r[half_alloc]);

  a_dm_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) start_issue |-> !dm_busy_r[dm_alloc]);

  a_ctx_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_ctx_release_valid |-> !ctx_owed_empty && (i_ctx_release == ctx_owed_slot) &&
      (!ctx_owed_held || ctx_busy_r[i_ctx_release]));

  a_dm_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_dm_release_valid |-> !dm_owed_empty && (i_dm_release == dm_owed_slot) &&
      (!dm_owed_held || dm_busy_r[i_dm_release]));

  a_owed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      dcs_fire |-> !ctx_owed_full && !dm_owed_full);

  a_half_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      half_emit != '0 |-> (half_emit & ~half_busy_r) == '0);

  a_load_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_load_done_valid |-> !loadq_empty);

  a_load_done_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_load_done_valid && ent_full_r[loadq_head] |-> i_load_done.half == ent_half_r[loadq_head]);

  a_dec_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_dec_done_valid |-> !startq_empty);

  a_decode_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      start_issue |-> !ent_load_wait_r[start_r] && ent_built_r[start_r]);

  a_decision_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      dcs_issue |-> (waiting_r + (head_pair ? SLOT_CNT_W'(2) : SLOT_CNT_W'(1)) <= count_r));

  a_pair_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      ds_fire && ds_second_r |-> ds_split && ent_pair_r[tail_r - 1'b1]);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (count_r <= SLOT_CNT_W'(SLOTS)) && (waiting_r <= count_r));
`endif

endmodule
