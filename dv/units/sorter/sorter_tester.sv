// Stimulus and reference check for one sorter instance.
module sorter_tester
  import cfec_pkg::*;
#(
    parameter int unsigned L = 4,
    parameter int unsigned RANDOM_SETS = 20000,
    parameter bit EXHAUSTIVE = 1'b1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors,
    output int   o_checked
);

  localparam int unsigned CANDS = 2 * L;
  localparam int unsigned CAND_W = $clog2(CANDS);
  localparam int unsigned PATH_CHOICES = 19;  // pair patterns with metrics in 0..3

  typedef struct {
    logic    valid[L];
    logic    [CAND_W-1:0] cand[L];
    metric_t metric[L];
  } expect_t;

  logic                 in_valid;
  metric_t              in_metric    [CANDS];
  logic                 in_cand_valid[CANDS];
  logic                 out_valid;
  logic                 surv_valid   [    L];
  logic    [CAND_W-1:0] surv_cand    [    L];
  metric_t              surv_metric  [    L];

  expect_t              expect_queue [    $];

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  cfec_sorter #(
      .L(L)
  ) u_sorter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (in_valid),
      .i_metric     (in_metric),
      .i_cand_valid (in_cand_valid),
      .o_valid      (out_valid),
      .o_surv_valid (surv_valid),
      .o_surv_cand  (surv_cand),
      .o_surv_metric(surv_metric)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE SELECTION
  // ---------------------------------------------------------------------------
  // Plain insertion sort of the valid candidates on metric * 2L + index.
  function automatic expect_t reference(input metric_t metric[CANDS], input logic valid[CANDS]);
    expect_t result;
    int      keys     [$];
    int      key;
    int      position;
    for (int i = 0; i < CANDS; i++) begin
      if (valid[i]) begin
        key = int'(metric[i]) * CANDS + i;
        position = 0;
        while ((position < keys.size()) && (keys[position] < key)) position++;
        keys.insert(position, key);
      end
    end
    for (int j = 0; j < L; j++) begin
      result.valid[j]  = (j < keys.size());
      result.cand[j]   = (j < keys.size()) ? CAND_W'(keys[j] % CANDS) : '0;
      result.metric[j] = (j < keys.size()) ? metric_t'(keys[j] / CANDS) : '0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Pattern 0..9: both valid, ordered pair from 0..3; 10..13: even only;
  // 14..17: odd only; 18: neither. Unused metrics carry random values.
  task automatic set_path(input int path, input int choice);
    int first;
    int second;
    int count;
    in_metric[2*path] = metric_t'($urandom);
    in_metric[2*path+1] = metric_t'($urandom);
    in_cand_valid[2*path] = 1'b0;
    in_cand_valid[2*path+1] = 1'b0;
    if (choice < 10) begin
      count = 0;
      for (first = 0; first < 4; first++) begin
        for (second = first; second < 4; second++) begin
          if (count == choice) begin
            in_metric[2*path]   = metric_t'(first);
            in_metric[2*path+1] = metric_t'(second);
          end
          count++;
        end
      end
      in_cand_valid[2*path]   = 1'b1;
      in_cand_valid[2*path+1] = 1'b1;
    end else if (choice < 14) begin
      in_metric[2*path] = metric_t'(choice - 10);
      in_cand_valid[2*path] = 1'b1;
    end else if (choice < 18) begin
      in_metric[2*path+1] = metric_t'(choice - 14);
      in_cand_valid[2*path+1] = 1'b1;
    end
  endtask

  task automatic set_random(input int unsigned range);
    metric_t first;
    metric_t second;
    int      pattern;
    for (int path = 0; path < L; path++) begin
      first   = metric_t'($urandom_range(range - 1));
      second  = metric_t'($urandom_range(range - 1));
      pattern = $urandom_range(9);
      if (first > second) begin
        in_metric[2*path]   = second;
        in_metric[2*path+1] = first;
      end else begin
        in_metric[2*path]   = first;
        in_metric[2*path+1] = second;
      end
      in_cand_valid[2*path]   = (pattern != 0) && (pattern != 1);
      in_cand_valid[2*path+1] = (pattern != 0) && (pattern != 2);
    end
  endtask

  task automatic push_current();
    expect_queue.push_back(reference(in_metric, in_cand_valid));
  endtask

  task automatic drive_one();
    in_valid = 1'b1;
    push_current();
    @(posedge i_clk);
    #1;
    // random gaps between sets
    if ($urandom_range(7) == 0) begin
      in_valid = 1'b0;
      @(posedge i_clk);
      #1;
    end
  endtask

  initial begin
    int total;
    int code;
    o_done   = 1'b0;
    in_valid = 1'b0;
    for (int i = 0; i < CANDS; i++) begin
      in_metric[i]     = '0;
      in_cand_valid[i] = 1'b0;
    end
    @(posedge i_clk);
    while (!i_rst_n) @(posedge i_clk);
    #1;

    // no survivor flagged between reset and the first set
    for (int j = 0; j < L; j++) begin
      if (surv_valid[j] !== 1'b0) begin
        $error("survivor %0d valid after reset before any set", j);
        o_errors = o_errors + 1;
      end
    end

    // exhaustive pair patterns
    if (EXHAUSTIVE) begin
      total = 1;
      for (int path = 0; path < L; path++) total = total * PATH_CHOICES;
      for (int index = 0; index < total; index++) begin
        code = index;
        for (int path = 0; path < L; path++) begin
          set_path(path, code % PATH_CHOICES);
          code = code / PATH_CHOICES;
        end
        drive_one();
      end
    end

    // directed: every metric equal, saturated metrics, reversed parents
    for (int i = 0; i < CANDS; i++) begin
      in_metric[i] = metric_t'(7);
      in_cand_valid[i] = 1'b1;
    end
    drive_one();
    for (int i = 0; i < CANDS; i++) in_metric[i] = metric_t'(METRIC_MAX);
    drive_one();
    for (int path = 0; path < L; path++) begin
      in_metric[2*path]   = metric_t'(100 * (L - path));
      in_metric[2*path+1] = metric_t'(100 * (L - path) + 1);
    end
    drive_one();

    // random with small and full metric ranges
    for (int index = 0; index < int'(RANDOM_SETS); index++) begin
      set_random((index % 2 == 0) ? 4 : METRIC_MAX + 1);
      drive_one();
    end

    in_valid = 1'b0;
    repeat (SORT_LAT + 2) @(posedge i_clk);
    if (expect_queue.size() != 0) begin
      $error("L=%0d: %0d sets never left the sorter", L, expect_queue.size());
      o_errors = o_errors + 1;
    end
    o_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------------
  initial begin
    o_errors  = 0;
    o_checked = 0;
  end

  always @(posedge i_clk) begin
    expect_t expected;
    if (i_rst_n && out_valid) begin
      if (expect_queue.size() == 0) begin
        $error("L=%0d: output without input", L);
        o_errors = o_errors + 1;
      end else begin
        expected  = expect_queue.pop_front();
        o_checked = o_checked + 1;
        for (int j = 0; j < L; j++) begin
          if ((surv_valid[j] !== expected.valid[j]) ||
              (expected.valid[j] && ((surv_cand[j] !== expected.cand[j]) ||
                                     (surv_metric[j] !== expected.metric[j])))) begin
            if (o_errors < 10) begin
              $error("L=%0d slot %0d: got valid %0b cand %0d metric %0d, expected %0b %0d %0d", L,
                     j, surv_valid[j], surv_cand[j], surv_metric[j], expected.valid[j],
                     expected.cand[j], expected.metric[j]);
            end
            o_errors = o_errors + 1;
          end
        end
      end
    end
  end

endmodule
