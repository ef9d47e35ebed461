// Decoder job pipeline: dispatch, load, decode and decision in ring order.
module cfec_dec_ctl
  import cfec_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // jobs from the queues
    input  logic                       i_job_valid,
    output logic                       o_job_ready,
    input  job_t                       i_job,
    // ingress
    output logic                       o_load_valid,
    input  logic                       i_load_ready,
    output load_cmd_t                  o_load,
    input  logic                       i_load_done_valid,
    input  load_done_t                 i_load_done,
    output logic                       o_half_release_valid,
    output logic       [   HALF_W-1:0] o_half_release,
    // code construction
    output logic                       o_build_valid,
    input  logic                       i_build_ready,
    output build_cmd_t                 o_build,
    // decoder core
    output logic                       o_dec_start_valid,
    input  logic                       i_dec_start_ready,
    output dec_start_t                 o_dec_start,
    input  logic                       i_dec_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The cycle count reaches the decision unit with the end capture.
    input  logic       [         15:0] i_dec_done_cycles,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_dec_stop,
    input  logic                       i_dec_stop_ack,
    /* verilator lint_off UNUSEDSIGNAL */
    // checked against the started blocks only
    input  logic                       i_dec_stop_aborted,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_end_valid,
    input  logic       [DM_SLOT_W-1:0] i_end_dm_slot,
    input  logic       [  RETRY_W-1:0] i_end_attempt,
    input  flip_list_t                 i_end_flip,
    // decision
    output logic                       o_dcs_start_valid,
    input  logic                       i_dcs_start_ready,
    output dcs_start_t                 o_dcs_start,
    input  logic                       i_ctx_release_valid,
    input  logic       [    CTX_W-1:0] i_ctx_release,
    input  logic                       i_dm_release_valid,
    input  logic       [DM_SLOT_W-1:0] i_dm_release,
    input  logic                       i_retry_valid,
    input  logic                       i_retry_block,
    output logic                       o_busy
);

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned SLOTS = 4;  // jobs between dispatch and decision start
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned STARTED_DEPTH = 2;
  localparam int unsigned STARTED_CNT_W = $clog2(STARTED_DEPTH + 1);
  localparam int unsigned STOP_LIMIT = 64;  // stop request to ack, held by the core

  // ---------------------------------------------------------------------------
  // DISPATCH REGISTER
  // ---------------------------------------------------------------------------
  logic  ds_valid;
  logic  ds_code_valid;
  job_t  ds_job;
  code_t ds_code;
  logic  ds_fire;
  logic  ds_empty;
  logic  ds_drain;
  logic  ds_split;  // segmented job, dispatched once per code block
  logic  ds_second;

  cfec_dec_ctl_dispatch u_dispatch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (i_job_valid),
      .o_job_ready (o_job_ready),
      .i_job       (i_job),
      .i_fire      (ds_fire),
      .o_valid     (ds_valid),
      .o_code_valid(ds_code_valid),
      .o_job       (ds_job),
      .o_code      (ds_code),
      .o_empty     (ds_empty),
      .o_drain     (ds_drain),
      .o_split     (ds_split),
      .o_second    (ds_second)
  );

  // ---------------------------------------------------------------------------
  // RESOURCES
  // ---------------------------------------------------------------------------
  logic [DEC_CTX-1:0] ctx_busy;
  logic [CH_HALVES-1:0] half_busy;
  logic [CH_HALVES-1:0] half_pend;
  logic [DM_JOBS-1:0] dm_busy;
  logic [CTX_W-1:0] ctx_alloc;
  logic [HALF_W-1:0] half_alloc;
  logic [DM_SLOT_W-1:0] dm_alloc;
  logic resources_free;
  logic dm_free;
  logic release_busy;

  // ---------------------------------------------------------------------------
  // JOB TABLE
  // ---------------------------------------------------------------------------
  job_t ent_job_r[SLOTS];
  code_t ent_code_r[SLOTS];
  logic [CTX_W-1:0] ent_ctx_r[SLOTS];
  logic [HALF_W-1:0] ent_half_r[SLOTS];
  logic [DM_SLOT_W-1:0] ent_dm_r[SLOTS];
  status_e ent_status_r[SLOTS];
  logic [SLOTS-1:0] ent_full_r;  // holds a context and a half
  logic [SLOTS-1:0] ent_load_wait_r;
  logic [SLOTS-1:0] ent_built_r;
  logic [SLOTS-1:0] ent_ready_r;  // may start its decision
  logic [SLOTS-1:0] ent_pair_r;  // first code block, the second is the next entry
  logic [SLOT_IDX_W-1:0] head_r;
  logic [SLOT_IDX_W-1:0] tail_r;
  logic [SLOT_IDX_W-1:0] start_r;
  logic [SLOT_CNT_W-1:0] count_r;
  logic [SLOT_CNT_W-1:0] waiting_r;  // entries not yet past the decode stage

  // ---------------------------------------------------------------------------
  // LOAD AND BUILD ISSUE
  // ---------------------------------------------------------------------------
  logic load_valid_r;
  load_cmd_t load_r;
  logic build_valid_r;
  build_cmd_t build_r;
  logic [SLOT_IDX_W-1:0] build_slot_r;
  logic load_free;
  logic build_free;
  logic loadq_full;
  logic loadq_empty;
  logic [SLOT_IDX_W-1:0] loadq_head;
  logic ds_load;

  assign load_free = !load_valid_r || i_load_ready;
  assign build_free = !build_valid_r || i_build_ready;
  assign ds_load = !ds_empty || ds_drain;

  always_comb begin
    ds_fire = 1'b0;
    if (ds_valid && ds_code_valid && (count_r != SLOT_CNT_W'(SLOTS)) && !loadq_full) begin
      if (!ds_empty) begin
        ds_fire = resources_free && load_free && build_free;
      end else if (ds_drain) begin
        ds_fire = load_free;
      end else begin
        ds_fire = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r  <= 1'b0;
      build_valid_r <= 1'b0;
    end else begin
      if (ds_fire && ds_load) begin
        load_valid_r <= 1'b1;
      end else if (i_load_ready) begin
        load_valid_r <= 1'b0;
      end

      if (ds_fire && !ds_empty) begin
        build_valid_r <= 1'b1;
      end else if (i_build_ready) begin
        build_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_fire && ds_load) begin
      load_r.job <= ds_job;
      load_r.code <= ds_code;
      load_r.half <= ds_empty ? '0 : half_alloc;
      load_r.drain_only <= ds_empty;
      load_r.block <= ds_second;
    end
    if (ds_fire && !ds_empty) begin
      build_r.slot <= ctx_alloc;
      build_r.code <= ds_code;
      build_r.tail_en <= ds_job.tail_en;
      build_r.tail <= ds_job.tail;
      build_slot_r <= tail_r;
    end
  end

  assign o_load_valid = load_valid_r;
  assign o_load = load_r;
  assign o_build_valid = build_valid_r;
  assign o_build = build_r;

  // Loads complete in command order
  cfec_fifo #(
      .WIDTH(SLOT_IDX_W),
      .DEPTH(SLOTS)
  ) u_load_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ds_fire && ds_load),
      .i_push_data(tail_r),
      .o_full     (loadq_full),
      .i_pop      (i_load_done_valid),
      .o_pop_data (loadq_head),
      .o_empty    (loadq_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // DECODE STAGE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  retry;  // a retry of the job held for its decision
    logic [SLOT_IDX_W-1:0] entry;
  } started_t;

  logic                           dec_start_valid_r;
  dec_start_t                     dec_start_r;
  logic                           pass;
  logic                           start_issue;
  logic                           start_open;
  logic                           startq_full;
  logic                           startq_empty;
  logic                           startq_pop;
  started_t                       startq_push;
  started_t                       startq_head;
  logic       [STARTED_CNT_W-1:0] startq_count;
  logic                           load_error;
  logic                           block_done;  // first decode of a table entry ended
  logic                           retry_done;
  logic                           decoding;

  // stopped block, back at the head of the decode queue
  logic                           restart_valid_r;
  logic       [   SLOT_IDX_W-1:0] restart_r;
  logic                           restart_issue;

  // retry of the held job
  logic                           retry_issue;
  logic                           retry_take;
  logic                           retry_stopping;
  logic                           stopped_move;
  dec_start_t                     retry_start;

  assign load_error = i_load_done_valid && ent_full_r[loadq_head] && (i_load_done.status != ST_OK);
  assign block_done = i_dec_done_valid && !startq_head.retry;
  assign retry_done = i_dec_done_valid && startq_head.retry;

  // A retry request or a stop in progress holds back every other start.
  assign start_open = (!dec_start_valid_r || i_dec_start_ready) && !startq_full && !i_retry_valid &&
      !retry_stopping;
  assign restart_issue = restart_valid_r && start_open;

  always_comb begin
    pass = 1'b0;
    start_issue = 1'b0;
    if ((waiting_r != '0) && !ent_load_wait_r[start_r]) begin
      if (!ent_full_r[start_r]) begin
        pass = 1'b1;
      end else if (ent_built_r[start_r] && dm_free && start_open && !restart_valid_r) begin
        pass = 1'b1;
        start_issue = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_start_valid_r <= 1'b0;
    end else if (start_issue || restart_issue || retry_issue) begin
      dec_start_valid_r <= 1'b1;
    end else if (i_dec_start_ready) begin
      dec_start_valid_r <= 1'b0;
    end
  end

  // A start still pending at the ack of a stop is replaced by the retry.
  always_ff @(posedge i_clk) begin
    if (retry_issue) begin
      dec_start_r <= retry_start;
    end else if (restart_issue) begin
      dec_start_r.ctx <= ent_ctx_r[restart_r];
      dec_start_r.half <= ent_half_r[restart_r];
      dec_start_r.dm_slot <= ent_dm_r[restart_r];
      dec_start_r.log2n <= ent_code_r[restart_r].log2n;
      dec_start_r.attempt <= '0;
      dec_start_r.flip_step <= '0;
    end else if (start_issue) begin
      dec_start_r.ctx <= ent_ctx_r[start_r];
      dec_start_r.half <= ent_half_r[start_r];
      dec_start_r.dm_slot <= dm_alloc;
      dec_start_r.log2n <= ent_code_r[start_r].log2n;
      dec_start_r.attempt <= '0;
      dec_start_r.flip_step <= '0;
    end
  end

  assign o_dec_start_valid = dec_start_valid_r;
  assign o_dec_start = dec_start_r;

  // Decodes finish in start order. At the ack of a stop the block that was stopped, or whose
  // start was still pending, leaves the queue for the restart register.
  always_comb begin
    startq_push.retry = retry_issue;
    startq_push.entry = restart_issue ? restart_r : start_r;
    if (retry_issue) startq_push.entry = '0;
    stopped_move = retry_take && !startq_empty && !i_dec_done_valid;
    startq_pop = i_dec_done_valid || stopped_move;
    decoding = !startq_empty && !(i_dec_done_valid && (startq_count == STARTED_CNT_W'(1)));
  end

  cfec_fifo #(
      .WIDTH($bits(started_t)),
      .DEPTH(STARTED_DEPTH)
  ) u_start_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (start_issue || restart_issue || retry_issue),
      .i_push_data(startq_push),
      .o_full     (startq_full),
      .i_pop      (startq_pop),
      .o_pop_data (startq_head),
      .o_empty    (startq_empty),
      .o_count    (startq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_valid_r <= 1'b0;
    end else if (stopped_move) begin
      restart_valid_r <= 1'b1;
    end else if (restart_issue) begin
      restart_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stopped_move) restart_r <= startq_head.entry;
  end

  // ---------------------------------------------------------------------------
  // DECISION STAGE
  // ---------------------------------------------------------------------------
  logic                        dcs_valid_r;
  dcs_start_t                  dcs_r;
  logic                        dcs_issue;
  logic                        ent_head_full;

  // Both code blocks of a segmented job go to the decision together.
  logic       [SLOT_IDX_W-1:0] head_second;
  logic                        head_pair;
  logic                        ent_second_full;
  status_e                     head_status;

  // A job that the decision may send back stays in the decision register until it is final.
  logic                        hold_r;
  logic                        retry_final;
  logic                        redo_issue;
  logic       [           1:0] head_due;
  logic       [           1:0] hold_due;
  logic       [   RETRY_W-1:0] slot_attempt      [DM_JOBS];
  logic       [   DM_JOBS-1:0] slot_listed;
  logic       [    HALF_W-1:0] dcs_half_r;
  logic       [    HALF_W-1:0] dcs_half_second_r;
  logic                        dcs_keep_r;
  logic                        dcs_keep_second_r;
  logic                        dcs_full_r;
  logic                        dcs_full_second_r;

  // a retry is due while the list and RETRIES both have one left
  function automatic logic retry_left(input logic [DM_SLOT_W-1:0] slot,
                                      input logic [RETRY_W-1:0] retries);
    return slot_listed[slot] && (slot_attempt[slot] < retries);
  endfunction

  assign head_second = head_r + 1'b1;
  assign head_pair = ent_pair_r[head_r];
  assign ent_second_full = head_pair && ent_full_r[head_second];
  assign head_status = (head_pair && (ent_status_r[head_r] == ST_OK)) ?
      ent_status_r[head_second] : ent_status_r[head_r];
  assign dcs_issue = (count_r != '0) && ent_ready_r[head_r] &&
      (!head_pair || ((count_r >= SLOT_CNT_W'(2)) && ent_ready_r[head_second])) &&
      (!dcs_valid_r || i_dcs_start_ready) && !hold_r;
  assign ent_head_full = ent_full_r[head_r];
  assign redo_issue = retry_done;

  always_comb begin
    head_due[0] = ent_head_full && (head_status == ST_OK) &&
        retry_left(ent_dm_r[head_r], ent_job_r[head_r].retries);
    head_due[1] = ent_second_full && (head_status == ST_OK) &&
        retry_left(ent_dm_r[head_second], ent_job_r[head_r].retries);
    hold_due[0] = dcs_full_r && retry_left(dcs_r.dm_slot, dcs_r.job.retries);
    hold_due[1] = dcs_full_second_r && retry_left(dcs_r.dm_second, dcs_r.job.retries);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dcs_valid_r <= 1'b0;
      hold_r <= 1'b0;
    end else begin
      if (dcs_issue || redo_issue) begin
        dcs_valid_r <= 1'b1;
      end else if (i_dcs_start_ready) begin
        dcs_valid_r <= 1'b0;
      end

      if (dcs_issue) begin
        hold_r <= (head_due != 2'b00);
      end else if (retry_final) begin
        hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dcs_issue) begin
      dcs_r.job <= ent_job_r[head_r];
      dcs_r.job.status <= head_status;
      dcs_r.code <= ent_code_r[head_r];
      dcs_r.ctx <= ent_head_full ? ent_ctx_r[head_r] : '0;
      dcs_r.dm_slot <= ent_head_full ? ent_dm_r[head_r] : '0;
      dcs_r.status <= head_status;
      dcs_r.split <= head_pair;
      dcs_r.decoded <= {ent_second_full, ent_head_full};
      dcs_r.ctx_second <= ent_second_full ? ent_ctx_r[head_second] : '0;
      dcs_r.dm_second <= ent_second_full ? ent_dm_r[head_second] : '0;
      dcs_r.retry_due <= head_due;
    end else if (redo_issue) begin
      dcs_r.retry_due <= hold_due;
    end
  end

  assign o_dcs_start_valid = dcs_valid_r;
  assign o_dcs_start = dcs_r;

  // ---------------------------------------------------------------------------
  // DECISION RELEASES
  // ---------------------------------------------------------------------------
  logic dcs_fire;

  assign dcs_fire = o_dcs_start_valid && i_dcs_start_ready;

  // A block of a job with retries keeps its half until the decision releases the block.
  always_ff @(posedge i_clk) begin
    if (dcs_issue) begin
      dcs_full_r <= ent_head_full;
      dcs_full_second_r <= ent_second_full;
      dcs_half_r <= ent_half_r[head_r];
      dcs_half_second_r <= ent_half_r[head_second];
      dcs_keep_r <= ent_head_full && (ent_job_r[head_r].retries != '0);
      dcs_keep_second_r <= ent_second_full && (ent_job_r[head_r].retries != '0);
    end
  end

  cfec_dec_ctl_release u_release (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_take_block        (ds_fire && !ds_empty),
      .i_take_dm           (start_issue),
      .o_ctx_alloc         (ctx_alloc),
      .o_half_alloc        (half_alloc),
      .o_dm_alloc          (dm_alloc),
      .o_resources_free    (resources_free),
      .o_dm_free           (dm_free),
      .i_load_fail         (load_error),
      .i_load_fail_ctx     (ent_ctx_r[loadq_head]),
      .i_load_fail_half    (ent_half_r[loadq_head]),
      .i_decode_free       (block_done && (ent_job_r[startq_head.entry].retries == '0)),
      .i_decode_free_half  (ent_half_r[startq_head.entry]),
      .i_dcs_fire          (dcs_fire),
      .i_owed_full         (dcs_full_r),
      .i_owed_ctx          (dcs_r.ctx),
      .i_owed_dm           (dcs_r.dm_slot),
      .i_owed_half         (dcs_half_r),
      .i_owed_keep         (dcs_keep_r),
      .i_owed_pair         (dcs_r.split),
      .i_owed_full_second  (dcs_full_second_r),
      .i_owed_ctx_second   (dcs_r.ctx_second),
      .i_owed_dm_second    (dcs_r.dm_second),
      .i_owed_half_second  (dcs_half_second_r),
      .i_owed_keep_second  (dcs_keep_second_r),
      .i_owed_retry        (hold_r),
      .i_retry_drop        (i_retry_valid),
      .i_ctx_release_valid (i_ctx_release_valid),
      .i_ctx_release       (i_ctx_release),
      .i_dm_release_valid  (i_dm_release_valid),
      .i_dm_release        (i_dm_release),
      .o_retry_final       (retry_final),
      .o_half_release_valid(o_half_release_valid),
      .o_half_release      (o_half_release),
      .o_ctx_busy          (ctx_busy),
      .o_half_busy         (half_busy),
      .o_half_pend         (half_pend),
      .o_dm_busy           (dm_busy),
      .o_busy              (release_busy)
  );

  // ---------------------------------------------------------------------------
  // RETRIES
  // ---------------------------------------------------------------------------
  logic [    CTX_W-1:0] hold_ctx [2];
  logic [   HALF_W-1:0] hold_half[2];
  logic [DM_SLOT_W-1:0] hold_dm  [2];

  always_comb begin
    hold_ctx[0]  = dcs_r.ctx;
    hold_ctx[1]  = dcs_r.ctx_second;
    hold_half[0] = dcs_half_r;
    hold_half[1] = dcs_half_second_r;
    hold_dm[0]   = dcs_r.dm_slot;
    hold_dm[1]   = dcs_r.dm_second;
  end

  cfec_dec_ctl_retry u_retry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_end_valid  (i_end_valid),
      .i_end_dm_slot(i_end_dm_slot),
      .i_end_attempt(i_end_attempt),
      .i_end_flip   (i_end_flip),
      .i_first_start(start_issue),
      .i_first_dm   (dm_alloc),
      .o_attempt    (slot_attempt),
      .o_listed     (slot_listed),
      .i_hold_ctx   (hold_ctx),
      .i_hold_half  (hold_half),
      .i_hold_dm    (hold_dm),
      .i_hold_log2n (dcs_r.code.log2n),
      .i_retry_valid(i_retry_valid),
      .i_retry_block(i_retry_block),
      .i_decoding   (decoding),
      .o_stop       (o_dec_stop),
      .i_stop_ack   (i_dec_stop_ack),
      .o_stopping   (retry_stopping),
      .o_issue      (retry_issue),
      .o_take       (retry_take),
      .o_start      (retry_start)
  );

  // ---------------------------------------------------------------------------
  // TABLE UPDATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_full_r <= '0;
      ent_load_wait_r <= '0;
      ent_built_r <= '0;
      ent_ready_r <= '0;
      ent_pair_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      start_r <= '0;
      count_r <= '0;
      waiting_r <= '0;
    end else begin
      if (o_build_valid && i_build_ready) begin
        ent_built_r[build_slot_r] <= 1'b1;
      end

      if (i_load_done_valid) begin
        ent_load_wait_r[loadq_head] <= 1'b0;
      end

      if (load_error) begin
        ent_full_r[loadq_head] <= 1'b0;
      end

      if (pass && !ent_full_r[start_r]) begin
        ent_ready_r[start_r] <= 1'b1;
      end

      if (block_done) begin
        ent_ready_r[startq_head.entry] <= 1'b1;
      end

      if (pass) begin
        start_r <= start_r + 1'b1;
      end

      if (dcs_issue) begin
        head_r <= head_pair ? (head_r + SLOT_IDX_W'(2)) : head_second;
      end

      // A new entry overrides any late flag update of the entry that last used its place.
      if (ds_fire) begin
        ent_full_r[tail_r] <= !ds_empty;
        ent_load_wait_r[tail_r] <= ds_load;
        ent_built_r[tail_r] <= ds_empty;
        ent_ready_r[tail_r] <= 1'b0;
        ent_pair_r[tail_r] <= ds_split && !ds_second;
        tail_r <= tail_r + 1'b1;
      end

      count_r   <= count_r + SLOT_CNT_W'(ds_fire) -
          (dcs_issue ? (head_pair ? SLOT_CNT_W'(2) : SLOT_CNT_W'(1)) : '0);
      waiting_r <= waiting_r + SLOT_CNT_W'(ds_fire) - SLOT_CNT_W'(pass);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_fire) begin
      ent_job_r[tail_r]  <= ds_job;
      ent_code_r[tail_r] <= ds_code;
      ent_ctx_r[tail_r]  <= ctx_alloc;
      ent_half_r[tail_r] <= half_alloc;
    end
    if (start_issue) begin
      ent_dm_r[start_r] <= dm_alloc;
    end
    if (load_error) begin
      ent_status_r[loadq_head] <= i_load_done.status;
    end
    if (ds_fire) begin
      ent_status_r[tail_r] <= ds_job.status;
    end
  end

  assign o_busy = ds_valid || (count_r != '0) || release_busy || load_valid_r || build_valid_r ||
      dec_start_valid_r || dcs_valid_r || restart_valid_r || hold_r || retry_stopping;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load
  ));

  a_build_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_build_valid && !i_build_ready |=> o_build_valid && $stable(
      o_build
  ));

  // A pending start changes only when a stop replaces it with the retry.
  a_dec_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dec_start_valid && !i_dec_start_ready && !retry_take |=> o_dec_start_valid && $stable(
      o_dec_start
  ));

  a_dcs_start_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dcs_start_valid && !i_dcs_start_ready |=> o_dcs_start_valid && $stable(
      o_dcs_start
  ));

  a_load_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_load_done_valid |-> !loadq_empty);

  a_load_done_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_load_done_valid && ent_full_r[loadq_head] |-> i_load_done.half == ent_half_r[loadq_head]);

  a_dec_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_dec_done_valid |-> !startq_empty);

  a_decode_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      start_issue |-> !ent_load_wait_r[start_r] && ent_built_r[start_r]);

  a_decision_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      dcs_issue |-> (waiting_r + (head_pair ? SLOT_CNT_W'(2) : SLOT_CNT_W'(1)) <= count_r));

  a_pair_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      ds_fire && ds_second |-> ds_split && ent_pair_r[tail_r - 1'b1]);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (count_r <= SLOT_CNT_W'(SLOTS)) && (waiting_r <= count_r));

  // end capture of the decode at the head of the started queue, in its own slot
  a_end_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_end_valid |-> !startq_empty && (startq_head.retry == (i_end_attempt != '0)) &&
      (startq_head.retry ? ((i_end_dm_slot == dcs_r.dm_slot) ||
                            (dcs_r.split && (i_end_dm_slot == dcs_r.dm_second))) :
       (i_end_dm_slot == ent_dm_r[startq_head.entry])));

  // RETRIES AND STOP

  a_retry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_retry_valid |-> hold_r && !dcs_valid_r && !retry_stopping &&
      dcs_r.retry_due[i_retry_block] && (!i_retry_block || dcs_r.split));

  a_redo_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      redo_issue |-> hold_r && !dcs_valid_r && !dcs_issue);

  a_retry_slots_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      retry_issue |-> ctx_busy[retry_start.ctx] && half_busy[retry_start.half] &&
      !half_pend[retry_start.half] && dm_busy[retry_start.dm_slot] &&
      (retry_start.attempt != '0));

  // The held job keeps a half, so at most one other block can be decoding at a stop.
  a_stop_one_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      retry_take |-> !restart_valid_r &&
      ((startq_count - STARTED_CNT_W'(i_dec_done_valid)) ==
       STARTED_CNT_W'(i_dec_stop_aborted) + STARTED_CNT_W'(dec_start_valid_r)) &&
      !(i_dec_stop_aborted && dec_start_valid_r));

  a_stopped_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      restart_valid_r |-> ent_full_r[restart_r] && !ent_ready_r[restart_r] &&
      ctx_busy[ent_ctx_r[restart_r]] && half_busy[ent_half_r[restart_r]] &&
      !half_pend[ent_half_r[restart_r]] && dm_busy[ent_dm_r[restart_r]]);

  a_started_not_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      stopped_move |-> !startq_head.retry);

  a_no_start_while_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dec_stop |-> !start_issue && !restart_issue && !(o_dec_start_valid && i_dec_start_ready));

  a_held_keeps_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_retry_valid || redo_issue |-> half_busy[dcs_half_r] && !half_pend[dcs_half_r] &&
      (!dcs_r.split || (half_busy[dcs_half_second_r] && !half_pend[dcs_half_second_r])));

  // Stop-to-retry-start bound: a cycle to raise the stop, the core's limit, a cycle to present
  // the retry start and its handshake.
  int unsigned retry_wait_r;
  logic        retry_waiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_waiting_r <= 1'b0;
      retry_wait_r <= 0;
    end else if (i_retry_valid) begin
      retry_waiting_r <= 1'b1;
      retry_wait_r <= 0;
    end else if (retry_waiting_r) begin
      retry_wait_r <= retry_wait_r + 1;
      if (o_dec_start_valid && i_dec_start_ready && (o_dec_start.attempt != '0)) begin
        retry_waiting_r <= 1'b0;
      end
    end
  end

  a_retry_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      retry_waiting_r |-> retry_wait_r <= STOP_LIMIT + 2);
`endif

endmodule
