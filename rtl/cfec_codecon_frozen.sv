// Information set and parity-check positions from the reliability sequence.
module cfec_codecon_frozen
  import cfec_pkg::*;
  import cfec_codecon_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    // Payload, CRC and segmentation fields belong to the decision.
    // verilator lint_off UNUSEDSIGNAL
    input  code_t                   i_code,
    // verilator lint_on UNUSEDSIGNAL
    output logic                    o_done,
    output exclusion_t              o_exclusion,
    output logic       [RANK_W-1:0] o_threshold,
    output pc_set_t                 o_pc
);

  localparam int unsigned LEVELS = LANE_W;
  localparam int unsigned WIDE_W = IDX_W + 5;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  frozen_state_e state_r;
  frozen_state_e state_nxt;

  logic [LOG2_W-1:0] log2n_r;
  logic [COUNT_W-1:0] selected_total_r;  // K + n_PC
  logic [1:0] n_pc_r;
  logic n_wm_r;
  rm_mode_e mode_r;
  logic [E_W-1:0] e_r;

  logic [IDX_W-1:0] split_point_r;
  logic [IDX_W:0] low_limit_r;
  exclusion_t exclusion_r;

  logic [GROUP_W-1:0] group_r;
  logic [COUNT_W-1:0] remaining_r;
  logic [RANK_W-1:0] threshold_r;
  logic [N_PC-1:0][IDX_W-1:0] tail_pc_r;  // least reliable selected, least first
  candidate_t best_r;

  // ---------------------------------------------------------------------------
  // PIPELINE REGISTERS
  // ---------------------------------------------------------------------------
  logic s1_valid_r;
  logic [GROUP_W-1:0] s1_group_r;
  logic [SCAN_LANES-1:0][IDX_W-1:0] s1_index_r;

  logic s2_valid_r;
  logic [GROUP_W-1:0] s2_group_r;
  logic [SCAN_LANES-1:0][IDX_W-1:0] s2_index_r;
  logic [SCAN_LANES-1:0] s2_usable_r;

  logic s3_valid_r;
  logic [GROUP_W-1:0] s3_group_r;
  logic [SCAN_LANES-1:0][IDX_W-1:0] s3_index_r;
  logic [SCAN_LANES-1:0] s3_usable_r;
  logic [SCAN_LANES-1:0][LANE_W:0] s3_before_r;  // usable lanes ahead in the group
  logic [LANE_W:0] s3_total_r;

  logic s4_valid_r;
  logic [SCAN_LANES-1:0][IDX_W-1:0] s4_index_r;
  logic [SCAN_LANES-1:0] s4_eligible_r;  // among the K most reliable

  logic s5_valid_r;
  logic [SCAN_LANES-1:0][IDX_W-1:0] s5_index_r;
  logic [SCAN_LANES-1:0][WEIGHT_W-1:0] s5_weight_r;
  logic [SCAN_LANES-1:0] s5_eligible_r;

  logic s6_valid_r;
  candidate_t s6_best_r;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic pipe_busy;
  logic scan_issue;
  logic scan_last;

  assign pipe_busy = s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r || s5_valid_r ||
      s6_valid_r;

  // Groups in flight when the count runs out select nothing, so issue stops late.
  assign scan_issue = (state_r == FZ_SCAN);
  assign scan_last = (group_r == '0) || (remaining_r == '0);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      FZ_IDLE: begin
        if (i_start) begin
          state_nxt = FZ_SPLIT;
        end
      end

      FZ_SPLIT: begin
        state_nxt = FZ_BLOCKS;
      end

      FZ_BLOCKS: begin
        state_nxt = FZ_SCAN;
      end

      FZ_SCAN: begin
        if (scan_last) begin
          state_nxt = FZ_DRAIN;
        end
      end

      FZ_DRAIN: begin
        if (!pipe_busy) begin
          state_nxt = FZ_IDLE;
        end
      end

      default: begin
        state_nxt = FZ_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FZ_IDLE;
      o_done  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      o_done  <= (state_r == FZ_DRAIN) && !pipe_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // CODE SETUP
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_start && (state_r == FZ_IDLE)) begin
      log2n_r <= i_code.log2n;
      selected_total_r <= COUNT_W'(i_code.k) + COUNT_W'(i_code.n_pc);
      n_pc_r <= i_code.n_pc;
      n_wm_r <= i_code.n_wm;
      mode_r <= i_code.mode;
      e_r <= i_code.e;
    end
  end

  // Split point and low-index limit of TS 38.212 clause 5.4.1.1, without division
  logic [WIDE_W-1:0] code_length;
  logic [WIDE_W-1:0] e_wide;
  logic [IDX_W-1:0] split_point;
  logic [IDX_W:0] low_limit;

  always_comb begin
    code_length = WIDE_W'(1) << log2n_r;
    e_wide = WIDE_W'(e_r);
    split_point = '0;
    low_limit = '0;

    unique case (mode_r)
      RM_PUNCTURE: begin
        split_point = IDX_W'(code_length - e_wide);
        if ((e_wide << 2) >= ((code_length << 1) + code_length)) begin
          low_limit = (IDX_W + 1)'(((code_length << 1) + code_length - (e_wide << 1) + WIDE_W'(3)) >> 2);
        end else begin
          low_limit = (IDX_W + 1)'(((code_length << 3) + code_length - (e_wide << 2) + WIDE_W'(15)) >> 4);
        end
      end

      RM_SHORTEN: begin
        split_point = IDX_W'(e_wide);
      end

      default: begin
        split_point = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FZ_SPLIT) begin
      split_point_r <= split_point;
      low_limit_r   <= low_limit;
    end
  end

  // Exclusions per sub-block interleaver block
  logic [LOG2_W-1:0] block_shift;
  logic [BLOCK_W-1:0] split_block;
  exclusion_t exclusion;

  always_comb begin
    block_shift = log2n_r - LOG2_W'(BLOCK_W);
    split_block = BLOCK_W'(split_point_r >> block_shift);

    exclusion = '0;
    exclusion.log2n = log2n_r;
    exclusion.split_offset = split_point_r[OFFSET_W-1:0] & ~({OFFSET_W{1'b1}} << block_shift);
    exclusion.split_low = (mode_r == RM_PUNCTURE);
    exclusion.low_limit = low_limit_r;

    for (int block = 0; block < BLOCKS; block++) begin
      if (mode_r == RM_PUNCTURE) begin
        exclusion.block_all[block] = cfec_codecon_tables_pkg::SUBBLOCK_INVERSE[block] < split_block;
      end else if (mode_r == RM_SHORTEN) begin
        exclusion.block_all[block] = cfec_codecon_tables_pkg::SUBBLOCK_INVERSE[block] > split_block;
      end
      if (mode_r != RM_REPEAT) begin
        exclusion.block_split[block] =
            cfec_codecon_tables_pkg::SUBBLOCK_INVERSE[block] == split_block;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FZ_BLOCKS) begin
      exclusion_r <= exclusion;
    end
  end

  // ---------------------------------------------------------------------------
  // SCAN ISSUE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= scan_issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
    end else if (state_r == FZ_BLOCKS) begin
      group_r <= cfec_codecon_tables_pkg::SCAN_START[log2n_r];
    end else if (scan_issue) begin
      group_r <= group_r - 1'b1;
    end
  end

  // Lane 0 holds the most reliable entry of the group.
  always_ff @(posedge i_clk) begin
    if (scan_issue) begin
      s1_group_r <= group_r;
      for (int lane = 0; lane < SCAN_LANES; lane++) begin
        s1_index_r[lane] <= cfec_codecon_tables_pkg::RELIABILITY[{group_r, ~LANE_W'(lane)}];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // USABLE INDICES
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_group_r <= s1_group_r;
      s2_index_r <= s1_index_r;
      for (int lane = 0; lane < SCAN_LANES; lane++) begin
        s2_usable_r[lane] <= index_usable(exclusion_r, s1_index_r[lane]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GROUP PREFIX COUNT
  // ---------------------------------------------------------------------------
  logic [SCAN_LANES-1:0][LANE_W:0] usable_before;
  logic [LANE_W:0] usable_total;

  always_comb begin
    usable_total = '0;
    for (int lane = 0; lane < SCAN_LANES; lane++) begin
      usable_before[lane] = usable_total;
      usable_total = usable_total + (LANE_W + 1)'(s2_usable_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_group_r  <= s2_group_r;
      s3_index_r  <= s2_index_r;
      s3_usable_r <= s2_usable_r;
      s3_before_r <= usable_before;
      s3_total_r  <= usable_total;
    end
  end

  // ---------------------------------------------------------------------------
  // SELECTION
  // ---------------------------------------------------------------------------
  logic [SCAN_LANES-1:0] take;
  logic [SCAN_LANES-1:0][COUNT_W-1:0] left;  // still wanted, this lane included
  logic [SCAN_LANES-1:0] eligible;

  always_comb begin
    for (int lane = 0; lane < SCAN_LANES; lane++) begin
      take[lane] = s3_usable_r[lane] && (remaining_r > COUNT_W'(s3_before_r[lane]));
      left[lane] = remaining_r - COUNT_W'(s3_before_r[lane]);
      eligible[lane] = take[lane] && (left[lane] > COUNT_W'(n_pc_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r <= '0;
    end else if (state_r == FZ_BLOCKS) begin
      remaining_r <= selected_total_r;
    end else if (s3_valid_r) begin
      if (remaining_r > COUNT_W'(s3_total_r)) begin
        remaining_r <= remaining_r - COUNT_W'(s3_total_r);
      end else begin
        remaining_r <= '0;
      end
    end
  end

  // At most one lane matches each count, so the captures need no priority.
  always_ff @(posedge i_clk) begin
    if (state_r == FZ_BLOCKS) begin
      threshold_r <= '0;
      tail_pc_r   <= '0;
    end else if (s3_valid_r) begin
      for (int lane = 0; lane < SCAN_LANES; lane++) begin
        if (take[lane] && (left[lane] == COUNT_W'(1))) begin
          threshold_r <= {s3_group_r, ~LANE_W'(lane)};
        end
        for (int slot = 0; slot < N_PC; slot++) begin
          if (take[lane] && (left[lane] == COUNT_W'(slot + 1))) begin
            tail_pc_r[slot] <= s3_index_r[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_index_r <= s3_index_r;
      s4_eligible_r <= eligible;
    end
  end

  // ---------------------------------------------------------------------------
  // WEIGHT-MATCHED POSITION
  // ---------------------------------------------------------------------------
  // Row weight of G_N at index i is 2^popcount(i), so the popcount is compared.
  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_index_r <= s4_index_r;
      s5_eligible_r <= s4_eligible_r;
      for (int lane = 0; lane < SCAN_LANES; lane++) begin
        s5_weight_r[lane] <= WEIGHT_W'($countones(s4_index_r[lane]));
      end
    end
  end

  function automatic candidate_t lighter(input candidate_t first, input candidate_t second);
    if (second.found && (!first.found || (second.weight < first.weight))) begin
      return second;
    end
    return first;
  endfunction

  // Ties go to the lower lane, the more reliable one.
  candidate_t tree[LEVELS+1][SCAN_LANES];

  always_comb begin
    for (int level = 0; level <= LEVELS; level++) begin
      for (int lane = 0; lane < SCAN_LANES; lane++) begin
        tree[level][lane] = '0;
      end
    end

    for (int lane = 0; lane < SCAN_LANES; lane++) begin
      tree[0][lane].found  = s5_eligible_r[lane];
      tree[0][lane].weight = s5_weight_r[lane];
      tree[0][lane].index  = s5_index_r[lane];
    end

    for (int level = 1; level <= LEVELS; level++) begin
      for (int lane = 0; lane < (SCAN_LANES >> level); lane++) begin
        tree[level][lane] = lighter(tree[level-1][2*lane], tree[level-1][2*lane+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      s6_best_r <= tree[LEVELS][0];
    end
  end

  // Earlier groups are more reliable, so only a strictly lighter one replaces.
  always_ff @(posedge i_clk) begin
    if (state_r == FZ_BLOCKS) begin
      best_r <= '0;
    end else if (s6_valid_r) begin
      best_r <= lighter(best_r, s6_best_r);
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_exclusion = exclusion_r;
  assign o_threshold = threshold_r;

  always_comb begin
    for (int slot = 0; slot < N_PC; slot++) begin
      o_pc.valid[slot] = (slot < int'(n_pc_r));
      o_pc.index[slot] = tail_pc_r[slot];
    end
    // The weight-matched bit takes the place of the third least reliable.
    if (n_wm_r) begin
      o_pc.index[N_PC-1] = best_r.index;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_start |-> (state_r == FZ_IDLE));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_done |=> !o_done);

  // The rate-matching rules leave at least K + n_PC usable indices.
  a_scan_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_done |-> (remaining_r == '0));

  a_weight_matched_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_done && n_wm_r |-> best_r.found);

  a_pc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_start |-> (i_code.n_pc == 2'd0) || (i_code.n_pc == 2'(N_PC)));
`endif

endmodule
