// Flip lists, attempts and the decoder stop of the bit-flip retries.
module cfec_dec_ctl_retry
  import cfec_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // decode-end capture
    input  logic                       i_end_valid,
    input  logic       [DM_SLOT_W-1:0] i_end_dm_slot,
    input  logic       [  RETRY_W-1:0] i_end_attempt,
    input  flip_list_t                 i_end_flip,
    // first attempt of a block
    input  logic                       i_first_start,
    input  logic       [DM_SLOT_W-1:0] i_first_dm,
    // per slot state
    output logic       [  RETRY_W-1:0] o_attempt    [DM_JOBS],
    output logic       [  DM_JOBS-1:0] o_listed,                // the list holds the next retry
    // blocks of the job that may be sent back
    input  logic       [    CTX_W-1:0] i_hold_ctx   [      2],
    input  logic       [   HALF_W-1:0] i_hold_half  [      2],
    input  logic       [DM_SLOT_W-1:0] i_hold_dm    [      2],
    input  logic       [   LOG2_W-1:0] i_hold_log2n,
    // retry request
    input  logic                       i_retry_valid,
    input  logic                       i_retry_block,
    input  logic                       i_decoding,              // a start is pending or running
    // decoder stop
    output logic                       o_stop,
    input  logic                       i_stop_ack,
    // retry start
    output logic                       o_stopping,
    output logic                       o_issue,                 // load the retry start now
    output logic                       o_take,                  // with o_issue: after a stop
    output dec_start_t                 o_start
);

  localparam int unsigned LIST_IDX_W = $clog2(FLIP_LIST);

  // ---------------------------------------------------------------------------
  // FLIP LISTS AND ATTEMPTS
  // ---------------------------------------------------------------------------
  logic [    RETRY_W-1:0] attempt_r  [DM_JOBS];
  logic [ FLIP_CNT_W-1:0] count_r    [DM_JOBS];
  logic [FORK_STEP_W-1:0] step_r     [DM_JOBS] [FLIP_LIST];
  logic                   retry_fire;
  logic [  DM_SLOT_W-1:0] retry_dm;

  // Only a first attempt that ran to its end gives the list. A stopped decode gives no capture,
  // so its slot keeps the list of its earlier owner until its own first end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < int'(DM_JOBS); slot++) count_r[slot] <= '0;
    end else if (i_end_valid && (i_end_attempt == '0)) begin
      count_r[i_end_dm_slot] <= i_end_flip.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_end_valid && (i_end_attempt == '0)) begin
      for (int entry = 0; entry < int'(FLIP_LIST); entry++) begin
        step_r[i_end_dm_slot][entry] <= i_end_flip.step[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < int'(DM_JOBS); slot++) attempt_r[slot] <= '0;
    end else begin
      if (i_first_start) attempt_r[i_first_dm] <= '0;
      if (retry_fire) attempt_r[retry_dm] <= attempt_r[retry_dm] + 1'b1;
    end
  end

  always_comb begin
    for (int slot = 0; slot < int'(DM_JOBS); slot++) begin
      o_attempt[slot] = attempt_r[slot];
      o_listed[slot]  = (FLIP_CNT_W + 1)'(attempt_r[slot]) < (FLIP_CNT_W + 1)'(count_r[slot]);
    end
  end

  // ---------------------------------------------------------------------------
  // RETRY STARTS
  // ---------------------------------------------------------------------------
  // The start of either block is built a cycle ahead, so that the decision's request only picks
  // one. The held job's slots do not change while it waits for its decision.
  dec_start_t                   next_r      [2];
  logic       [    RETRY_W-1:0] next_attempt[2];
  logic       [FORK_STEP_W-1:0] next_step   [2];

  always_comb begin
    for (int block = 0; block < 2; block++) begin
      next_attempt[block] = attempt_r[i_hold_dm[block]];
      next_step[block] = step_r[i_hold_dm[block]][LIST_IDX_W'(next_attempt[block])];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int block = 0; block < 2; block++) begin
      next_r[block].ctx <= i_hold_ctx[block];
      next_r[block].half <= i_hold_half[block];
      next_r[block].dm_slot <= i_hold_dm[block];
      next_r[block].log2n <= i_hold_log2n;
      next_r[block].attempt <= next_attempt[block] + 1'b1;
      next_r[block].flip_step <= next_step[block];
    end
  end

  // ---------------------------------------------------------------------------
  // STOP SEQUENCE
  // ---------------------------------------------------------------------------
  logic stop_r;
  logic block_r;
  logic chosen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r  <= 1'b0;
      block_r <= 1'b0;
    end else if (i_retry_valid) begin
      stop_r  <= i_decoding;
      block_r <= i_retry_block;
    end else if (i_stop_ack) begin
      stop_r <= 1'b0;
    end
  end

  // The retry starts at once when the decoder is free, and otherwise in the cycle of the ack.
  assign chosen = i_retry_valid ? i_retry_block : block_r;
  assign retry_fire = (i_retry_valid && !i_decoding) || (stop_r && i_stop_ack);
  assign retry_dm = next_r[chosen].dm_slot;

  assign o_stop = stop_r;
  assign o_stopping = stop_r;
  assign o_issue = retry_fire;
  assign o_take = stop_r && i_stop_ack;
  assign o_start = next_r[chosen];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_retry_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      retry_fire |-> o_listed[retry_dm] && (attempt_r[retry_dm] < RETRY_W'(RETRIES_MAX)));

  a_retry_not_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_retry_valid |-> !stop_r);

  a_ack_when_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_stop_ack |-> stop_r);

  a_stop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      stop_r && !i_stop_ack |=> stop_r && $stable(
      block_r
  ));
`endif

endmodule
