// CRC, parity-check and RNTI checks of every path of the decision unit.
module cfec_decision_check
  import cfec_pkg::*;
  import cfec_decision_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // job
    input  decision_state_e                  i_state,
    input  logic                             i_job_start,
    input  logic                             i_dl,
    input  logic                             i_filler,
    input  crc_e                             i_crc_kind,
    input  logic            [      IL_W-1:0] i_block_bits,
    input  logic                             i_live       [           L],
    input  logic            [           7:0] i_rnti_mask,
    input  logic            [          15:0] i_rnti       [RNTI_ENTRIES],
    input  logic                             i_rnti_en    [RNTI_ENTRIES],
    // row step
    input  logic                             i_row_valid,
    input  logic                             i_row_payload,
    input  logic            [ $clog2(L)-1:0] i_row_path,
    input  row_idx_t                         i_row_index,
    input  row_t                             i_row_packed,
    input  row_t                             i_row_pc,
    input  row_t                             i_row_bits,
    input  row_t                             i_row_before,
    input  logic            [PC_CLASSES-1:0] i_row_total,
    input  count_t                           i_row_count,
    input  logic                             i_row_lead,
    // deinterleaved path
    input  logic                             i_block_valid,
    input  logic            [ $clog2(L)-1:0] i_block_path,
    input  logic            [      K_IL-1:0] i_block,
    // verdicts
    output logic                             o_pass       [           L],
    output logic            [           2:0] o_rnti_idx   [           L]
);

  localparam int unsigned DL_CRC_W = 24;
  localparam int unsigned UL_CRC_W = 11;
  localparam int unsigned SHORT_CRC_W = 6;

  typedef logic [DL_CRC_W-1:0] crc_word_t;

  // ---------------------------------------------------------------------------
  // TABLES
  // ---------------------------------------------------------------------------
  // class of bit 0 of every row, 64 = 4 mod 5
  function automatic logic [ROWS-1:0][2:0] phase_table();
    logic [ROWS-1:0][2:0] table_value;
    for (int r = 0; r < int'(ROWS); r++) table_value[r] = 3'((4 * r) % int'(PC_CLASSES));
    return table_value;
  endfunction

  localparam logic [ROWS-1:0][2:0] ROW_PHASE = phase_table();

  // ---------------------------------------------------------------------------
  // PATH STATE
  // ---------------------------------------------------------------------------
  crc_word_t                  syndrome_r  [L];
  crc_word_t                  crc_r       [L];
  logic      [PC_CLASSES-1:0] pc_reg_r    [L];
  logic                       pc_fail_r   [L];
  logic                       pass_r      [L];
  logic      [           2:0] rnti_idx_r  [L];
  logic                       filler_r    [L];  // first bit of the block decided 1

  // ---------------------------------------------------------------------------
  // PARITY CHECKS
  // ---------------------------------------------------------------------------
  logic      [           2:0] row_phase;
  logic      [           7:0] pc_wide;
  logic      [PC_CLASSES-1:0] pc_rotated;
  logic      [PC_CLASSES-1:0] pc_reg_nxt;
  logic                       pc_fail_nxt;

  function automatic logic [2:0] class_of(input logic [2:0] phase, input logic [2:0] offset);
    logic [3:0] sum;
    sum = 4'(phase) + 4'(offset);
    return (sum >= 4'(PC_CLASSES)) ? 3'(sum - 4'(PC_CLASSES)) : 3'(sum);
  endfunction

  always_comb begin
    pc_wide   = 8'(pc_reg_r[i_row_path]);
    row_phase = ROW_PHASE[i_row_index];
    for (int c = 0; c < int'(PC_CLASSES); c++) begin
      pc_rotated[c] = pc_wide[class_of(row_phase, 3'(c))];
    end

    pc_fail_nxt = pc_fail_r[i_row_path];
    for (int b = 0; b < int'(ROW_W); b++) begin
      if (i_row_pc[b] && (i_row_bits[b] != (i_row_before[b] ^ pc_rotated[b%PC_CLASSES]))) begin
        pc_fail_nxt = 1'b1;
      end
    end

    pc_reg_nxt = pc_reg_r[i_row_path];
    for (int c = 0; c < int'(PC_CLASSES); c++) begin
      pc_reg_nxt[class_of(row_phase, 3'(c))] = pc_rotated[c] ^ i_row_total[c];
    end
  end

  // ---------------------------------------------------------------------------
  // CRC
  // ---------------------------------------------------------------------------
  crc_word_t block_crc;
  crc_word_t ones_start;
  crc_word_t crc_nxt;

  cfec_crc #(
      .ROW_W  (ROW_W),
      .INDEX_W(IL_W),
      .BLOCK_W(K_IL)
  ) u_crc (
      .i_kind  (i_crc_kind),
      .i_value (crc_r[i_row_path]),
      .i_count (i_row_count),
      .i_bits  (i_row_packed),
      .o_value (crc_nxt),
      .i_block (i_block),
      .o_block (block_crc),
      .i_length(i_block_bits),
      .o_ones  (ones_start)
  );

  // ---------------------------------------------------------------------------
  // VERDICTS
  // ---------------------------------------------------------------------------
  logic       pass_nxt    [L];
  logic [2:0] rnti_idx_nxt[L];

  always_comb begin
    for (int p = 0; p < L; p++) begin
      rnti_idx_nxt[p] = '0;
      pass_nxt[p] = 1'b0;
      if (i_dl) begin
        for (int e = RNTI_ENTRIES - 1; e >= 0; e--) begin
          if (i_rnti_en[e] && i_rnti_mask[e] &&
              (i_rnti[e] == syndrome_r[p][15:0]) && (syndrome_r[p][23:16] == 8'h00)) begin
            pass_nxt[p] = 1'b1;
            rnti_idx_nxt[p] = 3'(e);
          end
        end
      end else if (i_crc_kind == CRC_6) begin
        pass_nxt[p] = (crc_r[p][SHORT_CRC_W-1:0] == '0) && !pc_fail_r[p];
      end else begin
        pass_nxt[p] = (crc_r[p][UL_CRC_W-1:0] == '0) && !pc_fail_r[p];
      end
      pass_nxt[p] = pass_nxt[p] && i_live[p] && !(i_filler && filler_r[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      for (int p = 0; p < L; p++) begin
        crc_r[p]     <= '0;
        pc_reg_r[p]  <= '0;
        pc_fail_r[p] <= 1'b0;
        filler_r[p]  <= 1'b0;
      end
    end

    // The syndromes start during the map prescan, from the registered K, to keep the table of
    // leading ones away from the start port.
    if (i_state == DS_MAP) begin
      for (int p = 0; p < L; p++) syndrome_r[p] <= ones_start;
    end

    if (i_row_valid && !i_row_payload) begin
      crc_r[i_row_path]     <= crc_nxt;
      pc_reg_r[i_row_path]  <= pc_reg_nxt;
      pc_fail_r[i_row_path] <= pc_fail_nxt;
    end

    // The packed bits sit at the top of the row, so c'[0] is bit ROW_W - count.
    if (i_row_valid && !i_row_payload && i_row_lead) begin
      filler_r[i_row_path] <= i_row_packed[POS_W'(CNT_W'(ROW_W) - i_row_count)];
    end

    if (i_block_valid) begin
      syndrome_r[i_block_path] <= syndrome_r[i_block_path] ^ block_crc;
    end

    if (i_state == DS_CHECK) begin
      pass_r     <= pass_nxt;
      rnti_idx_r <= rnti_idx_nxt;
    end
  end

  assign o_pass = pass_r;
  assign o_rnti_idx = rnti_idx_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  path_update_in_scan_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      ((i_row_valid && !i_row_payload) || i_block_valid) |->
      ((i_state == DS_SCAN) || (i_state == DS_DRAIN)));
`endif

endmodule
