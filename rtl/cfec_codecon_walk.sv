// Leaf walk over the code in index order, one bitmap row per cycle.
module cfec_codecon_walk
  import cfec_pkg::*;
  import cfec_codecon_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  exclusion_t                    i_exclusion,
    input  logic       [      RANK_W-1:0] i_threshold,
    input  pc_set_t                       i_pc,
    output logic                          o_row_valid,
    output logic       [  ROW_ADDR_W-1:0] o_row,
    output logic       [       ROW_W-1:0] o_info_row,
    output logic       [LEAF_COUNT_W-1:0] o_leaf_count,
    output logic                          o_last
);

  // ---------------------------------------------------------------------------
  // CODE SETUP
  // ---------------------------------------------------------------------------
  localparam int unsigned SHIFTS = OFFSET_W + 1;  // block shifts 0 to OFFSET_W
  localparam int unsigned LIMIT_ROW_W = IDX_W + 1 - BIT_ADDR_W;

  logic [ROW_ADDR_W-1:0] last_row_r;
  logic [SHIFTS-1:0] shift_r;  // one-hot block shift
  logic [BLOCKS-1:0] block_all_r;
  logic [BLOCKS-1:0] block_split_r;
  logic [ROW_W-1:0] column_in_code_r;
  logic [ROW_W-1:0] column_split_r;  // offset on the excluded side of the cut
  logic [ROW_W-1:0] column_not_below_limit_r;
  logic [LIMIT_ROW_W-1:0] limit_row_r;

  logic [ROW_ADDR_W-1:0] last_row;
  logic [LOG2_W-1:0] block_shift;
  logic [SHIFTS-1:0] shift;
  logic [OFFSET_W-1:0] offset_mask;
  logic [ROW_W-1:0] column_in_code;
  logic [ROW_W-1:0] column_split;
  logic [ROW_W-1:0] column_not_below_limit;

  // Codes shorter than a row take one partial row.
  always_comb begin
    if (i_exclusion.log2n > LOG2_W'(BIT_ADDR_W)) begin
      last_row = ROW_ADDR_W'((1 << (i_exclusion.log2n - LOG2_W'(BIT_ADDR_W))) - 1);
    end else begin
      last_row = '0;
    end
  end

  // Column terms of index_usable that do not depend on the row
  always_comb begin
    block_shift = i_exclusion.log2n - LOG2_W'(BLOCK_W);
    offset_mask = ~({OFFSET_W{1'b1}} << block_shift);

    for (int amount = 0; amount < SHIFTS; amount++) begin
      shift[amount] = (block_shift == LOG2_W'(amount));
    end

    for (int column = 0; column < ROW_W; column++) begin
      column_in_code[column] = ((ROW_W + 1)'(column) >> i_exclusion.log2n) == '0;
      if (i_exclusion.split_low) begin
        column_split[column] = (OFFSET_W'(column) & offset_mask) < i_exclusion.split_offset;
      end else begin
        column_split[column] = (OFFSET_W'(column) & offset_mask) >= i_exclusion.split_offset;
      end
      column_not_below_limit[column] = BIT_ADDR_W'(column) >= i_exclusion.low_limit[BIT_ADDR_W-1:0];
    end
  end

  // The exclusion holds from the end of the scan to the next build command, so
  // the walk takes its own copy at the start and the rows see only registers.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      last_row_r <= last_row;
      shift_r <= shift;
      column_in_code_r <= column_in_code;
      column_split_r <= column_split;
      column_not_below_limit_r <= column_not_below_limit;
      limit_row_r <= i_exclusion.low_limit[IDX_W:BIT_ADDR_W];
    end
  end

  // ---------------------------------------------------------------------------
  // ROW COUNTER
  // ---------------------------------------------------------------------------
  logic active_r;
  logic [ROW_ADDR_W-1:0] row_r;
  logic row_last;

  assign row_last = (row_r == last_row_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end else if (active_r && row_last) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else if (i_start) begin
      row_r <= '0;
    end else if (active_r) begin
      row_r <= row_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // BLOCK FLAGS
  // ---------------------------------------------------------------------------
  // Bit 0 holds the first block of the current row. A row spans ROW_W >> shift
  // blocks, so the flags move down by that much per row.
  logic [BLOCKS-1:0] block_all_nxt;
  logic [BLOCKS-1:0] block_split_nxt;

  always_comb begin
    block_all_nxt   = '0;
    block_split_nxt = '0;
    for (int amount = 0; amount < SHIFTS; amount++) begin
      if (shift_r[amount]) begin
        block_all_nxt |= block_all_r >> (ROW_W >> amount);
        block_split_nxt |= block_split_r >> (ROW_W >> amount);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      block_all_r   <= i_exclusion.block_all;
      block_split_r <= i_exclusion.block_split;
    end else if (active_r) begin
      block_all_r   <= block_all_nxt;
      block_split_r <= block_split_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // RANKS AND USABLE BITS
  // ---------------------------------------------------------------------------
  logic rank_valid_r;
  logic rank_last_r;
  logic [ROW_ADDR_W-1:0] rank_row_r;
  logic [ROW_W-1:0][RANK_W-1:0] rank_r;
  logic [ROW_W-1:0] usable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_valid_r <= 1'b0;
    end else begin
      rank_valid_r <= active_r;
    end
  end

  logic row_in_code;
  logic row_above_limit;
  logic row_at_limit;
  logic [ROW_W-1:0] all_hit;
  logic [ROW_W-1:0] split_hit;
  logic [ROW_W-1:0] usable;

  assign row_in_code = (row_r <= last_row_r);
  assign row_above_limit = (LIMIT_ROW_W'(row_r) > limit_row_r);
  assign row_at_limit = (LIMIT_ROW_W'(row_r) == limit_row_r);

  always_comb begin
    for (int column = 0; column < ROW_W; column++) begin
      all_hit[column]   = 1'b0;
      split_hit[column] = 1'b0;
      for (int amount = 0; amount < SHIFTS; amount++) begin
        all_hit[column] |= shift_r[amount] && block_all_r[(column>>amount)%BLOCKS];
        split_hit[column] |= shift_r[amount] && block_split_r[(column>>amount)%BLOCKS];
      end
      usable[column] = row_in_code && column_in_code_r[column] && !all_hit[column] &&
          !(split_hit[column] && column_split_r[column]) &&
          (row_above_limit || (row_at_limit && column_not_below_limit_r[column]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (active_r) begin
      rank_last_r <= row_last;
      rank_row_r  <= row_r;
      usable_r    <= usable;
      for (int column = 0; column < ROW_W; column++) begin
        rank_r[column] <= cfec_codecon_tables_pkg::RELIABILITY_RANK[{row_r, BIT_ADDR_W'(column)}];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BIT CLASSES
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] info_row;

  always_comb begin
    for (int column = 0; column < ROW_W; column++) begin
      info_row[column] = usable_r[column] && (rank_r[column] >= i_threshold) &&
          !pc_member(i_pc, {rank_row_r, BIT_ADDR_W'(column)});
    end
  end

  // ---------------------------------------------------------------------------
  // ROW OUTPUT
  // ---------------------------------------------------------------------------
  logic [LEAF_COUNT_W-1:0] code_length;
  logic [LEAF_COUNT_W-1:0] row_end;

  assign code_length = LEAF_COUNT_W'(1) << i_exclusion.log2n;
  assign row_end = LEAF_COUNT_W'({rank_row_r, BIT_ADDR_W'(0)}) + LEAF_COUNT_W'(ROW_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_valid <= 1'b0;
    end else begin
      o_row_valid <= rank_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rank_valid_r) begin
      o_row <= rank_row_r;
      o_info_row <= info_row;
      o_last <= rank_last_r;
      o_leaf_count <= rank_last_r ? code_length : row_end;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_start |-> !active_r && !rank_valid_r && !o_row_valid);

  a_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_row_valid && !o_last |=> o_row_valid && (o_row == $past(
      o_row
  ) + 1'b1));

  a_code_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_start |-> (i_exclusion.log2n >= LOG2_W'(LOG2_N_MIN)) &&
      (i_exclusion.log2n <= LOG2_W'(LOG2_N_MAX)));

  logic [ROW_W-1:0] usable_expected;

  always_comb begin
    for (int column = 0; column < ROW_W; column++) begin
      usable_expected[column] = index_usable(i_exclusion, {rank_row_r, BIT_ADDR_W'(column)});
    end
  end

  a_usable_matches_exclusion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) rank_valid_r |-> usable_r == usable_expected);

  a_count_in_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_row_valid |-> o_leaf_count <= code_length);
`endif

endmodule
