// AXI4 master shared by the read and write clients of the block.
module cfec_dma
  import cfec_pkg::*;
#(
    parameter int unsigned LLR_BUF_BEATS = 256,
    parameter int unsigned RD_BUF_BEATS  = 16,
    parameter int unsigned WR_MAX_BURSTS = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Read clients
    input  logic                  i_rd_req_valid [DMA_RD_CLIENTS],
    output logic                  o_rd_req_ready [DMA_RD_CLIENTS],
    input  logic [AXI_ADDR_W-1:0] i_rd_req_addr  [DMA_RD_CLIENTS],
    input  logic [ DMA_LEN_W-1:0] i_rd_req_bytes [DMA_RD_CLIENTS],
    output logic                  o_rd_data_valid[DMA_RD_CLIENTS],
    input  logic                  i_rd_data_ready[DMA_RD_CLIENTS],
    output logic [AXI_DATA_W-1:0] o_rd_data      [DMA_RD_CLIENTS],
    output logic                  o_rd_data_last [DMA_RD_CLIENTS],
    output logic                  o_rd_data_err  [DMA_RD_CLIENTS],
    // Write clients
    input  logic                  i_wr_req_valid [DMA_WR_CLIENTS],
    output logic                  o_wr_req_ready [DMA_WR_CLIENTS],
    input  logic [AXI_ADDR_W-1:0] i_wr_req_addr  [DMA_WR_CLIENTS],
    input  logic [ DMA_LEN_W-1:0] i_wr_req_bytes [DMA_WR_CLIENTS],
    input  logic                  i_wr_data_valid[DMA_WR_CLIENTS],
    output logic                  o_wr_data_ready[DMA_WR_CLIENTS],
    input  logic [AXI_DATA_W-1:0] i_wr_data      [DMA_WR_CLIENTS],
    output logic                  o_wr_done_valid[DMA_WR_CLIENTS],
    output logic                  o_wr_done_err  [DMA_WR_CLIENTS],
    // AXI4 master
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
    input  logic [           1:0] i_axi_bresp,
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
  // RESET RELEASE
  // ---------------------------------------------------------------------------
  // Every ready stays low for one more cycle after reset rises, and the
  // reset input also gates the channel outputs so that nothing moves in the
  // first cycle of a reset, before the flops have cleared.
  logic run_r;
  logic live;
  logic awvalid;
  logic wvalid;
  logic arvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign live = run_r && i_rst_n;
  assign o_axi_awvalid = awvalid && i_rst_n;
  assign o_axi_wvalid = wvalid && i_rst_n;
  assign o_axi_arvalid = arvalid && i_rst_n;

  // ---------------------------------------------------------------------------
  // READ SIDE
  // ---------------------------------------------------------------------------
  cfec_dma_rd #(
      .LLR_BUF_BEATS(LLR_BUF_BEATS),
      .RD_BUF_BEATS (RD_BUF_BEATS)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (live),
      .i_rd_req_valid (i_rd_req_valid),
      .o_rd_req_ready (o_rd_req_ready),
      .i_rd_req_addr  (i_rd_req_addr),
      .i_rd_req_bytes (i_rd_req_bytes),
      .o_rd_data_valid(o_rd_data_valid),
      .i_rd_data_ready(i_rd_data_ready),
      .o_rd_data      (o_rd_data),
      .o_rd_data_last (o_rd_data_last),
      .o_rd_data_err  (o_rd_data_err),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // WRITE SIDE
  // ---------------------------------------------------------------------------
  cfec_dma_wr #(
      .WR_MAX_BURSTS(WR_MAX_BURSTS)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (live),
      .i_wr_req_valid (i_wr_req_valid),
      .o_wr_req_ready (o_wr_req_ready),
      .i_wr_req_addr  (i_wr_req_addr),
      .i_wr_req_bytes (i_wr_req_bytes),
      .i_wr_data_valid(i_wr_data_valid),
      .o_wr_data_ready(o_wr_data_ready),
      .i_wr_data      (i_wr_data),
      .o_wr_done_valid(o_wr_done_valid),
      .o_wr_done_err  (o_wr_done_err),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !live |->
      !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid && !o_axi_bready && !o_axi_rready);

  a_ready_out_of_reset :
  assert property (@(posedge i_clk) live |-> o_axi_bready && o_axi_rready);
`endif

endmodule
