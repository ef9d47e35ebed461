// Per-path LLR stage memory with lazy copy through stage pointers and reference counts.
module cfec_llr_mem
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // READ ISSUE
    input logic              i_issue_valid,
    input logic [LOG2_W-1:0] i_issue_stage,
    input logic [       3:0] i_issue_row,
    input logic              i_issue_src_macro,

    // READ DATA, ONE CYCLE LATER
    input  logic [LOG2_W-1:0] i_exec_stage,
    output llr_t              o_rd_a      [L][PE_PER_PATH],
    output llr_t              o_rd_b      [L][PE_PER_PATH],

    // WRITE
    input logic              i_wr_valid,
    input logic [LOG2_W-1:0] i_wr_stage,
    input logic [       3:0] i_wr_row,
    input logic              i_wr_macro,
    input llr_t              i_wr_llr  [L][PE_PER_PATH],
    input logic [     L-1:0] i_wr_mask,

    // SURVIVOR UPDATE
    input logic                 i_upd_valid,
    input logic [$clog2(L)-1:0] i_upd_parent[L],
    input logic [        L-1:0] i_upd_live
);

  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned STAGES = LOG2_N_MAX;  // stages 0 to 9 stored per path
  localparam int unsigned FLOP_STAGES = 7;  // stages under 128 entries
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = LANES * LLR_W;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned COUNT_W = $clog2(L + 1);
  localparam int unsigned STAGE_W = LOG2_W;

  typedef logic [PATH_W-1:0] path_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MACRO_WIDTH-1:0] row_t;

  // Rows of a stage in each half macro: stage 9 at 0-7, stage 8 at 8-11, stage 7 at 12-13
  function automatic logic [MACRO_ADDR_W-1:0] macro_base(input logic [STAGE_W-1:0] stage);
    unique case (stage)
      STAGE_W'(9): macro_base = MACRO_ADDR_W'(0);
      STAGE_W'(8): macro_base = MACRO_ADDR_W'(8);
      default:     macro_base = MACRO_ADDR_W'(12);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // POINTERS, LIVE PATHS AND REFERENCE COUNTS
  // ---------------------------------------------------------------------------
  path_t          ptr_r      [     L][STAGES];
  path_t          ptr_nxt    [     L][STAGES];
  logic   [L-1:0] live_r;
  logic   [L-1:0] live_nxt;
  count_t         count_r    [STAGES][     L];
  count_t         count_nxt  [STAGES][     L];

  path_t          ptr_written[     L][STAGES];
  path_t          ptr_upd    [     L][STAGES];
  logic   [L-1:0] live_upd;
  count_t         count_upd  [STAGES][     L];

  // A leaf update can meet the write of the leaf's own stage, which is applied first.
  always_comb begin
    ptr_written = ptr_r;
    if (i_wr_valid) begin
      for (int path = 0; path < L; path++) begin
        if (i_wr_mask[path]) begin
          ptr_written[path][i_wr_stage] = path_t'(path);
        end
      end
    end
  end

  // pointer update
  always_comb begin
    ptr_upd  = ptr_written;
    live_upd = live_r;
    if (i_upd_valid) begin
      live_upd = i_upd_live;
      for (int path = 0; path < L; path++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          ptr_upd[path][stage] = ptr_written[i_upd_parent[path]][stage];
        end
      end
    end

    // reference counts
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int bank = 0; bank < L; bank++) begin
        count_upd[stage][bank] = '0;
        for (int path = 0; path < L; path++) begin
          if (live_upd[path] && (ptr_upd[path][stage] == path_t'(bank))) begin
            count_upd[stage][bank] = count_upd[stage][bank] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= L'(1);
      for (int path = 0; path < L; path++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          ptr_r[path][stage] <= path_t'(path);
        end
      end
      for (int stage = 0; stage < STAGES; stage++) begin
        for (int bank = 0; bank < L; bank++) begin
          count_r[stage][bank] <= count_t'(bank == 0);
        end
      end
    end else begin
      live_r  <= live_nxt;
      ptr_r   <= ptr_nxt;
      count_r <= count_nxt;
    end
  end

  // The counts of a start are constants, which keeps the start off the count adders.
  always_comb begin
    ptr_nxt   = ptr_upd;
    live_nxt  = live_upd;
    count_nxt = count_upd;
    if (i_init) begin
      live_nxt = L'(1);
      for (int stage = 0; stage < STAGES; stage++) begin
        for (int path = 0; path < L; path++) begin
          ptr_nxt[path][stage]   = path_t'(path);
          count_nxt[stage][path] = count_t'(path == 0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FLOP STAGES
  // ---------------------------------------------------------------------------
  llr_t flop_a[FLOP_STAGES][L][LANES];
  llr_t flop_b[FLOP_STAGES][L][LANES];

  // Stage 0 is not stored, as the leaf takes its LLRs from the array output.
  always_comb begin
    for (int bank = 0; bank < L; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        flop_a[0][bank][lane] = '0;
        flop_b[0][bank][lane] = '0;
      end
    end
  end

  for (genvar stage = 1; stage < FLOP_STAGES; stage++) begin : g_flop_stage
    localparam int unsigned SIZE = 1 << stage;

    for (genvar bank = 0; bank < L; bank++) begin : g_bank
      llr_t vec_r[SIZE];

      always_ff @(posedge i_clk) begin
        if (i_wr_valid && !i_wr_macro && (i_wr_stage == STAGE_W'(stage)) && i_wr_mask[bank]) begin
          for (int index = 0; index < SIZE; index++) begin
            if ((SIZE <= LANES) || (index / LANES == int'(i_wr_row))) begin
              vec_r[index] <= i_wr_llr[bank][index%LANES];
            end
          end
        end
      end

      // pair halves of the vector
      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          flop_a[stage][bank][lane] = '0;
          flop_b[stage][bank][lane] = '0;
        end
        for (int lane = 0; lane < SIZE / 2; lane++) begin
          flop_a[stage][bank][lane] = vec_r[lane];
          flop_b[stage][bank][lane] = vec_r[lane+SIZE/2];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MACRO STAGES
  // ---------------------------------------------------------------------------
  // Each bank has one macro for the lower half of every vector and one for the upper.
  logic [MACRO_ADDR_W-1:0] rd_addr;
  logic [MACRO_ADDR_W-1:0] wr_addr;
  logic                    wr_upper;
  logic [             2:0] wr_half_shift;
  logic [             3:0] wr_row_mask;
  row_t                    macro_rd      [L][2];

  always_comb begin
    wr_half_shift = 3'(i_wr_stage - STAGE_W'(6));
    wr_row_mask   = 4'((5'd1 << wr_half_shift) - 5'd1);
    wr_upper      = ((i_wr_row & ~wr_row_mask) != '0);
    wr_addr       = macro_base(i_wr_stage) + MACRO_ADDR_W'(i_wr_row & wr_row_mask);
    rd_addr       = macro_base(i_issue_stage) + MACRO_ADDR_W'(i_issue_row);
  end

  logic [L-1:0] issue_referenced;

  always_comb begin
    issue_referenced = '0;
    for (int stage = FLOP_STAGES; stage < STAGES; stage++) begin
      if (i_issue_stage == STAGE_W'(stage)) begin
        for (int bank = 0; bank < L; bank++) begin
          issue_referenced[bank] = (count_r[stage][bank] != '0);
        end
      end
    end
  end

  for (genvar bank = 0; bank < L; bank++) begin : g_macro_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      logic rd_en;
      logic wr_en;
      row_t wr_row;

      // Banks that no live path names at this stage are not read.
      assign rd_en = i_issue_valid && i_issue_src_macro && issue_referenced[bank];
      assign wr_en = i_wr_valid && i_wr_macro && i_wr_mask[bank] && (wr_upper == half[0]);

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          wr_row[lane*LLR_W+:LLR_W] = i_wr_llr[bank][lane];
        end
      end

      cfec_ram_1p #(
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (rd_en || wr_en),
          .i_we   (wr_en),
          .i_addr (wr_en ? wr_addr : rd_addr),
          .i_wdata(wr_row),
          .o_rdata(macro_rd[bank][half])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // READ SELECT
  // ---------------------------------------------------------------------------
  llr_t bank_a[L][LANES];
  llr_t bank_b[L][LANES];

  always_comb begin
    for (int bank = 0; bank < L; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_exec_stage >= STAGE_W'(FLOP_STAGES)) begin
          bank_a[bank][lane] = macro_rd[bank][0][lane*LLR_W+:LLR_W];
          bank_b[bank][lane] = macro_rd[bank][1][lane*LLR_W+:LLR_W];
        end else begin
          bank_a[bank][lane] = flop_a[i_exec_stage[2:0]][bank][lane];
          bank_b[bank][lane] = flop_b[i_exec_stage[2:0]][bank][lane];
        end
      end
    end

    for (int path = 0; path < L; path++) begin
      path_t bank_sel;
      bank_sel = '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (i_exec_stage == STAGE_W'(stage)) begin
          bank_sel = ptr_r[path][stage];
        end
      end
      o_rd_a[path] = bank_a[bank_sel];
      o_rd_b[path] = bank_b[bank_sel];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // Every live path that names a row being written rewrites it in the same step,
  // checked against the reference count of the row.
  for (genvar bank = 0; bank < L; bank++) begin : g_write_check
    count_t writers;

    always_comb begin
      writers = '0;
      for (int path = 0; path < L; path++) begin
        if (live_r[path] && i_wr_mask[path] && (ptr_r[path][i_wr_stage] == path_t'(bank))) begin
          writers = writers + 1'b1;
        end
      end
    end

    own_bank_write_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_wr_valid && i_wr_mask[bank]) |-> (count_r[i_wr_stage][bank] == writers));
  end

  // counts match the pointers of the live paths
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_count_check
    for (genvar bank = 0; bank < L; bank++) begin : g_bank
      count_t holders;

      always_comb begin
        holders = '0;
        for (int path = 0; path < L; path++) begin
          if (live_r[path] && (ptr_r[path][stage] == path_t'(bank))) begin
            holders = holders + 1'b1;
          end
        end
      end

      count_matches_pointers_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) count_r[stage][bank] == holders);
    end
  end

  // a live path reads only a bank that the counts enabled
  for (genvar path = 0; path < L; path++) begin : g_read_check
    read_enabled_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_issue_valid && i_issue_src_macro && live_r[path]) |->
        (count_r[i_issue_stage][ptr_r[path][i_issue_stage]] != '0));
  end

  // a start, also one after a stop in mid-decode, finds every path on its own bank
  logic fresh;

  always_comb begin
    fresh = (live_r == L'(1));
    for (int path = 0; path < L; path++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (ptr_r[path][stage] != path_t'(path)) fresh = 1'b0;
      end
    end
  end

  init_fresh_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_init |=> fresh);

  write_mask_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_wr_valid |-> (i_wr_mask == live_r));

  // counts are settled before a macro read uses them
  update_not_in_read_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_upd_valid |-> !(i_issue_valid && i_issue_src_macro) && !(i_wr_valid && i_wr_macro));

  macro_one_port_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_wr_valid && i_wr_macro) |-> !(i_issue_valid && i_issue_src_macro));

  macro_stage_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_wr_valid && i_wr_macro) |-> (i_wr_stage >= STAGE_W'(FLOP_STAGES)) &&
      (i_wr_stage < STAGE_W'(STAGES)));
`endif

endmodule
