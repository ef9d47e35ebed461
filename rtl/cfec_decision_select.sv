// Lowest-metric selection among passing paths and payload staging of the chosen path.
module cfec_decision_select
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
    input  logic                             i_more_blocks,
    input  logic                             i_filler,
    input  logic                             i_dl,
    input  logic            [       A_W-1:0] i_payload_bits,
    input  metric_t                          i_metric       [L],
    input  logic                             i_pass         [L],
    input  logic                             i_res_done,
    // selection
    output logic                             o_found,
    output logic            [ $clog2(L)-1:0] o_select,
    output metric_t                          o_select_metric,
    // extraction
    input  stage_t                           i_deint        [L],
    input  logic                             i_issue_done,
    input  logic                             i_pipe_busy,
    input  logic                             i_row_valid,
    input  logic                             i_row_payload,
    input  row_t                             i_row_packed,
    input  count_t                           i_row_count,
    input  count_t                           i_row_keep,
    input  logic                             i_row_lead,
    // staging
    output logic                             o_stage_done,
    output logic                             o_pay_sent,
    output logic                             o_pay_valid,
    input  logic                             i_pay_ready,
    output logic            [AXI_DATA_W-1:0] o_pay_data
);

  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_W);
  localparam int unsigned ACC_W = BEAT_W + ROW_W;
  localparam int unsigned ACC_SHIFT_W = $clog2(ACC_W + ROW_W);
  localparam int unsigned PAY_BEATS = (A_MAX_UL + BEAT_W - 1) / BEAT_W;
  localparam int unsigned PAY_ENTRIES = 1 << $clog2(PAY_BEATS);  // every index reads a flop
  localparam int unsigned BEAT_IDX_W = $clog2(PAY_BEATS + 1);
  localparam int unsigned SELECT_LEVELS = $clog2(L);
  localparam int unsigned SELECT_W = 1 << SELECT_LEVELS;

  typedef logic [$clog2(L)-1:0] path_t;

  // ---------------------------------------------------------------------------
  // SELECTION
  // ---------------------------------------------------------------------------
  logic    found_nxt;
  path_t   select_nxt;
  metric_t select_metric;
  logic    best_found    [SELECT_LEVELS+1][SELECT_W];
  metric_t best_metric   [SELECT_LEVELS+1][SELECT_W];
  path_t   best_path     [SELECT_LEVELS+1][SELECT_W];
  path_t   select_r;

  // Pairwise tree of passing paths. The upper entry of a pair wins only with a strictly smaller
  // metric, so a tie keeps the lowest path.
  always_comb begin
    for (int p = 0; p < int'(SELECT_W); p++) begin
      best_found[0][p]  = 1'b0;
      best_metric[0][p] = '0;
      best_path[0][p]   = path_t'(p);
    end
    for (int p = 0; p < L; p++) begin
      best_found[0][p]  = i_pass[p];
      best_metric[0][p] = i_metric[p];
    end

    for (int level = 0; level < int'(SELECT_LEVELS); level++) begin
      for (int p = 0; p < int'(SELECT_W); p++) begin
        best_found[level+1][p]  = 1'b0;
        best_metric[level+1][p] = '0;
        best_path[level+1][p]   = '0;
      end
      for (int pair = 0; pair < int'(SELECT_W >> (level + 1)); pair++) begin
        if (best_found[level][2*pair+1] && (!best_found[level][2*pair] ||
                                             (best_metric[level][2*pair+1] <
                                              best_metric[level][2*pair]))) begin
          best_found[level+1][pair]  = 1'b1;
          best_metric[level+1][pair] = best_metric[level][2*pair+1];
          best_path[level+1][pair]   = best_path[level][2*pair+1];
        end else begin
          best_found[level+1][pair]  = best_found[level][2*pair];
          best_metric[level+1][pair] = best_metric[level][2*pair];
          best_path[level+1][pair]   = best_path[level][2*pair];
        end
      end
    end

    found_nxt     = best_found[SELECT_LEVELS][0];
    select_nxt    = best_path[SELECT_LEVELS][0];
    select_metric = best_metric[SELECT_LEVELS][0];
  end

  always_ff @(posedge i_clk) begin
    if (i_state == DS_SELECT) select_r <= select_nxt;
  end

  assign o_found = found_nxt;
  assign o_select = select_nxt;
  assign o_select_metric = select_metric;

  // ---------------------------------------------------------------------------
  // PAYLOAD STAGING
  // ---------------------------------------------------------------------------
  logic [ BEAT_IDX_W-1:0] beats_total_r;
  logic [ BEAT_IDX_W-1:0] pay_wr_r;
  logic [ BEAT_IDX_W-1:0] pay_rd_r;
  logic [     BEAT_W-1:0] pay_mem_r                                        [PAY_ENTRIES];
  logic [      ACC_W-1:0] acc_r;
  logic [            7:0] fill_r;

  logic [    STAGE_W-1:0] chosen_bits;
  logic [   2*BEAT_W-1:0] chosen_wide;
  logic [     BEAT_W-1:0] dl_beat;
  logic [     BEAT_W-1:0] beat_mask;
  logic [          K_W:0] beat_left;
  row_t                   pay_bits;
  // verilator lint_off UNUSEDSIGNAL
  logic [ACC_W+ROW_W-1:0] acc_shifted;  // low row falls outside the window
  // verilator lint_on UNUSEDSIGNAL
  logic [      ACC_W-1:0] acc_merged;
  logic [            7:0] fill_merged;
  logic                   acc_append;
  logic                   acc_flush;
  logic                   filler_drop;
  logic                   pay_push;
  logic [     BEAT_W-1:0] pay_push_data;

  always_comb begin
    chosen_bits = i_deint[select_r];
    chosen_wide = (2 * BEAT_W)'(chosen_bits);

    beat_left   = (K_W + 1)'(i_payload_bits) - ((K_W + 1)'(pay_wr_r) << BEAT_SHIFT);
    if (beat_left >= (K_W + 1)'(BEAT_W)) begin
      beat_mask = '1;
    end else begin
      beat_mask = ~({BEAT_W{1'b1}} << beat_left[BEAT_SHIFT-1:0]);
    end
    dl_beat = chosen_wide[pay_wr_r[0]*BEAT_W+:BEAT_W] & beat_mask;

    // The filler bit of a segmented job's first block is shifted out below the window.
    filler_drop = i_filler && i_row_lead;
    pay_bits = i_row_packed & ~(row_t'('1) << (CNT_W'(ROW_W) - i_row_count + i_row_keep));
    acc_shifted = (ACC_W + ROW_W)'(pay_bits) << (ACC_SHIFT_W'(fill_r) + ACC_SHIFT_W'(i_row_count) -
                                                ACC_SHIFT_W'(filler_drop));
    acc_merged = acc_r | acc_shifted[ROW_W+:ACC_W];
    fill_merged = fill_r + 8'(i_row_keep) - 8'(filler_drop);

    // The first block leaves its last bits in the accumulator for the second.
    acc_append = i_row_valid && i_row_payload;
    acc_flush = (i_state == DS_STAGE) && !i_dl && !i_more_blocks && i_issue_done && !i_pipe_busy &&
        (fill_r != '0);

    pay_push = 1'b0;
    pay_push_data = '0;
    if ((i_state == DS_STAGE) && i_dl && (pay_wr_r != beats_total_r)) begin
      pay_push = 1'b1;
      pay_push_data = dl_beat;
    end else if (acc_append && (fill_merged >= 8'(BEAT_W))) begin
      pay_push = 1'b1;
      pay_push_data = acc_merged[BEAT_W-1:0];
    end else if (acc_flush) begin
      pay_push = 1'b1;
      pay_push_data = acc_r[BEAT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pay_push) pay_mem_r[pay_wr_r[$clog2(PAY_BEATS)-1:0]] <= pay_push_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pay_wr_r      <= '0;
      pay_rd_r      <= '0;
      beats_total_r <= '0;
      fill_r        <= '0;
    end else begin
      if (o_pay_valid && i_pay_ready) pay_rd_r <= pay_rd_r + 1'b1;
      if (pay_push) pay_wr_r <= pay_wr_r + 1'b1;

      // a failed second block drops what the first staged
      if ((i_state == DS_SELECT) && !found_nxt) begin
        pay_wr_r      <= '0;
        beats_total_r <= '0;
        fill_r        <= '0;
      end

      if (acc_append) begin
        if (fill_merged >= 8'(BEAT_W)) begin
          fill_r <= fill_merged - 8'(BEAT_W);
        end else begin
          fill_r <= fill_merged;
        end
      end else if (acc_flush) begin
        fill_r <= '0;
      end

      if (i_job_start) begin
        pay_wr_r      <= '0;
        pay_rd_r      <= '0;
        beats_total_r <= '0;
        fill_r        <= '0;
      end

      if ((i_state == DS_SELECT) && found_nxt) begin
        beats_total_r <= BEAT_IDX_W'((i_payload_bits + A_W'(BEAT_W - 1)) >> BEAT_SHIFT);
      end
    end
  end

  // uplink payload accumulator
  always_ff @(posedge i_clk) begin
    if (i_job_start || ((i_state == DS_SELECT) && !found_nxt)) begin
      acc_r <= '0;
    end else if (acc_append) begin
      if (fill_merged >= 8'(BEAT_W)) begin
        acc_r <= acc_merged >> BEAT_W;
      end else begin
        acc_r <= acc_merged;
      end
    end else if (acc_flush) begin
      acc_r <= '0;
    end
  end

  assign o_stage_done = (i_state == DS_STAGE) &&
      (i_dl ? (pay_wr_r == beats_total_r) :
       (i_issue_done && !i_pipe_busy && (i_more_blocks || (fill_r == '0))));
  assign o_pay_sent = (pay_rd_r == beats_total_r);
  assign o_pay_valid = i_res_done && (pay_rd_r != pay_wr_r) &&
      ((i_state == DS_STAGE) || (i_state == DS_SEND));
  assign o_pay_data = pay_mem_r[pay_rd_r[$clog2(PAY_BEATS)-1:0]];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  pay_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_pay_valid && !i_pay_ready) |=> (o_pay_valid && $stable(
      o_pay_data
  )));

  beats_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (pay_wr_r <= beats_total_r) && (pay_rd_r <= pay_wr_r));

  stage_complete_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_stage_done && !i_more_blocks |-> (pay_wr_r == beats_total_r));

  filler_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      acc_append && filler_drop |-> (fill_r == '0) && (i_row_keep != '0));

  fill_empty_at_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_job_start |-> (fill_r == '0));
`endif

endmodule
