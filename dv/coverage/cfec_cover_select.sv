// Cover points of the path selection.
module cfec_cover_select
  import cfec_pkg::*;
  import cfec_decision_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_select,
    input logic                    i_found,
    input logic    [$clog2(L)-1:0] i_path,
    input metric_t                 i_path_metric,
    input metric_t                 i_metric      [L],
    input logic                    i_pass        [L]
);

  logic tie;

  always_comb begin
    tie = 1'b0;
    for (int p = 0; p < int'(L); p++) begin
      if (i_pass[p] && (p != int'(i_path)) && (i_metric[p] == i_path_metric)) tie = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_equal_metric :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_select && i_found && tie);

endmodule

bind cfec_decision_select cfec_cover_select #(
    .L(L)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_select     (i_state == DS_SELECT),
    .i_found      (found_nxt),
    .i_path       (select_nxt),
    .i_path_metric(select_metric),
    .i_metric     (i_metric),
    .i_pass       (i_pass)
);
