// Lazy-copy properties of the LLR stage memory as concurrent assertions.
module cfec_llr_mem_sva #(
    parameter int unsigned L = 4
) (
    input logic         i_clk,
    input logic         i_checking,
    input logic         i_live_ok,
    input logic         i_counts_ok,
    input logic [L-1:0] i_write_owned,
    input logic         i_written,
    input logic [L-1:0] i_read_ok,
    input logic [L-1:0] i_live,
    input logic         i_restarted,
    input logic         i_fresh_ok
);

  int failures = 0;
  int restarts = 0;

  always @(posedge i_clk) begin
    if (i_checking && i_restarted) restarts++;
  end

  function automatic void failed(input string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  live_matches_a :
  assert property (@(posedge i_clk) i_checking |-> i_live_ok)
  else failed("live_matches_a");

  count_matches_pointers_a :
  assert property (@(posedge i_clk) i_checking |-> i_counts_ok)
  else failed("count_matches_pointers_a");

  write_owned_a :
  assert property (@(posedge i_clk) i_checking |-> &i_write_owned)
  else failed("write_owned_a");

  read_own_llrs_a :
  assert property (@(posedge i_clk) i_checking && i_written |-> &(i_read_ok | ~i_live))
  else failed("read_own_llrs_a");

  // every start, also one after a stop in mid-decode, finds the pointers of a fresh decode
  restart_fresh_a :
  assert property (@(posedge i_clk) i_checking && i_restarted |-> i_fresh_ok)
  else failed("restart_fresh_a");

endmodule
