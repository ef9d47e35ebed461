// Unit testbench of the encoder against codewords from the reference model and py3gpp.

module tb;
  import cfec_pkg::*;

  localparam int unsigned PAY_BEATS = ENC_PAY_BEATS;
  localparam int unsigned ROWS = N_MAX / DM_ROW_W;
  localparam int unsigned IL_GROUPS = (K_MAX_DL + ENC_IL_LANES - 1) / ENC_IL_LANES;
  localparam int unsigned OUT_BEATS = E_MAX / AXI_DATA_W;
  localparam int unsigned JOB_CYCLE_LIMIT = 20000;
  localparam int unsigned RUN_CYCLE_LIMIT = 2000000;

  localparam int unsigned FAULT_NONE = 0;
  localparam int unsigned FAULT_READ = 1;
  localparam int unsigned FAULT_WRITE = 2;
  localparam int unsigned FAULT_RESET = 3;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND WATCHDOG
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > RUN_CYCLE_LIMIT) begin
      $display("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic job_valid = 1'b0;
  logic job_ready;
  enc_job_t job = '0;
  logic done_valid;
  logic done_ready = 1'b0;
  enc_done_t done;
  logic busy;

  logic build_valid;
  logic build_ready = 1'b0;
  code_t build_code;
  logic build_done = 1'b0;

  logic ctx_req_valid;
  logic ctx_req_ready = 1'b0;
  logic ctx_req_il;
  logic [ENC_CTX_ADDR_W-1:0] ctx_req_addr;
  logic ctx_rsp_valid = 1'b0;
  logic [DM_ROW_W-1:0] ctx_info_row = '0;
  logic [DM_ROW_W-1:0] ctx_pc_row = '0;
  logic [ENC_IL_LANES-1:0][IL_W-1:0] ctx_il = '0;

  logic rd_req_valid;
  logic rd_req_ready = 1'b0;
  logic [AXI_ADDR_W-1:0] rd_req_addr;
  logic [DMA_LEN_W-1:0] rd_req_bytes;
  logic rd_data_valid = 1'b0;
  logic rd_data_ready;
  logic [AXI_DATA_W-1:0] rd_data = '0;
  logic rd_data_last = 1'b0;
  logic rd_data_err = 1'b0;

  logic wr_req_valid;
  logic wr_req_ready = 1'b0;
  logic [AXI_ADDR_W-1:0] wr_req_addr;
  logic [DMA_LEN_W-1:0] wr_req_bytes;
  logic wr_data_valid;
  logic wr_data_ready = 1'b0;
  logic [AXI_DATA_W-1:0] wr_data;
  logic wr_done_valid = 1'b0;
  logic wr_done_err = 1'b0;

  cfec_encoder dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_job_valid    (job_valid),
      .o_job_ready    (job_ready),
      .i_job          (job),
      .o_done_valid   (done_valid),
      .i_done_ready   (done_ready),
      .o_done         (done),
      .o_busy         (busy),
      .o_build_valid  (build_valid),
      .i_build_ready  (build_ready),
      .o_build_code   (build_code),
      .i_build_done   (build_done),
      .o_ctx_req_valid(ctx_req_valid),
      .i_ctx_req_ready(ctx_req_ready),
      .o_ctx_req_il   (ctx_req_il),
      .o_ctx_req_addr (ctx_req_addr),
      .i_ctx_rsp_valid(ctx_rsp_valid),
      .i_ctx_info_row (ctx_info_row),
      .i_ctx_pc_row   (ctx_pc_row),
      .i_ctx_il       (ctx_il),
      .o_rd_req_valid (rd_req_valid),
      .i_rd_req_ready (rd_req_ready),
      .o_rd_req_addr  (rd_req_addr),
      .o_rd_req_bytes (rd_req_bytes),
      .i_rd_data_valid(rd_data_valid),
      .o_rd_data_ready(rd_data_ready),
      .i_rd_data      (rd_data),
      .i_rd_data_last (rd_data_last),
      .i_rd_data_err  (rd_data_err),
      .o_wr_req_valid (wr_req_valid),
      .i_wr_req_ready (wr_req_ready),
      .o_wr_req_addr  (wr_req_addr),
      .o_wr_req_bytes (wr_req_bytes),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(wr_data_ready),
      .o_wr_data      (wr_data),
      .i_wr_done_valid(wr_done_valid),
      .i_wr_done_err  (wr_done_err)
  );

  // ---------------------------------------------------------------------------
  // CURRENT JOB
  // ---------------------------------------------------------------------------
  int unsigned cur_fault;
  int unsigned cur_k;
  int unsigned cur_log2n;
  int unsigned cur_mode;
  int unsigned cur_segmented;
  int unsigned cur_reference;
  enc_job_t cur_job;
  int unsigned pay_count;
  logic [AXI_DATA_W-1:0] pay_beats[PAY_BEATS];
  int unsigned row_count;
  logic [DM_ROW_W-1:0] info_rows[ROWS];
  logic [DM_ROW_W-1:0] pc_rows[ROWS];
  int unsigned group_count;
  logic [AXI_DATA_W-1:0] il_groups[IL_GROUPS];
  int unsigned expect_count;
  logic [AXI_DATA_W-1:0] expect_beats[OUT_BEATS];
  int unsigned reference_count;
  logic [AXI_DATA_W-1:0] reference_beats[OUT_BEATS];

  // Settings of the current job
  int unsigned ready_pct;  // context, request and done readies
  int unsigned wr_ready_pct;
  int unsigned rd_latency_max;
  int unsigned rd_gap_pct;
  int unsigned build_latency_max;
  int unsigned wr_done_latency_max;
  int unsigned err_beat;

  function automatic logic chance(input int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // CODE CONSTRUCTION AND CONTEXT
  // ---------------------------------------------------------------------------
  int build_wait = -1;
  int builds = 0;
  int ctx_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      build_ready <= 1'b0;
      build_done <= 1'b0;
      build_wait = -1;
      ctx_req_ready <= 1'b0;
      ctx_rsp_valid <= 1'b0;
    end else begin
      build_done <= 1'b0;
      if (build_valid && build_ready) begin
        builds++;
        if ((int'(build_code.k) != cur_k) || (int'(build_code.log2n) != cur_log2n) ||
            (int'(build_code.mode) != cur_mode) || (int'(build_code.segmented) != cur_segmented) ||
            (build_code.link != cur_job.link)) begin
          fail($sformatf("job %0d: build code k %0d log2n %0d mode %0d seg %0d, expected %0d %0d %0d %0d",
                         cur_job.tag, build_code.k, build_code.log2n, build_code.mode,
                         build_code.segmented, cur_k, cur_log2n, cur_mode, cur_segmented));
        end
        build_wait = $urandom_range(1, build_latency_max);
      end
      if (build_wait > 0) begin
        build_wait--;
        if (build_wait == 0) begin
          build_done <= 1'b1;
          build_wait = -1;
        end
      end
      build_ready <= chance(ready_pct);

      ctx_rsp_valid <= 1'b0;
      if (ctx_req_valid && ctx_req_ready) begin
        ctx_reads++;
        ctx_rsp_valid <= 1'b1;
        ctx_info_row <= 'x;
        ctx_pc_row <= 'x;
        ctx_il <= 'x;
        if (ctx_req_il) begin
          if (ctx_req_addr >= group_count) begin
            fail($sformatf("job %0d: interleaver group %0d of %0d", cur_job.tag, ctx_req_addr,
                           group_count));
          end else begin
            ctx_il <= il_groups[ctx_req_addr];
          end
        end else if (ctx_req_addr >= row_count) begin
          fail($sformatf("job %0d: context row %0d of %0d", cur_job.tag, ctx_req_addr,
                         row_count));
        end else begin
          ctx_info_row <= info_rows[ctx_req_addr];
          ctx_pc_row <= pc_rows[ctx_req_addr];
        end
      end
      ctx_req_ready <= chance(ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // DMA READ CLIENT
  // ---------------------------------------------------------------------------
  int rd_wait = -1;
  int rd_left = 0;
  int rd_beat = 0;
  int rd_requests = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_wait = -1;
      rd_left = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        rd_requests++;
        if ((rd_req_addr != cur_job.in_addr) || (int'(rd_req_bytes) != (cur_job.a + 7) / 8)) begin
          fail($sformatf("job %0d: read request %h %0d bytes", cur_job.tag, rd_req_addr,
                         rd_req_bytes));
        end
        if (rd_left != 0) fail("read request while a read is in flight");
        rd_left = (int'(rd_req_bytes) + 15) / 16;
        rd_beat = 0;
        rd_wait = $urandom_range(0, rd_latency_max);
      end

      if (rd_data_valid && rd_data_ready) begin
        rd_data_valid <= 1'b0;
        rd_left--;
        rd_beat++;
      end

      if (rd_wait > 0) begin
        rd_wait--;
      end else if ((rd_left > 0) && !(rd_data_valid && !rd_data_ready) && chance(100 - rd_gap_pct)) begin
        rd_data_valid <= 1'b1;
        rd_data <= pay_beats[rd_beat];
        rd_data_last <= (rd_left == 1);
        rd_data_err <= (cur_fault == FAULT_READ) && (rd_beat == int'(err_beat));
      end
      rd_req_ready <= chance(ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // DMA WRITE CLIENT
  // ---------------------------------------------------------------------------
  int wr_beats_expected = 0;
  int wr_beats_got = 0;
  int wr_requests = 0;
  int wr_done_wait = -1;
  logic [AXI_DATA_W-1:0] got_beats[OUT_BEATS];

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
      wr_done_wait = -1;
      wr_beats_expected = 0;
    end else begin
      wr_done_valid <= 1'b0;
      if (wr_req_valid && wr_req_ready) begin
        wr_requests++;
        if ((wr_req_addr != cur_job.out_addr) || (int'(wr_req_bytes) != (cur_job.e + 7) / 8)) begin
          fail($sformatf("job %0d: write request %h %0d bytes", cur_job.tag, wr_req_addr,
                         wr_req_bytes));
        end
        wr_beats_expected = (int'(wr_req_bytes) + 15) / 16;
      end
      if (wr_data_valid && wr_data_ready) begin
        if (wr_beats_got >= wr_beats_expected) begin
          fail($sformatf("job %0d: write beat %0d beyond the request", cur_job.tag, wr_beats_got));
        end else begin
          got_beats[wr_beats_got] = wr_data;
        end
        wr_beats_got++;
        if (wr_beats_got == wr_beats_expected) begin
          wr_done_wait = $urandom_range(1, wr_done_latency_max);
        end
      end
      if (wr_done_wait > 0) begin
        wr_done_wait--;
        if (wr_done_wait == 0) begin
          wr_done_valid <= 1'b1;
          wr_done_err <= (cur_fault == FAULT_WRITE);
          wr_done_wait = -1;
        end
      end
      wr_req_ready  <= chance(ready_pct);
      wr_data_ready <= (wr_beats_expected > wr_beats_got) && chance(wr_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // VECTOR FILE
  // ---------------------------------------------------------------------------
  int file;

  task automatic read_list(input string name, output int unsigned count,
                           ref logic [AXI_DATA_W-1:0] values[], input int unsigned limit);
    string word;
    if (($fscanf(file, "%s %h", word, count) != 2) || (word != name)) begin
      $fatal(1, "malformed %s line", name);
    end
    if (count > limit) $fatal(1, "%s line too long", name);
    for (int i = 0; i < int'(count); i++) begin
      if ($fscanf(file, "%h", values[i]) != 1) $fatal(1, "truncated %s line", name);
    end
  endtask

  logic [AXI_DATA_W-1:0] scratch[];

  task automatic read_job();
    string word;
    int unsigned tag, link, a, e, rnti;
    logic [AXI_ADDR_W-1:0] in_addr, out_addr;
    if ($fscanf(file, "%s %h %d %h %h %h %h %h %d %h %h %d %d %d", word, tag, link, a, e, rnti,
                in_addr, out_addr, cur_fault, cur_k, cur_log2n, cur_mode, cur_segmented,
                cur_reference) != 14 || (word != "job")) begin
      $fatal(1, "malformed job line");
    end
    cur_job = '0;
    cur_job.tag = 16'(tag);
    cur_job.link = link_e'(link);
    cur_job.a = A_W'(a);
    cur_job.e = E_W'(e);
    cur_job.rnti = 16'(rnti);
    cur_job.in_addr = in_addr;
    cur_job.out_addr = out_addr;

    scratch = new[OUT_BEATS];
    read_list("payload", pay_count, scratch, PAY_BEATS);
    for (int i = 0; i < int'(pay_count); i++) pay_beats[i] = scratch[i];

    if (($fscanf(file, "%s %h", word, row_count) != 2) || (word != "rows") || (row_count > ROWS))
      $fatal(1, "malformed rows line");
    for (int i = 0; i < int'(row_count); i++) begin
      if ($fscanf(file, "%h %h", info_rows[i], pc_rows[i]) != 2) $fatal(1, "truncated rows");
    end

    read_list("il", group_count, scratch, IL_GROUPS);
    for (int i = 0; i < int'(group_count); i++) il_groups[i] = scratch[i];
    read_list("expect", expect_count, scratch, OUT_BEATS);
    for (int i = 0; i < int'(expect_count); i++) expect_beats[i] = scratch[i];
    if (expect_count != ((e + 7) / 8 + 15) / 16) begin
      $fatal(1, "expect line of %0d beats for E %0d", expect_count, e);
    end
    read_list("reference", reference_count, scratch, OUT_BEATS);
    for (int i = 0; i < int'(reference_count); i++) reference_beats[i] = scratch[i];
    if (cur_reference != (reference_count != 0)) $fatal(1, "reference flag and line disagree");
  endtask

  // ---------------------------------------------------------------------------
  // JOBS
  // ---------------------------------------------------------------------------
  int jobs_checked = 0;
  int reference_checked = 0;
  int py3gpp_jobs = 0;

  task automatic check_codeword(input string what, input int unsigned count,
                                ref logic [AXI_DATA_W-1:0] beats[OUT_BEATS]);
    if (wr_beats_got != int'(count)) begin
      fail($sformatf("job %0d: %0d beats written, %s has %0d", cur_job.tag, wr_beats_got, what,
                     count));
      return;
    end
    for (int i = 0; i < int'(count); i++) begin
      if (got_beats[i] !== beats[i]) begin
        fail($sformatf("job %0d: beat %0d is %h, %s %h (bits %b differ)", cur_job.tag, i,
                       got_beats[i], what, beats[i], got_beats[i] ^ beats[i]));
      end
    end
  endtask

  // The first two jobs, the DCI and the UCI of the cycle figures, see an idle
  // system: every ready high and no read latency.
  task automatic settings(input int unsigned number);
    if (number < 2) begin
      ready_pct = 100;
      wr_ready_pct = 100;
      rd_latency_max = 0;
      rd_gap_pct = 0;
      build_latency_max = 1;
      wr_done_latency_max = 1;
      err_beat = 0;
      return;
    end
    ready_pct = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(40, 100);
    wr_ready_pct = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(20, 100);
    rd_latency_max = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 80);
    rd_gap_pct = $urandom_range(0, 50);
    build_latency_max = $urandom_range(1, 40);
    wr_done_latency_max = $urandom_range(1, 20);
    err_beat = $urandom_range(0, pay_count - 1);
  endtask

  // Present the job and wait for the handshake
  task automatic start_job(output longint started);
    job_valid <= 1'b1;
    job <= cur_job;
    do @(posedge clk); while (!job_ready);
    started = cycle;
    job_valid <= 1'b0;
    job <= 'x;
  endtask

  task automatic finish_job(input longint started);
    longint waited;
    status_e expected;
    waited = 0;
    done_ready <= (ready_pct == 100) || chance(70);
    forever begin
      @(posedge clk);
      if (done_valid && done_ready) break;
      done_ready <= (ready_pct == 100) || chance(70);
      waited++;
      if (waited > JOB_CYCLE_LIMIT) begin
        fail($sformatf("job %0d: no completion in %0d cycles, %0d of %0d beats written",
                       cur_job.tag, JOB_CYCLE_LIMIT, wr_beats_got, expect_count));
        $display("TEST FAILED");
        $fatal(1, "job watchdog");
      end
    end
    done_ready <= 1'b0;

    unique case (cur_fault)
      FAULT_READ:  expected = ST_LLR_READ_ERR;
      FAULT_WRITE: expected = ST_WRITE_ERR;
      default:     expected = ST_OK;
    endcase
    if ((done.status != expected) || (done.tag != cur_job.tag)) begin
      fail($sformatf("job %0d: completion tag %0d status %s, expected %s", cur_job.tag, done.tag,
                     done.status.name(), expected.name()));
    end
    if (cur_fault == FAULT_READ) begin
      if ((wr_requests != 0) || (wr_beats_got != 0)) fail("write after a read error");
    end else begin
      if (wr_requests != 1) fail($sformatf("job %0d: %0d write requests", cur_job.tag, wr_requests));
      check_codeword("the model", expect_count, expect_beats);
      if (cur_reference) begin
        check_codeword("py3gpp", reference_count, reference_beats);
        reference_checked++;
      end
    end
    if (rd_requests != 1) fail($sformatf("job %0d: %0d read requests", cur_job.tag, rd_requests));
    if (builds != 1) fail($sformatf("job %0d: %0d builds", cur_job.tag, builds));
    jobs_checked++;
    $display("job %0d: %s A %0d E %0d K %0d N %0d%s%s fault %0d: %0d cycles", cur_job.tag,
             cur_job.link == LINK_DL ? "DL" : "UL", cur_job.a, cur_job.e, cur_k, 1 << cur_log2n,
             cur_segmented ? " segmented" : "", cur_reference ? " py3gpp" : "", cur_fault,
             cycle - started);
  endtask

  task automatic clear_counts();
    wr_beats_got = 0;
    wr_requests = 0;
    wr_beats_expected = 0;
    rd_requests = 0;
    builds = 0;
    for (int i = 0; i < int'(OUT_BEATS); i++) got_beats[i] = 'x;
  endtask

  initial begin
    string path;
    string word;
    int unsigned jobs;
    longint started;
    logic after_reset;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=FILE missing");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if (($fscanf(file, "%s %d", word, jobs) != 2) || (word != "jobs") || (jobs == 0)) begin
      $fatal(1, "malformed jobs line");
    end

    ready_pct = 100;
    wr_ready_pct = 100;
    rd_latency_max = 0;
    rd_gap_pct = 0;
    build_latency_max = 1;
    wr_done_latency_max = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    after_reset = 1'b0;
    for (int unsigned number = 0; number < jobs; number++) begin
      read_job();
      settings(number);
      clear_counts();
      if (after_reset) begin
        // The job is offered in the first cycle out of reset and must be taken there.
        job_valid <= 1'b1;
        job <= cur_job;
        rst_n <= 1'b1;
        @(posedge clk);
        if (!job_ready) fail("job not taken in the first cycle after reset");
        started = cycle;
        job_valid <= 1'b0;
        if (!job_ready) start_job(started);
        after_reset = 1'b0;
      end else begin
        repeat ($urandom_range(0, 3)) @(posedge clk);
        start_job(started);
      end

      if (cur_fault == FAULT_RESET) begin
        repeat ($urandom_range(8, 60 + int'(cur_job.e) / 40)) @(posedge clk);
        if (!busy) fail("reset job already finished");
        rst_n <= 1'b0;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        $display("job %0d: reset in mid-encode", cur_job.tag);
        jobs_checked++;
        after_reset = 1'b1;
        continue;
      end
      finish_job(started);
    end

    repeat (20) @(posedge clk);
    if (done_valid || busy) fail("encoder not idle at the end");
    $display("%0d jobs checked against the model, %0d also against py3gpp", jobs_checked,
             reference_checked);
    if ((errors == 0) && (jobs_checked == int'(jobs)) && (reference_checked > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // A completion may only follow a job, and nothing moves while idle.
  a_done_after_job :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> busy);

endmodule
