// Sorter testbench at L = 2, 4 and 8.
module tb;

  logic clk;
  logic rst_n;
  logic done[3];
  int errors[3];
  int checked[3];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // TESTERS
  // ---------------------------------------------------------------------------
  sorter_tester #(
      .L          (2),
      .RANDOM_SETS(20000),
      .EXHAUSTIVE (1'b1)
  ) u_tester_2 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_done   (done[0]),
      .o_errors (errors[0]),
      .o_checked(checked[0])
  );

  sorter_tester #(
      .L          (4),
      .RANDOM_SETS(20000),
      .EXHAUSTIVE (1'b1)
  ) u_tester_4 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_done   (done[1]),
      .o_errors (errors[1]),
      .o_checked(checked[1])
  );

  sorter_tester #(
      .L          (8),
      .RANDOM_SETS(100000),
      .EXHAUSTIVE (1'b0)
  ) u_tester_8 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_done   (done[2]),
      .o_errors (errors[2]),
      .o_checked(checked[2])
  );

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  initial begin
    int total_errors;
    wait (done[0] && done[1] && done[2]);
    total_errors = errors[0] + errors[1] + errors[2];
    for (int i = 0; i < 3; i++) begin
      $display("sorter L=%0d: %0d sets checked, %0d errors", 2 << i, checked[i], errors[i]);
    end
    if ((checked[0] == 0) || (checked[1] == 0) || (checked[2] == 0)) begin
      $error("a tester checked nothing");
      total_errors++;
    end
    if (total_errors != 0) begin
      $error("sorter bench failed");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
