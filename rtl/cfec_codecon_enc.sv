// Encoder code context with its compacted input-interleaver pattern.
module cfec_codecon_enc
  import cfec_pkg::*;
  import cfec_codecon_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Build
    input  logic                                   i_start,
    input  link_e                                  i_link,
    input  logic    [           K_W-1:0]           i_k,
    input  logic                                   i_row_valid,
    input  logic    [    ROW_ADDR_W-1:0]           i_row,
    input  logic    [         ROW_W-1:0]           i_info_row,
    input  logic                                   i_pc_valid,
    input  pc_set_t                                i_pc,
    output logic                                   o_pattern_busy,
    // Reads
    input  logic                                   i_req_valid,
    output logic                                   o_req_ready,
    input  logic                                   i_req_il,
    input  logic    [ENC_CTX_ADDR_W-1:0]           i_req_addr,
    output logic                                   o_rsp_valid,
    output logic    [         ROW_W-1:0]           o_info_row,
    output logic    [         ROW_W-1:0]           o_pc_row,
    output logic    [  ENC_IL_LANES-1:0][IL_W-1:0] o_il
);

  localparam int unsigned LANES = ENC_IL_LANES;
  localparam int unsigned IL_LANE_W = $clog2(LANES);
  localparam int unsigned IL_GROUPS = (K_MAX_DL + LANES - 1) / LANES;
  localparam int unsigned IL_GROUP_W = $clog2(IL_GROUPS);
  localparam int unsigned POS_W = $clog2(K_MAX_DL + 1);

  // ---------------------------------------------------------------------------
  // BITMAP ROWS AND PARITY-CHECK SET
  // ---------------------------------------------------------------------------
  logic [ROW_W-1:0] info_r[ROWS];
  pc_set_t pc_r;

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      info_r[i_row] <= i_info_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pc_valid) begin
      pc_r <= i_pc;
    end
  end

  // ---------------------------------------------------------------------------
  // PATTERN SCAN
  // ---------------------------------------------------------------------------
  // The 164-entry table is read 16 entries a cycle. Pi(k) for a block of K bits is the k-th entry
  // not below 164 - K, less that offset, so the kept entries are packed in table order.
  logic scan_active_r;
  logic [IL_GROUP_W-1:0] scan_group_r;
  logic [IL_W-1:0] offset_r;
  logic scan_last;

  assign scan_last = (scan_group_r == IL_GROUP_W'(IL_GROUPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_active_r <= 1'b0;
      scan_group_r  <= '0;
    end else if (i_start) begin
      scan_active_r <= (i_link == LINK_DL);
      scan_group_r  <= '0;
    end else if (scan_active_r) begin
      scan_active_r <= !scan_last;
      scan_group_r  <= scan_group_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      offset_r <= IL_W'(K_MAX_DL - 32'(i_k));
    end
  end

  // Table entries of the group, kept or not
  logic keep_valid_r;
  logic [LANES-1:0] keep_r;
  logic [LANES-1:0][IL_W-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_valid_r <= 1'b0;
    end else begin
      keep_valid_r <= scan_active_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      int unsigned position;
      logic present;
      logic [IL_W-1:0] entry;
      position = 32'(scan_group_r) * LANES + 32'(lane);
      present  = position < K_MAX_DL;
      if (!present) position = 0;
      entry = cfec_codecon_tables_pkg::INPUT_INTERLEAVER[position];
      keep_r[lane]  <= present && (entry >= offset_r);
      value_r[lane] <= entry - offset_r;
    end
  end

  // Rank of each kept entry among the kept entries of its group
  logic rank_valid_r;
  logic [LANES-1:0] rank_keep_r;
  logic [LANES-1:0][IL_W-1:0] rank_value_r;
  logic [LANES-1:0][IL_LANE_W:0] rank_r;
  logic [IL_LANE_W:0] rank_count_r;
  logic [LANES-1:0][IL_LANE_W:0] rank;
  logic [IL_LANE_W:0] rank_count;

  always_comb begin
    rank_count = '0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      rank[lane] = rank_count;
      rank_count = rank_count + (IL_LANE_W + 1)'(keep_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_valid_r <= 1'b0;
    end else begin
      rank_valid_r <= keep_valid_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    rank_keep_r  <= keep_r;
    rank_value_r <= value_r;
    rank_r       <= rank;
    rank_count_r <= rank_count;
  end

  // Kept entries packed to the low lanes
  logic pack_valid_r;
  logic [IL_LANE_W:0] pack_count_r;
  logic [LANES-1:0][IL_W-1:0] pack_r;
  logic [LANES-1:0][IL_W-1:0] packed_values;

  always_comb begin
    for (int slot = 0; slot < int'(LANES); slot++) begin
      packed_values[slot] = '0;
      for (int lane = slot; lane < int'(LANES); lane++) begin
        if (rank_keep_r[lane] && (rank_r[lane] == (IL_LANE_W + 1)'(slot))) begin
          packed_values[slot] = rank_value_r[lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pack_valid_r <= 1'b0;
    end else begin
      pack_valid_r <= rank_valid_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    pack_r <= packed_values;
    pack_count_r <= rank_count_r;
  end

  // ---------------------------------------------------------------------------
  // PATTERN STORE
  // ---------------------------------------------------------------------------
  // Packed entries are rotated to the fill position, so each lane writes the group that holds
  // the fill point or the one after it.
  logic [POS_W-1:0] fill_r;
  logic [IL_LANE_W-1:0] fill_lane;
  logic [IL_GROUP_W-1:0] fill_group;
  logic [LANES-1:0][IL_W-1:0] rotated;
  logic [LANES-1:0][IL_W-1:0] il_r[IL_GROUPS];

  assign fill_lane  = fill_r[IL_LANE_W-1:0];
  assign fill_group = IL_GROUP_W'(fill_r >> IL_LANE_W);

  always_comb begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      rotated[lane] = pack_r[IL_LANE_W'(lane)-fill_lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (i_start) begin
      fill_r <= '0;
    end else if (pack_valid_r) begin
      fill_r <= fill_r + POS_W'(pack_count_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pack_valid_r) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        logic [ IL_LANE_W-1:0] distance;
        logic [IL_GROUP_W-1:0] group;
        distance = IL_LANE_W'(lane) - fill_lane;
        group = (IL_LANE_W'(lane) >= fill_lane) ? fill_group : fill_group + 1'b1;
        if (((IL_LANE_W + 1)'(distance) < pack_count_r) && (32'(group) < IL_GROUPS)) begin
          il_r[group][lane] <= rotated[lane];
        end
      end
    end
  end

  assign o_pattern_busy = scan_active_r || keep_valid_r || rank_valid_r || pack_valid_r;

  // ---------------------------------------------------------------------------
  // READ PORT
  // ---------------------------------------------------------------------------
  logic rsp_valid_r;
  logic [ROW_ADDR_W-1:0] read_row;
  logic [IL_GROUP_W-1:0] read_group;

  assign o_req_ready = i_rst_n;
  assign read_row = ROW_ADDR_W'(i_req_addr);
  assign read_group = (32'(i_req_addr) < IL_GROUPS) ? IL_GROUP_W'(i_req_addr) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      o_info_row <= i_req_il ? '0 : info_r[read_row];
      o_pc_row   <= i_req_il ? '0 : pc_row_bits(pc_r, read_row);
      o_il       <= il_r[read_group];
    end
  end

  assign o_rsp_valid = rsp_valid_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_downlink_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_start && (i_link == LINK_DL) |-> (32'(i_k) <= K_MAX_DL));

  a_fill_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) 32'(fill_r) <= K_MAX_DL);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_req_valid |-> (i_req_il ? (32'(i_req_addr) < IL_GROUPS) : (32'(i_req_addr) < ROWS)));

  a_no_read_while_building :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_req_valid |-> !o_pattern_busy && !i_row_valid);
`endif

endmodule
