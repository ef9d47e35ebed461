// Random bench of the ring completion properties around the job queues.
module tb;
  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int TRAFFIC_CYCLES = 40000;
  localparam int DRAIN_CYCLES = 2000;
  localparam int RESET_AT = 17000;
  localparam int MOOD_CYCLES = 700;
  localparam int WAIT = 2;
  localparam int LIVE_BOUND = 400;
  localparam int AGE_W = 10;
  localparam int INSTANCES = 2;  // 0 free environment, 1 fair environment
  localparam int MIN_COMPLETIONS = 200;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND ERRORS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic [INSTANCES-1:0] rst_n = '0;
  int cycle = 0;
  int errors = 0;
  bit draining = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // ENVIRONMENT CHOICES
  // ---------------------------------------------------------------------------
  logic        [REQ_RINGS-1:0][1:0] post_count      [INSTANCES];
  logic        [REQ_RINGS-1:0]      ring_en         [INSTANCES];
  logic                             cpl_en          [INSTANCES];
  logic                             cpl_free        [INSTANCES];
  logic                             err_ack         [INSTANCES];
  logic                             rd_req_go       [INSTANCES];
  logic                             rd_beat         [INSTANCES];
  logic                             rd_err          [INSTANCES];
  logic        [          1:0]      desc_kind       [INSTANCES];
  logic                             tbl_req_go      [INSTANCES];
  logic                             tbl_beat        [INSTANCES];
  logic        [          1:0]      tbl_kind        [INSTANCES];
  logic                             job_go          [INSTANCES];
  logic                             res_go          [INSTANCES];
  logic        [          1:0]      res_kind        [INSTANCES];
  logic                             pay_go          [INSTANCES];
  logic                             wr_req_go       [INSTANCES];
  logic                             wr_data_go      [INSTANCES];
  logic                             wr_done         [INSTANCES];
  logic                             wr_err          [INSTANCES];
  logic                             enc_job_go      [INSTANCES];
  logic                             enc_done_go     [INSTANCES];
  logic        [          1:0]      enc_kind        [INSTANCES];
  logic                             track           [INSTANCES];
  logic        [          1:0]      track_ring      [INSTANCES];

  int unsigned                      post_percent;
  int unsigned                      ready_percent;
  int unsigned                      error_percent;
  int unsigned                      consume_percent;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Moods change every few hundred cycles: fast or slow memory, heavy or light posting.
  always @(posedge clk) begin
    if (cycle % MOOD_CYCLES == 0) begin
      post_percent = $urandom_range(5, 60);
      ready_percent = chance(50) ? $urandom_range(70, 100) : $urandom_range(10, 60);
      error_percent = chance(30) ? 0 : $urandom_range(2, 15);
      consume_percent = chance(20) ? $urandom_range(1, 10) : $urandom_range(40, 100);
    end
  end

  always @(negedge clk) begin
    for (int unit = 0; unit < INSTANCES; unit++) begin
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        post_count[unit][ring] = (!draining && chance(post_percent)) ? 2'($urandom_range(1, 3)) :
            2'd0;
        if (draining) begin
          ring_en[unit][ring] = 1'b1;
        end else if (chance(1)) begin
          ring_en[unit][ring] = chance(80);
        end
      end
      if (draining) begin
        cpl_en[unit] = 1'b1;
      end else if (chance(1)) begin
        cpl_en[unit] = chance(85);
      end
      cpl_free[unit] = draining || chance(consume_percent);
      err_ack[unit] = chance(draining ? 50 : 15);
      rd_req_go[unit] = chance(ready_percent);
      rd_beat[unit] = chance(ready_percent);
      rd_err[unit] = !draining && chance(error_percent);
      desc_kind[unit] = 2'($urandom_range(0, 3));
      tbl_req_go[unit] = chance(ready_percent);
      tbl_beat[unit] = chance(ready_percent);
      tbl_kind[unit] = (!draining && chance(error_percent)) ?
          2'd3 : (chance(10) ? 2'd2 : 2'($urandom_range(0, 1)));
      job_go[unit] = chance(ready_percent);
      res_go[unit] = chance(ready_percent);
      res_kind[unit] = chance(60) ? 2'd0 : 2'($urandom_range(1, 3));
      pay_go[unit] = chance(ready_percent);
      wr_req_go[unit] = chance(ready_percent);
      wr_data_go[unit] = chance(ready_percent);
      wr_done[unit] = chance(ready_percent);
      wr_err[unit] = !draining && chance(error_percent);
      enc_job_go[unit] = chance(ready_percent);
      enc_done_go[unit] = chance(ready_percent);
      enc_kind[unit] = chance(70) ? 2'd0 : 2'($urandom_range(1, 2));
      track[unit] = chance(5);
      track_ring[unit] = 2'($urandom_range(0, 3));
    end
  end

  initial begin
    for (int unit = 0; unit < INSTANCES; unit++) begin
      ring_en[unit] = '1;
      cpl_en[unit]  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // UNITS UNDER TEST
  // ---------------------------------------------------------------------------
  for (genvar unit = 0; unit < INSTANCES; unit++) begin : g_unit
    cfec_jobq_formal #(
        .LIVENESS  (unit == 1),
        .WAIT      (WAIT),
        .LIVE_BOUND(LIVE_BOUND),
        .AGE_W     (AGE_W)
    ) u_rings (
        .i_clk          (clk),
        .i_rst_n        (rst_n[unit]),
        .i_post_count   (post_count[unit]),
        .i_ring_en      (ring_en[unit]),
        .i_cpl_en       (cpl_en[unit]),
        .i_cpl_free     (cpl_free[unit]),
        .i_err_ack      (err_ack[unit]),
        .i_rd_req_ready (rd_req_go[unit]),
        .i_rd_beat      (rd_beat[unit]),
        .i_rd_err       (rd_err[unit]),
        .i_desc_kind    (desc_kind[unit]),
        .i_tbl_req_ready(tbl_req_go[unit]),
        .i_tbl_beat     (tbl_beat[unit]),
        .i_tbl_kind     (tbl_kind[unit]),
        .i_dec_job_ready(job_go[unit]),
        .i_res_go       (res_go[unit]),
        .i_res_kind     (res_kind[unit]),
        .i_pay_go       (pay_go[unit]),
        .i_wr_req_ready (wr_req_go[unit]),
        .i_wr_data_ready(wr_data_go[unit]),
        .i_wr_done      (wr_done[unit]),
        .i_wr_done_err  (wr_err[unit]),
        .i_enc_job_ready(enc_job_go[unit]),
        .i_enc_done     (enc_done_go[unit]),
        .i_enc_kind     (enc_kind[unit]),
        .i_track        (track[unit]),
        .i_track_ring   (track_ring[unit])
    );
  end

  // ---------------------------------------------------------------------------
  // COUNTS
  // ---------------------------------------------------------------------------
  int posted          [INSTANCES] [REQ_RINGS];
  int completed       [INSTANCES] [REQ_RINGS];
  int completed_all   [INSTANCES] [REQ_RINGS];
  int status_seen     [INSTANCES] [       16];
  int record_fails    [INSTANCES];
  int wraps           [INSTANCES];
  int tracked         [INSTANCES];
  int age_max         [INSTANCES];
  bit track_was_active[INSTANCES];
  int second_cands    [INSTANCES];
  int table_errors    [INSTANCES];
  int blind_two_pass  [INSTANCES];
  int blind_write_errs[INSTANCES];
  int tail_jobs       [INSTANCES];
  int enc_jobs        [INSTANCES];
  int enc_errors      [INSTANCES];

  task automatic count(input int unit, input logic unit_rst_n,
                       input logic [REQ_RINGS-1:0][1:0] amount, input logic commit,
                       input cpl_t record, input logic record_fail, input logic [1:0] commit_slot,
                       input logic track_active, input logic [AGE_W-1:0] track_age);
    if (!unit_rst_n) begin
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        posted[unit][ring] = 0;
        completed[unit][ring] = 0;
      end
      return;
    end
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      posted[unit][ring] += int'(amount[ring]);
    end
    if (commit && (record.ring != RING_CPL)) begin
      completed[unit][record.ring]++;
      completed_all[unit][record.ring]++;
      status_seen[unit][record.status[3:0]]++;
      if (commit_slot == 2'd3) wraps[unit]++;
    end
    if (record_fail) record_fails[unit]++;
    if (track_active && (int'(track_age) > age_max[unit])) age_max[unit] = int'(track_age);
    if (track_was_active[unit] && !track_active) tracked[unit]++;
    track_was_active[unit] = track_active;
  endtask

  task automatic count_blind(input int unit, input logic unit_rst_n, input logic dispatch,
                             input job_t job, input logic table_beat, input logic table_err,
                             input logic commit, input cpl_t record, input logic enc_dispatch);
    if (!unit_rst_n) return;
    if (dispatch && (job.ring == RING_BLIND) && (job.cand_index == 6'd1)) second_cands[unit]++;
    if (dispatch && job.tail_en) tail_jobs[unit]++;
    if (enc_dispatch) enc_jobs[unit]++;
    if (commit && (record.ring == RING_ENC) && (record.status == ST_LLR_READ_ERR)) begin
      enc_errors[unit]++;
    end
    if (table_beat && table_err) table_errors[unit]++;
    if (commit && (record.ring == RING_BLIND)) begin
      if (record.cand_pass == 7'd2) blind_two_pass[unit]++;
      if (record.status == ST_WRITE_ERR) blind_write_errs[unit]++;
    end
  endtask

  always @(posedge clk) begin
    count_blind(0, rst_n[0], g_unit[0].u_rings.dec_job_fire, g_unit[0].u_rings.dec_job,
                g_unit[0].u_rings.tbl_fire, g_unit[0].u_rings.tbl_data_err,
                g_unit[0].u_rings.commit, g_unit[0].u_rings.record_r,
                g_unit[0].u_rings.enc_job_fire);
    count_blind(1, rst_n[1], g_unit[1].u_rings.dec_job_fire, g_unit[1].u_rings.dec_job,
                g_unit[1].u_rings.tbl_fire, g_unit[1].u_rings.tbl_data_err,
                g_unit[1].u_rings.commit, g_unit[1].u_rings.record_r,
                g_unit[1].u_rings.enc_job_fire);
    count(0, rst_n[0], g_unit[0].u_rings.post_amount, g_unit[0].u_rings.commit,
          g_unit[0].u_rings.record_r, g_unit[0].u_rings.record_fail,
          g_unit[0].u_rings.commit_slot_r, g_unit[0].u_rings.track_active_r,
          g_unit[0].u_rings.track_age_r);
    count(1, rst_n[1], g_unit[1].u_rings.post_amount, g_unit[1].u_rings.commit,
          g_unit[1].u_rings.record_r, g_unit[1].u_rings.record_fail,
          g_unit[1].u_rings.commit_slot_r, g_unit[1].u_rings.track_active_r,
          g_unit[1].u_rings.track_age_r);
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  function automatic int failures(input int unit);
    return (unit == 0) ? g_unit[0].u_rings.u_sva.failures : g_unit[1].u_rings.u_sva.failures;
  endfunction

  function automatic bit all_done(input int unit);
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      if (posted[unit][ring] != completed[unit][ring]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int waited;

    repeat (4) @(posedge clk);
    rst_n <= '1;

    // Traffic, with one reset of the free unit in mid-traffic
    while (cycle < RESET_AT) @(posedge clk);
    rst_n[0] <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n[0] <= 1'b1;
    while (cycle < TRAFFIC_CYCLES) @(posedge clk);

    // Drain: every posted descriptor must complete
    draining = 1'b1;
    waited   = 0;
    while (!(all_done(
        0
    ) && all_done(
        1
    )) && (waited < DRAIN_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    for (int unit = 0; unit < INSTANCES; unit++) begin
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        if (posted[unit][ring] != completed[unit][ring]) begin
          fail($sformatf(
               "unit %0d ring %0d: %0d posted, %0d completed after drain",
               unit,
               ring,
               posted[unit][ring],
               completed[unit][ring]
               ));
        end
      end
    end

    // Coverage of the cases the properties speak about
    for (int unit = 0; unit < INSTANCES; unit++) begin
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        if (completed_all[unit][ring] < MIN_COMPLETIONS) begin
          fail($sformatf(
               "unit %0d ring %0d: only %0d completions", unit, ring, completed_all[unit][ring]));
        end
      end
      if (status_seen[unit][4'(ST_DESC_READ_ERR)] == 0) fail("no descriptor read error completed");
      if (status_seen[unit][4'(ST_WRITE_ERR)] == 0) fail("no payload write error completed");
      if (status_seen[unit][4'(ST_UNSUPPORTED)] != 0)
        fail("unsupported completion in the full build");
      if (tail_jobs[unit] < MIN_COMPLETIONS) fail("too few TAIL_EN jobs dispatched");
      if (enc_jobs[unit] < MIN_COMPLETIONS) fail("too few encode jobs dispatched");
      if (enc_errors[unit] == 0) fail("no encoder error completed");
      if (status_seen[unit][4'(ST_OK)] == 0) fail("no successful completion");
      if (status_seen[unit][4'(ST_PARAM_ERR)] == 0) fail("no parameter error completed");
      if (status_seen[unit][4'(ST_CAND_ERR)] == 0) fail("no candidate error completed");
      if (second_cands[unit] < MIN_COMPLETIONS) fail("too few second candidates dispatched");
      if (table_errors[unit] == 0) fail("no table read error");
      if (blind_two_pass[unit] == 0) fail("no blind descriptor with two passing candidates");
      if (blind_write_errs[unit] == 0) fail("no result entry write error completed");
      if (record_fails[unit] == 0) fail("no record write error");
      if (tracked[unit] == 0) fail("no tracked descriptor completed");
      $display("unit %0d: completions %0d %0d %0d, wraps %0d, record write errors %0d", unit,
               completed_all[unit][0], completed_all[unit][1], completed_all[unit][2], wraps[unit],
               record_fails[unit]);
      $display("unit %0d: %0d tracked descriptors, longest wait %0d cycles", unit, tracked[unit],
               age_max[unit]);
      $display("unit %0d: %0d second candidates, %0d table read errors, %0d entry write errors",
               unit, second_cands[unit], table_errors[unit], blind_write_errs[unit]);
      $display("unit %0d: %0d TAIL_EN jobs, %0d encode jobs, %0d encoder errors", unit,
               tail_jobs[unit], enc_jobs[unit], enc_errors[unit]);
    end

    for (int unit = 0; unit < INSTANCES; unit++) begin
      if (failures(unit) != 0)
        fail($sformatf("unit %0d: %0d property failures", unit, failures(unit)));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // CONCURRENT PROPERTIES
  // ---------------------------------------------------------------------------
  bind cfec_jobq_formal cfec_rings_sva #(
      .LIVENESS  (LIVENESS),
      .LIVE_BOUND(LIVE_BOUND),
      .AGE_W     (AGE_W)
  ) u_sva (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_checking        (checking),
      .i_rd_accept       (rd_accept),
      .i_rd_addr_ok      (rd_addr_ok),
      .i_rd_slot         (rd_target.slot),
      .i_rd_expected_slot(rd_expected_slot),
      .i_rd_posted       (rd_posted),
      .i_cons_ok         (cons_ok),
      .i_table_accept    (tbl_accept),
      .i_table_ok        (table_ok),
      .i_dispatch        (dec_job_fire),
      .i_dispatch_ok     (dispatch_ok),
      .i_enc_dispatch    (enc_job_fire),
      .i_enc_dispatch_ok (enc_dispatch_ok),
      .i_wr_accept       (wr_accept),
      .i_wr_is_record    (wr_is_record),
      .i_wr_is_payload   (wr_is_payload),
      .i_payload_ok      (payload_ok),
      .i_pay_done        (pay_done),
      .i_pay_done_ok     (pay_done_ok),
      .i_record_writes_ok(record_writes_ok),
      .i_wr_slot         (wr_slot),
      .i_record_beat     (record_beat_fire),
      .i_record_data     (record_beat),
      .i_record_busy     (record_busy_r),
      .i_sw_cons         (sw_cons_r),
      .i_commit_slot     (commit_slot_r),
      .i_phase           (phase_r),
      .i_phase_hw        (u_jobq.u_cpl.phase_r),
      .i_record_fail     (record_fail),
      .i_fail_pending    (fail_pending_r),
      .i_fail_slot       (fail_slot_r),
      .i_fail_record     (fail_record_r),
      .i_cpl_prod        (cpl_prod),
      .i_cpl_halted      (cpl_halted),
      .i_err_slot        (err_slot),
      .i_err_rec         (err_rec),
      .i_commit          (commit),
      .i_commit_record   (record_r),
      .i_commit_ready    (commit_ready),
      .i_commit_index    (commit_index),
      .i_commit_tag      (expected_tag),
      .i_commit_status   (expected_status),
      .i_commit_pass     (expected_pass),
      .i_outstanding_ok  (outstanding_ok),
      .i_result_fire     (dec_res_fire),
      .i_payload_open    (payload_open),
      .i_track_active    (track_active_r),
      .i_track_age       (track_age_r)
  );

endmodule
