// Round-robin burst arbiter and AXI4 address register, shared by the read and write sides.
module cfec_dma_addr
  import cfec_pkg::*;
#(
    parameter int unsigned CLIENTS = 4,
    localparam int unsigned PAGE_BYTES = 4096,
    localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1),
    localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_run,
    // Pending bursts
    input  logic                  i_eligible   [CLIENTS],
    input  logic [  AXI_ID_W-1:0] i_client_id  [CLIENTS],
    input  logic [AXI_ADDR_W-1:0] i_burst_addr [CLIENTS],
    input  logic [   BURST_W-1:0] i_burst_beats[CLIENTS],
    input  logic                  i_allow,                 // room downstream of the issue
    output logic                  o_issue,
    output logic [  CLIENT_W-1:0] o_grant,
    output logic                  o_take       [CLIENTS],
    // AXI4 address channel
    output logic                  o_axi_axvalid,
    input  logic                  i_axi_axready,
    output logic [  AXI_ID_W-1:0] o_axi_axid,
    output logic [AXI_ADDR_W-1:0] o_axi_axaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_axlen,
    output logic [           2:0] o_axi_axsize,
    output logic [           1:0] o_axi_axburst
);

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  logic [CLIENT_W-1:0] last_grant_r;
  logic [CLIENT_W-1:0] grant_client;
  logic                grant_found;

  // Search from the client after the last grant
  always_comb begin
    logic [CLIENT_W:0] candidate;
    grant_found  = 1'b0;
    grant_client = last_grant_r;
    for (int step = 1; step <= CLIENTS; step++) begin
      candidate = (CLIENT_W + 1)'(last_grant_r) + (CLIENT_W + 1)'(step);
      if (candidate >= (CLIENT_W + 1)'(CLIENTS)) begin
        candidate = candidate - (CLIENT_W + 1)'(CLIENTS);
      end
      if (!grant_found && i_eligible[candidate[CLIENT_W-1:0]]) begin
        grant_found  = 1'b1;
        grant_client = candidate[CLIENT_W-1:0];
      end
    end
  end

  assign o_issue = i_run && grant_found && i_allow && (!o_axi_axvalid || i_axi_axready);
  assign o_grant = grant_client;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_take
    assign o_take[client] = o_issue && (grant_client == CLIENT_W'(client));
  end

  // ---------------------------------------------------------------------------
  // ADDRESS REGISTER
  // ---------------------------------------------------------------------------
  logic                  axvalid_r;
  logic [  AXI_ID_W-1:0] axid_r;
  logic [AXI_ADDR_W-1:0] axaddr_r;
  logic [ AXI_LEN_W-1:0] axlen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axvalid_r <= 1'b0;
      axid_r <= '0;
      axaddr_r <= '0;
      axlen_r <= '0;
      last_grant_r <= '0;
    end else begin
      if (o_issue) begin
        axvalid_r <= 1'b1;
        axid_r <= i_client_id[grant_client];
        axaddr_r <= i_burst_addr[grant_client];
        axlen_r <= AXI_LEN_W'(i_burst_beats[grant_client] - 1'b1);
        last_grant_r <= grant_client;
      end else if (i_axi_axready) begin
        axvalid_r <= 1'b0;
      end
    end
  end

  assign o_axi_axvalid = axvalid_r;
  assign o_axi_axid = axid_r;
  assign o_axi_axaddr = axaddr_r;
  assign o_axi_axlen = axlen_r;
  assign o_axi_axsize = 3'd4;
  assign o_axi_axburst = 2'b01;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_ax_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_axi_axvalid && !i_axi_axready |=> o_axi_axvalid && $stable(
      o_axi_axid
  ) && $stable(
      o_axi_axaddr
  ) && $stable(
      o_axi_axlen
  ));

  a_ax_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_axi_axvalid |-> (int'(o_axi_axaddr[11:0]) + BYTES_PER_BEAT * (int'(o_axi_axlen) + 1) <= PAGE_BYTES));

  a_ax_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_axi_axvalid |-> o_axi_axlen < AXI_LEN_W'(AXI_MAX_BURST));

  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_issue |-> i_eligible[grant_client]);

  a_last_grant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) int'(last_grant_r) < CLIENTS);
`endif

endmodule
