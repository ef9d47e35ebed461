// Min-sum f/g processing array, 32 elements per path.
module cfec_array
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // EXECUTE
    input logic                      i_exec_step,
    input logic                      i_exec_g,
    input logic                      i_exec_src_ch,
    input logic                      i_exec_narrow,
    input logic    [     LOG2_W-1:0] i_exec_stage,
    input logic    [            3:0] i_exec_row,
    input logic                      i_exec_dst_macro,
    input llr_t                      i_rd_a          [L][PE_PER_PATH],
    input llr_t                      i_rd_b          [L][PE_PER_PATH],
    input ch_llr_t                   i_ch_llr        [2][PE_PER_PATH],
    input logic    [PE_PER_PATH-1:0] i_beta          [L],
    input logic    [          L-1:0] i_live,

    // RESULT AND STAGE WRITE
    output logic              o_wr_valid,
    output logic [LOG2_W-1:0] o_wr_stage,
    output logic [       3:0] o_wr_row,
    output logic              o_wr_macro,
    output llr_t              o_wr_llr  [L][PE_PER_PATH],
    output logic [     L-1:0] o_wr_mask
);

  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned NARROW_HALF = LANES / 2;  // N = 32 pairs lanes i and i + 16 of one group

  // ---------------------------------------------------------------------------
  // ELEMENTS
  // ---------------------------------------------------------------------------
  function automatic llr_t f_min(input llr_t a, input llr_t b);
    logic [LLR_W-1:0] magnitude_a;
    logic [LLR_W-1:0] magnitude_b;
    logic [LLR_W-1:0] magnitude;
    magnitude_a = a[LLR_W-1] ? -a : a;
    magnitude_b = b[LLR_W-1] ? -b : b;
    magnitude   = (magnitude_a < magnitude_b) ? magnitude_a : magnitude_b;
    return (a[LLR_W-1] ^ b[LLR_W-1]) ? llr_t'(-magnitude) : llr_t'(magnitude);
  endfunction

  function automatic llr_t g_sum(input llr_t a, input llr_t b, input logic bit_value);
    logic signed [LLR_W:0] total;
    total = (LLR_W + 1)'(b) + (bit_value ? -(LLR_W + 1)'(a) : (LLR_W + 1)'(a));
    if (total > (LLR_W + 1)'(LLR_MAX)) begin
      return llr_t'(LLR_MAX);
    end else if (total < -(LLR_W + 1)'(LLR_MAX)) begin
      return llr_t'(-LLR_MAX);
    end
    return llr_t'(total);
  endfunction

  // ---------------------------------------------------------------------------
  // OPERANDS AND RESULTS
  // ---------------------------------------------------------------------------
  llr_t ch_a[LANES];
  llr_t ch_b[LANES];
  llr_t result[L][LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ch_a[lane] = llr_t'(i_ch_llr[0][lane]);
      ch_b[lane] = llr_t'(i_ch_llr[1][lane]);
      if (i_exec_narrow) begin
        ch_b[lane] = (lane < NARROW_HALF) ? llr_t'(i_ch_llr[0][lane+NARROW_HALF]) : '0;
      end
    end

    for (int path = 0; path < L; path++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        llr_t a;
        llr_t b;
        a = i_exec_src_ch ? ch_a[lane] : i_rd_a[path][lane];
        b = i_exec_src_ch ? ch_b[lane] : i_rd_b[path][lane];
        result[path][lane] = i_exec_g ? g_sum(a, b, i_beta[path][lane]) : f_min(a, b);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTER
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= 1'b0;
    end else begin
      o_wr_valid <= i_exec_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_exec_step) begin
      o_wr_stage <= i_exec_stage - 1'b1;
      o_wr_row   <= i_exec_row;
      o_wr_macro <= i_exec_dst_macro;
      o_wr_mask  <= i_live;
      o_wr_llr   <= result;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // internal LLRs stay symmetric, so |a| never overflows
  for (genvar path = 0; path < L; path++) begin : g_range_check
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      operand_range_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
          (i_exec_step && i_live[path] && !i_exec_src_ch) |->
          (i_rd_a[path][lane] != llr_t'(-128)) && (i_rd_b[path][lane] != llr_t'(-128)));
    end
  end

  step_stage_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_exec_step |-> (i_exec_stage != '0));
`endif

endmodule
