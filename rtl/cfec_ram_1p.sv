// One-port RAM wrapper, flops up to 4,096 bits and an SRAM macro above.
module cfec_ram_1p #(
    parameter int unsigned DEPTH     = 64,
    parameter int unsigned WIDTH     = 256,
    parameter bit          USE_MACRO = (DEPTH * WIDTH > 4096)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end else if ((DEPTH == 64) && (WIDTH == 256)) begin : g_macro_64x256
    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_no_macro
    $error("cfec_ram_1p: no macro of %0d x %0d bits", DEPTH, WIDTH);
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  access_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_en |-> !$isunknown({i_we, i_addr}));

  address_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
