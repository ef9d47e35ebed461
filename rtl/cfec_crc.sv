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
  localparam int unsigned STEP_STAGES = $clog2(ROW_W) + 1;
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

  // column j of step matrix s is x^(j + 2^s) mod g
  function automatic logic [STEP_STAGES-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] step_table(
      input int unsigned width, input crc_word_t poly);
    logic [STEP_STAGES-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] table_value;
    crc_word_t value;
    table_value = '0;
    for (int s = 0; s < int'(STEP_STAGES); s++) begin
      for (int j = 0; j < int'(width); j++) begin
        value = crc_word_t'(1) << j;
        for (int t = 0; t < (1 << s); t++) value = times_x(value, width, poly);
        table_value[s][j] = value;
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
  localparam logic [STEP_STAGES-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] STEP_11 = step_table(
      UL_CRC_W, POLY_11
  );
  localparam logic [STEP_STAGES-1:0][UL_CRC_W-1:0][DL_CRC_W-1:0] STEP_6 = step_table(
      SHORT_CRC_W, POLY_6
  );
  localparam logic [ROW_W-1:0][DL_CRC_W-1:0] FOLD_11 = fold_table(UL_CRC_W, POLY_11);
  localparam logic [ROW_W-1:0][DL_CRC_W-1:0] FOLD_6 = fold_table(SHORT_CRC_W, POLY_6);

  // ---------------------------------------------------------------------------
  // ROW STEP
  // ---------------------------------------------------------------------------
  // Remainder of value * x^count plus the row bits, which are high-aligned with the last
  // bit of the row at the top, so bit ROW_W-1-d carries x^d.
  crc_word_t step_value[STEP_STAGES+1];
  crc_word_t product;
  crc_word_t folded;

  always_comb begin
    step_value[0] = i_value;
    for (int s = 0; s < int'(STEP_STAGES); s++) begin
      product = '0;
      for (int j = 0; j < int'(UL_CRC_W); j++) begin
        if (step_value[s][j]) begin
          product = product ^ ((i_kind == CRC_6) ? STEP_6[s][j] : STEP_11[s][j]);
        end
      end
      step_value[s+1] = i_count[s] ? product : step_value[s];
    end

    folded = '0;
    for (int d = 0; d < int'(ROW_W); d++) begin
      if (i_bits[ROW_W-1-d]) folded = folded ^ ((i_kind == CRC_6) ? FOLD_6[d] : FOLD_11[d]);
    end

    o_value = step_value[STEP_STAGES] ^ folded;
  end

  // ---------------------------------------------------------------------------
  // DOWNLINK BLOCK
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < int'(DL_CRC_W); b++) o_block[b] = ^(i_block & BLOCK_24C[b]);
  end

  assign o_ones = ONES_24C[i_length];

endmodule
