// Request queue of one DMA client, cut into bursts that stay inside 4 KB.
module cfec_dma_split
  import cfec_pkg::*;
#(
    parameter int unsigned REQ_DEPTH = 2,
    localparam int unsigned PAGE_BYTES = 4096,
    localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 4,
    localparam int unsigned BEATS_W = DMA_LEN_W - 3,
    localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_run,
    // Client request
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  logic [AXI_ADDR_W-1:0] i_req_addr,
    input  logic [ DMA_LEN_W-1:0] i_req_bytes,
    // Next burst
    output logic                  o_burst_valid,
    output logic [AXI_ADDR_W-1:0] o_burst_addr,
    output logic [   BURST_W-1:0] o_burst_beats,
    output logic                  o_burst_last,   // last burst of its request
    output logic [           3:0] o_burst_tail,   // bytes of the request modulo 16
    input  logic                  i_burst_take
);

  // ---------------------------------------------------------------------------
  // REQUEST QUEUE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [DMA_LEN_W-1:0]   bytes;
  } request_t;

  request_t queue_in;
  request_t queue_head;
  logic     queue_full;
  logic     queue_empty;
  logic     queue_pop;

  assign queue_in.beat_addr = i_req_addr[AXI_ADDR_W-1:4];
  assign queue_in.bytes = i_req_bytes;
  assign o_req_ready = i_run && !queue_full;

  cfec_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQ_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_req_valid && o_req_ready),
      .i_push_data(queue_in),
      .o_full     (queue_full),
      .i_pop      (queue_pop),
      .o_pop_data (queue_head),
      .o_empty    (queue_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // BURST SIZE
  // ---------------------------------------------------------------------------
  // Only the last 16 beats of a 4 KB page can limit a burst.
  function automatic logic [BURST_W-1:0] burst_size(input logic [7:0] page_beat,
                                                    input logic [BEATS_W-1:0] beats_left);
    logic [BURST_W-1:0] to_boundary;
    if (page_beat[7:4] == 4'hF) begin
      to_boundary = BURST_W'(AXI_MAX_BURST) - BURST_W'(page_beat[3:0]);
    end else begin
      to_boundary = BURST_W'(AXI_MAX_BURST);
    end
    if (beats_left < BEATS_W'(to_boundary)) begin
      return BURST_W'(beats_left);
    end
    return to_boundary;
  endfunction

  // ---------------------------------------------------------------------------
  // CURRENT REQUEST
  // ---------------------------------------------------------------------------
  // The size and last flag of the pending burst are registered, so the arbiter reads them straight
  // from flops and a take only selects among next states computed from registers.
  logic                   active_r;
  logic                   active_nxt;
  logic [BEAT_ADDR_W-1:0] beat_addr_r;
  logic [BEAT_ADDR_W-1:0] beat_addr_nxt;
  logic [    BEATS_W-1:0] beats_left_r;
  logic [    BEATS_W-1:0] beats_left_nxt;
  logic [    BURST_W-1:0] burst_beats_r;
  logic [    BURST_W-1:0] burst_beats_nxt;
  logic                   burst_last_r;
  logic                   burst_last_nxt;
  logic [            3:0] tail_r;
  logic [            3:0] tail_nxt;

  assign o_burst_valid = active_r;
  assign o_burst_addr  = {beat_addr_r, 4'h0};
  assign o_burst_beats = burst_beats_r;
  assign o_burst_last  = burst_last_r;
  assign o_burst_tail  = tail_r;

  // ---------------------------------------------------------------------------
  // ADVANCE
  // ---------------------------------------------------------------------------
  logic [BEAT_ADDR_W-1:0] step_addr;
  logic [    BEATS_W-1:0] step_left;
  logic [    BURST_W-1:0] step_beats;
  logic [    BEATS_W-1:0] head_left;
  logic [    BURST_W-1:0] head_beats;

  // After the pending burst
  assign step_addr  = beat_addr_r + BEAT_ADDR_W'(burst_beats_r);
  assign step_left  = beats_left_r - BEATS_W'(burst_beats_r);
  assign step_beats = burst_size(step_addr[7:0], step_left);

  // First burst of the queued request
  assign head_left  = BEATS_W'(((DMA_LEN_W + 1)'(queue_head.bytes) + (DMA_LEN_W + 1)'(15)) >> 4);
  assign head_beats = burst_size(queue_head.beat_addr[7:0], head_left);

  always_comb begin
    active_nxt = active_r;
    beat_addr_nxt = beat_addr_r;
    beats_left_nxt = beats_left_r;
    burst_beats_nxt = burst_beats_r;
    burst_last_nxt = burst_last_r;
    tail_nxt = tail_r;
    queue_pop = 1'b0;

    if (i_burst_take) begin
      beat_addr_nxt   = step_addr;
      beats_left_nxt  = step_left;
      burst_beats_nxt = step_beats;
      burst_last_nxt  = (step_left == BEATS_W'(step_beats));
      if (burst_last_r) begin
        active_nxt = 1'b0;
      end
    end

    if ((!active_r || (i_burst_take && burst_last_r)) && !queue_empty) begin
      queue_pop = 1'b1;
      active_nxt = 1'b1;
      beat_addr_nxt = queue_head.beat_addr;
      beats_left_nxt = head_left;
      burst_beats_nxt = head_beats;
      burst_last_nxt = (head_left == BEATS_W'(head_beats));
      tail_nxt = queue_head.bytes[3:0];
    end
  end

  // The last flag resets to 1 to match an idle splitter, which has no beats left.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      beat_addr_r <= '0;
      beats_left_r <= '0;
      burst_beats_r <= '0;
      burst_last_r <= 1'b1;
      tail_r <= '0;
    end else begin
      active_r <= active_nxt;
      beat_addr_r <= beat_addr_nxt;
      beats_left_r <= beats_left_nxt;
      burst_beats_r <= burst_beats_nxt;
      burst_last_r <= burst_last_nxt;
      tail_r <= tail_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic [BURST_W-1:0] burst_beats_check;

  assign burst_beats_check = burst_size(beat_addr_r[7:0], beats_left_r);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req_addr
  ) && $stable(
      i_req_bytes
  ));

  a_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_req_valid |-> (i_req_addr[3:0] == 4'h0) && (i_req_bytes != '0));

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_burst_take |-> o_burst_valid);

  a_burst_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_burst_valid |-> (burst_beats_r != '0) && (burst_beats_r <= BURST_W'(AXI_MAX_BURST)));

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_burst_valid |-> (int'(beat_addr_r[7:0]) + int'(burst_beats_r) <= PAGE_BYTES / BYTES_PER_BEAT));

  a_burst_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) burst_beats_r == burst_beats_check);

  a_last_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      burst_last_r == (beats_left_r == BEATS_W'(burst_beats_r)));
`endif

endmodule
