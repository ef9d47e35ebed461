// Sub-block interleaving, bit selection and channel interleaving into 128-bit write beats.
module cfec_enc_ratematch
  import cfec_pkg::*;
  import cfec_tables_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_job_start,
    input  logic                  i_start,      // block parameters valid
    input  logic                  i_go,         // x complete
    input  link_e                 i_link,
    input  logic [    LOG2_W-1:0] i_log2n,
    input  rm_mode_e              i_mode,
    input  logic [       E_W-1:0] i_e,          // bits of this block
    input  logic                  i_last,       // last block of the job
    input  logic                  i_odd_tail,   // segmented job of odd E, one bit after the blocks
    input  logic [     N_MAX-1:0] i_x,
    output logic                  o_done,
    // DMA write data
    output logic                  o_wr_data_valid,
    input  logic                  i_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_wr_data
);

  localparam int unsigned LANES = ENC_LANES;
  localparam int unsigned LANE_COUNT_W = $clog2(LANES) + 1;
  localparam int unsigned SIDE_W = 8;  // triangle side, up to 128
  localparam int unsigned SIDE_MAX = 128;
  localparam int unsigned INDEX_W = E_W + 2;
  localparam int unsigned PACK_W = AXI_DATA_W + LANES;
  localparam int unsigned FILL_W = $clog2(PACK_W);

  typedef enum logic [3:0] {
    RM_IDLE,
    RM_SETUP,
    RM_TABLE,
    RM_PLAN,
    RM_WAIT,
    RM_RUN,
    RM_DRAIN,
    RM_FLUSH,
    RM_END
  } rm_state_e;

  // ---------------------------------------------------------------------------
  // TRIANGLE SIDE
  // ---------------------------------------------------------------------------
  // Smallest T with T(T+1)/2 >= E, as one plus the count of smaller sides.
  logic [SIDE_MAX-1:0] smaller;
  logic [SIDE_W-1:0] side;

  always_comb begin
    smaller = '0;
    for (int t = 1; t < int'(SIDE_MAX); t++) begin
      smaller[t] = INDEX_W'(t * (t + 1) / 2) < INDEX_W'(i_e);
    end
    side = SIDE_W'($countones(smaller)) + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  rm_state_e state_r;
  logic advance;  // pipeline moves, no beat held back
  logic beat_valid_r;
  logic done_r;
  logic b_valid_r;
  logic c_valid_r;

  logic [SIDE_W-1:0] side_r;
  logic [IDX_W-1:0] offset_r;
  logic [IDX_W-1:0] index_mask_r;
  logic [INDEX_W-1:0] e_r;
  logic uplink_r;

  logic [INDEX_W-1:0] first_r;  // rate-matched index of lane 0 (downlink)
  logic [SIDE_W-1:0] column_r;
  logic [INDEX_W-1:0] cell_r;  // row-major index of lane 0 (uplink)

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][INDEX_W-1:0] lane_index;
  logic [INDEX_W-1:0] next_cell;
  logic column_goes_on;
  logic run_last;

  assign advance = !beat_valid_r || i_wr_data_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RM_IDLE;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        RM_IDLE: begin
          if (i_start) begin
            state_r <= RM_SETUP;
          end
        end

        RM_SETUP: begin
          state_r <= RM_TABLE;
        end

        RM_TABLE: begin
          state_r <= RM_PLAN;
        end

        RM_PLAN: begin
          state_r <= i_go ? RM_RUN : RM_WAIT;
        end

        RM_WAIT: begin
          if (i_go) begin
            state_r <= RM_RUN;
          end
        end

        RM_RUN: begin
          if (advance && run_last) begin
            state_r <= RM_DRAIN;
          end
        end

        RM_DRAIN: begin
          if (!b_valid_r && !c_valid_r) begin
            state_r <= i_last ? RM_FLUSH : RM_END;
          end
        end

        RM_FLUSH: begin
          if (advance) begin
            state_r <= RM_END;
          end
        end

        RM_END: begin
          done_r  <= 1'b1;
          state_r <= RM_IDLE;
        end

        default: begin
          state_r <= RM_IDLE;
        end
      endcase
    end
  end

  assign o_done = done_r;

  // Block constants
  always_ff @(posedge i_clk) begin
    if (state_r == RM_SETUP) begin
      side_r <= side;
      e_r <= INDEX_W'(i_e);
      uplink_r <= (i_link == LINK_UL);
      index_mask_r <= IDX_W'((INDEX_W'(1) << i_log2n) - 1'b1);
      offset_r <= (i_mode == RM_PUNCTURE) ? IDX_W'((INDEX_W'(1) << i_log2n) - INDEX_W'(i_e)) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // LANE ADDRESSES
  // ---------------------------------------------------------------------------
  // Row r of triangle column c holds row-major index c + r*T - r(r-1)/2. The
  // D = T(T+1)/2 - E null cells are the last ones in row order, so column c
  // holds min(T - c, r* + [c < c*]) bits, r* being the last row with data and
  // c* the first null column of row r*. On the uplink a cycle covers the rest
  // of the current column and, when that ends before the last lane, the head
  // of the next column, whose lane j reads head_r[j - n] after n lanes of the
  // current one.
  localparam int unsigned NULL_ROWS_MAX = 16;  // D < T <= 128 leaves at most 15 null rows

  logic [LANES-1:0][INDEX_W-1:0] head_r;  // s*T - s(s-1)/2
  logic [INDEX_W-1:0] nulls_r;
  logic [SIDE_W-1:0] last_row_r;  // r*
  logic [SIDE_W-1:0] null_column_r;  // c*
  logic [SIDE_W-1:0] stride_r;  // T - r0
  logic [LANES-1:0][INDEX_W-1:0] first_step;
  logic [LANES-1:0][INDEX_W-1:0] head_shifted;
  logic [LANE_COUNT_W-1:0] first_count;
  logic [LANE_COUNT_W-1:0] second_room;
  logic [LANE_COUNT_W-1:0] lane_count;
  logic [LANE_COUNT_W-1:0] dl_count;
  logic [INDEX_W-1:0] next_step;
  logic second_goes_on;

  function automatic logic [SIDE_W-1:0] column_length(input logic [SIDE_W:0] column,
                                                      input logic [SIDE_W-1:0] side_in,
                                                      input logic [SIDE_W-1:0] last_row,
                                                      input logic [SIDE_W-1:0] null_column);
    logic [SIDE_W:0] rows;
    logic [SIDE_W:0] data_rows;
    rows = (SIDE_W + 1)'(side_in) - column;
    data_rows = (SIDE_W + 1)'(last_row) + (SIDE_W + 1)'(column < (SIDE_W + 1)'(null_column));
    if (column >= (SIDE_W + 1)'(side_in)) begin
      return '0;
    end
    return (rows < data_rows) ? SIDE_W'(rows) : SIDE_W'(data_rows);
  endfunction

  always_ff @(posedge i_clk) begin
    if (state_r == RM_TABLE) begin
      for (int s = 0; s < int'(LANES); s++) begin
        head_r[s] <= INDEX_W'(side_r) * INDEX_W'(s) - INDEX_W'(s * (s - 1) / 2);
      end
      nulls_r <= INDEX_W'((INDEX_W'(side_r) * (INDEX_W'(side_r) + 1'b1)) >> 1) - e_r;
    end
  end

  // Null rows m, the largest with m(m+1)/2 <= D, and p nulls in row r*
  logic [NULL_ROWS_MAX-1:0] full_rows;
  logic [SIDE_W-1:0] null_rows;
  logic [SIDE_W-1:0] partial;

  always_comb begin
    full_rows = '0;
    for (int m = 1; m < int'(NULL_ROWS_MAX); m++) begin
      full_rows[m] = INDEX_W'(m * (m + 1) / 2) <= nulls_r;
    end
    null_rows = SIDE_W'($countones(full_rows));
    partial = SIDE_W'(nulls_r) - SIDE_W'((null_rows * (null_rows + 1'b1)) >> 1);
  end

  logic [SIDE_W-1:0] plan_last_row;
  logic [SIDE_W-1:0] plan_null_column;

  assign plan_last_row = side_r - null_rows - 1'b1;
  assign plan_null_column = null_rows + 1'b1 - partial;

  always_ff @(posedge i_clk) begin
    if (state_r == RM_PLAN) begin
      last_row_r <= plan_last_row;
      null_column_r <= plan_null_column;
    end
  end

  // Lane split of one cycle
  logic [SIDE_W-1:0] first_left_r;  // rows of the current column from r0
  logic [SIDE_W-1:0] second_length_r;  // rows of the next column
  logic [SIDE_W-1:0] third_length;
  logic [SIDE_W-1:0] fourth_length;

  always_comb begin
    third_length = column_length({1'b0, column_r} + 9'd2, side_r, last_row_r, null_column_r);
    fourth_length = column_length({1'b0, column_r} + 9'd3, side_r, last_row_r, null_column_r);
    column_goes_on = first_left_r > SIDE_W'(LANES);
    first_count = column_goes_on ? LANE_COUNT_W'(LANES) : LANE_COUNT_W'(first_left_r);
    second_room = LANE_COUNT_W'(LANES) - first_count;
    second_goes_on = SIDE_W'(second_room) < second_length_r;
    lane_count = first_count + (second_goes_on ? second_room : LANE_COUNT_W'(second_length_r));

    for (int j = 0; j < int'(LANES); j++) begin
      first_step[j] = INDEX_W'(stride_r) * INDEX_W'(j) - INDEX_W'(j * (j - 1) / 2);
    end
    next_step = INDEX_W'(stride_r) * INDEX_W'(LANES) - INDEX_W'(LANES * (LANES - 1) / 2);
    next_cell = cell_r + next_step;

    head_shifted = head_r;
    for (int level = 0; level < $clog2(LANES); level++) begin
      if (first_count[level]) begin
        head_shifted = head_shifted << (INDEX_W * (1 << level));
      end
    end
  end

  always_comb begin
    for (int j = 0; j < int'(LANES); j++) begin
      if (!uplink_r) begin
        lane_index[j] = first_r + INDEX_W'(j);
        lane_valid[j] = lane_index[j] < e_r;
      end else begin
        lane_index[j] = (LANE_COUNT_W'(j) < first_count) ? cell_r + first_step[j] :
            INDEX_W'(column_r + 1'b1) + head_shifted[j];
        lane_valid[j] = LANE_COUNT_W'(j) < lane_count;
      end
    end
    dl_count = ((e_r - first_r) >= INDEX_W'(LANES)) ? LANE_COUNT_W'(LANES) :
        LANE_COUNT_W'(e_r - first_r);
    if (!uplink_r) begin
      run_last = (first_r + INDEX_W'(LANES)) >= e_r;
    end else if (column_goes_on) begin
      run_last = 1'b0;
    end else if (second_goes_on) begin
      run_last = 1'b0;
    end else begin
      run_last = (9'(column_r) + 9'd2) >= 9'(side_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RM_PLAN) begin
      first_r <= '0;
      column_r <= '0;
      cell_r <= '0;
      stride_r <= side_r;
      first_left_r <= column_length('0, side_r, plan_last_row, plan_null_column);
      second_length_r <= column_length(9'd1, side_r, plan_last_row, plan_null_column);
    end else if ((state_r == RM_RUN) && advance) begin
      first_r <= first_r + INDEX_W'(LANES);
      if (column_goes_on) begin
        cell_r <= next_cell;
        stride_r <= stride_r - SIDE_W'(LANES);
        first_left_r <= first_left_r - SIDE_W'(LANES);
      end else if (second_goes_on) begin
        column_r <= column_r + 1'b1;
        cell_r <= INDEX_W'(column_r + 1'b1) + head_r[second_room[LANE_COUNT_W-2:0]];
        stride_r <= side_r - SIDE_W'(second_room);
        first_left_r <= second_length_r - SIDE_W'(second_room);
        second_length_r <= third_length;
      end else begin
        column_r <= column_r + SIDE_W'(2);
        cell_r <= INDEX_W'(column_r) + INDEX_W'(2);
        stride_r <= side_r;
        first_left_r <= third_length;
        second_length_r <= fourth_length;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BUFFER POSITIONS
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][INDEX_W-1:0] b_index_r;
  logic [LANES-1:0] b_mask_r;
  logic [LANE_COUNT_W-1:0] b_count_r;
  logic [LANES-1:0][IDX_W-1:0] c_source_r;
  logic [LANES-1:0] c_mask_r;
  logic [LANE_COUNT_W-1:0] c_count_r;
  logic [LOG2_W-1:0] block_shift;

  assign block_shift = i_log2n - LOG2_W'(SUBBLOCK_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else if (advance) begin
      b_valid_r <= (state_r == RM_RUN);
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int j = 0; j < int'(LANES); j++) begin
        b_index_r[j] <= lane_index[j];
      end
      b_mask_r  <= lane_valid;
      b_count_r <= uplink_r ? lane_count : dl_count;
    end
  end

  // Sub-block interleaver, position n of y reads x at J(n)
  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int j = 0; j < int'(LANES); j++) begin
        logic [IDX_W-1:0] position;
        logic [SUBBLOCK_W-1:0] block;
        logic [IDX_W-1:0] offset;
        position = IDX_W'(b_index_r[j] + INDEX_W'(offset_r)) & index_mask_r;
        block = SUBBLOCK_W'(position >> block_shift);
        offset = position & ~({IDX_W{1'b1}} << block_shift);
        c_source_r[j] <= (IDX_W'(SUBBLOCK_PATTERN[block]) << block_shift) | offset;
      end
      c_mask_r  <= b_mask_r;
      c_count_r <= b_count_r;
    end
  end

  // ---------------------------------------------------------------------------
  // GATHER AND PACK
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] gathered;
  logic pack_valid;
  logic [LANES-1:0] pack_bits;
  logic [LANE_COUNT_W-1:0] pack_count;

  always_comb begin
    for (int j = 0; j < int'(LANES); j++) begin
      gathered[j] = i_x[c_source_r[j]] && c_mask_r[j];
    end
    pack_valid = 1'b0;
    pack_bits  = '0;
    pack_count = '0;
    if (c_valid_r) begin
      pack_valid = 1'b1;
      pack_bits  = gathered;
      pack_count = c_count_r;
    end
  end

  // Bits at and above the fill level are kept at zero, so the tail of the
  // last beat goes out as zeros. That tail also carries the zero that ends a
  // segmented job of odd E. When the blocks fill whole beats, that zero needs
  // a beat of its own, because the write was asked for ceil(E/8) bytes.
  logic [PACK_W-1:0] pack_r;
  logic [FILL_W-1:0] fill_r;
  logic [AXI_DATA_W-1:0] beat_r;
  logic [PACK_W-1:0] pack_sum;
  logic [FILL_W-1:0] fill_sum;

  assign pack_sum = pack_r | (pack_valid ? (PACK_W'(pack_bits) << fill_r) : '0);
  assign fill_sum = fill_r + (pack_valid ? FILL_W'(pack_count) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_r <= '0;
      fill_r <= '0;
      beat_valid_r <= 1'b0;
    end else if (i_job_start) begin
      pack_r <= '0;
      fill_r <= '0;
      beat_valid_r <= 1'b0;
    end else if (advance) begin
      if ((state_r == RM_FLUSH) && ((fill_r != '0) || i_odd_tail)) begin
        beat_valid_r <= 1'b1;
        pack_r <= '0;
        fill_r <= '0;
      end else if (fill_sum >= FILL_W'(AXI_DATA_W)) begin
        beat_valid_r <= 1'b1;
        pack_r <= pack_sum >> AXI_DATA_W;
        fill_r <= fill_sum - FILL_W'(AXI_DATA_W);
      end else begin
        beat_valid_r <= 1'b0;
        pack_r <= pack_sum;
        fill_r <= fill_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      beat_r <= pack_sum[AXI_DATA_W-1:0];
    end
  end

  assign o_wr_data_valid = beat_valid_r;
  assign o_wr_data = beat_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_lanes_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (state_r == RM_RUN) |-> ((lane_valid & (lane_valid + 1'b1)) == '0));

  a_lanes_some :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (state_r == RM_RUN) |-> lane_valid[0]);

  a_column_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (state_r == RM_RUN) && uplink_r |-> (first_left_r != '0));

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rst_n && o_wr_data_valid && !i_wr_data_ready |=> o_wr_data_valid && $stable(
      o_wr_data
  ));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_start |-> (state_r == RM_IDLE));

  a_go_after_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_go |-> (state_r inside {RM_PLAN, RM_WAIT}));

  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) 32'(fill_r) < AXI_DATA_W);
`endif

endmodule
