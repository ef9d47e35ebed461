// Least-reliable lanes of a leaf, the L lowest (magnitude, offset) keys of every path in order.
module cfec_leaf_order
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                     i_valid,
    input  logic [       LOG2_W-1:0] i_log2size,
    input  logic [   LEAF_MAG_W-1:0] i_magnitude[L][LEAF_MAX],
    output logic                     o_valid,
    output logic [LEAF_OFFSET_W-1:0] o_offset   [L][       L],
    output logic [   LEAF_MAG_W-1:0] o_magnitude[L][       L]
);

  // Groups of L lanes are ranked by counting in the first cycle, then pairs of groups are merged
  // keeping the lower half until one group is left.
  localparam int unsigned GROUP_LOG2 = $clog2(L);
  localparam int unsigned GROUPS = LEAF_MAX / L;
  localparam int unsigned ROUNDS = MAX_FAST_LOG2 - GROUP_LOG2;
  localparam int unsigned MERGE_LEVELS = GROUP_LOG2 + 1;
  localparam int unsigned DEPTH = ROUNDS * MERGE_LEVELS;
  localparam int unsigned STAGE_LEVELS = (DEPTH + ORDER_LAT - 2) / (ORDER_LAT - 1);

  typedef struct packed {
    logic [LEAF_MAG_W-1:0]    magnitude;
    logic [LEAF_OFFSET_W-1:0] offset;
  } key_t;

  typedef enum logic [1:0] {
    ROLE_PASS,
    ROLE_LOW,
    ROLE_HIGH
  } role_e;

  typedef struct packed {
    role_e                    role;
    logic [LEAF_OFFSET_W-1:0] partner;
  } link_t;

  // ---------------------------------------------------------------------------
  // NETWORK SHAPE
  // ---------------------------------------------------------------------------
  function automatic link_t link_of(input int level, input int position);
    link_t link;
    int    local_position;
    int    group;
    int    round;
    int    step;
    int    span;

    link.role      = ROLE_PASS;
    link.partner   = LEAF_OFFSET_W'(position);
    local_position = position % L;
    group          = position / L;
    round          = level / int'(MERGE_LEVELS);
    step           = level % int'(MERGE_LEVELS);
    if ((group % (2 << round)) == 0) begin
      if (step == 0) begin
        link.role    = ROLE_LOW;
        link.partner = LEAF_OFFSET_W'((group + (1 << round)) * int'(L) + int'(L) - 1 - local_position);
      end else begin
        span = int'(L) >> step;
        if ((local_position & span) == 0) begin
          link.role    = ROLE_LOW;
          link.partner = LEAF_OFFSET_W'(position + span);
        end else begin
          link.role    = ROLE_HIGH;
          link.partner = LEAF_OFFSET_W'(position - span);
        end
      end
    end
    return link;
  endfunction

  // Pipeline stage that ends after a merge level, 0 when the level is not registered
  function automatic int stage_after(input int level);
    int stage;
    stage = 0;
    for (int s = 2; s <= int'(ORDER_LAT); s++) begin
      if (level + 1 == int'(DEPTH) - (int'(ORDER_LAT) - s) * int'(STAGE_LEVELS)) begin
        stage = s;
      end
    end
    return stage;
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE VALIDS
  // ---------------------------------------------------------------------------
  logic [ORDER_LAT:0] stage_valid;
  logic [ORDER_LAT:1] stage_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= stage_valid[ORDER_LAT-1:0];
    end
  end

  assign stage_valid = {stage_valid_r, i_valid};
  assign o_valid     = stage_valid_r[ORDER_LAT];

  // ---------------------------------------------------------------------------
  // NETWORK
  // ---------------------------------------------------------------------------
  for (genvar path = 0; path < L; path++) begin : g_path
    logic [LEAF_MAG_W-1:0] lane_magnitude[LEAF_MAX];
    key_t                  group_key     [LEAF_MAX];  // first stage, groups in order

    // Lanes past the leaf take the largest magnitude, so their higher offsets put them last.
    for (genvar lane = 0; lane < LEAF_MAX; lane++) begin : g_lane
      logic used;

      assign used                 = (32'(i_log2size) >= MAX_FAST_LOG2) || (lane < (1 << i_log2size));
      assign lane_magnitude[lane] = i_magnitude[path][lane] | {LEAF_MAG_W{!used}};
    end

    // Group ranks
    // Offsets rise inside a group, so a tie in magnitude goes to the lower lane and the keys need
    // no offset compare here.
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      key_t sorted  [L];
      key_t sorted_r[L];

      always_comb begin
        logic [GROUP_LOG2-1:0] rank[L];
        for (int i = 0; i < L; i++) begin
          rank[i] = '0;
          for (int j = 0; j < L; j++) begin
            if (j < i) begin
              rank[i] = rank[i] + GROUP_LOG2'(lane_magnitude[group*L+j] <= lane_magnitude[group*L+i]);
            end else if (j > i) begin
              rank[i] = rank[i] + GROUP_LOG2'(lane_magnitude[group*L+j] < lane_magnitude[group*L+i]);
            end
          end
        end
        for (int r = 0; r < L; r++) begin
          sorted[r] = '0;
          for (int i = 0; i < L; i++) begin
            if (rank[i] == GROUP_LOG2'(r)) begin
              sorted[r] = sorted[r] |
                  key_t'{magnitude: lane_magnitude[group*L+i], offset: LEAF_OFFSET_W'(group * L + i)};
            end
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_valid) begin
          sorted_r <= sorted;
        end
      end

      for (genvar r = 0; r < L; r++) begin : g_rank
        assign group_key[group*L+r] = sorted_r[r];
      end
    end

    for (genvar level = 0; level < DEPTH; level++) begin : g_level
      key_t keys  [LEAF_MAX];
      key_t result[LEAF_MAX];
      key_t out   [LEAF_MAX];

      if (level == 0) begin : g_first
        assign keys = group_key;
      end else begin : g_next
        assign keys = g_level[level-1].out;
      end

      always_comb begin
        logic swap[LEAF_MAX];
        for (int position = 0; position < LEAF_MAX; position++) begin
          link_t link;
          link           = link_of(level, position);
          swap[position] = (link.role == ROLE_LOW) && (keys[link.partner] < keys[position]);
        end
        for (int position = 0; position < LEAF_MAX; position++) begin
          link_t link;
          link = link_of(level, position);
          unique case (link.role)
            ROLE_LOW:  result[position] = swap[position] ? keys[link.partner] : keys[position];
            ROLE_HIGH: result[position] = swap[link.partner] ? keys[link.partner] : keys[position];
            default:   result[position] = keys[position];
          endcase
        end
      end

      if (stage_after(level) != 0) begin : g_stage
        key_t result_r[LEAF_MAX];

        always_ff @(posedge i_clk) begin
          if (stage_valid[stage_after(level)-1]) begin
            result_r <= result;
          end
        end

        assign out = result_r;
      end else begin : g_wire
        assign out = result;
      end
    end

    for (genvar rank = 0; rank < L; rank++) begin : g_rank
      assign o_offset[path][rank]    = g_level[DEPTH-1].out[rank].offset;
      assign o_magnitude[path][rank] = g_level[DEPTH-1].out[rank].magnitude;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  initial begin
    assert ((L >= 2) && (L <= LEAF_MAX) && ((1 << GROUP_LOG2) == L))
    else $error("cfec_leaf_order needs L a power of two from 2 to LEAF_MAX");
    assert ((ORDER_LAT >= 2) && (DEPTH > (ORDER_LAT - 2) * STAGE_LEVELS))
    else $error("cfec_leaf_order has fewer merge levels than register stages");
  end

  // strictly rising keys
  for (genvar path = 0; path < L; path++) begin : g_order_check
    for (genvar rank = 1; rank < L; rank++) begin : g_rank_check
      order_rising_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
          o_valid |-> ({o_magnitude[path][rank-1], o_offset[path][rank-1]} <
                       {o_magnitude[path][rank], o_offset[path][rank]}));
    end
  end
`endif

endmodule
