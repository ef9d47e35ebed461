// Lazy copy of the LLR stage memory at L = 4 for the prover.
module cfec_llr_mem_formal
  import cfec_pkg::*;
#(
    parameter int unsigned L = 4
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_init,
    // reads
    input logic                 i_issue_valid,
    input logic [   LOG2_W-1:0] i_issue_stage,
    input logic [          3:0] i_issue_row,
    input logic                 i_issue_src_macro,
    // writes
    input logic                 i_wr_valid,
    input logic [   LOG2_W-1:0] i_wr_stage,
    input logic [          3:0] i_wr_row,
    input logic                 i_wr_macro,
    input llr_t                 i_wr_llr         [L][PE_PER_PATH],
    input logic [        L-1:0] i_wr_mask,
    // survivor updates
    input logic                 i_upd_valid,
    input logic [$clog2(L)-1:0] i_upd_parent     [L],
    input logic [        L-1:0] i_upd_live,
    // stage whose LLRs are read back
    input logic [   LOG2_W-1:0] i_track_stage
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned STAGES = LOG2_N_MAX;
  localparam int unsigned FLOP_STAGES = 7;
  localparam int unsigned ONE_ROW_STAGES = 6;  // stages 1 to 5 fit one row of LANES LLRs
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned COUNT_W = $clog2(L + 1);

  typedef logic [PATH_W-1:0] path_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // RESET AT START
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  logic checking;
  assign checking = started_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // DEVICE UNDER PROOF
  // ---------------------------------------------------------------------------
  logic [LOG2_W-1:0] track_stage_r;
  llr_t              rd_a          [L][LANES];
  llr_t              rd_b          [L][LANES];

  // The read select is combinational on the stage, so one stage held for the whole run
  // checks every stored LLR of that stage at every cycle.
  cfec_llr_mem #(
      .L(L)
  ) u_mem (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init           (i_init),
      .i_issue_valid    (i_issue_valid),
      .i_issue_stage    (i_issue_stage),
      .i_issue_row      (i_issue_row),
      .i_issue_src_macro(i_issue_src_macro),
      .i_exec_stage     (track_stage_r),
      .o_rd_a           (rd_a),
      .o_rd_b           (rd_b),
      .i_wr_valid       (i_wr_valid),
      .i_wr_stage       (i_wr_stage),
      .i_wr_row         (i_wr_row),
      .i_wr_macro       (i_wr_macro),
      .i_wr_llr         (i_wr_llr),
      .i_wr_mask        (i_wr_mask),
      .i_upd_valid      (i_upd_valid),
      .i_upd_parent     (i_upd_parent),
      .i_upd_live       (i_upd_live)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_stage_r <= i_track_stage;
    end
  end

  // ---------------------------------------------------------------------------
  // LIVE PATHS
  // ---------------------------------------------------------------------------
  logic [L-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      live_r <= L'(1);
    end else if (i_upd_valid) begin
      live_r <= i_upd_live;
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT CONTRACT
  // ---------------------------------------------------------------------------
  logic issue_macro;
  logic write_macro;
  logic parents_live;

  assign issue_macro = i_issue_valid && i_issue_src_macro;
  assign write_macro = i_wr_valid && i_wr_macro;

  always_comb begin
    parents_live = 1'b1;
    for (int path = 0; path < L; path++) begin
      if (i_upd_live[path] && !live_r[i_upd_parent[path]]) parents_live = 1'b0;
    end
  end

  reset_first_m :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Stage 0 is never stored, and the macros hold stages 7 to 9.
  write_stage_m :
  assume property (@(posedge i_clk) !i_wr_valid ||
      ((i_wr_stage != '0) && (i_wr_stage < LOG2_W'(STAGES)) &&
       (i_wr_macro == (i_wr_stage >= LOG2_W'(FLOP_STAGES)))));

  issue_stage_m :
  assume property (@(posedge i_clk) !issue_macro ||
      ((i_issue_stage >= LOG2_W'(FLOP_STAGES)) && (i_issue_stage < LOG2_W'(STAGES))));

  // Every live path rewrites the stage in the same step.
  write_mask_live_m :
  assume property (@(posedge i_clk) !i_wr_valid || (i_wr_mask == live_r));

  update_apart_m :
  assume property (@(posedge i_clk) !i_upd_valid || (!issue_macro && !write_macro));

  macro_one_port_m :
  assume property (@(posedge i_clk) !(issue_macro && write_macro));

  // Survivors descend from live paths.
  parents_live_m :
  assume property (@(posedge i_clk) !i_upd_valid || parents_live);

  // A stage of one row, read back for the whole run
  track_stage_m :
  assume property (@(posedge i_clk) !checking ||
      ((track_stage_r != '0) && (track_stage_r < LOG2_W'(ONE_ROW_STAGES))));

  // ---------------------------------------------------------------------------
  // LLRS OF EACH PATH AT THE TRACKED STAGE
  // ---------------------------------------------------------------------------
  // Writes go first and the survivor update then copies, as in the unit.
  llr_t shadow_r                                                 [L][LANES];
  llr_t shadow_written                                           [L][LANES];
  logic track_write;
  logic written_r;  // every live path holds the stage since init

  assign track_write = i_wr_valid && (i_wr_stage == track_stage_r);

  always_comb begin
    shadow_written = shadow_r;
    if (track_write) begin
      for (int path = 0; path < L; path++) begin
        if (i_wr_mask[path]) shadow_written[path] = i_wr_llr[path];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd_valid && !i_init) begin
      for (int path = 0; path < L; path++) begin
        shadow_r[path] <= shadow_written[i_upd_parent[path]];
      end
    end else begin
      shadow_r <= shadow_written;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      written_r <= 1'b0;
    end else if (track_write) begin
      written_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RESTART
  // ---------------------------------------------------------------------------
  // An init may follow a stop in mid-decode, with paths forked and banks shared.
  logic restarted_r;
  logic shared_any;  // a live path names another path's bank at some stage

  always_ff @(posedge i_clk) begin
    restarted_r <= i_rst_n && i_init;
  end

  always_comb begin
    shared_any = 1'b0;
    for (int path = 0; path < L; path++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (live_r[path] && (u_mem.ptr_r[path][stage] != path_t'(path))) shared_any = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY TERMS
  // ---------------------------------------------------------------------------
  logic         live_ok;
  logic         counts_ok;
  logic         fresh_ok;
  logic [L-1:0] write_owned;
  logic [L-1:0] read_ok;

  always_comb begin
    live_ok   = (u_mem.live_r == live_r);

    counts_ok = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int bank = 0; bank < L; bank++) begin
        count_t holders;
        holders = '0;
        for (int path = 0; path < L; path++) begin
          if (u_mem.live_r[path] && (u_mem.ptr_r[path][stage] == path_t'(bank))) begin
            holders = holders + 1'b1;
          end
        end
        if (u_mem.count_r[stage][bank] != holders) counts_ok = 1'b0;
      end
    end

    // one live path in slot 0, every path on its own bank
    fresh_ok = (u_mem.live_r == L'(1));
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int path = 0; path < L; path++) begin
        if (u_mem.ptr_r[path][stage] != path_t'(path)) fresh_ok = 1'b0;
        if (u_mem.count_r[stage][path] != count_t'(path == 0)) fresh_ok = 1'b0;
      end
    end

    // A written bank is named at that stage only by live paths that write in the same step.
    for (int bank = 0; bank < L; bank++) begin
      write_owned[bank] = 1'b1;
      if (i_wr_valid && i_wr_mask[bank]) begin
        for (int path = 0; path < L; path++) begin
          if (u_mem.live_r[path] && !i_wr_mask[path] &&
              (u_mem.ptr_r[path][i_wr_stage] == path_t'(bank))) begin
            write_owned[bank] = 1'b0;
          end
        end
      end
    end

    // The lanes of a bank are alike, so the first and last lane of each half stand for the rest.
    // Lanes past the half read as zero.
    for (int path = 0; path < L; path++) begin
      read_ok[path] = 1'b1;
      for (int stage = 1; stage < ONE_ROW_STAGES; stage++) begin
        int half;
        half = 1 << (stage - 1);
        if (track_stage_r == LOG2_W'(stage)) begin
          if ((rd_a[path][0] != shadow_r[path][0]) || (rd_b[path][0] != shadow_r[path][half]) ||
              (rd_a[path][half-1] != shadow_r[path][half-1]) ||
              (rd_b[path][half-1] != shadow_r[path][2*half-1]) || (rd_a[path][half] != '0) ||
              (rd_b[path][LANES-1] != '0)) begin
            read_ok[path] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  live_matches_a :
  assert property (@(posedge i_clk) !checking || live_ok);

  count_matches_pointers_a :
  assert property (@(posedge i_clk) !checking || counts_ok);

  write_owned_a :
  assert property (@(posedge i_clk) !checking || (&write_owned));

  restart_fresh_a :
  assert property (@(posedge i_clk) !checking || !restarted_r || fresh_ok);

  // Every live path reads back the LLRs its own line of paths wrote.
  read_own_llrs_a :
  assert property (@(posedge i_clk) !checking || !written_r || (&(read_ok | ~live_r)));

  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  logic [L-1:0] borrowed;  // live path reading another path's bank

  always_comb begin
    for (int path = 0; path < L; path++) begin
      borrowed[path] = live_r[path] && (u_mem.ptr_r[path][track_stage_r] != path_t'(path));
    end
  end

  shared_read_c :
  cover property (@(posedge i_clk) checking && written_r && (borrowed != '0) && (&live_r));

  write_with_update_c :
  cover property (@(posedge i_clk) checking && written_r && track_write && i_upd_valid &&
      (borrowed != '0));

endmodule
