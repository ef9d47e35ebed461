// Metric unit bench, leaf by leaf against the reference model, and the least-reliable search alone.
module tb;
  import cfec_pkg::*;

  parameter int unsigned L = 2;

  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned CAND_W = $clog2(2 * L);
  localparam int unsigned LEAF_WATCHDOG = 100;  // cycles from a leaf to its update

  logic clk;
  logic rst_n;
  int   errors;
  bit   stop_on_failure = $test$plusargs("stop_on_failure");  // mutant runs end at the first failure

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, message);
    end
    if (stop_on_failure) begin
      $display("TEST FAILED");
      $fatal(1, "stopped at the first failed check (+stop_on_failure)");
    end
  endtask

  // ---------------------------------------------------------------------------
  // METRIC UNIT AND SORTER
  // ---------------------------------------------------------------------------
  logic                    init;
  logic                    leaf_valid;
  leaf_type_e              leaf_kind;
  logic       [ IDX_W-1:0] leaf_first;
  logic       [LOG2_W-1:0] leaf_log2size;
  logic                    leaf_to_slot;
  logic                    leaf_last;
  logic                    leaf_capped;
  logic       [SLOT_W-1:0] leaf_forks;
  llr_t                    llr            [L][LEAF_MAX];
  logic       [     L-1:0] pc_bit;

  logic                    sort_valid;
  logic                    sort_again;
  metric_t                 sort_metric    [2*L];
  logic                    sort_cand_valid[2*L];
  logic                    surv_ready;
  logic                    surv_valid     [L];
  logic       [CAND_W-1:0] surv_cand      [L];
  metric_t                 surv_metric    [L];

  logic                    upd_valid;
  logic       [PATH_W-1:0] upd_parent     [L];
  leaf_bits_t              upd_beta       [L];
  logic       [     L-1:0] upd_live;
  logic       [ IDX_W-1:0] upd_first;
  logic       [LOG2_W-1:0] upd_log2size;
  logic                    upd_to_slot;
  logic                    upd_last;
  leaf_type_e              upd_kind;
  metric_t                 metric         [L];
  logic       [     L-1:0] live;

  cfec_metric #(
      .L(L)
  ) u_metric (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init           (init),
      .i_leaf_valid     (leaf_valid),
      .i_leaf_kind      (leaf_kind),
      .i_leaf_first     (leaf_first),
      .i_leaf_log2size  (leaf_log2size),
      .i_leaf_to_slot   (leaf_to_slot),
      .i_leaf_last      (leaf_last),
      .i_leaf_capped    (leaf_capped),
      .i_leaf_forks     (leaf_forks),
      .i_llr            (llr),
      .i_pc_bit         (pc_bit),
      .o_sort_valid     (sort_valid),
      .o_sort_metric    (sort_metric),
      .o_sort_cand_valid(sort_cand_valid),
      .o_sort_again     (sort_again),
      .i_sort_valid     (surv_ready),
      .i_surv_valid     (surv_valid),
      .i_surv_cand      (surv_cand),
      .i_surv_metric    (surv_metric),
      .i_flip           (1'b0),
      .i_kept           ('0),
      .o_upd_valid      (upd_valid),
      .o_upd_parent     (upd_parent),
      .o_upd_beta       (upd_beta),
      .o_upd_live       (upd_live),
      .o_upd_first      (upd_first),
      .o_upd_log2size   (upd_log2size),
      .o_upd_to_slot    (upd_to_slot),
      .o_upd_last       (upd_last),
      .o_upd_kind       (upd_kind),
      .o_metric         (metric),
      .o_live           (live)
  );

  cfec_sorter #(
      .L(L)
  ) u_sorter (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (sort_valid),
      .i_metric     (sort_metric),
      .i_cand_valid (sort_cand_valid),
      .o_valid      (surv_ready),
      .o_surv_valid (surv_valid),
      .o_surv_cand  (surv_cand),
      .o_surv_metric(surv_metric)
  );

  // No fork step is shifted here, so every step takes one sorter pass.
  always @(posedge clk) begin
    if (rst_n && sort_again) begin
      fail("second sorter pass without a shifted step");
    end
  end

  // ---------------------------------------------------------------------------
  // LEAST-RELIABLE SEARCH ALONE
  // ---------------------------------------------------------------------------
  logic                            order_in_valid;
  logic       [        LOG2_W-1:0] order_in_log2size;
  logic       [    LEAF_MAG_W-1:0] order_in_magnitude [L][LEAF_MAX];
  logic                            order_out_valid;
  logic       [ LEAF_OFFSET_W-1:0] order_out_offset   [L][L];
  logic       [    LEAF_MAG_W-1:0] order_out_magnitude[L][L];

  cfec_leaf_order #(
      .L(L)
  ) u_leaf_order (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (order_in_valid),
      .i_log2size (order_in_log2size),
      .i_magnitude(order_in_magnitude),
      .o_valid    (order_out_valid),
      .o_offset   (order_out_offset),
      .o_magnitude(order_out_magnitude)
  );

  // ---------------------------------------------------------------------------
  // FILES
  // ---------------------------------------------------------------------------
  function automatic int open_cases(input string file_name);
    int    fd;
    int    value;
    string word;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot open %s", file_name);
    end
    if (($fscanf(fd, "%s %d", word, value) != 2) || (word != "param") || (value != L)) begin
      $display("TEST FAILED");
      $fatal(1, "%s was not written for L = %0d", file_name, L);
    end
    return fd;
  endfunction

  function automatic int read_int(input int fd);
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("TEST FAILED");
      $fatal(1, "short case file");
    end
    return value;
  endfunction

  function automatic void expect_word(input int fd, input string name);
    string word;
    if (($fscanf(fd, "%s", word) != 1) || (word != name)) begin
      $display("TEST FAILED");
      $fatal(1, "case file: expected '%s', found '%s'", name, word);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // LEAVES
  // ---------------------------------------------------------------------------
  int cycles_max[6][MAX_FAST_LOG2+1];
  int cycles_min[6][MAX_FAST_LOG2+1];
  int leaf_count;

  task automatic scramble_llr();
    for (int path = 0; path < L; path++) begin
      for (int lane = 0; lane < LEAF_MAX; lane++) begin
        llr[path][lane] = llr_t'($urandom_range(254)) - llr_t'(127);
      end
    end
  endtask

  task automatic run_leaves(input string file_name);
    int fd;
    int gap;
    string word;
    fd = open_cases(file_name);
    forever begin
      int         start_init;
      int         kind;
      int         first;
      int         log2size;
      int         to_slot;
      int         last;
      int         pc_mask;
      int         cap;
      int         latency;
      int         live_mask;
      int         cycles;
      int         exp_parent[L];
      int         exp_metric[L];
      leaf_bits_t exp_beta  [L];

      void'($fscanf(fd, "%s", word));
      if (word == "end") break;
      if (word != "leaf") begin
        $display("TEST FAILED");
        $fatal(1, "case file: unexpected '%s'", word);
      end
      start_init = read_int(fd);
      kind       = read_int(fd);
      first      = read_int(fd);
      log2size   = read_int(fd);
      to_slot    = read_int(fd);
      last       = read_int(fd);
      pc_mask    = read_int(fd);
      cap        = read_int(fd);
      latency    = read_int(fd);

      // init, then a random gap
      if (start_init != 0) begin
        @(negedge clk);
        init = 1'b1;
        @(negedge clk);
        init = 1'b0;
      end
      gap = $urandom_range(3);
      repeat (gap) @(negedge clk);

      @(negedge clk);
      expect_word(fd, "llr");
      for (int path = 0; path < L; path++) begin
        for (int lane = 0; lane < LEAF_MAX; lane++) begin
          llr[path][lane] = llr_t'(read_int(fd));
        end
      end
      expect_word(fd, "expect");
      live_mask = read_int(fd);
      for (int slot = 0; slot < L; slot++) exp_parent[slot] = read_int(fd);
      for (int slot = 0; slot < L; slot++) exp_metric[slot] = read_int(fd);
      for (int slot = 0; slot < L; slot++) begin
        if ($fscanf(fd, "%h", exp_beta[slot]) != 1) begin
          $display("TEST FAILED");
          $fatal(1, "short case file");
        end
      end

      leaf_valid    = 1'b1;
      leaf_kind     = leaf_type_e'(kind);
      leaf_first    = IDX_W'(first);
      leaf_log2size = LOG2_W'(log2size);
      leaf_to_slot  = to_slot[0];
      leaf_last     = last[0];
      leaf_capped   = (cap != 0);
      leaf_forks    = SLOT_W'(cap);
      pc_bit        = L'(pc_mask);
      #1;

      // the leaf's inputs are gone after its first cycle
      cycles = 0;
      while (!upd_valid) begin
        @(negedge clk);
        leaf_valid  = 1'b0;
        leaf_capped = 1'b0;
        leaf_forks  = '0;
        scramble_llr();
        pc_bit = L'($urandom);
        #1;
        cycles++;
        if (cycles > LEAF_WATCHDOG) begin
          $display("leaf %0d (kind %0d, log2size %0d): no update after %0d cycles", leaf_count, kind,
                   log2size, cycles);
          $display("TEST FAILED");
          $fatal(1, "watchdog");
        end
      end

      if (cycles != latency) begin
        fail($sformatf("leaf %0d (kind %0d, log2size %0d, cap %0d): update after %0d cycles, model %0d",
                       leaf_count, kind, log2size, cap, cycles, latency));
      end
      if (cap == 0) begin
        if (cycles > cycles_max[kind][log2size]) cycles_max[kind][log2size] = cycles;
        if ((cycles_min[kind][log2size] < 0) || (cycles < cycles_min[kind][log2size])) begin
          cycles_min[kind][log2size] = cycles;
        end
      end

      // update bundle
      if (upd_live != L'(live_mask)) begin
        fail($sformatf("leaf %0d: live %b, model %b", leaf_count, upd_live, L'(live_mask)));
      end
      if ((upd_kind != leaf_type_e'(kind)) || (upd_first != IDX_W'(first)) ||
          (upd_log2size != LOG2_W'(log2size)) || (upd_to_slot != to_slot[0]) ||
          (upd_last != last[0])) begin
        fail($sformatf("leaf %0d: leaf fields differ", leaf_count));
      end
      for (int slot = 0; slot < L; slot++) begin
        if (live_mask[slot]) begin
          if (upd_parent[slot] != PATH_W'(exp_parent[slot])) begin
            fail($sformatf("leaf %0d (kind %0d, log2size %0d) slot %0d: parent %0d, model %0d",
                           leaf_count, kind, log2size, slot, upd_parent[slot], exp_parent[slot]));
          end
          if (upd_beta[slot] != exp_beta[slot]) begin
            fail($sformatf("leaf %0d (kind %0d, log2size %0d) slot %0d: beta %h, model %h",
                           leaf_count, kind, log2size, slot, upd_beta[slot], exp_beta[slot]));
          end
        end
      end

      // settled metrics, two cycles after the update in every case
      repeat (2) begin
        @(negedge clk);
        leaf_valid = 1'b0;
        scramble_llr();
      end
      if (live != L'(live_mask)) begin
        fail($sformatf("leaf %0d: path live %b, model %b", leaf_count, live, L'(live_mask)));
      end
      for (int slot = 0; slot < L; slot++) begin
        if (metric[slot] != metric_t'(exp_metric[slot])) begin
          fail($sformatf("leaf %0d (kind %0d, log2size %0d) slot %0d: metric %0d, model %0d",
                         leaf_count, kind, log2size, slot, metric[slot], exp_metric[slot]));
        end
      end
      leaf_count++;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // ORDER VECTORS
  // ---------------------------------------------------------------------------
  typedef struct {
    int offset   [L][L];
    int magnitude[L][L];
  } order_expect_t;

  order_expect_t order_queue[$];
  int            order_sent;
  int            order_checked;
  logic          order_done;

  task automatic run_orders(input string file_name);
    int    fd;
    string word;
    fd = open_cases(file_name);
    forever begin
      order_expect_t expect_entry;
      int            log2size;
      void'($fscanf(fd, "%s", word));
      if (word == "end") break;
      log2size = read_int(fd);
      expect_word(fd, "magnitude");
      @(negedge clk);
      // back to back with a few bubbles
      if ($urandom_range(7) == 0) begin
        order_in_valid = 1'b0;
        @(negedge clk);
      end
      for (int path = 0; path < L; path++) begin
        for (int lane = 0; lane < LEAF_MAX; lane++) begin
          order_in_magnitude[path][lane] = LEAF_MAG_W'(read_int(fd));
        end
      end
      expect_word(fd, "expect");
      for (int path = 0; path < L; path++) begin
        for (int rank = 0; rank < L; rank++) expect_entry.offset[path][rank] = read_int(fd);
      end
      for (int path = 0; path < L; path++) begin
        for (int rank = 0; rank < L; rank++) expect_entry.magnitude[path][rank] = read_int(fd);
      end
      order_queue.push_back(expect_entry);
      order_in_valid    = 1'b1;
      order_in_log2size = LOG2_W'(log2size);
      order_sent++;
    end
    @(negedge clk);
    order_in_valid = 1'b0;
    $fclose(fd);
  endtask

  always @(posedge clk) begin
    if (rst_n && order_out_valid) begin
      if (order_queue.size() == 0) begin
        fail("order result without a request");
      end else begin
        order_expect_t expect_entry;
        expect_entry = order_queue.pop_front();
        for (int path = 0; path < L; path++) begin
          for (int rank = 0; rank < L; rank++) begin
            if ((expect_entry.offset[path][rank] >= 0) &&
                ((order_out_offset[path][rank] != LEAF_OFFSET_W'(expect_entry.offset[path][rank])) ||
                 (order_out_magnitude[path][rank] != LEAF_MAG_W'(expect_entry.magnitude[path][rank]))))
            begin
              fail($sformatf("order %0d path %0d rank %0d: lane %0d (%0d), model lane %0d (%0d)",
                             order_checked, path, rank, order_out_offset[path][rank],
                             order_out_magnitude[path][rank], expect_entry.offset[path][rank],
                             expect_entry.magnitude[path][rank]));
            end
          end
        end
        order_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  string case_dir;

  initial begin
    errors         = 0;
    leaf_count     = 0;
    order_sent     = 0;
    order_checked  = 0;
    order_done     = 1'b0;
    init           = 1'b0;
    leaf_valid     = 1'b0;
    leaf_kind      = LEAF_RATE0;
    leaf_first     = '0;
    leaf_log2size  = '0;
    leaf_to_slot   = 1'b0;
    leaf_last      = 1'b0;
    leaf_capped    = 1'b0;
    leaf_forks     = '0;
    pc_bit         = '0;
    order_in_valid = 1'b0;
    scramble_llr();
    for (int kind = 0; kind < 6; kind++) begin
      for (int size = 0; size <= MAX_FAST_LOG2; size++) begin
        cycles_max[kind][size] = -1;
        cycles_min[kind][size] = -1;
      end
    end
    if (!$value$plusargs("cases=%s", case_dir)) begin
      $display("TEST FAILED");
      $fatal(1, "+cases=DIR is required");
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    fork
      run_orders($sformatf("%s/order_l%0d.txt", case_dir, L));
      run_leaves($sformatf("%s/leaves_l%0d.txt", case_dir, L));
    join
    repeat (ORDER_LAT + 2) @(negedge clk);
    order_done = 1'b1;

    // report
    $display("L = %0d: %0d leaves, %0d orders of %0d checked", L, leaf_count, order_checked,
             order_sent);
    for (int kind = 0; kind < 6; kind++) begin
      leaf_type_e kind_type;
      kind_type = leaf_type_e'(kind);
      for (int size = 0; size <= MAX_FAST_LOG2; size++) begin
        if (cycles_max[kind][size] >= 0) begin
          $display("cycles %s size %0d: %0d to %0d", kind_type.name(), 1 << size,
                   cycles_min[kind][size], cycles_max[kind][size]);
        end
      end
    end
    if ((leaf_count == 0) || (order_checked == 0) || (order_checked != order_sent) ||
        (order_queue.size() != 0)) begin
      fail("vectors missing or left unchecked");
    end
    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Cycle watchdog over the whole run
  int unsigned run_cycles;

  always @(posedge clk) begin
    run_cycles <= run_cycles + 1;
    if (run_cycles > 400000 && !order_done) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: run longer than 400000 cycles");
    end
  end

endmodule
