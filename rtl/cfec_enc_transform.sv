// Polar transform of u into the codeword x, 32 bits per cycle.
module cfec_enc_transform
  import cfec_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  logic                i_row_valid,
    output logic                o_row_ready,
    input  logic [DM_ROW_W-1:0] i_row,
    input  logic                i_row_last,
    output logic                o_done,
    output logic [   N_MAX-1:0] o_x
);

  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = N_MAX / CHUNK_W;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned HALVES = DM_ROW_W / CHUNK_W;

  // ---------------------------------------------------------------------------
  // ROW HOLD
  // ---------------------------------------------------------------------------
  logic busy_r;
  logic half_r;
  logic last_r;
  logic done_r;
  logic [CHUNK_IDX_W-1:0] chunk_r;
  logic [HALVES-1:0][CHUNK_W-1:0] row_r;
  logic accept;

  assign o_row_ready = !busy_r || half_r;
  assign accept = i_row_valid && o_row_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      half_r <= 1'b0;
      last_r <= 1'b0;
      done_r <= 1'b0;
      chunk_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b0;
      half_r <= 1'b0;
      last_r <= 1'b0;
      done_r <= 1'b0;
      chunk_r <= '0;
    end else begin
      done_r <= busy_r && half_r && last_r;
      if (busy_r) begin
        chunk_r <= chunk_r + 1'b1;
        half_r  <= !half_r;
      end
      if (accept) begin
        busy_r <= 1'b1;
        last_r <= i_row_last;
      end else if (half_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      row_r <= i_row;
    end
  end

  assign o_done = done_r;

  // ---------------------------------------------------------------------------
  // CHUNK TRANSFORM
  // ---------------------------------------------------------------------------
  logic [CHUNK_W-1:0] chunk;

  always_comb begin
    chunk = row_r[half_r];
    for (int span = 1; span < int'(CHUNK_W); span = span * 2) begin
      for (int i = 0; i < int'(CHUNK_W); i++) begin
        if ((i & span) == 0) begin
          chunk[i] = chunk[i] ^ chunk[i+span];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ACCUMULATION
  // ---------------------------------------------------------------------------
  // Chunk t adds into every output chunk c whose index bits are a subset of
  // those of t, which completes the transform across chunks.
  logic [CHUNKS-1:0][CHUNK_W-1:0] x_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      x_r <= '0;
    end else if (busy_r) begin
      for (int c = 0; c < int'(CHUNKS); c++) begin
        if ((CHUNK_IDX_W'(c) & ~chunk_r) == '0) begin
          x_r[c] <= x_r[c] ^ chunk;
        end
      end
    end
  end

  assign o_x = x_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_no_row_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      busy_r && last_r |-> !accept);

  a_chunk_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      busy_r && (chunk_r == '1) |-> last_r);
`endif

endmodule
