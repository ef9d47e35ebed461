// Random bench of the lazy-copy and row pointer properties of the path memories.
module tb;
  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int unsigned L = 4;
  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned LOG2N = 8;
  localparam int CYCLES = 200000;
  localparam int RUN_CYCLES = 1500;  // a reset picks a new tracked stage and read address
  localparam int MIN_CHECKS = 2000;

  typedef logic [PATH_W-1:0] path_t;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND ERRORS
  // ---------------------------------------------------------------------------
  logic clk = 1'b1;  // inputs are driven on the falling edge before the first rising one
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Survivors of a random update, each descending from a live path
  task automatic pick_survivors(input logic [L-1:0] live, output logic [L-1:0] next_live,
                                output path_t parent[L]);
    path_t alive[$];
    for (int path = 0; path < L; path++) begin
      if (live[path]) alive.push_back(path_t'(path));
    end
    next_live = '0;
    for (int path = 0; path < L; path++) begin
      parent[path] = path_t'($urandom_range(0, L - 1));
      if (alive.size() != 0) begin
        next_live[path] = chance(65);
        parent[path] = alive[$urandom_range(0, alive.size()-1)];
      end
    end
    if ((alive.size() != 0) && (next_live == '0)) next_live[$urandom_range(0, L-1)] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // LLR MEMORY
  // ---------------------------------------------------------------------------
  logic               llr_init;
  logic               issue_valid;
  logic  [LOG2_W-1:0] issue_stage;
  logic  [       3:0] issue_row;
  logic               issue_src_macro;
  logic               wr_valid;
  logic  [LOG2_W-1:0] wr_stage;
  logic  [       3:0] wr_row;
  logic               wr_macro;
  llr_t               wr_llr          [L] [LANES];
  logic  [     L-1:0] wr_mask;
  logic               llr_upd_valid;
  path_t              llr_upd_parent  [L];
  logic  [     L-1:0] llr_upd_live;
  logic  [LOG2_W-1:0] track_stage;

  cfec_llr_mem_formal #(
      .L(L)
  ) u_llr (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init           (llr_init),
      .i_issue_valid    (issue_valid),
      .i_issue_stage    (issue_stage),
      .i_issue_row      (issue_row),
      .i_issue_src_macro(issue_src_macro),
      .i_wr_valid       (wr_valid),
      .i_wr_stage       (wr_stage),
      .i_wr_row         (wr_row),
      .i_wr_macro       (wr_macro),
      .i_wr_llr         (wr_llr),
      .i_wr_mask        (wr_mask),
      .i_upd_valid      (llr_upd_valid),
      .i_upd_parent     (llr_upd_parent),
      .i_upd_live       (llr_upd_live),
      .i_track_stage    (track_stage)
  );

  // Rows of a macro stage: stage 9 has eight, stage 8 four and stage 7 two
  function automatic logic [3:0] macro_rows(input logic [LOG2_W-1:0] stage);
    return 4'(1 << (stage - 6));
  endfunction

  // With +stops both memories see stops. Without it the draws are those of the bench before them.
  bit stops = $test$plusargs("stops");

  // A stop lets the step in flight write and the leaf in flight update, keeps the memory quiet
  // for a while and then restarts the decode with an init, as the core does.
  int llr_quiet = 0;  // cycles left before the restart of a stopped decode
  int llr_stops = 0;
  int llr_forked_stops = 0;  // stops with several live paths or a shared bank
  bit llr_stopping = 1'b0;

  always @(negedge clk) begin
    logic [L-1:0] live;
    bit           drain;
    live = u_llr.live_r;
    drain = 1'b0;
    llr_init = rst_n && chance(1);
    llr_upd_valid = rst_n && chance(15);
    if (llr_stopping) begin
      llr_init = 1'b0;
      drain = (llr_quiet > 8);
      if (llr_quiet == 0) begin
        llr_init = rst_n;
        llr_stopping = 1'b0;
      end else begin
        llr_quiet--;
        llr_upd_valid = drain && llr_upd_valid;
      end
    end else if (stops && rst_n && !llr_init && chance(1)) begin
      llr_stopping = 1'b1;
      llr_quiet = 8 + $urandom_range(2, 12);
      llr_stops++;
      if (($countones(live) > 1) || u_llr.shared_any) llr_forked_stops++;
    end
    pick_survivors(live, llr_upd_live, llr_upd_parent);

    wr_valid = chance(50);
    wr_stage = LOG2_W'($urandom_range(1, LOG2_N_MAX - 1));
    if (chance(50)) wr_stage = u_llr.track_stage_r;
    wr_macro = (wr_stage >= LOG2_W'(7));
    wr_row   = 4'($urandom_range(0, 15));
    if (wr_macro) wr_row = 4'($urandom_range(0, 2 * macro_rows(wr_stage) - 1));
    if (wr_stage == LOG2_W'(6)) wr_row = 4'($urandom_range(0, 1));
    wr_mask = live;
    for (int path = 0; path < L; path++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        wr_llr[path][lane] = llr_t'($urandom);
      end
    end

    issue_valid = chance(40);
    issue_src_macro = chance(50);
    issue_stage = LOG2_W'($urandom_range(1, 6));
    issue_row = 4'($urandom_range(0, 1));
    if (issue_src_macro) begin
      issue_stage = LOG2_W'($urandom_range(7, 9));
      issue_row   = 4'($urandom_range(0, macro_rows(issue_stage) - 1));
    end

    // macro port and survivor update apart, nothing during reset
    if (llr_upd_valid && wr_valid && wr_macro) wr_valid = 1'b0;
    if (!rst_n) begin
      wr_valid = 1'b0;
      issue_valid = 1'b0;
    end
    if ((llr_upd_valid || (wr_valid && wr_macro)) && issue_src_macro) issue_valid = 1'b0;
    if (llr_stopping && !drain) begin
      wr_valid = 1'b0;
      issue_valid = 1'b0;
    end
    track_stage = LOG2_W'($urandom_range(1, 5));
  end

  // ---------------------------------------------------------------------------
  // DECISION MEMORY
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    DM_IDLE,
    DM_RUN,
    DM_END,
    DM_STOP
  } dm_state_e;

  logic dm_init;
  logic [DM_SLOT_W-1:0] dm_slot;
  logic dm_upd_valid;
  path_t dm_upd_parent[L];
  leaf_bits_t dm_upd_beta[L];
  logic [L-1:0] dm_upd_live;
  logic [IDX_W-1:0] dm_upd_first;
  logic [LOG2_W-1:0] dm_upd_log2size;
  logic dm_upd_last;
  leaf_type_e dm_upd_kind;
  logic dm_capture;
  logic [DM_SLOT_W-1:0] rd_slot;
  logic [SLOT_W-1:0] rd_path;
  logic [3:0] rd_row;
  logic [L-1:0] token;

  dm_state_e dm_state = DM_IDLE;
  int dm_next = 0;  // first index of the next leaf
  int dm_size = 256;
  bit dm_row_done_last = 1'b0;
  // A stopped decode writes its last row and leaves its slot without a capture. It starts
  // again in the same slot at once, or after another decode has run to its capture.
  logic [DM_SLOT_W-1:0] stopped_slot;
  bit resume_pending = 1'b0;
  bit other_done = 1'b0;
  int dm_stops = 0;
  int dm_rows_at_stop = 0;  // stops after a row write
  int dm_resumes = 0;
  int dm_others = 0;  // decodes run to a capture between stop and restart

  cfec_decmem_formal #(
      .L    (L),
      .LOG2N(LOG2N)
  ) u_dm (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_init        (dm_init),
      .i_dm_slot     (dm_slot),
      .i_upd_valid   (dm_upd_valid),
      .i_upd_parent  (dm_upd_parent),
      .i_upd_beta    (dm_upd_beta),
      .i_upd_live    (dm_upd_live),
      .i_upd_first   (dm_upd_first),
      .i_upd_log2size(dm_upd_log2size),
      .i_upd_last    (dm_upd_last),
      .i_upd_kind    (dm_upd_kind),
      .i_capture     (dm_capture),
      .i_rd_slot     (rd_slot),
      .i_rd_path     (rd_path),
      .i_rd_row      (rd_row),
      .i_token       (token)
  );

  // Leaves tile the code in index order, as the sequencer issues them. Leaf kinds with frozen
  // u bits take zero LLR decisions, so the unit's own frozen-bit check holds.
  always @(negedge clk) begin
    int log2size;
    bit row_done;
    dm_init = 1'b0;
    dm_upd_valid = 1'b0;
    dm_capture = 1'b0;
    token = L'($urandom);
    rd_slot = DM_SLOT_W'($urandom);
    rd_path = SLOT_W'($urandom_range(0, L - 1));
    rd_row = chance(90) ? 4'($urandom_range(0, 3)) : 4'($urandom);
    if (dm_state == DM_IDLE) dm_slot = u_dm.slot_r;

    row_done = 1'b0;
    if (!rst_n) begin
      dm_slot = DM_SLOT_W'($urandom);
      dm_state = DM_IDLE;
      dm_row_done_last = 1'b0;
      resume_pending = 1'b0;
    end else begin
      case (dm_state)
        DM_IDLE: begin
          if (!u_dm.write_r && chance(30)) begin
            dm_init  = 1'b1;
            dm_slot  = DM_SLOT_W'($urandom);
            dm_size  = 64 << $urandom_range(0, 2);
            dm_next  = 0;
            dm_state = DM_RUN;
            if (resume_pending && other_done) begin
              dm_slot = stopped_slot;
              resume_pending = 1'b0;
              dm_resumes++;
            end else if (resume_pending) begin
              while (dm_slot == stopped_slot) dm_slot = DM_SLOT_W'($urandom);
              other_done = 1'b1;
              dm_others++;
            end
          end
        end
        DM_STOP: begin
          if (!u_dm.write_r && !dm_row_done_last && chance(20)) begin
            if (chance(50)) begin
              dm_init  = 1'b1;
              dm_next  = 0;
              dm_state = DM_RUN;
              dm_resumes++;
            end else begin
              resume_pending = 1'b1;
              other_done = 1'b0;
              dm_state = DM_IDLE;
            end
          end
        end
        DM_RUN: begin
          if (!u_dm.write_r && chance(1)) begin
            dm_init = 1'b1;
            dm_next = 0;
          end else if (stops && !resume_pending && (dm_next > 0) && chance(2)) begin
            dm_state = DM_STOP;
            stopped_slot = dm_slot;
            dm_stops++;
            if (dm_next >= DM_ROW_W) dm_rows_at_stop++;
          end else if (!dm_row_done_last && chance(40)) begin
            log2size = $urandom_range(0, MAX_FAST_LOG2);
            while ((dm_next % (1 << log2size) != 0) || (dm_next + (1 << log2size) > dm_size)) begin
              log2size--;
            end
            dm_upd_valid = 1'b1;
            dm_upd_first = IDX_W'(dm_next);
            dm_upd_log2size = LOG2_W'(log2size);
            dm_upd_last = (dm_next + (1 << log2size) == dm_size);
            pick_survivors(u_dm.live_r, dm_upd_live, dm_upd_parent);
            case ($urandom_range(
                0, 3
            ))
              0: dm_upd_kind = LEAF_RATE0;
              1: dm_upd_kind = LEAF_RATE1;
              2: dm_upd_kind = LEAF_INFO;
              default: dm_upd_kind = LEAF_PC;
            endcase
            for (int path = 0; path < L; path++) begin
              dm_upd_beta[path] = (dm_upd_kind == LEAF_RATE0) ? '0 : {$urandom, $urandom};
            end
            row_done = dm_upd_last || ((dm_next % DM_ROW_W) + (1 << log2size) == DM_ROW_W);
            dm_next  = dm_next + (1 << log2size);
            if (dm_upd_last) dm_state = DM_END;
          end
        end
        default: begin
          if (!u_dm.write_r && !dm_row_done_last && chance(50)) begin
            dm_capture = 1'b1;
            dm_state   = DM_IDLE;
          end
        end
      endcase
      dm_row_done_last = dm_upd_valid && row_done;
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTS
  // ---------------------------------------------------------------------------
  int shared_reads = 0;  // live path read back through another path's bank
  int writes_with_update = 0;
  int borrowed_rows = 0;  // captured row read from an inherited bank
  int row_checks = 0;
  int captures = 0;

  always @(posedge clk) begin
    if (u_llr.checking && u_llr.written_r) begin
      for (int path = 0; path < L; path++) begin
        if (u_llr.live_r[path] && (u_llr.u_mem.ptr_r[path][u_llr.track_stage_r] != path_t'(path))) begin
          shared_reads++;
        end
      end
      if (u_llr.track_write && llr_upd_valid) writes_with_update++;
    end
    if (u_dm.checking) begin
      if (u_dm.captured_r && u_dm.end_known_r) begin
        row_checks++;
        if (u_dm.u_dm.rd_bank != u_dm.rd_path_r[PATH_W-1:0]) borrowed_rows++;
      end
      if (dm_capture) captures++;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < CYCLES) begin
      @(posedge clk);
      if (cycle % RUN_CYCLES == 0) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    if (shared_reads < MIN_CHECKS)
      fail($sformatf("only %0d shared LLR reads checked", shared_reads));
    if (writes_with_update < MIN_CHECKS / 20) begin
      fail($sformatf("only %0d stage writes met an update", writes_with_update));
    end
    if (borrowed_rows < MIN_CHECKS)
      fail($sformatf("only %0d inherited rows checked", borrowed_rows));
    if (stops && (llr_forked_stops < MIN_CHECKS / 20))
      fail($sformatf("only %0d LLR memory stops with forked paths", llr_forked_stops));
    if (stops && ((dm_rows_at_stop < MIN_CHECKS / 20) || (dm_others < MIN_CHECKS / 40)))
      fail($sformatf(
           "only %0d decision memory stops after a row write, %0d other decodes",
           dm_rows_at_stop,
           dm_others
           ));
    if (u_llr.u_sva.failures != 0)
      fail($sformatf("%0d LLR memory property failures", u_llr.u_sva.failures));
    if (u_dm.u_sva.failures != 0)
      fail($sformatf("%0d decision memory property failures", u_dm.u_sva.failures));
    $display("LLR memory: %0d shared reads checked, %0d stage writes with an update", shared_reads,
             writes_with_update);
    $display("decision memory: %0d captures, %0d row reads checked, %0d from inherited banks",
             captures, row_checks, borrowed_rows);
    if (stops) begin
      $display("stops: LLR memory %0d (%0d with forked paths), decision memory %0d (%0d after a row",
               llr_stops, llr_forked_stops, dm_stops, dm_rows_at_stop);
      $display("       write), %0d restarts, %0d other decodes in between", dm_resumes, dm_others);
    end
    if (u_llr.u_sva.restarts == 0) fail("no LLR memory restart checked");
    if (u_dm.u_sva.restarts == 0) fail("no decision memory restart checked");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // CONCURRENT PROPERTIES
  // ---------------------------------------------------------------------------
  bind cfec_llr_mem_formal cfec_llr_mem_sva #(
      .L(L)
  ) u_sva (
      .i_clk        (i_clk),
      .i_checking   (checking),
      .i_live_ok    (live_ok),
      .i_counts_ok  (counts_ok),
      .i_write_owned(write_owned),
      .i_written    (written_r),
      .i_read_ok    (read_ok),
      .i_live       (live_r),
      .i_restarted  (restarted_r),
      .i_fresh_ok   (fresh_ok)
  );

  bind cfec_decmem_formal cfec_decmem_sva #(
      .L(L)
  ) u_sva (
      .i_clk               (i_clk),
      .i_checking          (checking),
      .i_live_ok           (live_ok),
      .i_write_owned       (write_owned),
      .i_line_ok           (line_ok),
      .i_live              (live_r),
      .i_read_ok           (read_ok),
      .i_ended             (ended_r),
      .i_write             (write_r),
      .i_captured          (captured_r),
      .i_decoding_read_slot(slot_r == rd_slot_r),
      .i_restarted         (restarted_r),
      .i_fresh_ok          (fresh_ok)
  );

endmodule
