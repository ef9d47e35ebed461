// Leaf penalty sums of deciding every lane 0 or 1, over two cycles.
module cfec_metric_sum
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic i_clk,

    input  logic                                i_load,
    input  logic [              LEAF_MAG_W-1:0] i_against_zero[L][LEAF_MAX],
    input  logic [              LEAF_MAG_W-1:0] i_against_one [L][LEAF_MAX],
    output logic [LEAF_MAG_W+LEAF_OFFSET_W-1:0] o_sum_zero    [L],
    output logic [LEAF_MAG_W+LEAF_OFFSET_W-1:0] o_sum_one     [L]
);

  localparam int unsigned PART_LANES = 16;
  localparam int unsigned PARTS = LEAF_MAX / PART_LANES;
  localparam int unsigned PART_W = LEAF_MAG_W + $clog2(PART_LANES);
  localparam int unsigned SUM_W = LEAF_MAG_W + LEAF_OFFSET_W;

  typedef logic [PART_W-1:0] part_t;
  typedef logic [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // SIXTEEN-LANE PARTS
  // ---------------------------------------------------------------------------
  // The parts are registered in the leaf cycle and finished in the next one.
  part_t part_zero_nxt[L][PARTS];
  part_t part_one_nxt [L][PARTS];
  part_t part_zero_r  [L][PARTS];
  part_t part_one_r   [L][PARTS];

  always_comb begin
    for (int path = 0; path < L; path++) begin
      for (int part = 0; part < PARTS; part++) begin
        part_t tree_zero[PART_LANES];
        part_t tree_one [PART_LANES];
        for (int lane = 0; lane < PART_LANES; lane++) begin
          tree_zero[lane] = PART_W'(i_against_zero[path][part*PART_LANES+lane]);
          tree_one[lane]  = PART_W'(i_against_one[path][part*PART_LANES+lane]);
        end
        for (int width = PART_LANES / 2; width >= 1; width = width / 2) begin
          for (int i = 0; i < width; i++) begin
            tree_zero[i] = tree_zero[2*i] + tree_zero[2*i+1];
            tree_one[i]  = tree_one[2*i] + tree_one[2*i+1];
          end
        end
        part_zero_nxt[path][part] = tree_zero[0];
        part_one_nxt[path][part]  = tree_one[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      part_zero_r <= part_zero_nxt;
      part_one_r  <= part_one_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // LEAF SUMS
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int path = 0; path < L; path++) begin
      sum_t tree_zero[PARTS];
      sum_t tree_one [PARTS];
      for (int part = 0; part < PARTS; part++) begin
        tree_zero[part] = SUM_W'(part_zero_r[path][part]);
        tree_one[part]  = SUM_W'(part_one_r[path][part]);
      end
      for (int width = PARTS / 2; width >= 1; width = width / 2) begin
        for (int i = 0; i < width; i++) begin
          tree_zero[i] = tree_zero[2*i] + tree_zero[2*i+1];
          tree_one[i]  = tree_one[2*i] + tree_one[2*i+1];
        end
      end
      o_sum_zero[path] = tree_zero[0];
      o_sum_one[path]  = tree_one[0];
    end
  end

endmodule
