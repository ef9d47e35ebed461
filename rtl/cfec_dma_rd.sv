// Read side of the DMA: burst issue by credit and round robin, data routed by ID.
module cfec_dma_rd
  import cfec_pkg::*;
#(
    parameter int unsigned LLR_BUF_BEATS = 32,
    parameter int unsigned RD_BUF_BEATS = 16,
    localparam int unsigned PAGE_BYTES = 4096,
    localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1),
    localparam int unsigned CLIENT_W = $clog2(DMA_RD_CLIENTS),
    localparam int unsigned BUF_MAX = (LLR_BUF_BEATS > RD_BUF_BEATS) ? LLR_BUF_BEATS : RD_BUF_BEATS,
    localparam int unsigned CREDIT_W = $clog2(BUF_MAX + 1),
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
  // SPLITTERS AND CREDITS
  // ---------------------------------------------------------------------------
  logic                  burst_valid[DMA_RD_CLIENTS];
  logic [AXI_ADDR_W-1:0] burst_addr [DMA_RD_CLIENTS];
  logic [   BURST_W-1:0] burst_beats[DMA_RD_CLIENTS];
  logic                  burst_last [DMA_RD_CLIENTS];
  logic                  burst_take [DMA_RD_CLIENTS];
  logic [  CREDIT_W-1:0] credit_r   [DMA_RD_CLIENTS];
  logic [  CREDIT_W-1:0] credit_nxt [DMA_RD_CLIENTS];
  logic                  eligible   [DMA_RD_CLIENTS];
  logic                  flags_full [DMA_RD_CLIENTS];
  logic                  buffer_pop [DMA_RD_CLIENTS];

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

    assign eligible[client] = burst_valid[client] && !flags_full[client] &&
        (credit_r[client] >= CREDIT_W'(burst_beats[client]));
  end

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  logic [  CLIENT_W-1:0] last_grant_r;
  logic [  CLIENT_W-1:0] grant_client;
  logic                  grant_found;
  logic                  issue;
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [INFLIGHT_W-1:0] inflight_nxt;
  logic                  read_retired;

  always_comb begin
    grant_found  = 1'b0;
    grant_client = last_grant_r;
    for (int step = 1; step <= DMA_RD_CLIENTS; step++) begin
      if (!grant_found && eligible[CLIENT_W'(last_grant_r+CLIENT_W'(step))]) begin
        grant_found  = 1'b1;
        grant_client = CLIENT_W'(last_grant_r + CLIENT_W'(step));
      end
    end
  end

  assign issue = i_run && grant_found && (!o_axi_arvalid || i_axi_arready) &&
      (inflight_r < INFLIGHT_W'(AXI_MAX_READS));

  for (genvar client = 0; client < DMA_RD_CLIENTS; client++) begin : g_take
    assign burst_take[client] = issue && (grant_client == CLIENT_W'(client));
  end

  // ---------------------------------------------------------------------------
  // ADDRESS CHANNEL
  // ---------------------------------------------------------------------------
  logic                  arvalid_r;
  logic [  AXI_ID_W-1:0] arid_r;
  logic [AXI_ADDR_W-1:0] araddr_r;
  logic [ AXI_LEN_W-1:0] arlen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
      arid_r <= '0;
      araddr_r <= '0;
      arlen_r <= '0;
      last_grant_r <= '0;
    end else begin
      if (issue) begin
        arvalid_r <= 1'b1;
        arid_r <= client_id(32'(grant_client));
        araddr_r <= burst_addr[grant_client];
        arlen_r <= AXI_LEN_W'(burst_beats[grant_client] - 1'b1);
        last_grant_r <= grant_client;
      end else if (i_axi_arready) begin
        arvalid_r <= 1'b0;
      end
    end
  end

  assign o_axi_arvalid = arvalid_r;
  assign o_axi_arid = arid_r;
  assign o_axi_araddr = araddr_r;
  assign o_axi_arlen = arlen_r;
  assign o_axi_arsize = 3'd4;
  assign o_axi_arburst = 2'b01;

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
  typedef struct packed {
    logic last;
    logic err;
  } beat_flags_t;

  for (genvar client = 0; client < DMA_RD_CLIENTS; client++) begin : g_buffer
    localparam int unsigned DEPTH = (client == RD_LLR) ? LLR_BUF_BEATS : RD_BUF_BEATS;

    logic                         beat_here;
    logic                         flag_head;
    logic                         flags_empty;
    logic                         err_sticky_r;
    logic                         buffer_empty;
    logic                         beat_flags_empty;
    beat_flags_t                  beat_flags_in;
    beat_flags_t                  beat_flags_out;
    logic        [AXI_DATA_W-1:0] beat_data_out;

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
    assign beat_flags_in.last = r_last_r && flag_head;
    assign beat_flags_in.err  = r_err_r || err_sticky_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        err_sticky_r <= 1'b0;
      end else if (beat_here) begin
        err_sticky_r <= beat_flags_in.err && !beat_flags_in.last;
      end
    end

    // Beat buffer
    // Data and flags sit in two queues moved together, because one 130-bit queue of 32 beats would
    // pass the 4,096-bit limit of a flop array.
    cfec_fifo #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(DEPTH)
    ) u_buffer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (beat_here),
        .i_push_data(r_data_r),
        .o_full     (),
        .i_pop      (buffer_pop[client]),
        .o_pop_data (beat_data_out),
        .o_empty    (buffer_empty),
        .o_count    ()
    );

    cfec_fifo #(
        .WIDTH($bits(beat_flags_t)),
        .DEPTH(DEPTH)
    ) u_beat_flags (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (beat_here),
        .i_push_data(beat_flags_in),
        .o_full     (),
        .i_pop      (buffer_pop[client]),
        .o_pop_data (beat_flags_out),
        .o_empty    (beat_flags_empty),
        .o_count    ()
    );

    assign o_rd_data_valid[client] = !buffer_empty;
    assign o_rd_data[client] = beat_data_out;
    assign o_rd_data_last[client] = beat_flags_out.last;
    assign o_rd_data_err[client] = beat_flags_out.err;
    assign buffer_pop[client] = !buffer_empty && i_rd_data_ready[client];

    // Credits are free beats not yet promised to a burst
    always_comb begin
      credit_nxt[client] = credit_r[client];
      if (burst_take[client]) begin
        credit_nxt[client] = credit_nxt[client] - CREDIT_W'(burst_beats[client]);
      end
      if (buffer_pop[client]) begin
        credit_nxt[client] = credit_nxt[client] + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r[client] <= CREDIT_W'(DEPTH);
      end else begin
        credit_r[client] <= credit_nxt[client];
      end
    end

`ifndef SYNTHESIS
    a_beat_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_here |-> !flags_empty);

    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[client] <= CREDIT_W'(DEPTH));

    a_buffers_in_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_flags_empty == buffer_empty);
`endif
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));

  a_ar_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> (int'(o_axi_araddr[11:0]) + BYTES_PER_BEAT * (int'(o_axi_arlen) + 1) <= PAGE_BYTES));

  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> o_axi_arlen < AXI_LEN_W'(AXI_MAX_BURST));

  a_inflight_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inflight_r <= INFLIGHT_W'(AXI_MAX_READS));

  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid && o_axi_rready |-> rid_known);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_run |-> !o_axi_rready);

  a_retire_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_retired |-> inflight_r != '0);
`endif

endmodule
