// Row pointer properties of the decision memory as concurrent assertions.
module cfec_decmem_sva #(
    parameter int unsigned L = 4
) (
    input logic         i_clk,
    input logic         i_checking,
    input logic         i_live_ok,
    input logic [L-1:0] i_write_owned,
    input logic [L-1:0] i_line_ok,
    input logic [L-1:0] i_live,
    input logic         i_read_ok,
    input logic         i_ended,
    input logic         i_write,
    input logic         i_captured,
    input logic         i_decoding_read_slot,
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

  write_owned_a :
  assert property (@(posedge i_clk) i_checking |-> &i_write_owned)
  else failed("write_owned_a");

  line_intact_a :
  assert property (@(posedge i_clk) i_checking |-> &(i_line_ok | ~i_live))
  else failed("line_intact_a");

  read_own_row_a :
  assert property (@(posedge i_clk) i_checking |-> i_read_ok)
  else failed("read_own_row_a");

  ended_quiet_a :
  assert property (@(posedge i_clk) i_checking && i_ended |-> !i_write)
  else failed("ended_quiet_a");

  captured_ended_a :
  assert property (@(posedge i_clk) i_checking && i_captured && i_decoding_read_slot |-> i_ended)
  else failed("captured_ended_a");

  // every start, also one after a stop in mid-decode, finds the pointers of a fresh decode
  restart_fresh_a :
  assert property (@(posedge i_clk) i_checking && i_restarted |-> i_fresh_ok)
  else failed("restart_fresh_a");

endmodule
