// Array and LLR-memory testbench with random steps, forks and kills against an eager-copy model.
module tb;
  import cfec_pkg::*;

  localparam int unsigned L = 4;
  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned TRIALS = 24;
  localparam int unsigned STEPS = 60;

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                 init;
  logic                 issue_valid;
  logic    [LOG2_W-1:0] issue_stage;
  logic    [       3:0] issue_row;
  logic                 issue_src_macro;
  logic                 issue_g;
  logic                 issue_src_ch;
  logic                 issue_narrow;
  logic                 issue_dst_macro;
  logic    [       4:0] issue_grp       [2];

  logic                 exec_step;
  logic                 exec_g;
  logic                 exec_src_ch;
  logic                 exec_narrow;
  logic    [LOG2_W-1:0] exec_stage;
  logic    [       3:0] exec_row;
  logic                 exec_dst_macro;

  llr_t                 rd_a            [L] [LANES];
  llr_t                 rd_b            [L] [LANES];
  ch_llr_t              ch_llr          [2] [LANES];
  logic    [ LANES-1:0] beta            [L];
  logic    [     L-1:0] live;
  logic                 wr_valid;
  logic    [LOG2_W-1:0] wr_stage;
  logic    [       3:0] wr_row;
  logic                 wr_macro;
  llr_t                 wr_llr          [L] [LANES];
  logic    [     L-1:0] wr_mask;
  logic                 upd_valid;
  logic    [PATH_W-1:0] upd_parent      [L];
  logic    [     L-1:0] upd_live;

  cfec_llr_mem #(
      .L(L)
  ) u_llr_mem (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init           (init),
      .i_issue_valid    (issue_valid),
      .i_issue_stage    (issue_stage),
      .i_issue_row      (issue_row),
      .i_issue_src_macro(issue_src_macro),
      .i_exec_stage     (exec_stage),
      .o_rd_a           (rd_a),
      .o_rd_b           (rd_b),
      .i_wr_valid       (wr_valid),
      .i_wr_stage       (wr_stage),
      .i_wr_row         (wr_row),
      .i_wr_macro       (wr_macro),
      .i_wr_llr         (wr_llr),
      .i_wr_mask        (wr_mask),
      .i_upd_valid      (upd_valid),
      .i_upd_parent     (upd_parent),
      .i_upd_live       (upd_live)
  );

  cfec_array #(
      .L(L)
  ) u_array (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_exec_step     (exec_step),
      .i_exec_g        (exec_g),
      .i_exec_src_ch   (exec_src_ch),
      .i_exec_narrow   (exec_narrow),
      .i_exec_stage    (exec_stage),
      .i_exec_row      (exec_row),
      .i_exec_dst_macro(exec_dst_macro),
      .i_rd_a          (rd_a),
      .i_rd_b          (rd_b),
      .i_ch_llr        (ch_llr),
      .i_beta          (beta),
      .i_live          (live),
      .o_wr_valid      (wr_valid),
      .o_wr_stage      (wr_stage),
      .o_wr_row        (wr_row),
      .o_wr_macro      (wr_macro),
      .o_wr_llr        (wr_llr),
      .o_wr_mask       (wr_mask)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  int log2n;
  int channel    [     N_MAX];
  int vec        [         L] [LOG2_N_MAX] [N_MAX / 2];
  bit stage_valid[LOG2_N_MAX];
  bit model_live [         L];
  bit beta_bits  [         L] [ N_MAX / 2];

  function automatic int f_ref(input int a, input int b);
    int magnitude;
    magnitude = (a < 0 ? -a : a) < (b < 0 ? -b : b) ? (a < 0 ? -a : a) : (b < 0 ? -b : b);
    return ((a < 0) != (b < 0)) ? -magnitude : magnitude;
  endfunction

  function automatic int g_ref(input int a, input int b, input bit u);
    int total;
    total = b + (u ? -a : a);
    if (total > LLR_MAX) total = LLR_MAX;
    if (total < -LLR_MAX) total = -LLR_MAX;
    return total;
  endfunction

  // expected results per issued row, in issue order
  int expect_row  [$] [L][LANES];
  int expect_lanes[$];
  int errors;
  int checks;

  always @(posedge clk) begin
    if (rst_n && wr_valid) begin
      int lanes;
      int row_expect[L][LANES];
      lanes      = expect_lanes.pop_front();
      row_expect = expect_row.pop_front();
      for (int path = 0; path < L; path++) begin
        if (model_live[path]) begin
          for (int lane = 0; lane < lanes; lane++) begin
            checks++;
            if (int'(wr_llr[path][lane]) != row_expect[path][lane]) begin
              $error("stage %0d row %0d path %0d lane %0d: %0d, model %0d", wr_stage, wr_row, path,
                     lane, wr_llr[path][lane], row_expect[path][lane]);
              errors++;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  logic [1:0] macro_write_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_step        <= 1'b0;
      macro_write_pipe <= '0;
    end else begin
      exec_step        <= issue_valid;
      macro_write_pipe <= {macro_write_pipe[0], issue_valid && issue_dst_macro};
    end
    exec_g         <= issue_g;
    exec_src_ch    <= issue_src_ch;
    exec_narrow    <= issue_narrow;
    exec_stage     <= issue_stage;
    exec_row       <= issue_row;
    exec_dst_macro <= issue_dst_macro;
    for (int group = 0; group < 2; group++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        ch_llr[group][lane] <= ch_llr_t'(channel[issue_grp[group]*LANES+lane]);
      end
    end
  end

  // beta operands of the executing G row
  always_comb begin
    for (int path = 0; path < L; path++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        beta[path][lane] = beta_bits[path][(int'(exec_row)*LANES+lane)%(N_MAX/2)];
      end
    end
  end

  task automatic run_step(input int stage, input bit g);
    int half;
    int rows;
    half = 1 << (stage - 1);
    rows = half > LANES ? half / LANES : 1;
    for (int path = 0; path < L; path++) begin
      for (int index = 0; index < half; index++) begin
        beta_bits[path][index] = g ? 1'($urandom) : 1'b0;
      end
    end

    for (int row = 0; row < rows; row++) begin
      int row_expect[L][LANES];
      @(negedge clk);
      issue_src_ch    = (stage == log2n);
      issue_src_macro = (stage >= 7) && (stage != log2n);
      issue_dst_macro = (stage - 1 >= 7);
      while (issue_src_macro && macro_write_pipe[1]) @(negedge clk);
      for (int path = 0; path < L; path++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int index;
          int a;
          int b;
          index = row * LANES + lane;
          row_expect[path][lane] = 0;
          if (index < half) begin
            a = (stage == log2n) ? channel[index] : vec[path][stage][index];
            b = (stage == log2n) ? channel[index+half] : vec[path][stage][index+half];
            row_expect[path][lane] = g ? g_ref(a, b, beta_bits[path][index]) : f_ref(a, b);
          end
        end
      end
      expect_row.push_back(row_expect);
      expect_lanes.push_back(half < LANES ? half : LANES);
      issue_valid  = 1'b1;
      issue_stage  = LOG2_W'(stage);
      issue_row    = 4'(row);
      issue_g      = g;
      issue_narrow = issue_src_ch && (log2n == LOG2_N_MIN);
      issue_grp[0] = 5'(row);
      issue_grp[1] = 5'(row + rows);
      @(negedge clk);
      issue_valid = 1'b0;
    end

    // results written two cycles after the last row
    repeat (2) @(negedge clk);
    for (int path = 0; path < L; path++) begin
      for (int index = 0; index < half; index++) begin
        int a;
        int b;
        a = (stage == log2n) ? channel[index] : vec[path][stage][index];
        b = (stage == log2n) ? channel[index+half] : vec[path][stage][index+half];
        vec[path][stage-1][index] = g ? g_ref(a, b, beta_bits[path][index]) : f_ref(a, b);
      end
    end
    stage_valid[stage-1] = 1'b1;
  endtask

  // Random survivor map: some paths die, others fork from random live parents.
  task automatic run_update();
    int parents[L];
    bit new_live[L];
    int live_list[$];
    int copy[L][LOG2_N_MAX][N_MAX / 2];
    for (int path = 0; path < L; path++) begin
      if (model_live[path]) live_list.push_back(path);
    end
    for (int slot = 0; slot < L; slot++) begin
      new_live[slot] = (slot == 0) || ($urandom_range(3, 0) != 0);
      parents[slot]  = live_list[$urandom_range(live_list.size()-1, 0)];
    end
    copy = vec;
    for (int slot = 0; slot < L; slot++) begin
      vec[slot] = copy[parents[slot]];
    end

    @(negedge clk);
    upd_valid = 1'b1;
    for (int slot = 0; slot < L; slot++) begin
      upd_parent[slot] = PATH_W'(parents[slot]);
      upd_live[slot]   = new_live[slot];
    end
    @(negedge clk);
    upd_valid = 1'b0;
    for (int slot = 0; slot < L; slot++) begin
      model_live[slot] = new_live[slot];
      live[slot]       = new_live[slot];
    end
  endtask

  task automatic run_trial(input int size_log2);
    log2n = size_log2;
    for (int position = 0; position < (1 << log2n); position++) begin
      channel[position] = $urandom_range(2 * CH_LLR_MAX, 0) - CH_LLR_MAX;
      if ($urandom_range(15, 0) == 0) channel[position] = (position % 2) ? CH_LLR_MAX : -CH_LLR_MAX;
    end
    for (int stage = 0; stage < LOG2_N_MAX; stage++) begin
      stage_valid[stage] = 1'b0;
    end
    for (int path = 0; path < L; path++) begin
      model_live[path] = (path == 0);
      live[path]       = (path == 0);
    end

    @(negedge clk);
    init = 1'b1;
    @(negedge clk);
    init = 1'b0;

    run_step(log2n, 1'b0);
    for (int step = 0; step < STEPS; step++) begin
      int choices[$];
      int stage;
      for (int candidate = 2; candidate <= log2n; candidate++) begin
        if (candidate == log2n || stage_valid[candidate]) choices.push_back(candidate);
      end
      stage = choices[$urandom_range(choices.size()-1, 0)];
      run_step(stage, 1'($urandom));
      if ($urandom_range(2, 0) == 0) run_update();
    end

    // read back every stored stage of every path
    for (int stage = log2n - 1; stage >= 2; stage--) begin
      run_step(stage, 1'b0);
      run_step(stage, 1'b1);
    end
  endtask

  initial begin
    rst_n           = 1'b0;
    init            = 1'b0;
    issue_valid     = 1'b0;
    issue_stage     = '0;
    issue_row       = '0;
    issue_src_macro = 1'b0;
    issue_g         = 1'b0;
    issue_src_ch    = 1'b0;
    issue_narrow    = 1'b0;
    issue_dst_macro = 1'b0;
    issue_grp[0]    = '0;
    issue_grp[1]    = '0;
    upd_valid       = 1'b0;
    errors          = 0;
    checks          = 0;
    for (int path = 0; path < L; path++) begin
      upd_parent[path] = '0;
      upd_live[path]   = 1'b0;
      live[path]       = (path == 0);
      model_live[path] = (path == 0);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int trial = 0; trial < TRIALS; trial++) begin
      run_trial(LOG2_N_MIN + (trial % (LOG2_N_MAX - LOG2_N_MIN + 1)));
    end

    repeat (5) @(negedge clk);
    if (errors != 0 || checks == 0 || expect_row.size() != 0) begin
      $fatal(1, "FAIL: %0d of %0d checks failed, %0d rows outstanding", errors, checks,
             expect_row.size());
    end
    $display("TEST PASSED: %0d trials, %0d checks", TRIALS, checks);
    $finish;
  end

endmodule
