// Fork-step count, pruning gaps and the flip list of one decode, with the shifted step of a retry.
module cfec_flip_list
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // START
    input logic                   i_init,
    input logic [    RETRY_W-1:0] i_attempt,
    input logic [FORK_STEP_W-1:0] i_flip_step,

    // SORTER
    input  logic                      i_sort_valid,
    input  logic                      i_sort_again,
    input  metric_t                   i_sort_metric    [2*L],
    input  logic                      i_sort_cand_valid[2*L],
    input  logic                      i_surv_ready,
    input  logic                      i_surv_valid     [  L],
    input  logic    [$clog2(2*L)-1:0] i_surv_cand      [  L],
    input  metric_t                   i_surv_metric    [  L],
    output logic                      o_flip,
    output logic    [        2*L-1:0] o_kept,

    // END CAPTURE
    output logic       [RETRY_W-1:0] o_attempt,
    output flip_list_t               o_list
);

  localparam int unsigned CANDS = 2 * L;
  localparam int unsigned CAND_W = $clog2(CANDS);
  localparam int unsigned COUNT_W = FLIP_CNT_W;

  typedef logic [FORK_STEP_W-1:0] step_t;
  typedef logic [CAND_W-1:0] cand_t;

  // ---------------------------------------------------------------------------
  // DECODE SETTINGS
  // ---------------------------------------------------------------------------
  logic  [RETRY_W-1:0] attempt_r;
  step_t               flip_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      attempt_r   <= '0;
      flip_step_r <= '0;
    end else if (i_init) begin
      attempt_r   <= i_attempt;
      flip_step_r <= i_flip_step;
    end
  end

  assign o_attempt = attempt_r;

  // ---------------------------------------------------------------------------
  // FORK-STEP COUNT
  // ---------------------------------------------------------------------------
  // A fork step is counted when its first sorter pass leaves the metric unit. The next step is
  // launched three cycles later at the earliest, so the count is settled for its launch.
  step_t                launches_r;
  step_t                pass_step_r;
  logic  [SORT_LAT-1:0] first_pipe_r;
  logic                 first_pass;
  logic                 first_out;

  assign first_pass = i_sort_valid && !i_sort_again;
  assign first_out  = first_pipe_r[SORT_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      launches_r   <= '0;
      first_pipe_r <= '0;
    end else begin
      first_pipe_r <= {first_pipe_r[SORT_LAT-2:0], first_pass};
      if (first_pass) begin
        launches_r <= launches_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_pass) begin
      pass_step_r <= launches_r;
    end
  end

  assign o_flip = (attempt_r != '0) && (launches_r == flip_step_r);

  // ---------------------------------------------------------------------------
  // KEPT AND DISCARDED CANDIDATES
  // ---------------------------------------------------------------------------
  // The candidate metrics stay in the metric unit's sorter flops until the survivors are out.
  // A step that discards nothing hands back an empty mask, so a shifted step there repeats its
  // first pass instead of killing every path.
  logic    [CANDS-1:0] winner;
  logic    [CANDS-1:0] discard;
  logic                discards;
  metric_t             best_discard;

  always_comb begin
    winner = '0;
    for (int slot = 0; slot < L; slot++) begin
      for (int cand = 0; cand < CANDS; cand++) begin
        if (i_surv_valid[slot] && (i_surv_cand[slot] == cand_t'(cand))) begin
          winner[cand] = 1'b1;
        end
      end
    end
    for (int cand = 0; cand < CANDS; cand++) begin
      discard[cand] = i_sort_cand_valid[cand] && !winner[cand];
    end
    discards = (discard != '0);
  end

  assign o_kept = discards ? winner : '0;

  // Smallest discarded metric, a compare tree in heap order over the masked candidates
  metric_t min_node[2*CANDS-1];

  always_comb begin
    for (int cand = 0; cand < CANDS; cand++) begin
      min_node[CANDS-1+cand] = discard[cand] ? i_sort_metric[cand] : metric_t'(METRIC_MAX);
    end
    for (int node = CANDS - 2; node >= 0; node--) begin
      if (min_node[2*node+2] < min_node[2*node+1]) begin
        min_node[node] = min_node[2*node+2];
      end else begin
        min_node[node] = min_node[2*node+1];
      end
    end
    best_discard = min_node[0];
  end

  // ---------------------------------------------------------------------------
  // GAP STAGE
  // ---------------------------------------------------------------------------
  logic    offer_r;
  step_t   offer_step_r;
  metric_t best_r;
  metric_t worst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      offer_r <= 1'b0;
    end else begin
      offer_r <= i_surv_ready && first_out && discards;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_surv_ready && first_out) begin
      offer_step_r <= pass_step_r;
      best_r       <= best_discard;
      worst_r      <= i_surv_metric[L-1];
    end
  end

  // ---------------------------------------------------------------------------
  // LIST INSERTION
  // ---------------------------------------------------------------------------
  // The list is sorted, so the entries at or below the new gap form a prefix and the new entry
  // goes right behind it. A full list whose entries are all at or below the gap is left as is.
  metric_t                 gap;
  logic    [  COUNT_W-1:0] count_r;
  step_t                   step_r  [FLIP_LIST];
  metric_t                 gap_r   [FLIP_LIST];
  logic    [FLIP_LIST-1:0] ahead;
  logic                    insert;

  assign gap = best_r - worst_r;

  always_comb begin
    for (int entry = 0; entry < FLIP_LIST; entry++) begin
      ahead[entry] = (COUNT_W'(entry) < count_r) && (gap_r[entry] <= gap);
    end
    insert = offer_r && !ahead[FLIP_LIST-1];
  end

  // A start clears only the count, to keep its fanout down, so entries past the count hold
  // those of an earlier decode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      count_r <= '0;
    end else if (insert && (count_r != COUNT_W'(FLIP_LIST))) begin
      count_r <= count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < FLIP_LIST; entry++) begin
        step_r[entry] <= '0;
        gap_r[entry]  <= '0;
      end
    end else if (insert) begin
      for (int entry = 0; entry < FLIP_LIST; entry++) begin
        if (!ahead[entry]) begin
          if ((entry == 0) || ahead[entry-1]) begin
            step_r[entry] <= offer_step_r;
            gap_r[entry]  <= gap;
          end else begin
            step_r[entry] <= step_r[entry-1];
            gap_r[entry]  <= gap_r[entry-1];
          end
        end
      end
    end
  end

  always_comb begin
    o_list.count = count_r;
    for (int entry = 0; entry < FLIP_LIST; entry++) begin
      o_list.step[entry] = step_r[entry];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // the best discarded candidate ranks behind the worst kept one
  gap_not_negative_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) offer_r |-> (best_r >= worst_r));

  offer_full_list_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_surv_ready && first_out && discards |-> i_surv_valid[L-1]);

  count_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) count_r <= COUNT_W'(FLIP_LIST));

  ahead_prefix_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (ahead & (ahead + 1'b1)) == '0);

  // sorted by gap, ties to the earlier step, and no step twice
  for (genvar entry = 0; entry + 1 < FLIP_LIST; entry++) begin : g_order_check
    list_sorted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (COUNT_W'(entry + 1) < count_r) |->
        ((gap_r[entry] < gap_r[entry+1]) ||
         ((gap_r[entry] == gap_r[entry+1]) && (step_r[entry] < step_r[entry+1]))));
  end

  // steps are offered in order, once each
  logic  offered_r;
  step_t offered_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      offered_r <= 1'b0;
    end else if (offer_r) begin
      offered_r      <= 1'b1;
      offered_step_r <= offer_step_r;
    end
  end

  offer_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      offer_r && offered_r |-> (offer_step_r > offered_step_r));
`endif

endmodule
