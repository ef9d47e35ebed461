// Pointer and count agreement of a queue, bound into every queue for the prover.
module cfec_fifo_formal #(
    parameter int unsigned DEPTH   = 2,
    parameter int unsigned COUNT_W = 2,
    parameter int unsigned PTR_W   = 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [  PTR_W-1:0] i_write_ptr,
    input logic [  PTR_W-1:0] i_read_ptr,
    input logic [COUNT_W-1:0] i_count
);

  logic agree;

  assign agree = (int'(i_count) <= DEPTH) && (int'(i_read_ptr) < DEPTH) &&
      (((int'(i_read_ptr) + int'(i_count)) % DEPTH) == int'(i_write_ptr));

  pointers_agree_a :
  assert property (@(posedge i_clk) !i_rst_n || agree);

endmodule
