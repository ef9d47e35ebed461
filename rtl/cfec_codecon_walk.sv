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
  // ROW COUNTER
  // ---------------------------------------------------------------------------
  logic active_r;
  logic [ROW_ADDR_W-1:0] row_r;
  logic [ROW_ADDR_W-1:0] last_row;
  logic row_last;

  // Codes shorter than a row take one partial row.
  always_comb begin
    if (i_exclusion.log2n > LOG2_W'(BIT_ADDR_W)) begin
      last_row = ROW_ADDR_W'((1 << (i_exclusion.log2n - LOG2_W'(BIT_ADDR_W))) - 1);
    end else begin
      last_row = '0;
    end
  end

  assign row_last = (row_r == last_row);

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

  always_ff @(posedge i_clk) begin
    if (active_r) begin
      rank_last_r <= row_last;
      rank_row_r  <= row_r;
      for (int column = 0; column < ROW_W; column++) begin
        rank_r[column]   <= cfec_codecon_tables_pkg::RELIABILITY_RANK[{row_r, BIT_ADDR_W'(column)}];
        usable_r[column] <= index_usable(i_exclusion, {row_r, BIT_ADDR_W'(column)});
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
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !active_r && !rank_valid_r && !o_row_valid);

  a_rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && !o_last |=> o_row_valid && (o_row == $past(
      o_row
  ) + 1'b1));

  a_count_in_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_valid |-> o_leaf_count <= code_length);
`endif

endmodule
