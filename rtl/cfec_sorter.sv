// Pruned radix-2L selection of the L best path candidates.
module cfec_sorter
  import cfec_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  metric_t                   i_metric     [2*L],
    input  logic                      i_cand_valid [2*L],
    output logic                      o_valid,
    output logic                      o_surv_valid [  L],
    output logic    [$clog2(2*L)-1:0] o_surv_cand  [  L],
    output metric_t                   o_surv_metric[  L]
);

  localparam int unsigned CANDS = 2 * L;
  localparam int unsigned CAND_W = $clog2(CANDS);

  typedef logic [CAND_W-1:0] cand_t;

  // ---------------------------------------------------------------------------
  // PAIRWISE ORDER
  // ---------------------------------------------------------------------------
  // ahead[k][i] is set when candidate k precedes candidate i. Valid candidates
  // come first in (metric, index) order, then invalid ones by index, so the
  // ranks always form a permutation.
  logic ahead[CANDS][CANDS];

  always_comb begin
    for (int k = 0; k < CANDS; k++) begin
      for (int i = 0; i < CANDS; i++) begin
        ahead[k][i] = 1'b0;
      end
    end

    for (int k = 0; k < CANDS; k++) begin
      for (int i = k + 1; i < CANDS; i++) begin
        // The two candidates of one path arrive ordered, so their comparator is pruned.
        if ((k % 2 == 0) && (i == k + 1)) begin
          ahead[k][i] = i_cand_valid[k] || !i_cand_valid[i];
        end else begin
          ahead[k][i] = i_cand_valid[k] ? (!i_cand_valid[i] || (i_metric[k] <= i_metric[i]))
                                        : !i_cand_valid[i];
        end
        ahead[i][k] = !ahead[k][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RANK BY COUNTING
  // ---------------------------------------------------------------------------
  cand_t rank_nxt[CANDS];

  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      rank_nxt[i] = '0;
      for (int k = 0; k < CANDS; k++) begin
        rank_nxt[i] = rank_nxt[i] + cand_t'(ahead[k][i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 1
  // ---------------------------------------------------------------------------
  logic    valid_r;
  cand_t   rank_r      [CANDS];
  metric_t metric_r    [CANDS];
  logic    cand_valid_r[CANDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rank_r       <= rank_nxt;
      metric_r     <= i_metric;
      cand_valid_r <= i_cand_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // PLACEMENT BY RANK
  // ---------------------------------------------------------------------------
  logic    surv_valid_nxt [L];
  cand_t   surv_cand_nxt  [L];
  metric_t surv_metric_nxt[L];

  always_comb begin
    for (int j = 0; j < L; j++) begin
      surv_valid_nxt[j]  = 1'b0;
      surv_cand_nxt[j]   = '0;
      surv_metric_nxt[j] = '0;
      for (int i = 0; i < CANDS; i++) begin
        if (rank_r[i] == cand_t'(j)) begin
          surv_valid_nxt[j]  = surv_valid_nxt[j] | cand_valid_r[i];
          surv_cand_nxt[j]   = surv_cand_nxt[j] | cand_t'(i);
          surv_metric_nxt[j] = surv_metric_nxt[j] | metric_r[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2
  // ---------------------------------------------------------------------------
  logic    out_valid_r;
  logic    surv_valid_r [L];
  cand_t   surv_cand_r  [L];
  metric_t surv_metric_r[L];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      for (int j = 0; j < L; j++) begin
        surv_valid_r[j] <= 1'b0;
      end
    end else begin
      out_valid_r <= valid_r;
      if (valid_r) begin
        surv_valid_r <= surv_valid_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      surv_cand_r   <= surv_cand_nxt;
      surv_metric_r <= surv_metric_nxt;
    end
  end

  assign o_valid       = out_valid_r;
  assign o_surv_valid  = surv_valid_r;
  assign o_surv_cand   = surv_cand_r;
  assign o_surv_metric = surv_metric_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // input copy aligned with the outputs
  logic    check_valid_r [CANDS];
  metric_t check_metric_r[CANDS];

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      check_valid_r  <= cand_valid_r;
      check_metric_r <= metric_r;
    end
  end

  function automatic logic precedes(input metric_t metric_a, input cand_t cand_a,
                                    input metric_t metric_b, input cand_t cand_b);
    return (metric_a < metric_b) || ((metric_a == metric_b) && (cand_a < cand_b));
  endfunction

  logic [CAND_W:0] valid_count;
  logic [CAND_W:0] surv_count;
  logic [CAND_W:0] expect_count;
  logic            selected     [CANDS];

  always_comb begin
    valid_count = '0;
    surv_count  = '0;
    for (int i = 0; i < CANDS; i++) begin
      valid_count = valid_count + (CAND_W + 1)'(check_valid_r[i]);
      selected[i] = 1'b0;
      for (int j = 0; j < L; j++) begin
        if (surv_valid_r[j] && (surv_cand_r[j] == cand_t'(i))) begin
          selected[i] = 1'b1;
        end
      end
    end
    for (int j = 0; j < L; j++) begin
      surv_count = surv_count + (CAND_W + 1)'(surv_valid_r[j]);
    end
    expect_count = (valid_count < (CAND_W + 1)'(L)) ? valid_count : (CAND_W + 1)'(L);
  end

  // pairs of input candidates arrive ordered
  for (genvar p = 0; p < L; p++) begin : g_pair_check
    pair_ordered_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_valid && i_cand_valid[2*p] && i_cand_valid[2*p+1]) |->
        (i_metric[2*p] <= i_metric[2*p+1]));
  end

  survivor_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_valid |-> (surv_count == expect_count));

  for (genvar j = 0; j < L; j++) begin : g_surv_check
    survivor_is_input_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (o_valid && o_surv_valid[j]) |->
        (check_valid_r[o_surv_cand[j]] && (check_metric_r[o_surv_cand[j]] == o_surv_metric[j])));

    if (j + 1 < L) begin : g_sorted
      survivors_sorted_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
          (o_valid && o_surv_valid[j+1]) |->
          (o_surv_valid[j] &&
           precedes(
          o_surv_metric[j], o_surv_cand[j], o_surv_metric[j+1], o_surv_cand[j+1]
      )));
    end
  end

  for (genvar i = 0; i < CANDS; i++) begin : g_rest_check
    rest_not_better_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (o_valid && check_valid_r[i] && !selected[i]) |->
        (o_surv_valid[L-1] &&
         precedes(
        o_surv_metric[L-1], o_surv_cand[L-1], check_metric_r[i], cand_t'(i)
    )));
  end

  initial begin
    assert (L >= 2)
    else $error("cfec_sorter needs L of at least 2");
  end
`endif

endmodule
