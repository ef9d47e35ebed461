// One-read one-write RAM wrapper with a bit mask, flops up to 4,096 bits and a register-file macro above.
module cfec_ram_1r1w #(
    parameter int unsigned DEPTH     = 128,
    parameter int unsigned WIDTH     = 64,
    parameter bit          USE_MACRO = (DEPTH * WIDTH > 4096)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic [        WIDTH-1:0] i_wr_mask,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end else if ((DEPTH == 128) && (WIDTH == 64)) begin : g_macro_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (i_rd_addr),
        .rdata_out(o_rd_data),
        .wen_in   (i_wr_en),
        .waddr_in (i_wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (i_wr_mask)
    );
  end else begin : g_no_macro
    $error("cfec_ram_1r1w: no macro of %0d x %0d bits", DEPTH, WIDTH);
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // The macro leaves a read of the row being written undefined.
  read_write_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_wr_en && i_rd_en) |-> (i_wr_addr != i_rd_addr));

  write_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_wr_en |-> !$isunknown(i_wr_addr));
`endif

endmodule
