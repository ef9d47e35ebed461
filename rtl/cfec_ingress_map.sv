// Rate-matched index of every received LLR, in arrival order, 16 at a time.
module cfec_ingress_map
  import cfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_start,       // pulse
    input logic           i_interleave,  // uplink triangle
    input logic [E_W-1:0] i_e,
    input logic [$clog2(STREAM_LANES)-1:0] i_offset,  // lanes of the first beat before index 0
    input logic           i_flush,       // pulse

    output logic                             o_group_valid,
    output logic [STREAM_LANES-1:0][E_W-1:0] o_group_index,
    input  logic                             i_group_pop
);

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES = STREAM_LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUPS = 4;  // the walk runs up to three beats ahead
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned SLOTS = GROUPS * LANES;
  localparam int unsigned RING_SLOT_W = $clog2(SLOTS);
  localparam int unsigned SIDE_W = 8;  // triangle side, up to 128
  localparam int unsigned SIDE_SEARCH_BITS = 7;
  localparam int unsigned SEARCH_W = $clog2(SIDE_SEARCH_BITS);
  localparam int unsigned WALK_W = 16;  // lane arithmetic, exact modulo 2^16
  localparam logic [WALK_W-1:0] SEGMENT_STEP = WALK_W'(LANES * LANES);

  typedef enum logic [2:0] {
    MAP_IDLE,
    MAP_SIDE,
    MAP_BASE,
    MAP_WALK,
    MAP_DONE
  } map_state_e;

  map_state_e                            state_r;
  map_state_e                            state_nxt;
  logic                                  interleave_r;
  logic       [     E_W-1:0]             e_r;
  logic       [SEARCH_W-1:0]             search_bit_r;
  logic       [  SIDE_W-2:0]             side_below_r;  // largest T' with T'(T'+1)/2 < E
  logic       [  SIDE_W-1:0]             side_r;
  logic       [  SIDE_W-1:0]             column_r;
  logic       [  SIDE_W-1:0]             rows_left_r;
  logic       [       E_W:0]             produced_r;
  logic       [       E_W:0]             remaining_r;  // E minus the positions produced
  logic       [   LANES-1:0][WALK_W-1:0] base_r;  // m*T - m(m-1)/2
  logic       [   LANES-1:0][WALK_W-1:0] first_step_r;  // 16(T-m) - 120
  logic       [   LANES-1:0][WALK_W-1:0] index_r;
  logic       [   LANES-1:0][WALK_W-1:0] step_r;

  // ---------------------------------------------------------------------------
  // TRIANGLE SIDE
  // ---------------------------------------------------------------------------
  logic       [  SIDE_W-2:0]             side_candidate;
  logic       [  2*SIDE_W:0]             triangle;

  always_comb begin
    side_candidate = side_below_r | (SIDE_W - 1)'(1 << search_bit_r);
    triangle = ((2 * SIDE_W + 1)'(side_candidate) * (2 * SIDE_W + 1)'({1'b0, side_candidate} + 1'b1)) >> 1;
  end

  // ---------------------------------------------------------------------------
  // SEGMENT OF ONE COLUMN
  // ---------------------------------------------------------------------------
  logic [      LANES-1:0]          lane_valid;
  logic [       LANE_W:0]          lane_count;
  logic                            column_continues;
  logic [      SLOTS-1:0][E_W-1:0] ring_r;
  logic [  RING_SLOT_W:0]          ring_count_r;
  logic [RING_SLOT_W-1:0]          write_slot_r;
  logic [    GROUP_W-1:0]          read_group_r;
  logic                            ring_room;
  logic                            walk_step;
  logic [  RING_SLOT_W:0]          pop_count;

  always_comb begin
    lane_valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = (interleave_r ? (SIDE_W'(lane) < rows_left_r) : 1'b1) &&
          (index_r[lane] < WALK_W'(e_r));
    end

    // Valid lanes form a prefix because indices rise down a column
    lane_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_count = lane_count + (LANE_W + 1)'(lane_valid[lane]);
    end

    column_continues = !interleave_r || (rows_left_r > SIDE_W'(LANES));
  end

  // ---------------------------------------------------------------------------
  // INDEX RING
  // ---------------------------------------------------------------------------
  always_comb begin
    pop_count = '0;
    if (i_group_pop) begin
      pop_count = (ring_count_r >= (RING_SLOT_W + 1)'(LANES)) ? (RING_SLOT_W + 1)'(LANES) : ring_count_r;
    end
    ring_room = ring_count_r <= (RING_SLOT_W + 1)'(SLOTS - LANES);
    walk_step = (state_r == MAP_WALK) && ring_room;
  end

  // Once the walk is done every beat gets a group, even an empty one, so that a beat that only
  // carries the dropped odd LLR of a segmented job can leave.
  assign o_group_valid = (ring_count_r >= (RING_SLOT_W + 1)'(LANES)) || (state_r == MAP_DONE);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_group_index[lane] = ring_r[{read_group_r, LANE_W'(lane)}];
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      MAP_IDLE: begin
        if (i_start) state_nxt = i_interleave ? MAP_SIDE : MAP_WALK;
      end
      MAP_SIDE: begin
        if (search_bit_r == '0) state_nxt = MAP_BASE;
      end
      MAP_BASE: state_nxt = MAP_WALK;
      MAP_WALK: begin
        if (walk_step && ((E_W + 1)'(lane_count) >= remaining_r)) begin
          state_nxt = MAP_DONE;
        end
      end
      MAP_DONE: state_nxt = MAP_DONE;
      default:  state_nxt = MAP_IDLE;
    endcase
    if (i_flush) state_nxt = MAP_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= MAP_IDLE;
      interleave_r <= 1'b0;
      e_r <= '0;
      search_bit_r <= '0;
      side_below_r <= '0;
      side_r <= '0;
      column_r <= '0;
      rows_left_r <= '0;
      produced_r <= '0;
      remaining_r <= '0;
      ring_count_r <= '0;
      write_slot_r <= '0;
      read_group_r <= '0;
    end else begin
      state_r <= state_nxt;

      // Job start
      if (i_start && (state_r == MAP_IDLE)) begin
        interleave_r <= i_interleave;
        e_r <= i_e;
        search_bit_r <= SEARCH_W'(SIDE_SEARCH_BITS - 1);
        side_below_r <= '0;
        column_r <= '0;
        produced_r <= '0;
        remaining_r <= (E_W + 1)'(i_e);
      end

      // Side search, one bit per cycle
      if (state_r == MAP_SIDE) begin
        if (triangle < (2 * SIDE_W + 1)'(e_r)) side_below_r <= side_candidate;
        search_bit_r <= search_bit_r - 1'b1;
      end

      if (state_r == MAP_BASE) begin
        side_r <= SIDE_W'(side_below_r) + 1'b1;
        rows_left_r <= SIDE_W'(side_below_r) + 1'b1;
      end

      // Walk
      if (walk_step) begin
        produced_r <= produced_r + (E_W + 1)'(lane_count);
        remaining_r <= remaining_r - (E_W + 1)'(lane_count);
        if (interleave_r) begin
          if (column_continues) begin
            rows_left_r <= rows_left_r - SIDE_W'(LANES);
          end else begin
            column_r <= column_r + 1'b1;
            rows_left_r <= side_r - column_r - 1'b1;
          end
        end
      end

      // Ring occupancy
      // The first group of a second code block starts with the lanes of the first block
      if (i_flush) begin
        ring_count_r <= '0;
        write_slot_r <= '0;
        read_group_r <= '0;
      end else if (i_start && (state_r == MAP_IDLE)) begin
        ring_count_r <= (RING_SLOT_W + 1)'(i_offset);
        write_slot_r <= RING_SLOT_W'(i_offset);
      end else begin
        ring_count_r <= ring_count_r - pop_count +
            (walk_step ? (RING_SLOT_W + 1)'(lane_count) : '0);
        if (walk_step) write_slot_r <= write_slot_r + RING_SLOT_W'(lane_count);
        if (i_group_pop) read_group_r <= read_group_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LANE INDICES
  // ---------------------------------------------------------------------------
  logic [WALK_W-1:0] side_wide;

  assign side_wide = WALK_W'(SIDE_W'(side_below_r) + 1'b1);

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (state_r == MAP_BASE) begin
        base_r[lane] <= WALK_W'(lane) * side_wide - WALK_W'((lane * (lane - 1)) >> 1);
        first_step_r[lane] <= ((side_wide - WALK_W'(lane)) << LANE_W) - WALK_W'((LANES * (LANES - 1)) >> 1);
        index_r[lane] <= WALK_W'(lane) * side_wide - WALK_W'((lane * (lane - 1)) >> 1);
        step_r[lane] <= ((side_wide - WALK_W'(lane)) << LANE_W) - WALK_W'((LANES * (LANES - 1)) >> 1);
      end else if (i_start && (state_r == MAP_IDLE) && !i_interleave) begin
        index_r[lane] <= WALK_W'(lane);
        step_r[lane]  <= WALK_W'(LANES);
      end else if (walk_step) begin
        if (column_continues) begin
          index_r[lane] <= index_r[lane] + step_r[lane];
          if (interleave_r) step_r[lane] <= step_r[lane] - SEGMENT_STEP;
        end else begin
          index_r[lane] <= base_r[lane] + WALK_W'(column_r) + 1'b1;
          step_r[lane]  <= first_step_r[lane];
        end
      end
    end
  end

  // Ring slots take the valid lanes rotated to the write position
  logic [LANES-1:0][E_W-1:0] rotated;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rotated[LANE_W'(lane+write_slot_r)] = E_W'(index_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (walk_step && ((RING_SLOT_W'(slot) - write_slot_r) < RING_SLOT_W'(lane_count))) begin
        ring_r[slot] <= rotated[LANE_W'(slot)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic valid_is_prefix;

  assign valid_is_prefix = ((lane_valid & (lane_valid + 1'b1)) == '0);

  a_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    (state_r == MAP_WALK) |-> valid_is_prefix);
  a_remaining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    (state_r == MAP_WALK) |-> (remaining_r == (E_W + 1)'(e_r) - produced_r));
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    ring_count_r <= (RING_SLOT_W + 1)'(SLOTS));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_group_pop |-> o_group_valid);
  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_start && (state_r == MAP_IDLE) |-> (ring_count_r == '0) && !i_group_pop);
  a_column_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    (state_r == MAP_WALK) && interleave_r |-> column_r < side_r);

endmodule
