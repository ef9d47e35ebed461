// Write side of the DMA: bursts in address order, data in the same order, done per request.
module cfec_dma_wr
  import cfec_pkg::*;
#(
    parameter int unsigned WR_MAX_BURSTS = 16,  // bursts awaiting B
    parameter int unsigned ORDER_DEPTH = 4,
    localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1),
    localparam int unsigned CLIENT_W = (DMA_WR_CLIENTS > 1) ? $clog2(DMA_WR_CLIENTS) : 1,
    localparam int unsigned OUTSTANDING_W = $clog2(WR_MAX_BURSTS + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_run,
    // Clients
    input  logic                  i_wr_req_valid [DMA_WR_CLIENTS],
    output logic                  o_wr_req_ready [DMA_WR_CLIENTS],
    input  logic [AXI_ADDR_W-1:0] i_wr_req_addr  [DMA_WR_CLIENTS],
    input  logic [ DMA_LEN_W-1:0] i_wr_req_bytes [DMA_WR_CLIENTS],
    input  logic                  i_wr_data_valid[DMA_WR_CLIENTS],
    output logic                  o_wr_data_ready[DMA_WR_CLIENTS],
    input  logic [AXI_DATA_W-1:0] i_wr_data      [DMA_WR_CLIENTS],
    output logic                  o_wr_done_valid[DMA_WR_CLIENTS],
    output logic                  o_wr_done_err  [DMA_WR_CLIENTS],
    // AXI4 write channels
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp
);

  // ---------------------------------------------------------------------------
  // CLIENT IDS
  // ---------------------------------------------------------------------------
  function automatic logic [AXI_ID_W-1:0] client_id(input int unsigned client);
    case (client)
      WR_JOB:  return ID_WR_JOB;
      default: return ID_WR_ENC;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // SPLITTERS
  // ---------------------------------------------------------------------------
  logic                  burst_valid[DMA_WR_CLIENTS];
  logic [AXI_ADDR_W-1:0] burst_addr [DMA_WR_CLIENTS];
  logic [   BURST_W-1:0] burst_beats[DMA_WR_CLIENTS];
  logic                  burst_last [DMA_WR_CLIENTS];
  logic [           3:0] burst_tail [DMA_WR_CLIENTS];
  logic                  burst_take [DMA_WR_CLIENTS];
  logic                  flags_full [DMA_WR_CLIENTS];
  logic                  eligible   [DMA_WR_CLIENTS];
  logic [  AXI_ID_W-1:0] burst_id   [DMA_WR_CLIENTS];

  for (genvar client = 0; client < DMA_WR_CLIENTS; client++) begin : g_split
    cfec_dma_split u_split (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_run        (i_run),
        .i_req_valid  (i_wr_req_valid[client]),
        .o_req_ready  (o_wr_req_ready[client]),
        .i_req_addr   (i_wr_req_addr[client]),
        .i_req_bytes  (i_wr_req_bytes[client]),
        .o_burst_valid(burst_valid[client]),
        .o_burst_addr (burst_addr[client]),
        .o_burst_beats(burst_beats[client]),
        .o_burst_last (burst_last[client]),
        .o_burst_tail (burst_tail[client]),
        .i_burst_take (burst_take[client])
    );

    assign eligible[client] = burst_valid[client] && !flags_full[client];
    assign burst_id[client] = client_id(client);
  end

  // ---------------------------------------------------------------------------
  // ARBITRATION AND ADDRESS CHANNEL
  // ---------------------------------------------------------------------------
  logic [     CLIENT_W-1:0] grant_client;
  logic                     issue;
  logic                     issue_room;
  logic                     order_full;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] outstanding_nxt;
  logic                     b_valid_r;

  assign issue_room = !order_full && (outstanding_r < OUTSTANDING_W'(WR_MAX_BURSTS));

  cfec_dma_addr #(
      .CLIENTS(DMA_WR_CLIENTS)
  ) u_addr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (i_run),
      .i_eligible   (eligible),
      .i_client_id  (burst_id),
      .i_burst_addr (burst_addr),
      .i_burst_beats(burst_beats),
      .i_allow      (issue_room),
      .o_issue      (issue),
      .o_grant      (grant_client),
      .o_take       (burst_take),
      .o_axi_axvalid(o_axi_awvalid),
      .i_axi_axready(i_axi_awready),
      .o_axi_axid   (o_axi_awid),
      .o_axi_axaddr (o_axi_awaddr),
      .o_axi_axlen  (o_axi_awlen),
      .o_axi_axsize (o_axi_awsize),
      .o_axi_axburst(o_axi_awburst)
  );

  // ---------------------------------------------------------------------------
  // BURSTS AWAITING B
  // ---------------------------------------------------------------------------
  always_comb begin
    outstanding_nxt = outstanding_r;
    if (issue && !b_valid_r) begin
      outstanding_nxt = outstanding_r + 1'b1;
    end else if (!issue && b_valid_r) begin
      outstanding_nxt = outstanding_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA ORDER QUEUE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [BURST_W-1:0]  beats;
    logic                partial;  // last beat takes a partial strobe
    logic [3:0]          tail;
  } order_t;

  order_t order_in;
  order_t order_head;
  logic   order_empty;
  logic   order_pop;

  assign order_in.client = grant_client;
  assign order_in.beats = burst_beats[grant_client];
  assign order_in.partial = burst_last[grant_client] && (burst_tail[grant_client] != 4'h0);
  assign order_in.tail = burst_tail[grant_client];

  cfec_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (issue),
      .i_push_data(order_in),
      .o_full     (order_full),
      .i_pop      (order_pop),
      .o_pop_data (order_head),
      .o_empty    (order_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // DATA CHANNEL
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  logic                  w_active_r;
  logic                  w_active_nxt;
  logic   [CLIENT_W-1:0] w_client_r;
  logic   [CLIENT_W-1:0] w_client_nxt;
  logic   [ BURST_W-1:0] w_beats_left_r;
  logic   [ BURST_W-1:0] w_beats_left_nxt;
  logic                  w_partial_r;
  logic                  w_partial_nxt;
  logic   [         3:0] w_tail_r;
  logic   [         3:0] w_tail_nxt;
  logic                  w_last_beat;
  logic                  w_move;
  logic                  wout_full;
  logic                  wout_empty;
  wbeat_t                wbeat_in;
  wbeat_t                wbeat_out;

  assign w_last_beat = (w_beats_left_r == BURST_W'(1));
  assign w_move = w_active_r && i_wr_data_valid[w_client_r] && !wout_full;

  for (genvar client = 0; client < DMA_WR_CLIENTS; client++) begin : g_wready
    assign o_wr_data_ready[client] = i_run && w_active_r && !wout_full &&
        (w_client_r == CLIENT_W'(client));
  end

  always_comb begin
    w_active_nxt = w_active_r;
    w_client_nxt = w_client_r;
    w_beats_left_nxt = w_beats_left_r;
    w_partial_nxt = w_partial_r;
    w_tail_nxt = w_tail_r;
    order_pop = 1'b0;

    if (w_move) begin
      w_beats_left_nxt = w_beats_left_r - 1'b1;
      if (w_last_beat) begin
        w_active_nxt = 1'b0;
      end
    end

    if ((!w_active_r || (w_move && w_last_beat)) && !order_empty) begin
      order_pop = 1'b1;
      w_active_nxt = 1'b1;
      w_client_nxt = order_head.client;
      w_beats_left_nxt = order_head.beats;
      w_partial_nxt = order_head.partial;
      w_tail_nxt = order_head.tail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r <= 1'b0;
      w_client_r <= '0;
      w_beats_left_r <= '0;
      w_partial_r <= 1'b0;
      w_tail_r <= '0;
    end else begin
      w_active_r <= w_active_nxt;
      w_client_r <= w_client_nxt;
      w_beats_left_r <= w_beats_left_nxt;
      w_partial_r <= w_partial_nxt;
      w_tail_r <= w_tail_nxt;
    end
  end

  // Strobes
  always_comb begin
    wbeat_in.data = i_wr_data[w_client_r];
    wbeat_in.last = w_last_beat;
    wbeat_in.strb = '1;
    if (w_last_beat && w_partial_r) begin
      wbeat_in.strb = (AXI_STRB_W'(1) << w_tail_r) - 1'b1;
    end
  end

  // Output queue, so that WREADY reaches no client
  cfec_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(2)
  ) u_wout (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (w_move),
      .i_push_data(wbeat_in),
      .o_full     (wout_full),
      .i_pop      (o_axi_wvalid && i_axi_wready),
      .o_pop_data (wbeat_out),
      .o_empty    (wout_empty),
      .o_count    ()
  );

  assign o_axi_wvalid = !wout_empty;
  assign o_axi_wdata  = wbeat_out.data;
  assign o_axi_wstrb  = wbeat_out.strb;
  // The queue storage has no reset, so WLAST is gated to stay known while WVALID is low
  assign o_axi_wlast  = o_axi_wvalid && wbeat_out.last;

  // ---------------------------------------------------------------------------
  // RESPONSE CHANNEL
  // ---------------------------------------------------------------------------
  logic [CLIENT_W-1:0] b_client_r;
  logic                b_err_r;
  logic [CLIENT_W-1:0] bid_client;
  logic                bid_known;

  assign o_axi_bready = i_run;

  always_comb begin
    bid_client = '0;
    bid_known  = 1'b0;
    for (int client = 0; client < DMA_WR_CLIENTS; client++) begin
      if (i_axi_bid == client_id(client)) begin
        bid_client = CLIENT_W'(client);
        bid_known  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid && o_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid && o_axi_bready) begin
      b_client_r <= bid_client;
      b_err_r <= (i_axi_bresp != 2'b00);
    end
  end

  // ---------------------------------------------------------------------------
  // COMPLETION PER REQUEST
  // ---------------------------------------------------------------------------
  for (genvar client = 0; client < DMA_WR_CLIENTS; client++) begin : g_done
    logic b_here;
    logic flag_head;
    logic flags_empty;
    logic err_sticky_r;
    logic done_valid_r;
    logic done_err_r;

    assign b_here = b_valid_r && (b_client_r == CLIENT_W'(client));

    cfec_fifo #(
        .WIDTH(1),
        .DEPTH(WR_MAX_BURSTS)
    ) u_flags (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (burst_take[client]),
        .i_push_data(burst_last[client]),
        .o_full     (flags_full[client]),
        .i_pop      (b_here),
        .o_pop_data (flag_head),
        .o_empty    (flags_empty),
        .o_count    ()
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        err_sticky_r <= 1'b0;
        done_valid_r <= 1'b0;
        done_err_r   <= 1'b0;
      end else begin
        done_valid_r <= b_here && flag_head;
        if (b_here) begin
          done_err_r   <= b_err_r || err_sticky_r;
          err_sticky_r <= (b_err_r || err_sticky_r) && !flag_head;
        end
      end
    end

    assign o_wr_done_valid[client] = done_valid_r;
    assign o_wr_done_err[client]   = done_err_r;

`ifndef SYNTHESIS
    a_response_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) b_here |-> !flags_empty);
`endif
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wstrb
  ) && $stable(
      o_axi_wlast
  ));

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      outstanding_r <= OUTSTANDING_W'(WR_MAX_BURSTS));

  a_bid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_axi_bvalid && o_axi_bready |-> bid_known);

  a_response_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) b_valid_r |-> outstanding_r != '0);

  a_data_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) w_move |-> w_beats_left_r != '0);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_run |-> !o_axi_bready);
`endif

endmodule
