// Tail-mode leaf decisions, taken by every live path on its own with no metric change.
module cfec_tail
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // LEAF
    input logic                    i_leaf_valid,
    input leaf_type_e              i_leaf_kind,
    input logic       [ IDX_W-1:0] i_leaf_first,
    input logic       [LOG2_W-1:0] i_leaf_log2size,
    input logic                    i_leaf_to_slot,
    input logic                    i_leaf_last,
    input llr_t                    i_llr          [L][LEAF_MAX],
    input logic       [     L-1:0] i_pc_bit,
    input logic       [     L-1:0] i_live,

    // LEAF UPDATE
    output logic                       o_upd_valid,
    output logic       [$clog2(L)-1:0] o_upd_parent  [L],
    output leaf_bits_t                 o_upd_beta    [L],
    output logic       [        L-1:0] o_upd_live,
    output logic       [    IDX_W-1:0] o_upd_first,
    output logic       [   LOG2_W-1:0] o_upd_log2size,
    output logic                       o_upd_to_slot,
    output logic                       o_upd_last,
    output leaf_type_e                 o_upd_kind
);

  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned SUM_W = LLR_W + MAX_FAST_LOG2;

  typedef logic [LEAF_MAG_W-1:0] magnitude_t;
  typedef logic [LEAF_OFFSET_W-1:0] offset_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    magnitude_t magnitude;
    offset_t    offset;
  } key_t;

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  leaf_bits_t lane_used;
  leaf_bits_t hard       [L];
  magnitude_t magnitude  [L][LEAF_MAX];

  always_comb begin
    for (int lane = 0; lane < LEAF_MAX; lane++) begin
      lane_used[lane] = (32'(i_leaf_log2size) >= MAX_FAST_LOG2) || (lane < (1 << i_leaf_log2size));
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      for (int lane = 0; lane < LEAF_MAX; lane++) begin
        hard[path][lane] = i_llr[path][lane][LLR_W-1] && lane_used[lane];
        magnitude[path][lane] = i_llr[path][lane][LLR_W-1] ? LEAF_MAG_W'(-i_llr[path][lane]) :
                                                              LEAF_MAG_W'(i_llr[path][lane]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEAST-RELIABLE LANE
  // ---------------------------------------------------------------------------
  // Node 0 of tree level k covers lanes 0 to 2^k - 1, which is the whole leaf of that size, so the
  // leaf size only picks a level at the end and lanes beyond the leaf never need masking. The
  // right child wins only when strictly smaller, which gives ties to the lower offset.
  key_t least[L];

  always_comb begin
    for (int path = 0; path < L; path++) begin
      key_t level_key[MAX_FAST_LOG2+1][LEAF_MAX];
      level_key = '{default: '0};
      for (int lane = 0; lane < LEAF_MAX; lane++) begin
        level_key[0][lane] = '{magnitude: magnitude[path][lane], offset: offset_t'(lane)};
      end
      for (int level = 1; level <= MAX_FAST_LOG2; level++) begin
        for (int node = 0; node < (LEAF_MAX >> level); node++) begin
          if (level_key[level-1][2*node+1].magnitude < level_key[level-1][2*node].magnitude) begin
            level_key[level][node] = level_key[level-1][2*node+1];
          end else begin
            level_key[level][node] = level_key[level-1][2*node];
          end
        end
      end
      least[path] = level_key[0][0];
      for (int level = 1; level <= MAX_FAST_LOG2; level++) begin
        if (i_leaf_log2size == LOG2_W'(level)) begin
          least[path] = level_key[level][0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REPETITION SUM
  // ---------------------------------------------------------------------------
  // The sum is exact, so a 64-lane leaf needs six bits of growth and never saturates.
  logic [L-1:0] sum_negative;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      sum_t tree[LEAF_MAX];
      for (int lane = 0; lane < LEAF_MAX; lane++) begin
        tree[lane] = lane_used[lane] ? SUM_W'(i_llr[path][lane]) : '0;
      end
      for (int width = LEAF_MAX / 2; width >= 1; width = width / 2) begin
        for (int i = 0; i < width; i++) begin
          tree[i] = tree[2*i] + tree[2*i+1];
        end
      end
      sum_negative[path] = tree[0][SUM_W-1];
    end
  end

  // ---------------------------------------------------------------------------
  // DECISIONS
  // ---------------------------------------------------------------------------
  leaf_bits_t beta[L];

  always_comb begin
    for (int path = 0; path < L; path++) begin
      unique case (i_leaf_kind)
        LEAF_RATE1, LEAF_INFO: beta[path] = hard[path];
        LEAF_REP:              beta[path] = sum_negative[path] ? lane_used : '0;
        LEAF_SPC:
        beta[path] = hard[path] ^ ((^hard[path]) ? (leaf_bits_t'(1) << least[path].offset) : '0);
        LEAF_PC:               beta[path] = leaf_bits_t'(i_pc_bit[path]);
        default:               beta[path] = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // LEAF UPDATE
  // ---------------------------------------------------------------------------
  // The update is registered, because the decision and the decision memory's transform do not
  // fit one cycle together.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upd_valid <= 1'b0;
    end else begin
      o_upd_valid <= i_leaf_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_leaf_valid) begin
      o_upd_live     <= i_live;
      o_upd_first    <= i_leaf_first;
      o_upd_log2size <= i_leaf_log2size;
      o_upd_to_slot  <= i_leaf_to_slot;
      o_upd_last     <= i_leaf_last;
      o_upd_kind     <= i_leaf_kind;
      for (int slot = 0; slot < L; slot++) begin
        o_upd_beta[slot] <= i_live[slot] ? beta[slot] : '0;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < L; slot++) begin
      o_upd_parent[slot] = PATH_W'(slot);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  tail_leaf_kind_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leaf_valid |-> ((i_leaf_log2size == '0) ?
      (i_leaf_kind inside {LEAF_RATE0, LEAF_INFO, LEAF_PC}) :
      (i_leaf_kind inside {LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC})));

  tail_live_path_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leaf_valid |-> (i_live != '0));

  for (genvar path = 0; path < L; path++) begin : g_path_check
    tail_llr_known_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_leaf_valid && i_live[path] |-> !$isunknown(
        i_llr[path][0]
    ) && !$isunknown(
        i_llr[path][(1<<i_leaf_log2size)-1]
    ));

    // the flipped lane lies inside the leaf
    tail_least_inside_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_leaf_valid && (i_leaf_kind == LEAF_SPC) |->
        (32'(least[path].offset) < (1 << i_leaf_log2size)));

    tail_spc_even_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_upd_valid && (o_upd_kind == LEAF_SPC) |-> !(^o_upd_beta[path]));
  end
`endif

endmodule
