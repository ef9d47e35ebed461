// Job sequencing, decode-end capture and result register of the decision unit.
module cfec_decision_ctl
  import cfec_pkg::*;
  import cfec_decision_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // job start
    input  logic                            i_start_valid,
    output logic                            o_start_ready,
    input  dcs_start_t                      i_start,
    // decode-end capture
    input  logic                            i_end_valid,
    input  logic            [DM_SLOT_W-1:0] i_end_dm_slot,
    input  metric_t                         i_end_metric   [           L],
    input  logic                            i_end_live     [           L],
    input  logic            [         15:0] i_end_cycles,
    input  logic            [  RETRY_W-1:0] i_end_attempt,
    // RNTI table
    input  logic            [         15:0] i_rnti         [RNTI_ENTRIES],
    input  logic                            i_rnti_en      [RNTI_ENTRIES],
    // job
    output decision_state_e                 o_state,
    output logic                            o_job_start,
    output logic                            o_block_start,
    output logic            [   LOG2_W-1:0] o_log2n,
    output logic                            o_more_blocks,
    output logic                            o_filler,
    output logic                            o_dl,
    output crc_e                            o_crc_kind,
    output logic            [      A_W-1:0] o_job_bits,
    output logic            [      A_W-1:0] o_payload_bits,
    output logic            [     IL_W-1:0] o_block_bits,
    output logic            [    CTX_W-1:0] o_ctx,
    output logic            [DM_SLOT_W-1:0] o_dm,
    output metric_t                         o_metric       [           L],
    output logic                            o_live         [           L],
    output logic            [          7:0] o_rnti_mask,
    output logic            [         15:0] o_rnti         [RNTI_ENTRIES],
    output logic                            o_rnti_en      [RNTI_ENTRIES],
    // stage status
    input  logic                            i_map_last,
    input  logic                            i_scan_done,
    input  logic                            i_pipe_busy,
    input  logic                            i_expand_done,
    input  logic                            i_found,
    input  logic            [$clog2(L)-1:0] i_select,
    input  metric_t                         i_select_metric,
    input  logic            [          2:0] i_rnti_idx     [           L],
    input  logic                            i_stage_done,
    input  logic                            i_pay_sent,
    // release and result
    output logic                            o_release,
    output logic            [    CTX_W-1:0] o_release_ctx,
    output logic            [DM_SLOT_W-1:0] o_release_dm,
    output logic                            o_res_valid,
    input  logic                            i_res_ready,
    output dec_result_t                     o_res,
    output logic                            o_res_done,
    // retry
    output logic                            o_retry_valid,
    output logic                            o_retry_block,
    output logic                            o_stat_retry
);

  // ---------------------------------------------------------------------------
  // JOB STATE
  // ---------------------------------------------------------------------------
  decision_state_e state_r;
  logic [7:0] rnti_mask_r;
  link_e link_r;
  crc_e crc_kind_r;
  logic [LOG2_W-1:0] log2n_r;
  logic [A_W-1:0] job_bits_r;
  logic [A_W-1:0] payload_bits_r;  // per code block, filler included
  logic [IL_W-1:0] block_bits_r;  // K of a downlink job
  logic [CTX_W-1:0] ctx_r;
  logic [DM_SLOT_W-1:0] dm_r;
  metric_t metric_r[L];
  logic live_r[L];
  logic [15:0] cycles_r;
  logic [15:0] rnti_r[RNTI_ENTRIES];
  logic rnti_en_r[RNTI_ENTRIES];

  // second code block of a segmented job
  logic split_r;
  logic second_r;  // deciding the second block
  logic odd_r;  // odd payload, a filler bit heads the first block
  logic [CTX_W-1:0] ctx_second_r;
  logic [DM_SLOT_W-1:0] dm_second_r;
  logic decoded_second_r;

  // retry of a failed block
  logic [1:0] retry_due_r;
  logic defer_r;  // the first block is released with the second
  logic [CTX_W-1:0] ctx_first_r;
  logic [DM_SLOT_W-1:0] dm_first_r;
  logic [RETRY_W-1:0] attempt_r;
  logic retry_valid_r;
  logic retry_block_r;
  logic stat_retry_r;

  // decode-end capture per decision-memory slot
  metric_t cap_metric_r[DM_JOBS][L];
  logic cap_live_r[DM_JOBS][L];
  logic [15:0] cap_cycles_r[DM_JOBS];
  logic [RETRY_W-1:0] cap_attempt_r[DM_JOBS];
  logic cap_valid_r[DM_JOBS];

  // result
  logic res_valid_r;
  logic res_done_r;
  dec_result_t res_r;
  logic awake_r;  // low in reset and in the first cycle after it

  // slot release, one per code block
  logic release_r;
  logic [CTX_W-1:0] release_ctx_r;
  logic [DM_SLOT_W-1:0] release_dm_r;
  logic release_capture_r;  // the block's capture is given up too
  logic release_second_r;  // the second block is released in the next cycle

  logic is_dl;
  logic start_fire;
  logic more_blocks;
  logic next_block;
  logic [16:0] cycles_sum;
  logic [16:0] cycles_added;
  logic [RETRY_W-1:0] attempt_first;
  logic [RETRY_W-1:0] attempt_second;

  assign is_dl = (link_r == LINK_DL);
  assign more_blocks = split_r && !second_r;
  assign next_block = (state_r == DS_STAGE) && i_stage_done && more_blocks;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  assign start_fire = i_start_valid && o_start_ready;
  // Every decoded block of the job must have its capture, so that its release finds it.
  assign o_start_ready = awake_r && (state_r == DS_IDLE) && !release_second_r && !retry_valid_r &&
      (!i_start.decoded[0] || cap_valid_r[i_start.dm_slot]) &&
      (!i_start.decoded[1] || cap_valid_r[i_start.dm_second]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r           <= 1'b0;
      state_r           <= DS_IDLE;
      res_valid_r       <= 1'b0;
      res_done_r        <= 1'b0;
      release_r         <= 1'b0;
      release_capture_r <= 1'b0;
      release_second_r  <= 1'b0;
      second_r          <= 1'b0;
      retry_valid_r     <= 1'b0;
      retry_block_r     <= 1'b0;
      stat_retry_r      <= 1'b0;
      for (int j = 0; j < int'(DM_JOBS); j++) cap_valid_r[j] <= 1'b0;
    end else begin
      awake_r          <= 1'b1;
      release_r        <= 1'b0;
      release_second_r <= 1'b0;
      retry_valid_r    <= 1'b0;
      stat_retry_r     <= i_end_valid && (i_end_attempt != '0);

      if (o_res_valid && i_res_ready) begin
        res_valid_r <= 1'b0;
        res_done_r  <= 1'b1;
      end

      // second block's release after a failure
      if (release_second_r) begin
        release_r         <= 1'b1;
        release_capture_r <= decoded_second_r;
      end

      unique case (state_r)
        DS_IDLE: begin
          if (start_fire) begin
            res_done_r <= 1'b0;
            second_r   <= 1'b0;
            if (i_start.status != ST_OK) begin
              res_valid_r       <= 1'b1;
              release_r         <= 1'b1;
              release_capture_r <= i_start.decoded[0];
              release_second_r  <= i_start.split;
              state_r           <= DS_SEND;
            end else begin
              state_r <= DS_MAP;
            end
          end
        end

        DS_MAP: begin
          if (i_map_last) state_r <= DS_SCAN;
        end

        DS_SCAN: begin
          if (i_scan_done) state_r <= DS_DRAIN;
        end

        DS_DRAIN: begin
          if (!i_pipe_busy && (!is_dl || i_expand_done)) begin
            state_r <= DS_CHECK;
          end
        end

        DS_CHECK: begin
          state_r <= DS_SELECT;
        end

        // A failed first block ends the job, and the second is not decided. A failed block with
        // a retry due sends the job back to the pipeline with no result and no release.
        DS_SELECT: begin
          if (i_found) begin
            res_valid_r <= !more_blocks;
            state_r     <= DS_STAGE;
          end else if (retry_due_r[second_r]) begin
            retry_valid_r <= 1'b1;
            retry_block_r <= second_r;
            state_r       <= DS_IDLE;
          end else begin
            res_valid_r       <= 1'b1;
            release_r         <= 1'b1;
            release_capture_r <= 1'b1;
            release_second_r  <= split_r && (!second_r || defer_r);
            state_r           <= DS_SEND;
          end
        end

        // While the second block may still be retried, the first keeps its slots.
        DS_STAGE: begin
          if (i_stage_done) begin
            release_r         <= !more_blocks || !defer_r;
            release_capture_r <= 1'b1;
            if (more_blocks) begin
              second_r <= 1'b1;
              state_r  <= DS_MAP;
            end else begin
              release_second_r <= defer_r;
              state_r          <= DS_SEND;
            end
          end
        end

        DS_SEND: begin
          if ((res_done_r || (o_res_valid && i_res_ready)) && i_pay_sent) begin
            state_r <= DS_IDLE;
          end
        end

        default: state_r <= DS_IDLE;
      endcase

      // capture last so that a new capture wins over the release of the same slot
      if (release_r && release_capture_r) cap_valid_r[release_dm_r] <= 1'b0;
      if (i_end_valid) cap_valid_r[i_end_dm_slot] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DATAPATH REGISTERS
  // ---------------------------------------------------------------------------
  // CYCLES adds the decode cycles of both blocks, saturating
  assign cycles_sum = 17'(cap_cycles_r[i_start.dm_slot]) +
      (i_start.split ? 17'(cap_cycles_r[i_start.dm_second]) : 17'd0);

  // A retry adds its cycles to those of the earlier attempts of its block.
  assign cycles_added = 17'(cap_cycles_r[i_end_dm_slot]) + 17'(i_end_cycles);

  // ATTEMPT of a segmented job is the larger of its two blocks
  assign attempt_first = cap_attempt_r[i_start.dm_slot];
  assign attempt_second = i_start.split ? cap_attempt_r[i_start.dm_second] : '0;

  always_ff @(posedge i_clk) begin
    // capture
    if (i_end_valid) begin
      cap_metric_r[i_end_dm_slot]  <= i_end_metric;
      cap_live_r[i_end_dm_slot]    <= i_end_live;
      cap_attempt_r[i_end_dm_slot] <= i_end_attempt;
      if (i_end_attempt == '0) begin
        cap_cycles_r[i_end_dm_slot] <= i_end_cycles;
      end else begin
        cap_cycles_r[i_end_dm_slot] <= cycles_added[16] ? 16'hFFFF : cycles_added[15:0];
      end
    end

    // job start
    if (start_fire) begin
      rnti_mask_r <= i_start.job.rnti_mask;
      link_r <= i_start.code.link;
      crc_kind_r <= i_start.code.crc;
      log2n_r <= i_start.code.log2n;
      job_bits_r <= i_start.code.a;
      payload_bits_r <= i_start.split ? ((i_start.code.a + 1'b1) >> 1) : i_start.code.a;
      block_bits_r <= i_start.code.k[IL_W-1:0];
      ctx_r <= i_start.ctx;
      dm_r <= i_start.dm_slot;
      metric_r <= cap_metric_r[i_start.dm_slot];
      live_r <= cap_live_r[i_start.dm_slot];
      cycles_r <= cycles_sum[16] ? 16'hFFFF : cycles_sum[15:0];
      split_r <= i_start.split;
      odd_r <= i_start.code.a[0];
      ctx_second_r <= i_start.ctx_second;
      dm_second_r <= i_start.dm_second;
      decoded_second_r <= i_start.decoded[1];
      retry_due_r <= (i_start.status == ST_OK) ? i_start.retry_due : 2'b00;
      defer_r <= i_start.split && (i_start.status == ST_OK) && i_start.retry_due[1];
      ctx_first_r <= i_start.ctx;
      dm_first_r <= i_start.dm_slot;
      attempt_r <= (attempt_first > attempt_second) ? attempt_first : attempt_second;
      rnti_r <= i_rnti;
      rnti_en_r <= i_rnti_en;
      res_r <= '0;
      res_r.job <= i_start.job;
      res_r.status <= i_start.status;
    end

    // second block
    if (next_block) begin
      ctx_r <= ctx_second_r;
      dm_r <= dm_second_r;
      metric_r <= cap_metric_r[dm_second_r];
      live_r <= cap_live_r[dm_second_r];
    end

    // release of the block in hand, or of the second block after a failure
    if (start_fire) begin
      release_ctx_r <= i_start.ctx;
      release_dm_r  <= i_start.dm_slot;
    end else if (release_second_r) begin
      release_ctx_r <= ctx_second_r;
      release_dm_r  <= dm_second_r;
    end else if ((state_r == DS_SELECT) || (state_r == DS_STAGE)) begin
      release_ctx_r <= defer_r ? ctx_first_r : ctx_r;
      release_dm_r  <= defer_r ? dm_first_r : dm_r;
    end

    // result of the selection, the path and metric of the last block
    if (state_r == DS_SELECT) begin
      if (i_found && !more_blocks) begin
        res_r.status   <= ST_OK;
        res_r.path     <= 3'(i_select);
        res_r.metric   <= i_select_metric;
        res_r.rnti_hit <= is_dl;
        res_r.rnti_idx <= is_dl ? i_rnti_idx[i_select] : 3'd0;
        res_r.rnti     <= is_dl ? rnti_r[i_rnti_idx[i_select]] : 16'd0;
      end else if (!i_found) begin
        res_r.status <= ST_CRC_FAIL;
      end
      res_r.cycles  <= cycles_r;
      res_r.attempt <= attempt_r;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_state = state_r;
  assign o_job_start = start_fire;
  assign o_block_start = start_fire || next_block;
  assign o_log2n = start_fire ? i_start.code.log2n : log2n_r;
  assign o_more_blocks = more_blocks;
  assign o_filler = more_blocks && odd_r;
  assign o_dl = is_dl;
  assign o_crc_kind = crc_kind_r;
  assign o_job_bits = job_bits_r;
  assign o_payload_bits = payload_bits_r;
  assign o_block_bits = block_bits_r;
  assign o_ctx = ctx_r;
  assign o_dm = dm_r;
  assign o_metric = metric_r;
  assign o_live = live_r;
  assign o_rnti_mask = rnti_mask_r;
  assign o_rnti = rnti_r;
  assign o_rnti_en = rnti_en_r;
  assign o_release = release_r;
  assign o_release_ctx = release_ctx_r;
  assign o_release_dm = release_dm_r;
  assign o_res_valid = res_valid_r;
  assign o_res = res_r;
  assign o_res_done = res_done_r;
  assign o_retry_valid = retry_valid_r;
  assign o_retry_block = retry_block_r;
  assign o_stat_retry = stat_retry_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  res_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (o_res_valid && !i_res_ready) |=> (o_res_valid && $stable(
      o_res
  )));

  // one release per code block of every job
  logic [1:0] releases_left_r;

  // A job sent back for a retry owes no release until its next start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      releases_left_r <= '0;
    end else if (o_retry_valid) begin
      releases_left_r <= '0;
    end else begin
      releases_left_r <= releases_left_r - 2'(o_release) +
          (start_fire ? (i_start.split ? 2'd2 : 2'd1) : 2'd0);
    end
  end

  retry_quiet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_retry_valid |-> !o_release && !release_second_r && !o_res_valid && !res_done_r &&
      (releases_left_r == (split_r ? 2'd2 : 2'd1)) && (state_r == DS_IDLE));

  retry_due_block_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_retry_valid |-> retry_due_r[o_retry_block] && (!o_retry_block || split_r));

  // every block of a deferred job is released at its end
  defer_split_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      defer_r && (state_r != DS_IDLE) |-> split_r);

  release_owed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_release |-> (releases_left_r != '0));

  release_before_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      start_fire |-> (releases_left_r == 2'(o_release)));

  second_split_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (start_fire && i_start.split) |-> i_start.code.segmented);

  start_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) start_fire |-> (state_r == DS_IDLE));

  capture_present_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (start_fire && (i_start.status == ST_OK)) |-> cap_valid_r[i_start.dm_slot]);

  dl_length_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (start_fire && (i_start.status == ST_OK) && (i_start.code.link == LINK_DL)) |->
      (i_start.code.k <= K_W'(K_IL)));
`endif

endmodule
