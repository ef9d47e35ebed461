// Flop-based first-in first-out queue.
module cfec_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] write_ptr_nxt;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    count_nxt = count_r;

    if (i_push) begin
      write_ptr_nxt = ptr_next(write_ptr_r);
    end

    if (i_pop) begin
      read_ptr_nxt = ptr_next(read_ptr_r);
    end

    if (i_push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!i_push && i_pop) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      count_r <= count_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_ptr_r] <= i_push_data;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_pop_data = entry_r[read_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // A push into a full queue is legal only together with a pop.
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_push && o_full |-> i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_pop |-> !o_empty);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) 32'(count_r) <= DEPTH);

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (count_r == '0 || count_r == COUNT_W'(DEPTH)) |-> (write_ptr_r == read_ptr_r));
`endif

endmodule
