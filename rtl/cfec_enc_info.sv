// Information bits of one code block in placement order, with the CRC attached.
module cfec_enc_info
  import cfec_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_start,
    input  link_e                                 i_link,
    input  crc_e                                  i_crc,
    input  logic [                       A_W-1:0] i_a,
    input  logic [                       A_W-1:0] i_block_bits,  // payload bits, filler included
    input  logic [                       K_W-1:0] i_k,
    input  logic [                          11:0] i_first,       // first bit, payload offset by one
    input  logic [                          15:0] i_rnti,
    input  logic [                 ENC_PAY_W-1:0] i_payload,
    output logic                                  o_primed,
    // Interleaver entries read by the placement
    input  logic                                  i_il_valid,
    input  logic [ENC_IL_LANES-1:0][    IL_W-1:0] i_il,
    // Bits for the placement, bit 0 first
    output logic [              DM_ROW_W-1:0]     o_bits,
    output logic [                       7:0]     o_fill,
    input  logic                                  i_take,
    input  logic [       $clog2(DM_ROW_W):0]      i_take_count
);

  localparam int unsigned ROW_W = DM_ROW_W;
  localparam int unsigned COUNT_W = $clog2(ROW_W) + 1;
  localparam int unsigned WINDOW_W = 192;
  localparam int unsigned FILL_W = 8;
  localparam int unsigned WORD_IDX_W = $clog2((ENC_PAY_W + 1 + ROW_W - 1) / ROW_W + 1);
  localparam int unsigned EXT_WORDS = 1 << WORD_IDX_W;
  localparam int unsigned DL_CRC_W = 24;
  localparam int unsigned DL_BLOCK_W = K_MAX_DL;
  localparam int unsigned IL_GROUP_W = $clog2(ENC_IL_LANES) + 1;

  typedef enum logic [2:0] {
    IF_IDLE,
    IF_DL_CRC,
    IF_DL_WORD,
    IF_DL_IL,
    IF_UL_ROWS,
    IF_UL_ZERO,
    IF_UL_CRC
  } info_state_e;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  info_state_e state_r;
  logic [K_W-1:0] left_r;  // bits still to push
  logic [11:0] position_r;
  logic [23:0] crc_r;
  // The block's CRC kind has its own register, so that the row step starts at a flop of this
  // unit and not at the encoder's code register, which has a large fan-out.
  crc_e crc_kind_r;

  logic push;
  logic [COUNT_W-1:0] push_count;
  logic [ROW_W-1:0] push_bits;
  logic room;
  logic [FILL_W-1:0] fill_r;

  logic [COUNT_W-1:0] row_count;
  logic [ROW_W-1:0] row_bits;
  logic [23:0] crc_row_value;
  logic [23:0] crc_block;
  logic [23:0] crc_ones;
  logic [DL_BLOCK_W-1:0] dl_block;
  logic [DL_BLOCK_W-1:0] dl_payload;
  logic [DL_BLOCK_W-1:0] word_r;  // c of a downlink block

  assign room = fill_r <= FILL_W'(WINDOW_W - ROW_W);
  assign row_count = (left_r >= K_W'(ROW_W)) ? COUNT_W'(ROW_W) : COUNT_W'(left_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IF_IDLE;
      left_r <= '0;
      position_r <= '0;
      crc_r <= '0;
      crc_kind_r <= CRC_24C;
    end else begin
      unique case (state_r)
        IF_IDLE: begin
          if (i_start) begin
            state_r <= (i_link == LINK_DL) ? IF_DL_CRC : IF_UL_ROWS;
            left_r <= (i_link == LINK_DL) ? i_k : K_W'(i_block_bits);
            position_r <= i_first;
            crc_r <= '0;
            crc_kind_r <= i_crc;
          end
        end

        IF_DL_CRC: begin
          crc_r <= crc_block ^ crc_ones;
          state_r <= IF_DL_WORD;
        end

        IF_DL_WORD: begin
          state_r <= IF_DL_IL;
        end

        IF_DL_IL: begin
          if (push) begin
            left_r <= left_r - K_W'(push_count);
            if (left_r == K_W'(push_count)) begin
              state_r <= IF_IDLE;
            end
          end
        end

        IF_UL_ROWS: begin
          if (room) begin
            crc_r <= crc_row_value;
            left_r <= left_r - K_W'(row_count);
            position_r <= position_r + 12'(ROW_W);
            if (left_r <= K_W'(ROW_W)) begin
              state_r <= IF_UL_ZERO;
            end
          end
        end

        IF_UL_ZERO: begin
          crc_r <= crc_row_value;
          state_r <= IF_UL_CRC;
        end

        IF_UL_CRC: begin
          if (room) begin
            state_r <= IF_IDLE;
          end
        end

        default: begin
          state_r <= IF_IDLE;
        end
      endcase
    end
  end

  assign o_primed = (state_r == IF_DL_IL) || (state_r == IF_UL_ROWS) ||
      (state_r == IF_UL_ZERO) || (state_r == IF_UL_CRC);

  // ---------------------------------------------------------------------------
  // UPLINK ROWS
  // ---------------------------------------------------------------------------
  // The payload is offset by one bit so that the filler of block 0 reads as
  // bit 0 of the extended buffer, which is always zero.
  logic [EXT_WORDS-1:0][ROW_W-1:0] extended;
  logic [WORD_IDX_W-1:0] word_index;
  logic [2*ROW_W-1:0] word_pair;
  logic [ROW_W-1:0] row_mask;

  assign extended = {{(EXT_WORDS * ROW_W - ENC_PAY_W - 1) {1'b0}}, i_payload, 1'b0};
  assign word_index = WORD_IDX_W'(position_r >> $clog2(ROW_W));

  always_comb begin
    word_pair = {extended[word_index+1'b1], extended[word_index]};
    row_mask  = (row_count == COUNT_W'(ROW_W)) ? '1 : ~({ROW_W{1'b1}} << row_count);
    row_bits  = ROW_W'(word_pair >> position_r[$clog2(ROW_W)-1:0]) & row_mask;
  end

  // ---------------------------------------------------------------------------
  // CRC
  // ---------------------------------------------------------------------------
  // The remainders of cfec_crc leave out the factor x^L, so the uplink ends
  // with a row of L zeros and the downlink block carries 24 zeros after the
  // payload.
  logic [COUNT_W-1:0] crc_count;
  logic [ROW_W-1:0] crc_bits_high;
  logic [4:0] crc_len;

  always_comb begin
    unique case (crc_kind_r)
      CRC_11:  crc_len = 5'd11;
      CRC_6:   crc_len = 5'd6;
      default: crc_len = 5'd24;
    endcase
  end

  always_comb begin
    if (state_r == IF_UL_ZERO) begin
      crc_count = COUNT_W'(crc_len);
      crc_bits_high = '0;
    end else begin
      crc_count = row_count;
      crc_bits_high = row_bits << (COUNT_W'(ROW_W) - row_count);
    end
  end

  always_comb begin
    dl_payload = DL_BLOCK_W'(i_payload) & ~({DL_BLOCK_W{1'b1}} << i_a);
    dl_block = dl_payload << (8'(DL_BLOCK_W - DL_CRC_W) - 8'(i_a));
  end

  cfec_crc #(
      .ROW_W  (ROW_W),
      .INDEX_W(IL_W),
      .BLOCK_W(DL_BLOCK_W)
  ) u_crc (
      .i_kind  (crc_kind_r),
      .i_value (crc_r),
      .i_count (crc_count),
      .i_bits  (crc_bits_high),
      .o_value (crc_row_value),
      .i_block (dl_block),
      .o_block (crc_block),
      .i_length(IL_W'(i_a + A_W'(DL_CRC_W))),
      .o_ones  (crc_ones)
  );

  // Parity bits in transmission order, p_0 first
  logic [DL_CRC_W-1:0] parity;
  logic [DL_CRC_W-1:0] dl_parity;

  always_comb begin
    parity = '0;
    unique case (crc_kind_r)
      CRC_11: begin
        for (int i = 0; i < 11; i++) parity[i] = crc_r[10-i];
      end
      CRC_6: begin
        for (int i = 0; i < 6; i++) parity[i] = crc_r[5-i];
      end
      default: begin
        for (int i = 0; i < DL_CRC_W; i++) parity[i] = crc_r[DL_CRC_W-1-i];
      end
    endcase
    dl_parity = parity;
    for (int i = 0; i < 16; i++) begin
      dl_parity[8+i] = parity[8+i] ^ i_rnti[15-i];
    end
  end

  // ---------------------------------------------------------------------------
  // DOWNLINK WORD AND INTERLEAVER
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (state_r == IF_DL_WORD) begin
      word_r <= dl_payload | (DL_BLOCK_W'(dl_parity) << i_a);
    end
  end

  logic [ENC_IL_LANES-1:0] il_bits;
  logic [ENC_IL_LANES-1:0] il_mask;
  logic [IL_GROUP_W-1:0] il_count;
  logic [(1<<IL_W)-1:0] word_wide;

  always_comb begin
    word_wide = {{((1 << IL_W) - DL_BLOCK_W) {1'b0}}, word_r};
    for (int lane = 0; lane < int'(ENC_IL_LANES); lane++) begin
      il_bits[lane] = word_wide[i_il[lane]];
    end
    il_count = (left_r >= K_W'(ENC_IL_LANES)) ? IL_GROUP_W'(ENC_IL_LANES) : IL_GROUP_W'(left_r);
    for (int lane = 0; lane < int'(ENC_IL_LANES); lane++) begin
      il_mask[lane] = IL_GROUP_W'(lane) < il_count;
    end
  end

  // ---------------------------------------------------------------------------
  // PUSH
  // ---------------------------------------------------------------------------
  always_comb begin
    push = 1'b0;
    push_count = '0;
    push_bits = '0;
    unique case (state_r)
      IF_DL_IL: begin
        push = i_il_valid;
        push_count = COUNT_W'(il_count);
        push_bits = ROW_W'(il_bits & il_mask);
      end

      IF_UL_ROWS: begin
        push = room;
        push_count = row_count;
        push_bits = row_bits;
      end

      IF_UL_CRC: begin
        push = room;
        push_count = COUNT_W'(crc_len);
        push_bits = ROW_W'(parity);
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------
  // Bits at and above the fill level are kept at zero.
  logic [WINDOW_W-1:0] window_r;
  logic [WINDOW_W-1:0] window_kept;
  logic [FILL_W-1:0] fill_kept;
  logic [COUNT_W-1:0] take_count;

  assign take_count = i_take ? i_take_count : '0;
  assign window_kept = window_r >> take_count;
  assign fill_kept = fill_r - FILL_W'(take_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
      fill_r <= '0;
    end else if (i_start) begin
      window_r <= '0;
      fill_r <= '0;
    end else begin
      window_r <= window_kept | (push ? (WINDOW_W'(push_bits) << fill_kept) : '0);
      fill_r <= fill_kept + (push ? FILL_W'(push_count) : '0);
    end
  end

  assign o_bits = window_r[ROW_W-1:0];
  assign o_fill = fill_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_take_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_take |-> FILL_W'(i_take_count) <= fill_r);

  a_window_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      push |-> (32'(fill_kept) + 32'(push_count)) <= WINDOW_W);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_start |-> (state_r == IF_IDLE));

  a_il_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_il_valid |-> (state_r == IF_DL_IL));

  a_dl_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_start && (i_link == LINK_DL) |-> i_k <= K_W'(K_MAX_DL));
`endif

endmodule
