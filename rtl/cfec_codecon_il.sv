// Downlink input-interleaver pattern for one K.
module cfec_codecon_il
  import cfec_pkg::*;
  import cfec_codecon_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    // Only the link and K set the pattern.
    // verilator lint_off UNUSEDSIGNAL
    input  code_t                            i_code,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             o_write_valid,
    output logic  [      IL_W-1:0]           o_write_base,
    output logic  [IL_COUNT_W-1:0]           o_write_count,
    output logic  [  IL_LANES-1:0][IL_W-1:0] o_write_data,
    output logic                             o_done
);

  localparam int unsigned ENTRY_W = $clog2(IL_GROUPS * IL_LANES);

  // ---------------------------------------------------------------------------
  // TABLE WALK
  // ---------------------------------------------------------------------------
  logic active_r;
  logic [ENTRY_W-1:0] entry_r;
  logic [IL_W-1:0] skip_r;  // K_IL_max - K
  logic entry_last;

  assign entry_last = (entry_r == ENTRY_W'((IL_GROUPS - 1) * IL_LANES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= (i_code.link == LINK_DL);
    end else if (active_r && entry_last) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else if (i_start) begin
      entry_r <= '0;
    end else if (active_r) begin
      entry_r <= entry_r + ENTRY_W'(IL_LANES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      skip_r <= IL_W'(K_MAX_DL) - IL_W'(i_code.k);
    end
  end

  // ---------------------------------------------------------------------------
  // KEPT ENTRIES
  // ---------------------------------------------------------------------------
  logic read_valid_r;
  logic read_last_r;
  logic [IL_LANES-1:0] keep_r;
  logic [IL_LANES-1:0][IL_W-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active_r) begin
      read_last_r <= entry_last;
      for (int lane = 0; lane < IL_LANES; lane++) begin
        if (int'(entry_r) + lane < K_MAX_DL) begin
          keep_r[lane]  <= cfec_codecon_tables_pkg::INPUT_INTERLEAVER[int'(entry_r)+lane] >= skip_r;
          value_r[lane] <= cfec_codecon_tables_pkg::INPUT_INTERLEAVER[int'(entry_r)+lane] - skip_r;
        end else begin
          keep_r[lane]  <= 1'b0;
          value_r[lane] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMPACTION
  // ---------------------------------------------------------------------------
  logic [IL_LANES-1:0][IL_W-1:0] packed_value;
  logic [IL_COUNT_W-1:0] kept;

  always_comb begin
    packed_value = '0;
    kept = '0;
    for (int lane = 0; lane < IL_LANES; lane++) begin
      if (keep_r[lane]) begin
        packed_value[kept[IL_COUNT_W-2:0]] = value_r[lane];
        kept = kept + 1'b1;
      end
    end
  end

  logic [IL_W-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_start) begin
      written_r <= '0;
    end else if (read_valid_r) begin
      written_r <= written_r + IL_W'(kept);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_valid <= 1'b0;
      o_done <= 1'b0;
    end else begin
      o_write_valid <= read_valid_r;
      o_done <= (i_start && (i_code.link != LINK_DL)) || (read_valid_r && read_last_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      o_write_base  <= written_r;
      o_write_count <= kept;
      o_write_data  <= packed_value;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r && !read_valid_r);

  a_downlink_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && (i_code.link == LINK_DL) |-> (i_code.k <= K_W'(K_MAX_DL)));

  // The pattern holds exactly K entries once the table is walked.
  a_pattern_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done && o_write_valid |-> (o_write_base + IL_W'(o_write_count)) ==
      (IL_W'(K_MAX_DL) - skip_r));
`endif

endmodule
