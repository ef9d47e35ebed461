// Parallel CRC arithmetic of the decision unit.
module cfec_crc
  import cfec_pkg::*;
#(
    parameter int unsigned ROW_W   = DM_ROW_W,
    parameter int unsigned INDEX_W = IL_W,
    parameter int unsigned BLOCK_W = K_MAX_DL
) (
    // uplink row step
    input  crc_e                   i_kind,
    input  logic [           23:0] i_value,
    input  logic [$clog2(ROW_W):0] i_count,
    input  logic [      ROW_W-1:0] i_bits,
    output logic [           23:0] o_value,
    // downlink block
    input  logic [    BLOCK_W-1:0] i_block,
    output logic [           23:0] o_block,
    input  logic [    INDEX_W-1:0] i_length,
    output logic [           23:0] o_ones
);

  localparam int unsigned DL_CRC_W = 24;
  localparam int unsigned UL_CRC_W = 11;
  localparam int unsigned SHORT_CRC_W = 6;
  localparam int unsigned SHIFTS = 2 * ROW_W;  // every value of i_count
  localparam int unsigned RANGE = 1 << INDEX_W;

  localparam logic [DL_CRC_W-1:0] POLY_24C = 24'hB2B117;
  localparam logic [DL_CRC_W-1:0] POLY_11 = 24'h000621;
  localparam logic [DL_CRC_W-1:0] POLY_6 = 24'h000021;

  typedef logic [DL_CRC_W-1:0] crc_word_t;

  // ---------------------------------------------------------------------------
  // TABLES
  // ---------------------------------------------------------------------------
  function automatic crc_word_t times_x(input crc_word_t value, input int unsigned width,
                                        input crc_word_t poly);
    crc_word_t result;
    result = (value << 1) & ((crc_word_t'(1) << width) - crc_word_t'(1));
    if (value[width-1]) result = result ^ poly;
    return result;
  endfunction

  // remainder bit b as a mask over the block, bit BLOCK_W-1-d carrying x^d
  function automatic logic [DL_CRC_W-1:0][BLOCK_W-1:0] block_masks();
    logic [DL_CRC_W-1:0][BLOCK_W-1:0] table_value;
    crc_word_t value;
    table_value = '0;
    value = crc_word_t'(1);
    for (int d = 0; d < int'(BLOCK_W); d++) begin
      for (int b = 0; b < int'(DL_CRC_W); b++) table_value[b][BLOCK_W-1-d] = value[b];
      value = times_x(value, DL_CRC_W, POLY_24C);
    end
    return table_value;
  endfunction

  // 24 leading ones followed by k zeros, mod g
  function automatic logic [RANGE-1:0][DL_CRC_W-1:0] ones_table();
    logic [RANGE-1:0][DL_CRC_W-1:0] table_value;
    crc_word_t value;
    value = '1;
    for (int k = 0; k < int'(RANGE); k++) begin
      table_value[k] = value;
      value = times_x(value, DL_CRC_W, POLY_24C);
    end
    return table_value;
  endfunction

  // column j of shift matrix c is x^(j + c) mod g
  function automatic logic [SHIFTS-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] shift_table(
      input int unsigned width, input crc_word_t poly);
    logic [SHIFTS-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] table_value;
    crc_word_t value;
    for (int j = 0; j < int'(UL_CRC_W); j++) begin
      value = (j < int'(width)) ? crc_word_t'(1) << j : '0;
      for (int c = 0; c < int'(SHIFTS); c++) begin
        table_value[c][j] = value;
        value = times_x(value, width, poly);
      end
    end
    return table_value;
  endfunction

  // x^d mod g for the bits of one row
  function automatic logic [ROW_W-1:0][DL_CRC_W-1:0] fold_table(input int unsigned width,
                                                                input crc_word_t poly);
    logic [ROW_W-1:0][DL_CRC_W-1:0] table_value;
    crc_word_t value;
    value = crc_word_t'(1);
    for (int d = 0; d < int'(ROW_W); d++) begin
      table_value[d] = value;
      value = times_x(value, width, poly);
    end
    return table_value;
  endfunction

  localparam logic [DL_CRC_W-1:0][BLOCK_W-1:0] BLOCK_24C = block_masks();
  localparam logic [RANGE-1:0][DL_CRC_W-1:0] ONES_24C = ones_table();
  localparam logic [SHIFTS-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] SHIFT_11 = shift_table(
      UL_CRC_W, POLY_11
  );
  localparam logic [SHIFTS-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] SHIFT_6 = shift_table(
      SHORT_CRC_W, POLY_6
  );
  localparam logic [ROW_W-1:0][DL_CRC_W-1:0] FOLD_11 = fold_table(UL_CRC_W, POLY_11);
  localparam logic [ROW_W-1:0][DL_CRC_W-1:0] FOLD_6 = fold_table(SHORT_CRC_W, POLY_6);

  // ---------------------------------------------------------------------------
  // ROW STEP
  // ---------------------------------------------------------------------------
  // Remainder of value * x^count plus the row bits, which are high-aligned with the last
  // bit of the row at the top, so bit ROW_W-1-d carries x^d. Every count has its own shift
  // matrix in the table, so the value passes a single XOR tree.
  logic [UL_CRC_W-1:0][DL_CRC_W-1:0] shift_matrix;
  crc_word_t shifted;
  crc_word_t folded;

  always_comb begin
    shift_matrix = (i_kind == CRC_6) ? SHIFT_6[i_count] : SHIFT_11[i_count];

    shifted = '0;
    for (int j = 0; j < int'(UL_CRC_W); j++) begin
      if (i_value[j]) shifted = shifted ^ shift_matrix[j];
    end

    folded = '0;
    for (int d = 0; d < int'(ROW_W); d++) begin
      if (i_bits[ROW_W-1-d]) folded = folded ^ ((i_kind == CRC_6) ? FOLD_6[d] : FOLD_11[d]);
    end

    o_value = shifted ^ folded;
  end

  // ---------------------------------------------------------------------------
  // DOWNLINK BLOCK
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < int'(DL_CRC_W); b++) o_block[b] = ^(i_block & BLOCK_24C[b]);
  end

  assign o_ones = ONES_24C[i_length];

endmodule
