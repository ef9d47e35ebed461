// Read side of the DMA: burst issue by credit and round robin, data routed by ID.
module cfec_dma_rd
  import cfec_pkg::*;
#(
    parameter int unsigned LLR_BUF_BEATS = 256,
    parameter int unsigned RD_BUF_BEATS = 16,
    localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1),
    localparam int unsigned CLIENT_W = $clog2(DMA_RD_CLIENTS),
    localparam int unsigned INFLIGHT_W = $clog2(AXI_MAX_READS + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_run,
    // Clients
    input  logic                  i_rd_req_valid [DMA_RD_CLIENTS],
    output logic                  o_rd_req_ready [DMA_RD_CLIENTS],
    input  logic [AXI_ADDR_W-1:0] i_rd_req_addr  [DMA_RD_CLIENTS],
    input  logic [ DMA_LEN_W-1:0] i_rd_req_bytes [DMA_RD_CLIENTS],
    output logic                  o_rd_data_valid[DMA_RD_CLIENTS],
    input  logic                  i_rd_data_ready[DMA_RD_CLIENTS],
    output logic [AXI_DATA_W-1:0] o_rd_data      [DMA_RD_CLIENTS],
    output logic                  o_rd_data_last [DMA_RD_CLIENTS],
    output logic                  o_rd_data_err  [DMA_RD_CLIENTS],
    // AXI4 read channels
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast
);

  // ---------------------------------------------------------------------------
  // CLIENT IDS
  // ---------------------------------------------------------------------------
  function automatic logic [AXI_ID_W-1:0] client_id(input int unsigned client);
    case (client)
      RD_DESC:  return ID_RD_DESC;
      RD_LLR:   return ID_RD_LLR;
      RD_TABLE: return ID_RD_TABLE;
      default:  return ID_RD_PAYLOAD;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // SPLITTERS
  // ---------------------------------------------------------------------------
  logic                  burst_valid[DMA_RD_CLIENTS];
  logic [AXI_ADDR_W-1:0] burst_addr [DMA_RD_CLIENTS];
  logic [   BURST_W-1:0] burst_beats[DMA_RD_CLIENTS];
  logic                  burst_last [DMA_RD_CLIENTS];
  logic                  burst_take [DMA_RD_CLIENTS];
  logic                  room       [DMA_RD_CLIENTS];
  logic                  eligible   [DMA_RD_CLIENTS];
  logic                  flags_full [DMA_RD_CLIENTS];
  logic [  AXI_ID_W-1:0] burst_id   [DMA_RD_CLIENTS];

  for (genvar client = 0; client < DMA_RD_CLIENTS; client++) begin : g_split
    cfec_dma_split u_split (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_run        (i_run),
        .i_req_valid  (i_rd_req_valid[client]),
        .o_req_ready  (o_rd_req_ready[client]),
        .i_req_addr   (i_rd_req_addr[client]),
        .i_req_bytes  (i_rd_req_bytes[client]),
        .o_burst_valid(burst_valid[client]),
        .o_burst_addr (burst_addr[client]),
        .o_burst_beats(burst_beats[client]),
        .o_burst_last (burst_last[client]),
        .o_burst_tail (),
        .i_burst_take (burst_take[client])
    );

    assign eligible[client] = burst_valid[client] && !flags_full[client] && room[client];
    assign burst_id[client] = client_id(client);
  end

  // ---------------------------------------------------------------------------
  // ARBITRATION AND ADDRESS CHANNEL
  // ---------------------------------------------------------------------------
  logic                  issue;
  logic                  inflight_room;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [INFLIGHT_W-1:0] inflight_nxt;
  logic                  read_retired;

  assign inflight_room = inflight_r < INFLIGHT_W'(AXI_MAX_READS);

  cfec_dma_addr #(
      .CLIENTS(DMA_RD_CLIENTS)
  ) u_addr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_run        (i_run),
      .i_eligible   (eligible),
      .i_client_id  (burst_id),
      .i_burst_addr (burst_addr),
      .i_burst_beats(burst_beats),
      .i_allow      (inflight_room),
      .o_issue      (issue),
      .o_grant      (),
      .o_take       (burst_take),
      .o_axi_axvalid(o_axi_arvalid),
      .i_axi_axready(i_axi_arready),
      .o_axi_axid   (o_axi_arid),
      .o_axi_axaddr (o_axi_araddr),
      .o_axi_axlen  (o_axi_arlen),
      .o_axi_axsize (o_axi_arsize),
      .o_axi_axburst(o_axi_arburst)
  );

  // ---------------------------------------------------------------------------
  // READS IN FLIGHT
  // ---------------------------------------------------------------------------
  always_comb begin
    inflight_nxt = inflight_r;
    if (issue && !read_retired) begin
      inflight_nxt = inflight_r + 1'b1;
    end else if (!issue && read_retired) begin
      inflight_nxt = inflight_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA CHANNEL INPUT STAGE
  // ---------------------------------------------------------------------------
  logic                  r_valid_r;
  logic [  CLIENT_W-1:0] r_client_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic                  r_err_r;
  logic                  r_last_r;
  logic [  CLIENT_W-1:0] rid_client;
  logic                  rid_known;

  assign o_axi_rready = i_run;

  always_comb begin
    rid_client = '0;
    rid_known  = 1'b0;
    for (int client = 0; client < DMA_RD_CLIENTS; client++) begin
      if (i_axi_rid == client_id(client)) begin
        rid_client = CLIENT_W'(client);
        rid_known  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid && o_axi_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid && o_axi_rready) begin
      r_client_r <= rid_client;
      r_data_r <= i_axi_rdata;
      r_err_r <= (i_axi_rresp != 2'b00);
      r_last_r <= i_axi_rlast;
    end
  end

  assign read_retired = r_valid_r && r_last_r;

  // ---------------------------------------------------------------------------
  // CLIENT BUFFERS
  // ---------------------------------------------------------------------------
  for (genvar client = 0; client < DMA_RD_CLIENTS; client++) begin : g_buffer
    localparam int unsigned DEPTH = (client == RD_LLR) ? LLR_BUF_BEATS : RD_BUF_BEATS;

    logic beat_here;
    logic flag_head;
    logic flags_empty;
    logic err_sticky_r;
    logic beat_last;
    logic beat_err;

    assign beat_here = r_valid_r && (r_client_r == CLIENT_W'(client));

    // Last-burst flags
    cfec_fifo #(
        .WIDTH(1),
        .DEPTH(AXI_MAX_READS)
    ) u_flags (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (burst_take[client]),
        .i_push_data(burst_last[client]),
        .o_full     (flags_full[client]),
        .i_pop      (beat_here && r_last_r),
        .o_pop_data (flag_head),
        .o_empty    (flags_empty),
        .o_count    ()
    );

    // Error stays set to the end of the request
    assign beat_last = r_last_r && flag_head;
    assign beat_err  = r_err_r || err_sticky_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        err_sticky_r <= 1'b0;
      end else if (beat_here) begin
        err_sticky_r <= beat_err && !beat_last;
      end
    end

    cfec_dma_buffer #(
        .DEPTH(DEPTH)
    ) u_buffer (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_burst_beats   (burst_beats[client]),
        .o_room          (room[client]),
        .i_reserve       (burst_take[client]),
        .i_push          (beat_here),
        .i_push_data     (r_data_r),
        .i_push_last     (beat_last),
        .i_push_err      (beat_err),
        .i_push_burst_end(r_last_r),
        .o_valid         (o_rd_data_valid[client]),
        .i_ready         (i_rd_data_ready[client]),
        .o_data          (o_rd_data[client]),
        .o_last          (o_rd_data_last[client]),
        .o_err           (o_rd_data_err[client])
    );

`ifndef SYNTHESIS
    a_beat_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) beat_here |-> !flags_empty);
`endif
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_inflight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      inflight_r <= INFLIGHT_W'(AXI_MAX_READS));

  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_axi_rvalid && o_axi_rready |-> rid_known);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_run |-> !o_axi_rready);

  a_retire_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) read_retired |-> inflight_r != '0);
`endif

endmodule
