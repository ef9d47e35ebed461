// Decision unit, built from its extraction, check, selection and control stages.
module cfec_decision
  import cfec_pkg::*;
  import cfec_decision_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // job start
    input  logic                         i_start_valid,
    output logic                         o_start_ready,
    input  dcs_start_t                   i_start,
    // decode-end capture
    input  logic                         i_end_valid,
    input  logic        [ DM_SLOT_W-1:0] i_end_dm_slot,
    input  metric_t                      i_end_metric       [           L],
    input  logic                         i_end_live         [           L],
    input  logic        [          15:0] i_end_cycles,
    input  logic        [   RETRY_W-1:0] i_end_attempt,
    // decision memory
    output logic        [ DM_SLOT_W-1:0] o_dm_rd_slot,
    output logic        [    SLOT_W-1:0] o_dm_rd_path,
    output logic        [           3:0] o_dm_rd_row,
    input  logic        [  DM_ROW_W-1:0] i_dm_rd_data,
    // code context
    output logic        [     CTX_W-1:0] o_map_slot,
    output logic        [           3:0] o_map_row,
    input  logic        [  DM_ROW_W-1:0] i_info_row,
    input  logic        [  DM_ROW_W-1:0] i_pc_row,
    // RNTI table
    input  logic        [          15:0] i_rnti             [RNTI_ENTRIES],
    input  logic                         i_rnti_en          [RNTI_ENTRIES],
    // slot release
    output logic                         o_ctx_release_valid,
    output logic        [     CTX_W-1:0] o_ctx_release,
    output logic                         o_dm_release_valid,
    output logic        [ DM_SLOT_W-1:0] o_dm_release,
    // result and payload
    output logic                         o_res_valid,
    input  logic                         i_res_ready,
    output dec_result_t                  o_res,
    output logic                         o_pay_valid,
    input  logic                         i_pay_ready,
    output logic        [AXI_DATA_W-1:0] o_pay_data,
    // retry
    output logic                         o_retry_valid,
    output logic                         o_retry_block,
    output logic                         o_stat_retry
);

  typedef logic [$clog2(L)-1:0] path_t;

  // ---------------------------------------------------------------------------
  // CONNECTIONS
  // ---------------------------------------------------------------------------
  // job
  decision_state_e                  state;
  logic                             job_start;
  logic                             block_start;
  logic            [    LOG2_W-1:0] log2n;
  logic                             more_blocks;
  logic                             filler;
  logic                             dl;
  crc_e                             crc_kind;
  logic            [       A_W-1:0] job_bits;
  logic            [       A_W-1:0] payload_bits;
  logic            [      IL_W-1:0] block_bits;
  logic            [     CTX_W-1:0] ctx;
  logic            [ DM_SLOT_W-1:0] dm;
  metric_t                          metric        [           L];
  logic                             live          [           L];
  logic            [           7:0] rnti_mask;
  logic            [          15:0] rnti          [RNTI_ENTRIES];
  logic                             rnti_en       [RNTI_ENTRIES];
  logic                             release_pulse;
  logic            [     CTX_W-1:0] release_ctx;
  logic            [ DM_SLOT_W-1:0] release_dm;
  logic                             res_done;

  // extraction
  logic                             map_last;
  logic                             scan_done;
  logic                             expand_done;
  logic                             issue_done;
  logic                             pipe_busy;
  logic                             row_valid;
  logic                             row_payload;
  path_t                            row_path;
  row_idx_t                         row_index;
  row_t                             row_packed;
  row_t                             row_pc;
  row_t                             row_bits;
  row_t                             row_before;
  logic            [PC_CLASSES-1:0] row_total;
  count_t                           row_count;
  count_t                           row_keep;
  logic                             row_lead;
  logic                             block_valid;
  path_t                            block_path;
  logic            [      K_IL-1:0] block;
  stage_t                           deint         [           L];

  // checks and selection
  logic                             pass          [           L];
  logic            [           2:0] rnti_idx      [           L];
  logic                             found;
  path_t                            select;
  metric_t                          select_metric;
  logic                             stage_done;
  logic                             pay_sent;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  cfec_decision_ctl #(
      .L(L)
  ) u_ctl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start_valid  (i_start_valid),
      .o_start_ready  (o_start_ready),
      .i_start        (i_start),
      .i_end_valid    (i_end_valid),
      .i_end_dm_slot  (i_end_dm_slot),
      .i_end_metric   (i_end_metric),
      .i_end_live     (i_end_live),
      .i_end_cycles   (i_end_cycles),
      .i_end_attempt  (i_end_attempt),
      .i_rnti         (i_rnti),
      .i_rnti_en      (i_rnti_en),
      .o_state        (state),
      .o_job_start    (job_start),
      .o_block_start  (block_start),
      .o_log2n        (log2n),
      .o_more_blocks  (more_blocks),
      .o_filler       (filler),
      .o_dl           (dl),
      .o_crc_kind     (crc_kind),
      .o_job_bits     (job_bits),
      .o_payload_bits (payload_bits),
      .o_block_bits   (block_bits),
      .o_ctx          (ctx),
      .o_dm           (dm),
      .o_metric       (metric),
      .o_live         (live),
      .o_rnti_mask    (rnti_mask),
      .o_rnti         (rnti),
      .o_rnti_en      (rnti_en),
      .i_map_last     (map_last),
      .i_scan_done    (scan_done),
      .i_pipe_busy    (pipe_busy),
      .i_expand_done  (expand_done),
      .i_found        (found),
      .i_select       (select),
      .i_select_metric(select_metric),
      .i_rnti_idx     (rnti_idx),
      .i_stage_done   (stage_done),
      .i_pay_sent     (pay_sent),
      .o_release      (release_pulse),
      .o_release_ctx  (release_ctx),
      .o_release_dm   (release_dm),
      .o_res_valid    (o_res_valid),
      .i_res_ready    (i_res_ready),
      .o_res          (o_res),
      .o_res_done     (res_done),
      .o_retry_valid  (o_retry_valid),
      .o_retry_block  (o_retry_block),
      .o_stat_retry   (o_stat_retry)
  );

  // ---------------------------------------------------------------------------
  // EXTRACTION
  // ---------------------------------------------------------------------------
  cfec_decision_extract #(
      .L(L)
  ) u_extract (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_state       (state),
      .i_job_start   (block_start),
      .i_log2n       (log2n),
      .i_dl          (dl),
      .i_payload_bits(payload_bits),
      .i_block_bits  (block_bits),
      .i_select      (select),
      .o_dm_rd_path  (o_dm_rd_path),
      .o_dm_rd_row   (o_dm_rd_row),
      .i_dm_rd_data  (i_dm_rd_data),
      .o_map_row     (o_map_row),
      .i_info_row    (i_info_row),
      .i_pc_row      (i_pc_row),
      .o_map_last    (map_last),
      .o_scan_done   (scan_done),
      .o_expand_done (expand_done),
      .o_issue_done  (issue_done),
      .o_pipe_busy   (pipe_busy),
      .o_row_valid   (row_valid),
      .o_row_payload (row_payload),
      .o_row_path    (row_path),
      .o_row_index   (row_index),
      .o_row_packed  (row_packed),
      .o_row_pc      (row_pc),
      .o_row_bits    (row_bits),
      .o_row_before  (row_before),
      .o_row_total   (row_total),
      .o_row_count   (row_count),
      .o_row_keep    (row_keep),
      .o_row_lead    (row_lead),
      .o_block_valid (block_valid),
      .o_block_path  (block_path),
      .o_block       (block),
      .o_deint       (deint)
  );

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  cfec_decision_check #(
      .L(L)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_state      (state),
      .i_job_start  (block_start),
      .i_dl         (dl),
      .i_filler     (filler),
      .i_crc_kind   (crc_kind),
      .i_block_bits (block_bits),
      .i_live       (live),
      .i_rnti_mask  (rnti_mask),
      .i_rnti       (rnti),
      .i_rnti_en    (rnti_en),
      .i_row_valid  (row_valid),
      .i_row_payload(row_payload),
      .i_row_path   (row_path),
      .i_row_index  (row_index),
      .i_row_packed (row_packed),
      .i_row_pc     (row_pc),
      .i_row_bits   (row_bits),
      .i_row_before (row_before),
      .i_row_total  (row_total),
      .i_row_count  (row_count),
      .i_row_lead   (row_lead),
      .i_block_valid(block_valid),
      .i_block_path (block_path),
      .i_block      (block),
      .o_pass       (pass),
      .o_rnti_idx   (rnti_idx)
  );

  // ---------------------------------------------------------------------------
  // SELECTION AND STAGING
  // ---------------------------------------------------------------------------
  cfec_decision_select #(
      .L(L)
  ) u_select (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (state),
      .i_job_start    (job_start),
      .i_more_blocks  (more_blocks),
      .i_filler       (filler),
      .i_dl           (dl),
      .i_payload_bits (job_bits),
      .i_metric       (metric),
      .i_pass         (pass),
      .i_res_done     (res_done),
      .o_found        (found),
      .o_select       (select),
      .o_select_metric(select_metric),
      .i_deint        (deint),
      .i_issue_done   (issue_done),
      .i_pipe_busy    (pipe_busy),
      .i_row_valid    (row_valid),
      .i_row_payload  (row_payload),
      .i_row_packed   (row_packed),
      .i_row_count    (row_count),
      .i_row_keep     (row_keep),
      .i_row_lead     (row_lead),
      .o_stage_done   (stage_done),
      .o_pay_sent     (pay_sent),
      .o_pay_valid    (o_pay_valid),
      .i_pay_ready    (i_pay_ready),
      .o_pay_data     (o_pay_data)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_dm_rd_slot = dm;
  assign o_map_slot = ctx;
  assign o_ctx_release_valid = release_pulse;
  assign o_ctx_release = release_ctx;
  assign o_dm_release_valid = release_pulse;
  assign o_dm_release = release_dm;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  pay_after_ok_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_pay_valid |-> (res_done && (o_res.status == ST_OK)));

  retry_no_output_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_retry_valid |-> !o_res_valid && !o_pay_valid && !o_ctx_release_valid && !o_dm_release_valid);

  initial begin
    assert (L >= 2)
    else $error("cfec_decision needs L of at least 2");
  end
`endif

endmodule
