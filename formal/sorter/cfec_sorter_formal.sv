// Selection properties of the sorter at L = 4 for the prover.
module cfec_sorter_formal
  import cfec_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_valid,
    input metric_t i_metric    [8],
    input logic    i_cand_valid[8]
);

  localparam int unsigned L = 4;
  localparam int unsigned CANDS = 2 * L;
  localparam int unsigned CAND_W = $clog2(CANDS);

  typedef logic [CAND_W-1:0] cand_t;

  logic    out_valid;
  logic    surv_valid [L];
  cand_t   surv_cand  [L];
  metric_t surv_metric[L];

  cfec_sorter #(
      .L(L)
  ) u_sorter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_metric     (i_metric),
      .i_cand_valid (i_cand_valid),
      .o_valid      (out_valid),
      .o_surv_valid (surv_valid),
      .o_surv_cand  (surv_cand),
      .o_surv_metric(surv_metric)
  );

  // ---------------------------------------------------------------------------
  // RESET AT START
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // INPUT ASSUMPTIONS
  // ---------------------------------------------------------------------------
  logic pairs_ordered;

  always_comb begin
    pairs_ordered = 1'b1;
    for (int p = 0; p < L; p++) begin
      if (i_cand_valid[2*p] && i_cand_valid[2*p+1] && (i_metric[2*p] > i_metric[2*p+1])) begin
        pairs_ordered = 1'b0;
      end
    end
  end

  reset_first_m :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  pairs_ordered_m :
  assume property (@(posedge i_clk) !i_valid || pairs_ordered);

  // ---------------------------------------------------------------------------
  // INPUTS ALIGNED WITH OUTPUTS
  // ---------------------------------------------------------------------------
  logic    held_valid_1_r [CANDS];
  metric_t held_metric_1_r[CANDS];
  logic    held_valid_2_r [CANDS];
  metric_t held_metric_2_r[CANDS];

  always_ff @(posedge i_clk) begin
    held_valid_1_r  <= i_cand_valid;
    held_metric_1_r <= i_metric;
    held_valid_2_r  <= held_valid_1_r;
    held_metric_2_r <= held_metric_1_r;
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  function automatic logic precedes(input metric_t metric_a, input cand_t cand_a,
                                    input metric_t metric_b, input cand_t cand_b);
    return (metric_a < metric_b) || ((metric_a == metric_b) && (cand_a < cand_b));
  endfunction

  logic            sorted_ok;
  logic            count_ok;
  logic            inputs_ok;
  logic            rest_ok;
  logic [CAND_W:0] valid_count;
  logic [CAND_W:0] surv_count;
  logic            selected    [CANDS];

  always_comb begin
    sorted_ok = 1'b1;
    for (int j = 0; j + 1 < L; j++) begin
      if (surv_valid[j+1] && !(surv_valid[j] && precedes(
              surv_metric[j], surv_cand[j], surv_metric[j+1], surv_cand[j+1]
          ))) begin
        sorted_ok = 1'b0;
      end
    end

    valid_count = '0;
    surv_count  = '0;
    for (int i = 0; i < CANDS; i++) begin
      valid_count = valid_count + (CAND_W + 1)'(held_valid_2_r[i]);
    end
    for (int j = 0; j < L; j++) begin
      surv_count = surv_count + (CAND_W + 1)'(surv_valid[j]);
    end
    count_ok  = (surv_count == ((valid_count < (CAND_W + 1)'(L)) ? valid_count : (CAND_W + 1)'(L)));

    inputs_ok = 1'b1;
    for (int j = 0; j < L; j++) begin
      if (surv_valid[j] && !(held_valid_2_r[surv_cand[j]] &&
                             (held_metric_2_r[surv_cand[j]] == surv_metric[j]))) begin
        inputs_ok = 1'b0;
      end
    end

    rest_ok = 1'b1;
    for (int i = 0; i < CANDS; i++) begin
      selected[i] = 1'b0;
      for (int j = 0; j < L; j++) begin
        if (surv_valid[j] && (surv_cand[j] == cand_t'(i))) selected[i] = 1'b1;
      end
      if (held_valid_2_r[i] && !selected[i] && !(surv_valid[L-1] && precedes(
              surv_metric[L-1], surv_cand[L-1], held_metric_2_r[i], cand_t'(i)
          ))) begin
        rest_ok = 1'b0;
      end
    end
  end

  // Sorted survivors with strict order are also distinct.
  sorted_a :
  assert property (@(posedge i_clk) !started_r || !out_valid || sorted_ok);

  count_a :
  assert property (@(posedge i_clk) !started_r || !out_valid || count_ok);

  survivors_are_inputs_a :
  assert property (@(posedge i_clk) !started_r || !out_valid || inputs_ok);

  rest_not_better_a :
  assert property (@(posedge i_clk) !started_r || !out_valid || rest_ok);

  output_needs_input_a :
  assert property (@(posedge i_clk) !started_r || !out_valid || $past(u_sorter.valid_r));

endmodule
