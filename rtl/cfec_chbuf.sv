// Channel LLR buffer in flop banks, two code-block halves.
module cfec_chbuf
  import cfec_pkg::*;
#(
    localparam int unsigned LANES   = STREAM_LANES,
    localparam int unsigned BANK_W  = $clog2(CH_BANKS),
    localparam int unsigned ENTRY_W = IDX_W - BANK_W,
    localparam int unsigned ENTRIES = 1 << ENTRY_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Half start
    input logic                 i_clear_valid,
    input logic    [HALF_W-1:0] i_clear_half,
    input ch_llr_t              i_clear_fill,   // read by unwritten positions

    // Writes, at most one per bank
    input logic                              i_wr_valid,
    input logic    [HALF_W-1:0]              i_wr_half,
    input logic    [ LANES-1:0]              i_wr_lane,
    input logic    [ LANES-1:0][ BANK_W-1:0] i_wr_bank,
    input logic    [ LANES-1:0][ENTRY_W-1:0] i_wr_entry,
    input ch_llr_t [ LANES-1:0]              i_wr_llr,

    // Decoder read port
    input  logic    [ HALF_W-1:0] i_rd_half,
    input  logic    [ENTRY_W-1:0] i_rd_grp [2],
    output ch_llr_t               o_rd_llr [2][CH_BANKS]
);

  localparam int unsigned SUM_W = CH_LLR_W + 1;
  localparam int unsigned ADDR_W = HALF_W + ENTRY_W;

  ch_llr_t fill_r[CH_HALVES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int half = 0; half < CH_HALVES; half++) fill_r[half] <= '0;
    end else if (i_clear_valid) begin
      fill_r[i_clear_half] <= i_clear_fill;
    end
  end

  // One array per bank keeps each under the RAM wrapper threshold
  for (genvar bank = 0; bank < CH_BANKS; bank++) begin : g_bank

    // -------------------------------------------------------------------------
    // LANE SELECT
    // -------------------------------------------------------------------------
    logic                  write;
    logic    [ENTRY_W-1:0] entry;
    ch_llr_t               llr;
    logic    [ ADDR_W-1:0] write_addr;

    always_comb begin
      write = 1'b0;
      entry = '0;
      llr   = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_wr_lane[lane] && (i_wr_bank[lane] == BANK_W'(bank))) begin
          write = i_wr_valid;
          entry = entry | i_wr_entry[lane];
          llr   = llr | i_wr_llr[lane];
        end
      end
      write_addr = {i_wr_half, entry};
    end

    // -------------------------------------------------------------------------
    // REPETITION COMBINING
    // -------------------------------------------------------------------------
    ch_llr_t                           memory_r  [CH_HALVES * ENTRIES];
    logic    [CH_HALVES * ENTRIES-1:0] written_r;
    logic    [              SUM_W-1:0] sum;
    ch_llr_t                           value;

    always_comb begin
      sum = SUM_W'($signed(memory_r[write_addr])) + SUM_W'($signed(llr));
      if (!written_r[write_addr]) begin
        value = llr;
      end else if ($signed(sum) > $signed(SUM_W'(CH_LLR_MAX))) begin
        value = ch_llr_t'(CH_LLR_MAX);
      end else if ($signed(sum) < -$signed(SUM_W'(CH_LLR_MAX))) begin
        value = ch_llr_t'(-CH_LLR_MAX);
      end else begin
        value = ch_llr_t'(sum);
      end
    end

    // -------------------------------------------------------------------------
    // STORAGE
    // -------------------------------------------------------------------------
    always_ff @(posedge i_clk) begin
      if (write) memory_r[write_addr] <= value;
    end

    // Clearing the written bits starts a half in one cycle
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        written_r <= '0;
      end else begin
        if (i_clear_valid) written_r[i_clear_half*ENTRIES+:ENTRIES] <= '0;
        if (write) written_r[write_addr] <= 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // READ PORT
    // -------------------------------------------------------------------------
    always_ff @(posedge i_clk) begin
      for (int group = 0; group < 2; group++) begin
        o_rd_llr[group][bank] <= written_r[{i_rd_half, i_rd_grp[group]}] ?
            memory_r[{i_rd_half, i_rd_grp[group]}] : fill_r[i_rd_half];
      end
    end

  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic bank_conflict;

  always_comb begin
    bank_conflict = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (i_wr_lane[lane] && i_wr_lane[other] && (i_wr_bank[lane] == i_wr_bank[other])) begin
          bank_conflict = 1'b1;
        end
      end
    end
  end

  a_one_write_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_wr_valid |-> !bank_conflict);
  a_no_clear_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_clear_valid && i_wr_valid |-> (i_clear_half != i_wr_half));

endmodule
