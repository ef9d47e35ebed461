// Types and functions of the code-construction unit.
package cfec_codecon_pkg;

  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // GEOMETRY
  // ---------------------------------------------------------------------------
  localparam int unsigned BLOCKS = 32;  // sub-block interleaver blocks
  localparam int unsigned BLOCK_W = 5;
  localparam int unsigned OFFSET_W = LOG2_N_MAX - BLOCK_W;  // position inside a block
  localparam int unsigned RANK_W = IDX_W;  // position in the reliability sequence
  localparam int unsigned ROW_W = DM_ROW_W;
  localparam int unsigned ROWS = N_MAX / ROW_W;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned BIT_ADDR_W = $clog2(ROW_W);
  localparam int unsigned COUNT_W = K_W + 1;  // K plus parity-check bits
  localparam int unsigned WEIGHT_W = $clog2(IDX_W + 1);
  localparam int unsigned LEAF_COUNT_W = IDX_W + 1;

  // Reliability scan
  localparam int unsigned SCAN_LANES = 16;
  localparam int unsigned LANE_W = $clog2(SCAN_LANES);
  localparam int unsigned SCAN_GROUPS = N_MAX / SCAN_LANES;
  localparam int unsigned GROUP_W = $clog2(SCAN_GROUPS);

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  // Rate-matching exclusions of one code, per sub-block interleaver block
  typedef struct packed {
    logic [LOG2_W-1:0]   log2n;
    logic [BLOCKS-1:0]   block_all;     // every position of the block excluded
    logic [BLOCKS-1:0]   block_split;   // block cut at split_offset
    logic                split_low;     // cut excludes offsets below split_offset
    logic [OFFSET_W-1:0] split_offset;
    logic [IDX_W:0]      low_limit;     // indices below it excluded
  } exclusion_t;

  // Lightest candidate for the weight-matched parity-check bit
  typedef struct packed {
    logic                found;
    logic [WEIGHT_W-1:0] weight;
    logic [IDX_W-1:0]    index;
  } candidate_t;

  typedef enum logic {
    CC_IDLE,
    CC_BUILD
  } build_state_e;

  typedef enum logic [2:0] {
    FZ_IDLE,
    FZ_SPLIT,
    FZ_BLOCKS,
    FZ_SCAN,
    FZ_DRAIN
  } frozen_state_e;

  // Parity-check positions of one code
  typedef struct packed {
    logic [N_PC-1:0]            valid;
    logic [N_PC-1:0][IDX_W-1:0] index;
  } pc_set_t;

  // ---------------------------------------------------------------------------
  // FUNCTIONS
  // ---------------------------------------------------------------------------
  // Index inside the mother code and not removed by rate matching
  function automatic logic index_usable(input exclusion_t exclusion, input logic [IDX_W-1:0] index);
    logic [IDX_W:0] wide_index;
    logic [LOG2_W-1:0] block_shift;
    logic [BLOCK_W-1:0] block;
    logic [OFFSET_W-1:0] offset_mask;
    logic [OFFSET_W-1:0] offset;
    logic split_hit;

    wide_index = {1'b0, index};
    block_shift = exclusion.log2n - LOG2_W'(BLOCK_W);
    block = BLOCK_W'(index >> block_shift);
    offset_mask = ~({OFFSET_W{1'b1}} << block_shift);
    offset = index[OFFSET_W-1:0] & offset_mask;

    if (exclusion.split_low) begin
      split_hit = offset < exclusion.split_offset;
    end else begin
      split_hit = offset >= exclusion.split_offset;
    end

    return ((wide_index >> exclusion.log2n) == '0) && !exclusion.block_all[block] &&
        !(exclusion.block_split[block] && split_hit) && (wide_index >= exclusion.low_limit);
  endfunction

  function automatic logic pc_member(input pc_set_t pc_set, input logic [IDX_W-1:0] index);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < N_PC; slot++) begin
      hit |= pc_set.valid[slot] && (pc_set.index[slot] == index);
    end
    return hit;
  endfunction

  // Parity-check positions that fall in one bitmap row
  function automatic logic [ROW_W-1:0] pc_row_bits(input pc_set_t pc_set,
                                                   input logic [ROW_ADDR_W-1:0] row_addr);
    logic [ROW_W-1:0] bits;
    bits = '0;
    for (int entry = 0; entry < N_PC; entry++) begin
      if (pc_set.valid[entry] && (pc_set.index[entry][IDX_W-1:BIT_ADDR_W] == row_addr)) begin
        bits[pc_set.index[entry][BIT_ADDR_W-1:0]] = 1'b1;
      end
    end
    return bits;
  endfunction

endpackage
