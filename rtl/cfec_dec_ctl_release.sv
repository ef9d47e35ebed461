// Ownership of the decoder's contexts, channel-buffer halves and decision-memory slots.
module cfec_dec_ctl_release
  import cfec_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // allocation
    input  logic                 i_take_block,          // a code block takes a context and a half
    input  logic                 i_take_dm,             // a first decode takes a decision slot
    output logic [    CTX_W-1:0] o_ctx_alloc,
    output logic [   HALF_W-1:0] o_half_alloc,
    output logic [DM_SLOT_W-1:0] o_dm_alloc,
    output logic                 o_resources_free,
    output logic                 o_dm_free,
    // early frees
    input  logic                 i_load_fail,
    input  logic [    CTX_W-1:0] i_load_fail_ctx,
    input  logic [   HALF_W-1:0] i_load_fail_half,
    input  logic                 i_decode_free,         // half given back at decode end
    input  logic [   HALF_W-1:0] i_decode_free_half,
    // decision start, the slots it will release
    input  logic                 i_dcs_fire,
    input  logic                 i_owed_full,
    input  logic [    CTX_W-1:0] i_owed_ctx,
    input  logic [DM_SLOT_W-1:0] i_owed_dm,
    input  logic [   HALF_W-1:0] i_owed_half,
    input  logic                 i_owed_keep,           // the half waits for the release
    input  logic                 i_owed_pair,
    input  logic                 i_owed_full_second,
    input  logic [    CTX_W-1:0] i_owed_ctx_second,
    input  logic [DM_SLOT_W-1:0] i_owed_dm_second,
    input  logic [   HALF_W-1:0] i_owed_half_second,
    input  logic                 i_owed_keep_second,
    input  logic                 i_owed_retry,          // the decision may send the job back
    input  logic                 i_retry_drop,          // it did: no release follows
    // decision releases
    input  logic                 i_ctx_release_valid,
    input  logic [    CTX_W-1:0] i_ctx_release,
    input  logic                 i_dm_release_valid,
    input  logic [DM_SLOT_W-1:0] i_dm_release,
    output logic                 o_retry_final,         // last release of a job that could retry
    // ingress
    output logic                 o_half_release_valid,
    output logic [   HALF_W-1:0] o_half_release,
    // state
    output logic [  DEC_CTX-1:0] o_ctx_busy,
    output logic [CH_HALVES-1:0] o_half_busy,
    output logic [CH_HALVES-1:0] o_half_pend,
    output logic [  DM_JOBS-1:0] o_dm_busy,
    output logic                 o_busy
);

  localparam int unsigned OWED_DEPTH = 2;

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
  end

  assign o_ctx_alloc = ctx_alloc;
  assign o_half_alloc = half_alloc;
  assign o_dm_alloc = dm_alloc;
  assign o_resources_free = !(&ctx_busy_r) && !(&half_busy_r);
  assign o_dm_free = !(&dm_busy_r);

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
    logic [HALF_W-1:0]    half;
    logic                 keep;
    logic                 pair;
    logic                 full_second;
    logic [DM_SLOT_W-1:0] slot_second;
    logic [HALF_W-1:0]    half_second;
    logic                 keep_second;
    logic                 retry;
  } dm_owed_t;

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
  always_comb begin
    ctx_owed_push.full = i_owed_full;
    ctx_owed_push.slot = i_owed_ctx;
    ctx_owed_push.pair = i_owed_pair;
    ctx_owed_push.full_second = i_owed_full_second;
    ctx_owed_push.slot_second = i_owed_ctx_second;

    dm_owed_push.full = i_owed_full;
    dm_owed_push.slot = i_owed_dm;
    dm_owed_push.half = i_owed_half;
    dm_owed_push.keep = i_owed_keep;
    dm_owed_push.pair = i_owed_pair;
    dm_owed_push.full_second = i_owed_full_second;
    dm_owed_push.slot_second = i_owed_dm_second;
    dm_owed_push.half_second = i_owed_half_second;
    dm_owed_push.keep_second = i_owed_keep_second;
    dm_owed_push.retry = i_owed_retry;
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
  logic [   HALF_W-1:0] dm_owed_half;
  logic                 dm_owed_keep;

  always_comb begin
    ctx_owed_held = ctx_owed_second_r ? ctx_owed_head.full_second : ctx_owed_head.full;
    ctx_owed_slot = ctx_owed_second_r ? ctx_owed_head.slot_second : ctx_owed_head.slot;
    ctx_owed_pop = (i_ctx_release_valid && (!ctx_owed_head.pair || ctx_owed_second_r)) ||
        i_retry_drop;
    dm_owed_held = dm_owed_second_r ? dm_owed_head.full_second : dm_owed_head.full;
    dm_owed_slot = dm_owed_second_r ? dm_owed_head.slot_second : dm_owed_head.slot;
    dm_owed_half = dm_owed_second_r ? dm_owed_head.half_second : dm_owed_head.half;
    dm_owed_keep = dm_owed_second_r ? dm_owed_head.keep_second : dm_owed_head.keep;
    dm_owed_pop = (i_dm_release_valid && (!dm_owed_head.pair || dm_owed_second_r)) || i_retry_drop;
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

  assign o_retry_final = i_dm_release_valid && dm_owed_pop && dm_owed_head.retry;

  cfec_fifo #(
      .WIDTH($bits(ctx_owed_t)),
      .DEPTH(OWED_DEPTH)
  ) u_ctx_owed_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_dcs_fire),
      .i_push_data(ctx_owed_push),
      .o_full     (ctx_owed_full),
      .i_pop      (ctx_owed_pop),
      .o_pop_data (ctx_owed_head),
      .o_empty    (ctx_owed_empty),
      .o_count    ()
  );

  cfec_fifo #(
      .WIDTH($bits(dm_owed_t)),
      .DEPTH(OWED_DEPTH)
  ) u_dm_owed_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_dcs_fire),
      .i_push_data(dm_owed_push),
      .o_full     (dm_owed_full),
      .i_pop      (dm_owed_pop),
      .o_pop_data (dm_owed_head),
      .o_empty    (dm_owed_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // RESOURCE UPDATE
  // ---------------------------------------------------------------------------
  logic                 half_release_valid_r;
  logic [   HALF_W-1:0] half_release_r;
  logic [CH_HALVES-1:0] half_emit;
  logic [   HALF_W-1:0] half_emit_index;
  logic                 keep_free;

  assign keep_free = i_dm_release_valid && dm_owed_held && dm_owed_keep;

  always_comb begin
    ctx_busy_nxt = ctx_busy_r;
    half_busy_nxt = half_busy_r;
    dm_busy_nxt = dm_busy_r;
    half_pend_nxt = half_pend_r;
    half_emit = '0;
    half_emit_index = '0;

    if (i_take_block) begin
      ctx_busy_nxt[ctx_alloc]   = 1'b1;
      half_busy_nxt[half_alloc] = 1'b1;
    end

    if (i_take_dm) begin
      dm_busy_nxt[dm_alloc] = 1'b1;
    end

    // A failed load gives back its context and half at once, as no decode or decision will use
    // them. The ingress frees the half of a failed load by itself, so no release is sent.
    if (i_load_fail) begin
      ctx_busy_nxt[i_load_fail_ctx]   = 1'b0;
      half_busy_nxt[i_load_fail_half] = 1'b0;
    end

    if (i_decode_free) begin
      half_pend_nxt[i_decode_free_half] = 1'b1;
    end

    // A block that may be retried keeps its half until its decision is final.
    if (keep_free) begin
      half_pend_nxt[dm_owed_half] = 1'b1;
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
  assign o_ctx_busy = ctx_busy_r;
  assign o_half_busy = half_busy_r;
  assign o_half_pend = half_pend_r;
  assign o_dm_busy = dm_busy_r;
  assign o_busy = (ctx_busy_r != '0) || (half_busy_r != '0) || (dm_busy_r != '0) ||
      !ctx_owed_empty || !dm_owed_empty || half_release_valid_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_ctx_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_take_block |-> !ctx_busy_r[ctx_alloc] && !half_busy_r[half_alloc] &&
      !half_pend_r[half_alloc]);

  a_dm_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_take_dm |-> !dm_busy_r[dm_alloc]);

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
      i_dcs_fire |-> !ctx_owed_full && !dm_owed_full);

  a_half_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      half_emit != '0 |-> (half_emit & ~half_busy_r) == '0);

  // every half freed once: at decode end or at the release, never both
  a_half_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_decode_free |-> half_busy_r[i_decode_free_half] && !half_pend_r[i_decode_free_half] &&
      !(keep_free && (dm_owed_half == i_decode_free_half)));

  a_half_keep_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      keep_free |-> half_busy_r[dm_owed_half] && !half_pend_r[dm_owed_half]);

  a_load_fail_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_load_fail |-> ctx_busy_r[i_load_fail_ctx] && half_busy_r[i_load_fail_half] &&
      !half_pend_r[i_load_fail_half]);

  // A job sent back is the one at the head, and none of its blocks was released.
  a_retry_drop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_retry_drop |-> !dm_owed_empty && !ctx_owed_empty && dm_owed_head.retry &&
      !dm_owed_second_r && !ctx_owed_second_r && !i_ctx_release_valid && !i_dm_release_valid);
`endif

endmodule
