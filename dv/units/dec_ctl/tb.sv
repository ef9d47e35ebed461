// Decoder job pipeline testbench with a core that can be stopped and a retrying decision.
module tb;
  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int JOBS = 400;
  localparam int BLOCKS = 2 * JOBS;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int VERDICT_CYCLES = 1000000;  // about ten times a whole run
  localparam int STOP_LIMIT = 64;  // stop request to ack
  localparam int HALF_DELAY = 4;  // decode end to half release of a block without retries

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND ERRORS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // JOB PLANS
  // ---------------------------------------------------------------------------
  typedef struct {
    logic    empty;
    status_e status;
    logic    split;
    link_e   link;
    int      a;
    int      e;
    int      retries;
    int      pass_at[2];       // attempt at which the block passes, above RETRIES for never
    int      count[2];         // flip-list entries of the block's first attempt
    int      cycles[2];        // decode cycles of one attempt
    logic    load_err[2];
    status_e want_status;
    int      want_attempt[2];
  } plan_t;

  plan_t plans[JOBS];

  // Outcome by the retry rules: the first failing block in block order is decoded again while
  // both RETRIES and its list have an attempt left.
  function automatic void expect_outcome(inout plan_t p);
    int attempt [2];
    int failing;
    attempt = '{0, 0};
    forever begin
      failing = -1;
      for (int b = p.split ? 1 : 0; b >= 0; b--) begin
        if (attempt[b] != p.pass_at[b]) failing = b;
      end
      if (failing < 0) begin
        p.want_status = ST_OK;
        break;
      end
      if ((attempt[failing] < p.retries) && (attempt[failing] < p.count[failing])) begin
        attempt[failing]++;
      end else begin
        p.want_status = ST_CRC_FAIL;
        break;
      end
    end
    p.want_attempt = attempt;
  endfunction

  function automatic plan_t make_plan(input int index);
    plan_t p;
    int    pick;
    p.empty = 1'b0;
    p.status = ST_OK;
    p.split = 1'b0;
    pick = $urandom_range(99);
    if (pick < 8) begin
      p.empty = 1'b1;
      p.status = ($urandom_range(1) != 0) ? ST_DESC_READ_ERR : ST_TIMEOUT;
      p.link = LINK_DL;
      p.a = 40;
      p.e = 432;
    end else if (pick < 30) begin
      p.split = 1'b1;
      p.link = LINK_UL;
      p.a = 400;
      p.e = 2000;
    end else if (pick < 65) begin
      p.link = LINK_DL;
      p.a = 40;
      p.e = 432;
    end else begin
      p.link = LINK_UL;
      p.a = 200;
      p.e = 1024;
    end
    p.retries = ($urandom_range(9) < 4) ? 0 : $urandom_range(1, RETRIES_MAX);
    for (int b = 0; b < 2; b++) begin
      p.pass_at[b] = ($urandom_range(3) == 0) ? 0 : $urandom_range(0, 10);
      p.count[b] = ($urandom_range(5) == 0) ? $urandom_range(0, 2) : $urandom_range(0, FLIP_LIST);
      p.cycles[b] = ($urandom_range(3) == 0) ? $urandom_range(3, 12) : $urandom_range(20, 160);
      p.load_err[b] = !p.empty && ($urandom_range(39) == 0);
    end
    if (!p.split) begin
      p.pass_at[1]  = 0;
      p.load_err[1] = 1'b0;
    end
    expect_outcome(p);
    if (p.empty) p.want_status = p.status;
    else if (p.load_err[0] || p.load_err[1]) p.want_status = ST_LLR_READ_ERR;
    if (p.want_status != ST_OK && p.want_status != ST_CRC_FAIL) p.want_attempt = '{0, 0};
    return p;
  endfunction

  function automatic int flip_step(input int block, input int entry);
    return (block * 37 + entry * 11 + 5) % 2048;
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       job_valid;
  logic                       job_ready;
  job_t                       job;
  logic                       load_valid;
  logic                       load_ready;
  load_cmd_t                  load;
  logic                       load_done_valid;
  load_done_t                 load_done;
  logic                       half_release_valid;
  logic       [   HALF_W-1:0] half_release;
  logic                       build_valid;
  logic                       build_ready;
  build_cmd_t                 build;
  logic                       dec_start_valid;
  logic                       dec_start_ready;
  dec_start_t                 dec_start;
  logic                       dec_done_valid;
  logic       [         15:0] dec_done_cycles;
  logic                       dec_stop;
  logic                       dec_stop_ack;
  logic                       dec_stop_aborted;
  logic                       end_valid;
  logic       [DM_SLOT_W-1:0] end_dm_slot;
  logic       [  RETRY_W-1:0] end_attempt;
  flip_list_t                 end_flip;
  logic                       dcs_start_valid;
  logic                       dcs_start_ready;
  dcs_start_t                 dcs_start;
  logic                       ctx_release_valid;
  logic       [    CTX_W-1:0] ctx_release;
  logic                       dm_release_valid;
  logic       [DM_SLOT_W-1:0] dm_release;
  logic                       retry_valid;
  logic                       retry_block;
  logic                       busy;

  cfec_dec_ctl u_dec_ctl (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_job_valid         (job_valid),
      .o_job_ready         (job_ready),
      .i_job               (job),
      .o_load_valid        (load_valid),
      .i_load_ready        (load_ready),
      .o_load              (load),
      .i_load_done_valid   (load_done_valid),
      .i_load_done         (load_done),
      .o_half_release_valid(half_release_valid),
      .o_half_release      (half_release),
      .o_build_valid       (build_valid),
      .i_build_ready       (build_ready),
      .o_build             (build),
      .o_dec_start_valid   (dec_start_valid),
      .i_dec_start_ready   (dec_start_ready),
      .o_dec_start         (dec_start),
      .i_dec_done_valid    (dec_done_valid),
      .i_dec_done_cycles   (dec_done_cycles),
      .o_dec_stop          (dec_stop),
      .i_dec_stop_ack      (dec_stop_ack),
      .i_dec_stop_aborted  (dec_stop_aborted),
      .i_end_valid         (end_valid),
      .i_end_dm_slot       (end_dm_slot),
      .i_end_attempt       (end_attempt),
      .i_end_flip          (end_flip),
      .o_dcs_start_valid   (dcs_start_valid),
      .i_dcs_start_ready   (dcs_start_ready),
      .o_dcs_start         (dcs_start),
      .i_ctx_release_valid (ctx_release_valid),
      .i_ctx_release       (ctx_release),
      .i_dm_release_valid  (dm_release_valid),
      .i_dm_release        (dm_release),
      .i_retry_valid       (retry_valid),
      .i_retry_block       (retry_block),
      .o_busy              (busy)
  );

  // ---------------------------------------------------------------------------
  // OWNERSHIP
  // ---------------------------------------------------------------------------
  // Blocks are numbered 2 * job + block. Every context, half and decision-memory slot has at
  // most one owner from its handover to its release.
  int ctx_owner [  DEC_CTX];
  int half_owner[CH_HALVES];
  int dm_owner  [  DM_JOBS];

  typedef struct {
    int   ctx;
    int   half;
    int   dm;
    logic built;
    logic loaded;
    logic load_failed;
    logic started;     // first attempt has been started at least once
    logic decoded;     // first attempt ran to its end
    int   done_cycle;
    int   attempt;     // attempt of the last decode that ran to its end
    logic released;
  } block_t;

  block_t blocks        [BLOCKS];
  int     build_order   [     $];  // blocks that load and build, in dispatch order
  int     load_order    [     $];
  int     start_order   [     $];  // blocks whose first start is still to come, in order

  // ---------------------------------------------------------------------------
  // JOB SOURCE
  // ---------------------------------------------------------------------------
  int     jobs_sent = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (!job_valid || job_ready) begin
      if ((jobs_sent < JOBS) && ($urandom_range(3) != 0)) begin
        plan_t p;
        p = plans[jobs_sent];
        job <= '0;
        job.ring <= RING_DEC;
        job.index <= RING_IDX_W'(jobs_sent);
        job.tag <= 16'(jobs_sent);
        job.status <= p.status;
        job.link <= p.link;
        job.retries <= RETRY_W'(p.retries);
        job.a <= A_W'(p.a);
        job.e <= E_W'(p.e);
        job_valid <= 1'b1;
        if (!p.empty) begin
          for (int b = 0; b <= int'(p.split); b++) begin
            build_order.push_back(2 * jobs_sent + b);
            load_order.push_back(2 * jobs_sent + b);
            start_order.push_back(2 * jobs_sent + b);
          end
        end
        jobs_sent++;
      end else begin
        job_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CODE CONSTRUCTION
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    build_ready <= rst_n && ($urandom_range(4) != 0);
    if (rst_n && build_valid && build_ready) begin
      int blk;
      if (build_order.size() == 0) begin
        fail("build of no block");
      end else begin
        blk = build_order.pop_front();
        if (blocks[blk].load_failed) begin
          // the pipeline has given the context back already
        end else if (ctx_owner[build.slot] != -1) begin
          fail($sformatf(
               "block %0d built into context %0d of block %0d",
               blk,
               build.slot,
               ctx_owner[build.slot]
               ));
        end else begin
          ctx_owner[build.slot] = blk;
        end
        blocks[blk].ctx   = int'(build.slot);
        blocks[blk].built = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INGRESS
  // ---------------------------------------------------------------------------
  typedef struct {
    int blk;
    int due;
  } pending_load_t;

  pending_load_t loads_pending[$];

  always @(posedge clk) begin
    load_ready <= rst_n && ($urandom_range(3) != 0);
    load_done_valid <= 1'b0;
    if (rst_n) begin
      if (load_valid && load_ready) begin
        int blk;
        if (load.drain_only || (load_order.size() == 0)) begin
          fail("unexpected load");
        end else begin
          blk = load_order.pop_front();
          if (half_owner[load.half] != -1) begin
            fail($sformatf(
                 "block %0d loads into half %0d of block %0d", blk, load.half, half_owner[load.half]
                 ));
          end
          half_owner[load.half] = blk;
          blocks[blk].half = int'(load.half);
          loads_pending.push_back('{blk, cycle + $urandom_range(4, 40)});
        end
      end

      if ((loads_pending.size() != 0) && (loads_pending[0].due <= cycle)) begin
        pending_load_t head;
        plan_t         p;
        head = loads_pending.pop_front();
        p = plans[head.blk/2];
        load_done_valid  <= 1'b1;
        load_done.half   <= HALF_W'(blocks[head.blk].half);
        load_done.status <= p.load_err[head.blk%2] ? ST_LLR_READ_ERR : ST_OK;
        if (p.load_err[head.blk%2]) begin
          // a failed load frees its half here and its context in the pipeline
          half_owner[blocks[head.blk].half] = -1;
          blocks[head.blk].load_failed = 1'b1;
          if (blocks[head.blk].built) ctx_owner[blocks[head.blk].ctx] = -1;
        end else begin
          blocks[head.blk].loaded = 1'b1;
        end
      end

      if (half_release_valid) begin
        int blk;
        blk = half_owner[half_release];
        if (blk < 0) begin
          fail($sformatf("release of free half %0d", half_release));
        end else if (plans[blk/2].retries == 0) begin
          if (!blocks[blk].decoded) begin
            fail($sformatf("half of block %0d released before its decode ended", blk));
          end else if (cycle - blocks[blk].done_cycle > HALF_DELAY) begin
            fail($sformatf(
                 "half of block %0d released %0d cycles after its decode",
                 blk,
                 cycle - blocks[blk].done_cycle
                 ));
          end
        end else if (!blocks[blk].released) begin
          fail($sformatf("half of block %0d with retries released before its decision", blk));
        end
        half_owner[half_release] = -1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DECODER CORE
  // ---------------------------------------------------------------------------
  logic       core_idle;
  logic       core_running;
  logic       core_end_next;  // end capture in this cycle, done in the next
  int         core_settle;
  int         core_blk;
  int         core_left;
  dec_start_t core_start;
  int         stop_phase;  // 0 none, 1 raised and pending
  int         stop_rise;
  int         stop_at;
  int         ack_cycle;
  int         retry_target;  // block of the retry asked for, -1 none
  int         retry_cycle;
  logic       retry_started;
  int         restart_blk;  // stopped block that must start right after the retry
  int         stats_abort = 0;
  int         stats_withdraw = 0;
  int         stats_end_first = 0;
  int         stats_idle_stop = 0;
  int         stats_retries = 0;
  int         stats_restarts = 0;

  assign dec_start_ready = rst_n && core_idle && !dec_stop;

  task automatic check_start(input dec_start_t s);
    int blk;
    if (s.attempt != '0) begin
      blk = retry_target;
      if (blk < 0) begin
        fail("retry start without a retry request");
        return;
      end
      if ((int'(s.ctx) != blocks[blk].ctx) || (int'(s.half) != blocks[blk].half) ||
          (int'(s.dm_slot) != blocks[blk].dm)) begin
        fail($sformatf(
             "retry of block %0d on context %0d half %0d slot %0d", blk, s.ctx, s.half, s.dm_slot));
      end
      if ((int'(s.attempt) != blocks[blk].attempt + 1) || (int'(s.flip_step) != flip_step(
              blk, blocks[blk].attempt
          ))) begin
        fail($sformatf(
             "retry of block %0d attempt %0d step %0d, expected %0d and %0d",
             blk,
             s.attempt,
             s.flip_step,
             blocks[blk].attempt + 1,
             flip_step(
                 blk, blocks[blk].attempt
             )
             ));
      end
      if (cycle - retry_cycle > STOP_LIMIT + 3) begin
        fail($sformatf("retry started %0d cycles after its request", cycle - retry_cycle));
      end
      retry_started = 1'b1;
      stats_retries++;
    end else begin
      blk = ctx_owner[s.ctx];
      if (blk < 0) begin
        fail($sformatf("start on free context %0d", s.ctx));
        return;
      end
      // A start pending since before the request may still be taken in its first cycle.
      if ((retry_target >= 0) && !retry_started && (cycle > retry_cycle)) begin
        fail("a block started before the retry");
      end
      if (restart_blk >= 0) begin
        if (blk != restart_blk)
          fail($sformatf("block %0d started before stopped block %0d", blk, restart_blk));
        restart_blk = -1;
        stats_restarts++;
      end
      if (blocks[blk].started) begin
        if (int'(s.dm_slot) != blocks[blk].dm)
          fail($sformatf("block %0d restarts in slot %0d", blk, s.dm_slot));
      end else begin
        while ((start_order.size() != 0) && blocks[start_order[0]].load_failed) begin
          void'(start_order.pop_front());
        end
        if ((start_order.size() == 0) || (start_order[0] != blk)) begin
          fail($sformatf("block %0d starts out of order", blk));
        end else begin
          void'(start_order.pop_front());
        end
        if (dm_owner[s.dm_slot] != -1) begin
          fail($sformatf(
               "block %0d takes slot %0d of block %0d", blk, s.dm_slot, dm_owner[s.dm_slot]));
        end
        dm_owner[s.dm_slot] = blk;
        blocks[blk].dm = int'(s.dm_slot);
        blocks[blk].started = 1'b1;
      end
      if (!blocks[blk].loaded || !blocks[blk].built || (half_owner[s.half] != blk) ||
          (int'(s.half) != blocks[blk].half)) begin
        fail($sformatf("block %0d starts before its load or build, or on half %0d", blk, s.half));
      end
    end
    core_blk = blk;
  endtask

  // After a decode the model sometimes stays busy for a few cycles, so that the next block's
  // start can be pending when a stop comes.
  always @(posedge clk) begin
    end_valid <= 1'b0;
    dec_done_valid <= 1'b0;
    dec_stop_ack <= 1'b0;
    dec_stop_aborted <= 1'b0;
    if (!rst_n) begin
      core_idle <= 1'b1;
      core_running = 1'b0;
      core_end_next = 1'b0;
      core_settle = 0;
      stop_phase = 0;
      ack_cycle = -10;
    end else begin
      // The stop falls in the cycle after the ack, which this process sees one edge later.
      if ((cycle == ack_cycle + 2) && dec_stop) fail("stop still raised after its ack");

      // stop request
      if (dec_stop && (stop_phase == 0) && (cycle > ack_cycle + 1)) begin
        stop_phase = 1;
        stop_rise  = cycle;
        if (core_running && !core_end_next) begin
          stop_at = cycle + $urandom_range(1, STOP_LIMIT - 20);
        end else begin
          stop_at = cycle + $urandom_range(1, 2);
        end
      end

      if (core_end_next) begin
        core_end_next = 1'b0;
        core_running  = 1'b0;
        dec_done_valid  <= 1'b1;
        dec_done_cycles <= 16'(core_left);
        // no settling while a stop waits, so that the ack stays within its limit
        core_settle = (($urandom_range(1) == 0) && (stop_phase == 0)) ? $urandom_range(1, 40) : 0;
        if (core_settle == 0) core_idle <= 1'b1;
        if (core_start.attempt == '0) begin
          blocks[core_blk].decoded = 1'b1;
          blocks[core_blk].done_cycle = cycle;
        end
        if (stop_phase == 1) begin
          stats_end_first++;
          stop_at = cycle + $urandom_range(1, 2);
        end
      end else if (core_running) begin
        if ((stop_phase == 1) && (cycle >= stop_at)) begin
          // abandoned: no end capture, no done
          dec_stop_ack <= 1'b1;
          dec_stop_aborted <= 1'b1;
          core_idle <= 1'b1;
          core_running = 1'b0;
          stop_phase = 0;
          ack_cycle = cycle;
          stats_abort++;
          if (core_start.attempt != '0) fail("a retry decode was stopped");
          restart_blk = core_blk;
        end else begin
          core_left--;
          if (core_left == 0) begin
            end_valid <= 1'b1;
            end_dm_slot <= core_start.dm_slot;
            end_attempt <= core_start.attempt;
            end_flip <= '0;
            end_flip.count <= FLIP_CNT_W'(plans[core_blk/2].count[core_blk%2]);
            for (int entry = 0; entry < FLIP_LIST; entry++) begin
              end_flip.step[entry] <= (core_start.attempt == '0) ?
                  FORK_STEP_W'(flip_step(core_blk, entry)) : FORK_STEP_W'($urandom);
            end
            blocks[core_blk].attempt = int'(core_start.attempt);
            core_end_next = 1'b1;
          end
        end
      end else if (core_settle > 0) begin
        core_settle--;
        if (core_settle == 0) core_idle <= 1'b1;
      end else if ((stop_phase == 1) && (cycle >= stop_at)) begin
        dec_stop_ack <= 1'b1;
        stop_phase = 0;
        ack_cycle  = cycle;
        if (dec_start_valid) begin
          stats_withdraw++;
          restart_blk = ctx_owner[dec_start.ctx];
        end else if (stop_at - stop_rise <= 2) begin
          stats_idle_stop++;
        end
      end

      if ((stop_phase == 1) && (cycle - stop_rise > STOP_LIMIT)) fail("stop not acknowledged");

      // start
      if (dec_start_valid && dec_start_ready) begin
        check_start(dec_start);
        core_start = dec_start;
        core_left  = plans[core_blk/2].cycles[core_blk%2] + ((dec_start.attempt != '0) ? 3 : 0);
        core_idle <= 1'b0;
        core_running = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  typedef struct {
    int      job;
    status_e status;
    int      attempt[2];
  } result_t;

  result_t    results                                                       [$];
  logic       dcs_busy;
  dcs_start_t dcs_job;
  int         dcs_done_at;
  int         releases_left;
  int         release_index;
  int         next_decision;  // job whose decision comes next in ring order
  int         held_job;  // job sent back, -1 none

  task automatic check_decision(input dcs_start_t s);
    int    jb;
    plan_t p;
    jb = int'(s.job.tag);
    p  = plans[jb];
    if (held_job >= 0) begin
      if (jb != held_job)
        fail($sformatf("decision of job %0d while job %0d waits for its retry", jb, held_job));
      if (retry_target < 0 || !retry_started) fail("decision again before the retry started");
      if (retry_target >= 0 && blocks[retry_target].attempt == 0) begin
        fail($sformatf("decision of job %0d again before its retry ended", jb));
      end
      held_job = -1;
      retry_target = -1;
    end else begin
      if (jb != next_decision)
        fail($sformatf("decision of job %0d, expected %0d", jb, next_decision));
      next_decision = jb + 1;
    end
    for (int b = 0; b <= int'(s.split); b++) begin
      int   blk;
      logic full;
      logic due;
      blk  = 2 * jb + b;
      full = !p.empty && !blocks[blk].load_failed;
      if (s.decoded[b] != full)
        fail($sformatf("job %0d block %0d decoded flag %0b", jb, b, s.decoded[b]));
      if (full) begin
        if (!blocks[blk].decoded) fail($sformatf("decision of block %0d before its decode", blk));
        if ((int'(b ? s.ctx_second : s.ctx) != blocks[blk].ctx) ||
            (int'(b ? s.dm_second : s.dm_slot) != blocks[blk].dm)) begin
          fail($sformatf(
               "decision of block %0d names context %0d slot %0d",
               blk,
               b ? s.ctx_second : s.ctx,
               b ? s.dm_second : s.dm_slot
               ));
        end
      end
      due = (s.status == ST_OK) && (blocks[blk].attempt < p.retries) &&
          (blocks[blk].attempt < p.count[b]);
      if (s.retry_due[b] != due) begin
        fail($sformatf("job %0d block %0d retry due %0b, expected %0b", jb, b, s.retry_due[b], due
             ));
      end
    end
    if (!s.split && s.retry_due[1]) fail("retry due for a second block of a single block");
    if (s.split != p.split && !p.empty) fail($sformatf("job %0d split flag", jb));
  endtask

  always @(posedge clk) begin
    ctx_release_valid <= 1'b0;
    dm_release_valid <= 1'b0;
    retry_valid <= 1'b0;
    if (!rst_n) begin
      dcs_start_ready <= 1'b0;
      dcs_busy = 1'b0;
    end else begin
      dcs_start_ready <= !dcs_busy && ($urandom_range(2) != 0);
      if (dcs_start_valid && dcs_start_ready) begin
        check_decision(dcs_start);
        dcs_job = dcs_start;
        dcs_busy = 1'b1;
        dcs_done_at = cycle + $urandom_range(5, 90);
        releases_left = -1;
        dcs_start_ready <= 1'b0;
      end else if (dcs_busy && (releases_left < 0) && (cycle >= dcs_done_at)) begin
        int    jb;
        int    failing;
        plan_t p;
        jb = int'(dcs_job.job.tag);
        p = plans[jb];
        failing = -1;
        if (dcs_job.status == ST_OK) begin
          for (int b = int'(dcs_job.split); b >= 0; b--) begin
            if (blocks[2*jb+b].attempt != p.pass_at[b]) failing = b;
          end
        end
        if ((failing >= 0) && dcs_job.retry_due[failing]) begin
          retry_valid <= 1'b1;
          retry_block <= 1'(failing);
          retry_target = 2 * jb + failing;
          retry_cycle = cycle + 1;
          retry_started = 1'b0;
          held_job = jb;
          dcs_busy = 1'b0;
        end else begin
          result_t r;
          r.job = jb;
          r.status = (dcs_job.status != ST_OK) ? dcs_job.status :
              (failing >= 0) ? ST_CRC_FAIL : ST_OK;
          r.attempt[0] = blocks[2*jb].attempt;
          r.attempt[1] = dcs_job.split ? blocks[2*jb+1].attempt : 0;
          if (r.status != ST_OK && r.status != ST_CRC_FAIL) r.attempt = '{0, 0};
          results.push_back(r);
          releases_left = dcs_job.split ? 2 : 1;
          release_index = 0;
        end
      end else if (dcs_busy && (releases_left > 0) && ($urandom_range(1) != 0)) begin
        int jb;
        int blk;
        jb  = int'(dcs_job.job.tag);
        blk = 2 * jb + release_index;
        ctx_release_valid <= 1'b1;
        dm_release_valid <= 1'b1;
        ctx_release <= release_index ? dcs_job.ctx_second : dcs_job.ctx;
        dm_release <= release_index ? dcs_job.dm_second : dcs_job.dm_slot;
        if (dcs_job.decoded[release_index]) begin
          ctx_owner[blocks[blk].ctx] = -1;
          dm_owner[blocks[blk].dm] = -1;
          blocks[blk].released = 1'b1;
        end
        release_index++;
        releases_left--;
        if (releases_left == 0) dcs_busy = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  int idle_cycles = 0;

  always @(posedge clk) begin
    if (dec_start_valid && dec_start_ready || dcs_start_valid && dcs_start_ready) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog, no start for %0d cycles", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end

    // A fault can keep blocks starting while no job ever finishes, which the start watchdog
    // does not see.
    if (cycle > VERDICT_CYCLES) begin
      $display("TEST FAILED: watchdog, no verdict after %0d cycles", VERDICT_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int retried_jobs;
    for (int j = 0; j < JOBS; j++) plans[j] = make_plan(j);
    for (int i = 0; i < DEC_CTX; i++) ctx_owner[i] = -1;
    for (int i = 0; i < CH_HALVES; i++) half_owner[i] = -1;
    for (int i = 0; i < DM_JOBS; i++) dm_owner[i] = -1;
    for (int i = 0; i < BLOCKS; i++) begin
      blocks[i] = '{-1, -1, -1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 0, 1'b0};
    end
    retry_target = -1;
    restart_blk = -1;
    held_job = -1;
    next_decision = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (results.size() == JOBS);
    repeat (50) @(posedge clk);

    // every job completes in ring order with the outcome of the retry rules
    retried_jobs = 0;
    foreach (results[i]) begin
      plan_t p;
      p = plans[i];
      if ((results[i].job != i) || (results[i].status != p.want_status) ||
          (results[i].attempt != p.want_attempt)) begin
        fail($sformatf(
             "job %0d: result of job %0d %s attempts %p, expected %s attempts %p",
             i,
             results[i].job,
             results[i].status.name(),
             results[i].attempt,
             p.want_status.name(),
             p.want_attempt
             ));
      end
      if (p.want_attempt[0] + p.want_attempt[1] > 0) retried_jobs++;
    end

    // everything given back
    if (busy) fail("pipeline busy after the last job");
    foreach (ctx_owner[i]) if (ctx_owner[i] != -1) fail($sformatf("context %0d kept", i));
    foreach (half_owner[i]) if (half_owner[i] != -1) fail($sformatf("half %0d kept", i));
    foreach (dm_owner[i]) if (dm_owner[i] != -1) fail($sformatf("slot %0d kept", i));

    $display("dec_ctl: %0d jobs, %0d retried, %0d retry decodes, %0d restarts", JOBS, retried_jobs,
             stats_retries, stats_restarts);
    $display("dec_ctl: stops %0d aborted, %0d pending starts withdrawn, %0d ended first, %0d idle",
             stats_abort, stats_withdraw, stats_end_first, stats_idle_stop);
    if ((stats_abort == 0) || (stats_withdraw == 0) || (stats_end_first == 0) ||
        (stats_retries == 0)) begin
      fail("a stop case was not reached");
    end
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
