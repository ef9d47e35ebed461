// Payload read of an encode job into the payload buffer.
module cfec_enc_load
  import cfec_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic [AXI_ADDR_W-1:0] i_addr,
    input  logic [       A_W-1:0] i_a,
    output logic                  o_done,
    output logic                  o_err,
    output logic [ ENC_PAY_W-1:0] o_payload,
    // DMA read client
    output logic                  o_rd_req_valid,
    input  logic                  i_rd_req_ready,
    output logic [AXI_ADDR_W-1:0] o_rd_req_addr,
    output logic [ DMA_LEN_W-1:0] o_rd_req_bytes,
    input  logic                  i_rd_data_valid,
    output logic                  o_rd_data_ready,
    input  logic [AXI_DATA_W-1:0] i_rd_data,
    input  logic                  i_rd_data_last,
    input  logic                  i_rd_data_err
);

  localparam int unsigned BEAT_IDX_W = $clog2(ENC_PAY_BEATS);

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  logic req_valid_r;
  logic [AXI_ADDR_W-1:0] req_addr_r;
  logic [DMA_LEN_W-1:0] req_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (i_start) begin
      req_valid_r <= 1'b1;
    end else if (i_rd_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      req_addr_r  <= i_addr;
      req_bytes_r <= (DMA_LEN_W'(i_a) + DMA_LEN_W'(7)) >> 3;
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req_addr  = req_addr_r;
  assign o_rd_req_bytes = req_bytes_r;

  // ---------------------------------------------------------------------------
  // BEATS
  // ---------------------------------------------------------------------------
  logic active_r;
  logic err_r;
  logic done_r;
  logic [BEAT_IDX_W-1:0] beat_r;
  logic take;

  assign take = active_r && i_rd_data_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      err_r <= 1'b0;
      done_r <= 1'b0;
      beat_r <= '0;
    end else begin
      done_r <= take && i_rd_data_last;
      if (i_start) begin
        active_r <= 1'b1;
        err_r <= 1'b0;
        beat_r <= '0;
      end else if (take) begin
        active_r <= !i_rd_data_last;
        err_r <= err_r || i_rd_data_err;
        if (beat_r != BEAT_IDX_W'(ENC_PAY_BEATS - 1)) begin
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  assign o_rd_data_ready = active_r;
  assign o_done = done_r;
  assign o_err = err_r;

  // ---------------------------------------------------------------------------
  // PAYLOAD BUFFER
  // ---------------------------------------------------------------------------
  logic [ENC_PAY_BEATS-1:0][AXI_DATA_W-1:0] payload_r;

  always_ff @(posedge i_clk) begin
    if (take) begin
      payload_r[beat_r] <= i_rd_data;
    end
  end

  assign o_payload = payload_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rst_n && o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      {o_rd_req_addr, o_rd_req_bytes}
  ));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_start |-> !active_r);

  a_beats_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      take && (beat_r == BEAT_IDX_W'(ENC_PAY_BEATS - 1)) |-> i_rd_data_last);
`endif

endmodule
