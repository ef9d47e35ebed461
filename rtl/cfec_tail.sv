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
  logic       quick;  // decided from the signs alone, updated in the execute cycle
  logic       reduce;  // repetition and SPC, updated two cycles later

  assign quick  = i_leaf_valid && !((i_leaf_kind == LEAF_REP) || (i_leaf_kind == LEAF_SPC));
  assign reduce = i_leaf_valid && !quick;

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
  // FIRST STAGE: GROUPS OF EIGHT LANES
  // ---------------------------------------------------------------------------
  // A repetition or SPC decision takes two cycles. The first reduces every group of eight lanes
  // to its least reliable lane and its LLR sum, and the second finishes both over the groups. Node
  // 0 of a tree level covers exactly a leaf of that size, so the leaf size only picks a level at
  // the end and lanes beyond the leaf never need masking. The right child wins only when strictly
  // smaller, which gives ties to the lower offset.
  localparam int unsigned GROUP_LOG2 = 3;
  localparam int unsigned GROUP = 1 << GROUP_LOG2;
  localparam int unsigned GROUPS = LEAF_MAX / GROUP;

  key_t       group_least_nxt[L][GROUPS];
  key_t       small_least_nxt[L][GROUP_LOG2+1];  // leaves of up to eight bits
  sum_t       group_sum_nxt  [L][GROUPS];
  key_t       group_least_r  [L][GROUPS];
  key_t       small_least_r  [L][GROUP_LOG2+1];
  sum_t       group_sum_r    [L][GROUPS];
  leaf_bits_t hard_r         [L];
  logic       stage_valid_r;
  leaf_type_e kind_r;
  logic [IDX_W-1:0] first_r;
  logic [LOG2_W-1:0] log2size_r;
  logic       to_slot_r;
  logic       last_r;
  leaf_bits_t used_r;
  logic [L-1:0] live_r;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      for (int group = 0; group < GROUPS; group++) begin
        key_t level_key[GROUP_LOG2+1][GROUP];
        sum_t tree[GROUP];
        level_key = '{default: '0};
        for (int lane = 0; lane < GROUP; lane++) begin
          level_key[0][lane] = '{
              magnitude: magnitude[path][group*GROUP+lane],
              offset: offset_t'(group * GROUP + lane)
          };
          tree[lane] = lane_used[group*GROUP+lane] ? SUM_W'(i_llr[path][group*GROUP+lane]) : '0;
        end
        for (int level = 1; level <= GROUP_LOG2; level++) begin
          for (int node = 0; node < (GROUP >> level); node++) begin
            if (level_key[level-1][2*node+1].magnitude < level_key[level-1][2*node].magnitude) begin
              level_key[level][node] = level_key[level-1][2*node+1];
            end else begin
              level_key[level][node] = level_key[level-1][2*node];
            end
          end
        end
        for (int width = GROUP / 2; width >= 1; width = width / 2) begin
          for (int i = 0; i < width; i++) begin
            tree[i] = tree[2*i] + tree[2*i+1];
          end
        end
        group_least_nxt[path][group] = level_key[GROUP_LOG2][0];
        group_sum_nxt[path][group] = tree[0];
        if (group == 0) begin
          for (int level = 0; level <= GROUP_LOG2; level++) begin
            small_least_nxt[path][level] = level_key[level][0];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= reduce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reduce) begin
      group_least_r <= group_least_nxt;
      small_least_r <= small_least_nxt;
      group_sum_r   <= group_sum_nxt;
      hard_r        <= hard;
      kind_r        <= i_leaf_kind;
      first_r       <= i_leaf_first;
      log2size_r    <= i_leaf_log2size;
      to_slot_r     <= i_leaf_to_slot;
      last_r        <= i_leaf_last;
      used_r        <= lane_used;
      live_r        <= i_live;
    end
  end

  // ---------------------------------------------------------------------------
  // SECOND STAGE: LEAST-RELIABLE LANE AND REPETITION SUM
  // ---------------------------------------------------------------------------
  // The sum is exact, so a 64-lane leaf needs six bits of growth and never saturates.
  key_t         least       [L];
  logic [L-1:0] sum_negative;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      key_t level_key[MAX_FAST_LOG2-GROUP_LOG2+1][GROUPS];
      sum_t tree[GROUPS];
      level_key = '{default: '0};
      for (int group = 0; group < GROUPS; group++) begin
        level_key[0][group] = group_least_r[path][group];
        tree[group] = group_sum_r[path][group];
      end
      for (int level = 1; level <= MAX_FAST_LOG2 - GROUP_LOG2; level++) begin
        for (int node = 0; node < (GROUPS >> level); node++) begin
          if (level_key[level-1][2*node+1].magnitude < level_key[level-1][2*node].magnitude) begin
            level_key[level][node] = level_key[level-1][2*node+1];
          end else begin
            level_key[level][node] = level_key[level-1][2*node];
          end
        end
      end
      for (int width = GROUPS / 2; width >= 1; width = width / 2) begin
        for (int i = 0; i < width; i++) begin
          tree[i] = tree[2*i] + tree[2*i+1];
        end
      end
      sum_negative[path] = tree[0][SUM_W-1];

      least[path] = small_least_r[path][0];
      for (int level = 1; level <= MAX_FAST_LOG2; level++) begin
        if (log2size_r == LOG2_W'(level)) begin
          least[path] = (level <= GROUP_LOG2) ? small_least_r[path][level] :
              level_key[level-GROUP_LOG2][0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DECISIONS
  // ---------------------------------------------------------------------------
  leaf_bits_t quick_beta[L];
  leaf_bits_t reduce_beta[L];

  // The signs of the leaf vector go straight into the update bundle, and the partial sums, the
  // decision row and the PC register take them at the end of the execute cycle.
  always_comb begin
    for (int path = 0; path < L; path++) begin
      unique case (i_leaf_kind)
        LEAF_RATE1, LEAF_INFO: quick_beta[path] = hard[path];
        LEAF_PC:               quick_beta[path] = leaf_bits_t'(i_pc_bit[path]);
        default:               quick_beta[path] = '0;
      endcase
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      if (kind_r == LEAF_REP) begin
        reduce_beta[path] = sum_negative[path] ? used_r : '0;
      end else begin
        reduce_beta[path] = hard_r[path] ^
            ((^hard_r[path]) ? (leaf_bits_t'(1) << least[path].offset) : '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEAF UPDATE
  // ---------------------------------------------------------------------------
  logic                    reduce_valid_r;
  leaf_bits_t              reduce_beta_r    [L];
  logic       [     L-1:0] reduce_live_r;
  logic       [ IDX_W-1:0] reduce_first_r;
  logic       [LOG2_W-1:0] reduce_log2size_r;
  logic                    reduce_to_slot_r;
  logic                    reduce_last_r;
  leaf_type_e              reduce_kind_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reduce_valid_r <= 1'b0;
    end else begin
      reduce_valid_r <= stage_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r) begin
      reduce_live_r     <= live_r;
      reduce_first_r    <= first_r;
      reduce_log2size_r <= log2size_r;
      reduce_to_slot_r  <= to_slot_r;
      reduce_last_r     <= last_r;
      reduce_kind_r     <= kind_r;
      for (int slot = 0; slot < L; slot++) begin
        reduce_beta_r[slot] <= live_r[slot] ? reduce_beta[slot] : '0;
      end
    end
  end

  // A quick leaf is never issued before the update of a reduced one, so the two never meet.
  always_comb begin
    o_upd_valid = quick || reduce_valid_r;
    if (quick) begin
      o_upd_live     = i_live;
      o_upd_first    = i_leaf_first;
      o_upd_log2size = i_leaf_log2size;
      o_upd_to_slot  = i_leaf_to_slot;
      o_upd_last     = i_leaf_last;
      o_upd_kind     = i_leaf_kind;
      for (int slot = 0; slot < L; slot++) begin
        o_upd_beta[slot] = i_live[slot] ? quick_beta[slot] : '0;
      end
    end else begin
      o_upd_live     = reduce_live_r;
      o_upd_first    = reduce_first_r;
      o_upd_log2size = reduce_log2size_r;
      o_upd_to_slot  = reduce_to_slot_r;
      o_upd_last     = reduce_last_r;
      o_upd_kind     = reduce_kind_r;
      o_upd_beta     = reduce_beta_r;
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
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  tail_leaf_kind_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_leaf_valid |-> ((i_leaf_log2size == '0) ?
      (i_leaf_kind inside {LEAF_RATE0, LEAF_INFO, LEAF_PC}) :
      (i_leaf_kind inside {LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC})));

  tail_live_path_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_leaf_valid |-> (i_live != '0));

  // quick kinds update in their execute cycle, repetition and SPC two cycles later
  tail_update_timing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_upd_valid == (quick || $past(reduce, 2)));

  tail_one_update_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) !(quick && reduce_valid_r));

  for (genvar path = 0; path < L; path++) begin : g_path_check
    tail_llr_known_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        i_leaf_valid && i_live[path] |-> !$isunknown(
        i_llr[path][0]
    ) && !$isunknown(
        i_llr[path][(1<<i_leaf_log2size)-1]
    ));

    // the flipped lane lies inside the leaf
    tail_least_inside_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        stage_valid_r && (kind_r == LEAF_SPC) |->
        (32'(least[path].offset) < (1 << log2size_r)));

    tail_beta_inside_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        o_upd_valid |-> ((o_upd_beta[path] >> (1 << o_upd_log2size)) == '0));

    tail_spc_even_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        o_upd_valid && (o_upd_kind == LEAF_SPC) |-> !(^o_upd_beta[path]));
  end
`endif

endmodule
