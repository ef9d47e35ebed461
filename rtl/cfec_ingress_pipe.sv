// Scaling, position mapping and bank scheduling of ingress beats.
module cfec_ingress_pipe
  import cfec_pkg::*;
  import cfec_tables_pkg::*;
#(
    localparam int unsigned LANES   = STREAM_LANES,
    localparam int unsigned BANK_W  = $clog2(CH_BANKS),
    localparam int unsigned ENTRY_W = IDX_W - BANK_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry: a beat, a job end, or both
    input  logic                                i_valid,
    output logic                                o_advance,
    input  logic    [  LANES-1:0]               i_mask,
    input  logic    [  LANES-1:0][IN_LLR_W-1:0] i_llr,
    input  logic    [  LANES-1:0][     E_W-1:0] i_index,
    input  logic    [SCALE_W-1:0]               i_factor,
    input  logic    [SHIFT_W-1:0]               i_shift,
    input  logic                                i_puncture,
    input  logic    [ LOG2_W-1:0]               i_log2n,
    input  logic    [  IDX_W-1:0]               i_offset,    // N - E when punctured
    input  logic    [ HALF_W-1:0]               i_half,
    input  logic                                i_done,
    input  status_e                             i_status,
    input  logic                                i_has_half,

    // Buffer writes
    output logic                              o_wr_valid,
    output logic    [HALF_W-1:0]              o_wr_half,
    output logic    [ LANES-1:0]              o_wr_lane,
    output logic    [ LANES-1:0][ BANK_W-1:0] o_wr_bank,
    output logic    [ LANES-1:0][ENTRY_W-1:0] o_wr_entry,
    output ch_llr_t [ LANES-1:0]              o_wr_llr,

    // Job end
    output logic                 o_done_valid,
    output logic    [HALF_W-1:0] o_done_half,
    output status_e              o_done_status,
    output logic                 o_done_has_half
);

  localparam int unsigned RANK_W = $clog2(LANES);
  localparam int unsigned PRODUCT_W = IN_LLR_W + SCALE_W + 1;
  localparam int unsigned ROUND_W = PRODUCT_W + 1;
  localparam int unsigned SUBBLOCK_SHIFT_W = 3;

  typedef struct packed {
    logic [HALF_W-1:0] half;
    logic              done;
    status_e           status;
    logic              has_half;
  } tag_t;

  logic stall;

  assign o_advance = !stall;

  // ---------------------------------------------------------------------------
  // STAGE A: INPUT
  // ---------------------------------------------------------------------------
  logic                             a_valid_r;
  logic [  LANES-1:0]               a_mask_r;
  logic [  LANES-1:0][IN_LLR_W-1:0] a_llr_r;
  logic [  LANES-1:0][     E_W-1:0] a_index_r;
  logic [SCALE_W-1:0]               a_factor_r;
  logic [SHIFT_W-1:0]               a_shift_r;
  logic                             a_puncture_r;
  logic [ LOG2_W-1:0]               a_log2n_r;
  logic [  IDX_W-1:0]               a_offset_r;
  tag_t                             a_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (!stall) begin
      a_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      a_mask_r <= i_valid ? i_mask : '0;
      a_llr_r <= i_llr;
      a_index_r <= i_index;
      a_factor_r <= i_factor;
      a_shift_r <= i_shift;
      a_puncture_r <= i_puncture;
      a_log2n_r <= i_log2n;
      a_offset_r <= i_offset;
      a_tag_r <= '{half: i_half, done: i_done, status: i_status, has_half: i_has_half};
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE B: PRODUCT AND BIT SELECTION
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][PRODUCT_W-1:0] product;
  logic [LANES-1:0][    IDX_W-1:0] selected;
  logic [IDX_W-1:0]                length_mask;
  logic [ROUND_W-1:0]              rounding;

  // The rounding constant is decoded a stage ahead, so that the shift decode stays off the
  // rounding adders of stage C.
  always_comb begin
    length_mask = IDX_W'((1 << a_log2n_r) - 1);
    rounding = (a_shift_r == '0) ? '0 : ROUND_W'(1 << (a_shift_r - 1'b1));
    for (int lane = 0; lane < LANES; lane++) begin
      product[lane] = PRODUCT_W'($signed(a_llr_r[lane]) * $signed({1'b0, a_factor_r}));
      selected[lane] = a_puncture_r ? (IDX_W'(a_index_r[lane]) + a_offset_r) :
          (IDX_W'(a_index_r[lane]) & length_mask);
    end
  end

  logic                              b_valid_r;
  logic [  LANES-1:0]                b_mask_r;
  logic [  LANES-1:0][PRODUCT_W-1:0] b_product_r;
  logic [  LANES-1:0][    IDX_W-1:0] b_selected_r;
  logic [SHIFT_W-1:0]                b_shift_r;
  logic [ROUND_W-1:0]                b_rounding_r;
  logic [ LOG2_W-1:0]                b_log2n_r;
  tag_t                              b_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (!stall) begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      b_mask_r <= a_mask_r;
      b_product_r <= product;
      b_selected_r <= selected;
      b_shift_r <= a_shift_r;
      b_rounding_r <= rounding;
      b_log2n_r <= a_log2n_r;
      b_tag_r <= a_tag_r;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE C: ROUNDING AND SUB-BLOCK DEINTERLEAVING
  // ---------------------------------------------------------------------------
  logic    [           LANES-1:0][ROUND_W-1:0] rounded;
  ch_llr_t [           LANES-1:0]              scaled;
  logic    [SUBBLOCK_SHIFT_W-1:0]              subblock_shift;
  logic    [           IDX_W-1:0]              subblock_mask;
  logic    [           LANES-1:0][  IDX_W-1:0] position;

  always_comb begin
    subblock_shift = SUBBLOCK_SHIFT_W'(b_log2n_r - LOG2_W'(SUBBLOCK_W));
    subblock_mask = IDX_W'((1 << subblock_shift) - 1);
    for (int lane = 0; lane < LANES; lane++) begin
      rounded[lane] = ($signed({b_product_r[lane][PRODUCT_W-1], b_product_r[lane]}) +
                       $signed(b_rounding_r)) >>> b_shift_r;
      if ($signed(rounded[lane]) > $signed(ROUND_W'(CH_LLR_MAX))) begin
        scaled[lane] = ch_llr_t'(CH_LLR_MAX);
      end else if ($signed(rounded[lane]) < -$signed(ROUND_W'(CH_LLR_MAX))) begin
        scaled[lane] = ch_llr_t'(-CH_LLR_MAX);
      end else begin
        scaled[lane] = ch_llr_t'(rounded[lane]);
      end
      position[lane] = (IDX_W'(SUBBLOCK_PATTERN[SUBBLOCK_W'(b_selected_r[lane] >> subblock_shift)])
          << subblock_shift) | (b_selected_r[lane] & subblock_mask);
    end
  end

  logic                           c_valid_r;
  logic    [LANES-1:0]            c_mask_r;
  ch_llr_t [LANES-1:0]            c_llr_r;
  logic    [LANES-1:0][IDX_W-1:0] c_position_r;
  tag_t                           c_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else if (!stall) begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      c_mask_r <= b_mask_r;
      c_llr_r <= scaled;
      c_position_r <= position;
      c_tag_r <= b_tag_r;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE W: BANK RANKS AND WRITE CYCLES
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][RANK_W-1:0] rank;

  // A lane writes in the cycle given by the number of earlier lanes of its bank
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rank[lane] = '0;
      for (int other = 0; other < lane; other++) begin
        if (c_mask_r[other] && (c_position_r[other][BANK_W-1:0] == c_position_r[lane][BANK_W-1:0])) begin
          rank[lane] = rank[lane] + 1'b1;
        end
      end
    end
  end

  logic                             w_valid_r;
  logic    [ LANES-1:0]             w_mask_r;
  ch_llr_t [ LANES-1:0]             w_llr_r;
  logic    [ LANES-1:0][ IDX_W-1:0] w_position_r;
  logic    [ LANES-1:0][RANK_W-1:0] w_rank_r;
  tag_t                             w_tag_r;
  logic    [RANK_W-1:0]             w_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_cycle_r <= '0;
    end else begin
      if (!stall) w_valid_r <= c_valid_r;
      w_cycle_r <= stall ? (w_cycle_r + 1'b1) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!stall) begin
      w_mask_r <= c_mask_r;
      w_llr_r <= c_llr_r;
      w_position_r <= c_position_r;
      w_rank_r <= rank;
      w_tag_r <= c_tag_r;
    end
  end

  // The per-lane write and wait flags are registered one cycle ahead, so the rank compare stays
  // off the bank write path, whose repetition add is the slowest path of the unit.
  logic [LANES-1:0] lane_write_r;
  logic [LANES-1:0] lane_later_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_write_r <= '0;
      lane_later_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (stall) begin
          lane_write_r[lane] <= w_mask_r[lane] && (w_rank_r[lane] == w_cycle_r + 1'b1);
          lane_later_r[lane] <= w_mask_r[lane] && (w_rank_r[lane] > w_cycle_r + 1'b1);
        end else begin
          lane_write_r[lane] <= c_valid_r && c_mask_r[lane] && (rank[lane] == '0);
          lane_later_r[lane] <= c_valid_r && c_mask_r[lane] && (rank[lane] != '0);
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_wr_lane[lane]  = lane_write_r[lane];
      o_wr_bank[lane]  = w_position_r[lane][BANK_W-1:0];
      o_wr_entry[lane] = w_position_r[lane][IDX_W-1:BANK_W];
    end
    stall = lane_later_r != '0;
  end

  assign o_wr_valid = w_valid_r && (w_mask_r != '0);
  assign o_wr_half = w_tag_r.half;
  assign o_wr_llr = w_llr_r;

  assign o_done_valid = w_valid_r && w_tag_r.done && !stall;
  assign o_done_half = w_tag_r.half;
  assign o_done_status = w_tag_r.status;
  assign o_done_has_half = w_tag_r.has_half;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_flag_check
    a_lane_write_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        lane_write_r[lane] == (w_valid_r && w_mask_r[lane] && (w_rank_r[lane] == w_cycle_r)));

    a_lane_later_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        lane_later_r[lane] == (w_valid_r && w_mask_r[lane] && (w_rank_r[lane] > w_cycle_r)));
  end

  a_stall_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) stall |-> (w_cycle_r != '1));
  a_mask_has_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_wr_valid |-> w_tag_r.has_half);

endmodule
