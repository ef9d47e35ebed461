module cfec_tb_harness
  import cfec_pkg::*;
  import cfec_tb_pkg::*;
#(
    parameter int unsigned L       = 8,
    parameter bit          ENCODER = 1'b1,
    parameter bit          TAIL    = 1'b1
);

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, CYCLE COUNT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   rst_previous = 1'b0;
  longint cycle = 0;
  longint release_cycle;  // cycle in which the latest reset ended
  int     errors;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_previous <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // DEVICE AND MODELS
  // ---------------------------------------------------------------------------
  logic                             axil_awvalid;
  logic                             axil_awready;
  logic [          AXIL_ADDR_W-1:0] axil_awaddr;
  logic                             axil_wvalid;
  logic                             axil_wready;
  logic [          AXIL_DATA_W-1:0] axil_wdata;
  logic [                      3:0] axil_wstrb;
  logic                             axil_bvalid;
  logic                             axil_bready;
  logic [                      1:0] axil_bresp;
  logic                             axil_arvalid;
  logic                             axil_arready;
  logic [          AXIL_ADDR_W-1:0] axil_araddr;
  logic                             axil_rvalid;
  logic                             axil_rready;
  logic [          AXIL_DATA_W-1:0] axil_rdata;
  logic [                      1:0] axil_rresp;
  logic                             axi_awvalid;
  logic                             axi_awready;
  logic [             AXI_ID_W-1:0] axi_awid;
  logic [           AXI_ADDR_W-1:0] axi_awaddr;
  logic [            AXI_LEN_W-1:0] axi_awlen;
  logic [                      2:0] axi_awsize;
  logic [                      1:0] axi_awburst;
  logic                             axi_wvalid;
  logic                             axi_wready;
  logic [           AXI_DATA_W-1:0] axi_wdata;
  logic [           AXI_STRB_W-1:0] axi_wstrb;
  logic                             axi_wlast;
  logic                             axi_bvalid;
  logic                             axi_bready;
  logic [             AXI_ID_W-1:0] axi_bid;
  logic [                      1:0] axi_bresp;
  logic                             axi_arvalid;
  logic                             axi_arready;
  logic [             AXI_ID_W-1:0] axi_arid;
  logic [           AXI_ADDR_W-1:0] axi_araddr;
  logic [            AXI_LEN_W-1:0] axi_arlen;
  logic [                      2:0] axi_arsize;
  logic [                      1:0] axi_arburst;
  logic                             axi_rvalid;
  logic                             axi_rready;
  logic [             AXI_ID_W-1:0] axi_rid;
  logic [           AXI_DATA_W-1:0] axi_rdata;
  logic [                      1:0] axi_rresp;
  logic                             axi_rlast;
  logic                             llr_tvalid;
  logic                             llr_tready;
  logic [STREAM_LANES*IN_LLR_W-1:0] llr_tdata;
  logic [         STREAM_LANES-1:0] llr_tkeep;
  logic                             llr_tlast;
  logic [         STREAM_TAG_W-1:0] llr_tid;
  logic                             irq_cpl;
  logic                             irq_err;

  // The netlist has its parameters built in
`ifdef CFEC_GATE_LEVEL
  `define CFEC_TOP_PARAMETERS
`else
  `define CFEC_TOP_PARAMETERS .L(L), .ENCODER(ENCODER), .TAIL(TAIL)
`endif

  cfec_top #(`CFEC_TOP_PARAMETERS) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (axi_awready),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (axi_wready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .i_llr_tvalid  (llr_tvalid),
      .o_llr_tready  (llr_tready),
      .i_llr_tdata   (llr_tdata),
      .i_llr_tkeep   (llr_tkeep),
      .i_llr_tlast   (llr_tlast),
      .i_llr_tid     (llr_tid),
      .o_irq_cpl     (irq_cpl),
      .o_irq_err     (irq_err)
  );

  cfec_tb_axil_master axil (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .o_awvalid(axil_awvalid),
      .i_awready(axil_awready),
      .o_awaddr (axil_awaddr),
      .o_wvalid (axil_wvalid),
      .i_wready (axil_wready),
      .o_wdata  (axil_wdata),
      .o_wstrb  (axil_wstrb),
      .i_bvalid (axil_bvalid),
      .o_bready (axil_bready),
      .i_bresp  (axil_bresp),
      .o_arvalid(axil_arvalid),
      .i_arready(axil_arready),
      .o_araddr (axil_araddr),
      .i_rvalid (axil_rvalid),
      .o_rready (axil_rready),
      .i_rdata  (axil_rdata),
      .i_rresp  (axil_rresp)
  );

  cfec_tb_axi_memory memory (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cycle  (cycle),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast)
  );

  cfec_tb_stream_source stream (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cycle (cycle),
      .o_tvalid(llr_tvalid),
      .i_tready(llr_tready),
      .o_tdata (llr_tdata),
      .o_tkeep (llr_tkeep),
      .o_tlast (llr_tlast),
      .o_tid   (llr_tid)
  );

  // ---------------------------------------------------------------------------
  // KNOBS
  // ---------------------------------------------------------------------------
  longint watchdog_limit = 3_000_000;
  int     ring_log2[4] = '{3, 3, 3, 3};
  bit     serial;  // one batch in flight at a time
  int     serial_batch = 1;  // descriptors per batch when serial
  int     batch_max = 3;  // descriptors per doorbell
  int     drain_batch = 2;  // records per CPL_CONS write
  bit     full_wait;  // hold CPL_CONS until the completion ring is full
  int     full_seen;
  int     full_hold = 6000;  // longer than the longest job of the cases, so that records wait
  bit     page_aligned;  // ring bases on 4 KB pages
  bit     split_payloads;  // decode payloads of two beats or more cross a 4 KB boundary
  bit     abort;
  bit     verbose;
  int     latency_limit;  // cycles, 0 for none
  int     latency_idle_count;  // idle-decoder latencies measured
  int     latency_queued_count;
  int     hold_at = -1;  // decode-ring position that waits until cleared
  int     manual_ring = -1;  // request ring that the test posts itself
  bit     manual_all;  // the test posts on every ring
  int     halt_clear;  // on the first halt: 0 ERR_ACK, 1 clear the completion ring, 2 clear it and ERR_ACK
  int     halt_clear_field;  // the clear writes 0 BASE_LO and BASE_HI, 1 BASE_LO, 2 SIZE
  int     cons_expect[3] = '{-1, -1, -1};  // final CONS of each ring, -1 for the count of its jobs
  bit     irq_driven;  // records are collected only after o_irq_cpl
  bit     halt_hold;  // a halted completion ring is left halted
  int     doorbell_repeat;  // percent of doorbells written twice, and of idle rings rung again
  longint stall_limit;  // cycles without a record before the bench gives up, 0 for none
  int     relocate_every;  // descriptors posted between moves of every ring, 0 for none
  bit     relocate_sizes;  // moved rings take new sizes

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  task automatic finish_test(string name);
    int total = errors + axil.errors + memory.protocol_errors;
    repeat (5) @(posedge clk);
    if (total == 0) $display("TEST %s PASSED at cycle %0d", name, cycle);
    else $fatal(1, "TEST %s FAILED with %0d errors at cycle %0d", name, total, cycle);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER ACCESS
  // ---------------------------------------------------------------------------
  task automatic reg_write(int offset, int unsigned value);
    axil.write(offset, value);
  endtask

  task automatic reg_read(int offset, output int unsigned value);
    axil.read(offset, value);
  endtask

  task automatic reg_expect(int offset, int unsigned mask, int unsigned value, string name);
    axil.read_expect(offset, mask, value, name);
  endtask

  // ---------------------------------------------------------------------------
  // CASE FILE
  // ---------------------------------------------------------------------------
  cfec_tb_job  jobs[$];  // descriptors in file order
  cfec_tb_job  ring_jobs[3][$];
  int          setup_offset[$];
  int unsigned setup_value[$];
  int          case_l;

  function automatic void hex_bytes(string text, ref byte unsigned bytes[$]);
    for (int i = 0; i + 1 < text.len(); i += 2) bytes.push_back(8'(text.substr(i, i + 1).atohex()));
  endfunction

  task automatic load_case(string path);
    int         fd;
    string      line;
    string      keyword;
    cfec_tb_job job;
    cfec_tb_job blind_parent;
    int         line_number = 0;

    jobs.delete();
    for (int r = 0; r < 3; r++) ring_jobs[r].delete();
    setup_offset.delete();
    setup_value.delete();
    case_l = -1;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("case: cannot open %s", path));
      return;
    end

    while ($fgets(line, fd) > 0) begin
      int count;
      line_number++;
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0 || line[0] == "#") continue;
      count = $sscanf(line, "%s", keyword);

      if (keyword == "param") begin
        string name;
        int value;
        if ($sscanf(line, "param %s %d", name, value) != 2) fail($sformatf("case line %0d: %s", line_number, line));
        else if (name == "L") case_l = value;

      end else if (keyword == "reg") begin
        int offset;
        int unsigned value;
        if ($sscanf(line, "reg %h %h", offset, value) != 2) fail($sformatf("case line %0d: %s", line_number, line));
        setup_offset.push_back(offset);
        setup_value.push_back(value);

      end else if (keyword == "job") begin
        job = new();
        if ($sscanf(line, "job %d %d %d %d %d %d %h %d %d %d %d %d %d", job.ring, job.tag,
                    job.src_stream, job.link, job.a, job.e, job.rnti_mask, job.tail_en,
                    job.tail_idx, job.scale_ovr, job.factor, job.shift, job.stream_tag) != 13)
          fail($sformatf("case line %0d: %s", line_number, line));
        job.number = jobs.size();

      end else if (keyword == "llr") begin
        string text;
        if (job == null || $sscanf(line, "llr %s", text) != 1) fail($sformatf("case line %0d: %s", line_number, line));
        else hex_bytes(text, job.llr);

      end else if (keyword == "fault") begin
        string kind;
        string ignored;
        int argument = -1;
        if (job == null || $sscanf(line, "fault %s", kind) != 1) fail($sformatf("case line %0d: %s", line_number, line));
        else begin
          // Only some kinds carry an argument
          if ($sscanf(line, "fault %s %d", ignored, argument) != 2) argument = -1;
          job.fault_kind.push_back(kind);
          job.fault_arg.push_back(argument);
        end

      end else if (keyword == "expect") begin
        string payload;
        if (job == null || $sscanf(line, "expect %h %d %d %h %d %d %s", job.expect_status,
                                   job.expect_rnti_hit, job.expect_rnti_idx, job.expect_rnti,
                                   job.expect_path, job.expect_metric, payload) != 7)
          fail($sformatf("case line %0d: %s", line_number, line));
        else begin
          job.has_expect = 1;
          job.expect_has_payload = (payload != "-");
          if (job.expect_has_payload) hex_bytes(payload, job.expect_payload);
        end

      end else if (keyword == "sent") begin
        if (job == null || $sscanf(line, "sent %h", job.sent_rnti) != 1)
          fail($sformatf("case line %0d: %s", line_number, line));

      end else if (keyword == "code") begin
        string mode;
        if (job == null || $sscanf(line, "code %d %s", job.code_n, mode) != 2)
          fail($sformatf("case line %0d: %s", line_number, line));
        else if (mode == "puncture") job.code_mode = MODE_PUNCTURE;
        else if (mode == "shorten") job.code_mode = MODE_SHORTEN;
        else if (mode == "repeat") job.code_mode = MODE_REPEAT;
        else fail($sformatf("case line %0d: unknown mode %s", line_number, mode));

      end else if (keyword == "blocks") begin
        string outcome[2];
        int words = $sscanf(line, "blocks %s %s", outcome[0], outcome[1]);
        if (job == null || words < 1) fail($sformatf("case line %0d: %s", line_number, line));
        else begin
          job.block_fail = 0;
          for (int b = 0; b < words; b++)
            if (outcome[b] == "fail") job.block_fail |= 1 << b;
            else if (outcome[b] != "pass") fail($sformatf("case line %0d: %s", line_number, line));
        end

      end else if (keyword == "retries") begin
        if (job == null || $sscanf(line, "retries %d", job.retries) != 1)
          fail($sformatf("case line %0d: %s", line_number, line));

      end else if (keyword == "record") begin
        if (job == null || $sscanf(line, "record %d %d %d", job.expect_attempt, job.expect_cycles,
                                   job.expect_retries_run) != 3)
          fail($sformatf("case line %0d: %s", line_number, line));
        else job.has_record_expect = 1;

      end else if (keyword == "batch") begin
        int hold;
        if (job == null || $sscanf(line, "batch %d %d %d", job.batch, job.batch_reference, hold) != 3)
          fail($sformatf("case line %0d: %s", line_number, line));
        else job.batch_hold = hold != 0;

      end else if (keyword == "source") begin
        if (job == null || job.ring != RING_DECODE || $sscanf(line, "source %d", job.source_tag) != 1)
          fail($sformatf("case line %0d: %s", line_number, line));

      end else if (keyword == "blind") begin
        if (job == null || job.ring != RING_BLIND_SEARCH ||
            $sscanf(line, "blind %h %d", job.expect_blind_status, job.expect_cand_pass) != 2)
          fail($sformatf("case line %0d: %s", line_number, line));
        else job.has_blind_expect = 1;

      end else if (keyword == "end") begin
        if (job == null || !job.has_expect) fail($sformatf("case line %0d: job without expect", line_number));
        else if (job.ring == RING_BLIND_SEARCH && blind_parent != null && blind_parent.tag == job.tag) begin
          blind_parent.candidates.push_back(job);
        end else begin
          if (job.ring == RING_BLIND_SEARCH) begin
            if (!job.has_blind_expect) fail($sformatf("case line %0d: blind descriptor without a blind line", line_number));
            job.candidates.push_back(job);
            blind_parent = job;
          end else begin
            blind_parent = null;
          end
          if (job.ring < 0 || job.ring > 2) fail($sformatf("case line %0d: ring %0d", line_number, job.ring));
          else begin
            job.position = ring_jobs[job.ring].size();
            ring_jobs[job.ring].push_back(job);
            jobs.push_back(job);
          end
        end
        job = null;

      end else begin
        fail($sformatf("case line %0d: unknown record '%s'", line_number, keyword));
      end
    end
    $fclose(fd);

    foreach (jobs[i])
      if (jobs[i].source_tag != 0) begin
        foreach (ring_jobs[RING_ENCODE][k])
          if (ring_jobs[RING_ENCODE][k].tag == jobs[i].source_tag) jobs[i].source = ring_jobs[RING_ENCODE][k];
        if (jobs[i].source == null) fail($sformatf("case: job %0d names encode job %0d, which is not in the case", i, jobs[i].source_tag));
      end

    if (case_l != -1 && case_l != int'(L)) fail($sformatf("case was generated for L=%0d, bench has L=%0d", case_l, L));
    if (jobs.size() == 0) fail($sformatf("case %s holds no job", path));
    $display("case: %s, %0d descriptors (%0d decode, %0d blind, %0d encode)", path, jobs.size(),
             ring_jobs[0].size(), ring_jobs[1].size(), ring_jobs[2].size());
  endtask

  // ---------------------------------------------------------------------------
  // BUILD-DEPENDENT EXPECTATIONS
  // ---------------------------------------------------------------------------
  // A build without the encoder or tail control answers UNSUPPORTED, whatever
  // the model decoded, because the model does not know the build.
  function automatic void apply_build(cfec_tb_job job);
    bit missing = (job.ring == RING_ENCODE && !ENCODER) || (job.ring != RING_ENCODE && job.tail_en && !TAIL);
    if (!missing) return;
    if (job.ring == RING_BLIND_SEARCH) begin
      if (!(job.expect_blind_status inside {STATUS_DESC_READ_ERR, STATUS_PARAM_ERR})) begin
        job.expect_blind_status = STATUS_UNSUPPORTED;
        job.expect_cand_pass = 0;
        job.expect_cycles = 0;
      end
    end else if (!(job.expect_status inside {STATUS_DESC_READ_ERR, STATUS_PARAM_ERR})) begin
      job.expect_status = STATUS_UNSUPPORTED;
      job.expect_has_payload = 0;
      job.expect_attempt = 0;
      job.expect_cycles = 0;
      job.expect_retries_run = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MEMORY LAYOUT
  // ---------------------------------------------------------------------------
  longint unsigned ring_base[4];
  longint unsigned retired_base[4][$];  // earlier bases of rings moved during the run
  int              retired_bytes[4][$];
  longint unsigned next_free;
  longint unsigned layout_origin = 40'h20_0000_0000;

  function automatic longint unsigned allocate(int bytes);
    longint unsigned address;
    next_free += 16 * $urandom_range(300, 0);
    address = next_free;
    next_free += ((bytes + 15) / 16) * 16;
    return address;
  endfunction

  // A buffer whose first half ends on a 4 KB boundary
  function automatic longint unsigned allocate_across_page(int bytes);
    longint unsigned address;
    int beats = (bytes + 15) / 16;
    address = ((next_free + 4095) / 4096) * 4096 + 4096 - 16 * (beats / 2);
    next_free = address + 16 * beats;
    return address;
  endfunction

  function automatic void layout();
    for (int r = 0; r < 4; r++) begin
      longint unsigned offset = page_aligned ? 0 : 16 * $urandom_range(255, 0);
      ring_base[r] = 40'h11_0000_0000 + longint'(r) * 40'h0100_0000 + 40'h1000 * $urandom_range(15, 0) + offset;
    end
    memory.clear_range(ring_base[RING_COMPLETION], 16 << ring_log2[RING_COMPLETION]);
    if (next_free < layout_origin) next_free = layout_origin;

    foreach (jobs[i]) begin
      cfec_tb_job job = jobs[i];
      apply_build(job);
      if (job.ring == RING_DECODE) begin
        job.out_bytes = ceil_div(job.a, 8);
        if (!job.src_stream) begin
          job.in_addr = allocate(job.e);
          foreach (job.llr[k]) memory.poke(job.in_addr + k, job.llr[k]);
        end
        if (split_payloads && job.out_bytes > 16) job.out_addr = allocate_across_page(job.out_bytes + 16);
        else job.out_addr = allocate(job.out_bytes + 16);
      end else if (job.ring == RING_BLIND_SEARCH) begin
        job.table_addr = allocate(16 * job.candidates.size());
        foreach (job.candidates[c]) begin
          cfec_tb_job candidate = job.candidates[c];
          longint unsigned llr_field;
          int unsigned code_field;
          candidate.in_addr = allocate(candidate.e);
          foreach (candidate.llr[k]) memory.poke(candidate.in_addr + k, candidate.llr[k]);
          llr_field = candidate.in_addr;
          code_field = (candidate.a & 'h7FF) | ((candidate.e & 'h3FFF) << 16);
          if (candidate.has_fault("llr_misalign")) llr_field += 8;
          if (candidate.has_fault("llr_high")) llr_field |= 64'h100_0000_0000;
          if (candidate.has_fault("entry_reserved")) code_field |= 32'h4000_0000;
          memory.poke_word(job.table_addr + 16 * c + 0, int'(llr_field));
          memory.poke_word(job.table_addr + 16 * c + 4, int'(llr_field >> 32));
          memory.poke_word(job.table_addr + 16 * c + 8, code_field);
          memory.poke_word(job.table_addr + 16 * c + 12, 0);
        end
        job.out_bytes = 32 * job.candidates.size();
        job.out_addr = allocate(job.out_bytes + 16);
      end else begin
        job.out_bytes = ceil_div(job.e, 8);
        job.in_addr = allocate(ceil_div(job.a, 8));
        foreach (job.llr[k]) memory.poke(job.in_addr + k, job.llr[k]);
        job.out_addr = allocate(job.out_bytes + 16);
      end
      memory.clear_range(job.out_addr, ((job.out_bytes + 15) / 16) * 16 + 16);
    end
  endfunction

  function automatic void write_descriptor(cfec_tb_job job, int slot);
    int unsigned word[8];
    int ring = job.ring;
    longint unsigned in_field;
    longint unsigned out_field;
    job.slot = slot;
    job.desc_addr = ring_base[ring] + 32 * slot;
    word = '{default: 0};
    if (ring == RING_ENCODE) begin
      word[0] = (job.tag & 'hFFFF) | (job.link << 25);
      word[1] = (job.a & 'h7FF) | ((job.retries & 'hF) << 12) | ((job.e & 'h3FFF) << 16);
      word[2] = job.expect_rnti & 'hFFFF;
      if (job.has_fault("reserved")) word[3] = 32'h1;
    end else begin
      word[0] = (job.tag & 'hFFFF) | ((job.stream_tag & 'hFF) << 16) | ((job.src_stream & 1) << 24) |
          ((job.link & 1) << 25) | ((job.tail_en & 1) << 26) | ((job.scale_ovr & 1) << 27) |
          ((job.tail_idx & 'hF) << 28);
      if (ring == RING_BLIND_SEARCH) begin
        word[1] = job.has_fault("count") ? job.fault_value("count") : job.candidates.size();
        if (job.has_fault("reserved")) word[1] |= 32'h0010_0000;
      end else begin
        word[1] = (job.a & 'h7FF) | ((job.e & 'h3FFF) << 16);
        if (job.has_fault("reserved")) word[3] = 32'h1;
      end
      word[1] |= (job.retries & 'hF) << 12;
      word[2] = (job.rnti_mask & 'hFF) | ((job.factor & 'hFF) << 8) | ((job.shift & 'hF) << 16);
    end
    in_field = ring == RING_BLIND_SEARCH ? job.table_addr : job.in_addr;
    out_field = job.out_addr;
    if (job.has_fault("in_misalign")) in_field += 8;
    if (job.has_fault("in_high")) in_field |= 64'h100_0000_0000;
    if (job.has_fault("out_misalign")) out_field += 8;
    if (job.has_fault("out_high")) out_field |= 64'h100_0000_0000;
    word[4] = int'(in_field);
    word[5] = int'(in_field >> 32);
    word[6] = int'(out_field);
    word[7] = int'(out_field >> 32);
    foreach (word[i]) memory.poke_word(job.desc_addr + 4 * i, word[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // FAULTS
  // ---------------------------------------------------------------------------
  logic [1:0] fault_resp = RESP_SLVERR;

  function automatic void arm_faults(cfec_tb_job job);
    if (job.has_fault("desc_read")) memory.add_read_trigger(job.desc_addr, fault_resp);
    if (job.ring == RING_BLIND_SEARCH && !blind_whole(job)) begin
      if (job.has_fault("table_read"))
        memory.add_read_trigger(job.table_addr + 16 * job.fault_value("table_read"), fault_resp);
      foreach (job.candidates[c])
        if (job.candidates[c].has_fault("llr_read") && job.candidates[c].expect_status == STATUS_LLR_READ_ERR)
          memory.add_read_trigger(job.candidates[c].in_addr + 16 * job.candidates[c].fault_value("llr_read"), fault_resp);
      if (job.has_fault("result_write")) begin
        longint unsigned entry = job.out_addr + 32 * job.fault_value("result_write");
        memory.add_write_trigger(entry, entry + 32, fault_resp, 0, 0, 0);
      end
    end else if (job.ring != RING_BLIND_SEARCH && job.has_fault("llr_read") &&
                 !(job.expect_status inside {STATUS_PARAM_ERR, STATUS_UNSUPPORTED})) begin
      memory.add_read_trigger(job.in_addr + 16 * job.fault_value("llr_read"), fault_resp);
    end
    if (job.has_fault("payload_write"))
      memory.add_error_range(job.out_addr, job.out_addr + job.out_bytes, 1, fault_resp);
    if (job.has_fault("cpl_write"))
      memory.add_write_trigger(ring_base[RING_COMPLETION],
                               ring_base[RING_COMPLETION] + (16 << ring_log2[RING_COMPLETION]),
                               fault_resp, 1, 32'h3000_FFFF,
                               (job.tag & 'hFFFF) | (job.ring << 28));
  endfunction

  // A decode job that carries an encode job's codeword takes the signs of its
  // LLRs from the codeword the encoder wrote, and keeps their magnitudes.
  function automatic void take_codeword(cfec_tb_job job);
    for (int k = 0; k < job.e; k++) begin
      byte unsigned bits = memory.peek(job.source.out_addr + k / 8);
      byte signed value = byte'(job.llr[k]);
      byte signed magnitude = value < 0 ? -value : value;
      job.llr[k] = bits[k % 8] ? -magnitude : magnitude;
      if (!job.src_stream) memory.poke(job.in_addr + k, job.llr[k]);
    end
  endfunction

  bit skip_first_frame;  // the frame of the first stream job is already queued

  function automatic void push_frames(cfec_tb_job job);
    byte unsigned none[$];
    int count = job.e;
    if (!job.src_stream || job.ring != RING_DECODE) return;
    if (skip_first_frame) begin
      skip_first_frame = 0;
      return;
    end
    if (job.has_fault("stale_frame")) stream.push_frame(job.fault_value("stale_frame"), none, 48, 1, -1);
    if (job.has_fault("wrong_tag")) stream.push_frame(job.fault_value("wrong_tag"), job.llr, job.e, 1, -1);
    if (job.has_fault("frame_drop")) return;
    if (job.has_fault("frame_short")) count = job.fault_value("frame_short");
    if (job.has_fault("frame_long")) count = job.e + job.fault_value("frame_long");
    stream.push_frame(job.stream_tag, job.llr, count, !job.has_fault("no_tlast"), job.number);
  endfunction

  // ---------------------------------------------------------------------------
  // RING SET-UP
  // ---------------------------------------------------------------------------
  task automatic setup_rings();
    int unsigned control = CTRL_DEC_EN | CTRL_BLIND_EN | CTRL_ENC_EN | CTRL_CPL_EN;
    reg_write(REG_IRQ_ENABLE, 32'hF);
    foreach (setup_offset[i]) reg_write(setup_offset[i], setup_value[i]);
    for (int r = 0; r < 4; r++) begin
      reg_write(ring_register(r, RING_BASE_LO), int'(ring_base[r]) & 32'hFFFF_FFF0);
      reg_write(ring_register(r, RING_BASE_HI), int'(ring_base[r] >> 32) & 32'hFF);
      reg_write(ring_register(r, RING_SIZE), ring_log2[r]);
    end
    reg_write(REG_CTRL, control);
  endtask

  // ---------------------------------------------------------------------------
  // SOFTWARE: POSTING
  // ---------------------------------------------------------------------------
  int outstanding;  // posted and not yet collected
  int posted_total;
  int relocations;
  int ring_posted_base[3];  // jobs of each ring posted before the latest move
  int records_base;  // records before the latest move
  int unacknowledged;  // records taken and not yet passed to CPL_CONS

  // Every ring is disabled, given a new base (and size) and enabled again,
  // once every posted job has its record and CPL_CONS is written. Writing the
  // bases clears the indices and the completion phase.
  task automatic relocate_rings();
    int sizes[4];
    longint unsigned bases[4];
    while ((outstanding > 0 || unacknowledged > 0) && !abort) @(posedge clk);
    if (abort) return;
    reg_write(REG_CTRL, 0);
    check_bus_use(first_read, first_write);
    for (int r = 0; r < 4; r++) begin
      sizes[r] = relocate_sizes ? $urandom_range(4, 1) : ring_log2[r];
      bases[r] = 40'h11_0000_0000 + longint'(r) * 40'h0100_0000 + 40'h1_0000 * (relocations + 1) +
          40'h1000 * $urandom_range(15, 0) + 16 * $urandom_range(255, 0);
    end

    // The collector starts again at slot 0 with PHASE 1 once it sees the count move
    relocations++;
    ring_base = bases;
    ring_log2 = sizes;
    for (int r = 0; r < 3; r++) begin
      ring_posted_base[r] = 0;
      foreach (ring_jobs[r][k]) ring_posted_base[r] += ring_jobs[r][k].posted;
    end
    records_base = records;
    cpl_origin = records;
    memory.clear_range(ring_base[RING_COMPLETION], 16 << ring_log2[RING_COMPLETION]);
    first_read = memory.read_log.size();
    first_write = memory.write_log.size();
    monitor_index = memory.write_log.size();
    monitor_producer = 0;

    for (int r = 0; r < 4; r++) begin
      reg_write(ring_register(r, RING_BASE_LO), int'(ring_base[r]) & 32'hFFFF_FFF0);
      reg_write(ring_register(r, RING_BASE_HI), int'(ring_base[r] >> 32) & 32'hFF);
      reg_write(ring_register(r, RING_SIZE), ring_log2[r]);
    end
    consumer_cycle.push_back(axil.last_write_cycle);
    consumer_value.push_back(0);
    for (int r = 0; r < 4; r++) begin
      int unsigned value;
      reg_read(ring_register(r, r == RING_COMPLETION ? RING_PROD : RING_CONS), value);
      check((value & 'hFFF) == 0, $sformatf("relocation: index of ring %0d is %0d after its base was written", r, value & 'hFFF));
    end
    reg_write(REG_CTRL, CTRL_DEC_EN | CTRL_BLIND_EN | CTRL_ENC_EN | CTRL_CPL_EN);
    $display("relocation %0d at cycle %0d after %0d descriptors: ring sizes %0d %0d %0d %0d", relocations, cycle,
             posted_total, 1 << sizes[0], 1 << sizes[1], 1 << sizes[2], 1 << sizes[3]);
  endtask

  task automatic post_jobs();
    int next[3] = '{0, 0, 0};
    int producer[3] = '{0, 0, 0};
    int consumer[3] = '{0, 0, 0};
    int mark = relocate_every;
    bit left;

    do begin
      left = 0;
      if (relocate_every > 0 && posted_total >= mark) begin
        relocate_rings();
        producer = '{0, 0, 0};
        consumer = '{0, 0, 0};
        mark += relocate_every;
      end
      for (int r = 0; r < 3 && !abort; r++) begin
        int size = 1 << ring_log2[r];
        int batch = $urandom_range(batch_max, 1);
        int posted = 0;
        if (r == manual_ring || manual_all) continue;
        if (serial) batch = serial_batch;
        while (posted < batch && next[r] < ring_jobs[r].size() && !abort) begin
          cfec_tb_job job = ring_jobs[r][next[r]];
          if (relocate_every > 0 && posted_total >= mark) break;
          if (r == RING_DECODE && hold_at >= 0 && next[r] >= hold_at) break;
          if (serial && outstanding > 0 && posted == 0) break;
          if (job.source != null && !job.source.done) break;
          if (job.source != null) take_codeword(job);
          if ((producer[r] + 1) % size == consumer[r]) begin
            int unsigned value;
            reg_read(ring_register(r, RING_CONS), value);
            consumer[r] = int'(value & 'hFFF);
            if ((producer[r] + 1) % size == consumer[r]) break;
          end
          write_descriptor(job, producer[r]);
          arm_faults(job);
          job.posted = 1;
          job.queued = outstanding > 0;
          outstanding++;
          posted_total++;
          push_frames(job);
          producer[r] = (producer[r] + 1) % size;
          next[r]++;
          posted++;
        end
        if (posted > 0 && !abort) begin
          reg_write(ring_register(r, RING_PROD), producer[r]);
          for (int k = next[r] - posted; k < next[r]; k++) ring_jobs[r][k].doorbell_cycle = axil.last_write_cycle;
        end
        // The same producer index again, with or without new descriptors
        if (!abort && $urandom_range(99, 0) < doorbell_repeat) begin
          repeat ($urandom_range(40, 0)) @(posedge clk);
          reg_write(ring_register(r, RING_PROD), producer[r]);
        end
        if (next[r] < ring_jobs[r].size()) left = 1;
      end
      if (left && !abort) repeat ($urandom_range(20, 1)) @(posedge clk);
    end while (left && !abort);
  endtask

  // ---------------------------------------------------------------------------
  // SOFTWARE: COMPLETIONS
  // ---------------------------------------------------------------------------
  int          first_read;  // log entries of the current run start here
  int          first_write;
  int          records;
  int          interrupts;  // o_irq_cpl rises taken by the software
  int          ring_done[3];
  int          halts;
  longint      consumer_cycle[$];  // CPL_CONS writes: W handshake cycle and value
  int          consumer_value[$];
  int unsigned latched[4];
  int          latched_slot;
  bit          latched_valid;
  bit          latched_moved;  // the latched record goes to slot 0 of a cleared ring, with PHASE 1
  int          cpl_origin;  // records written before the completion ring was last cleared
  int          dropped;  // optional jobs that ended without a record
  longint      cpl_off_cycle = -1;  // CTRL writes of the latest completion ring clear
  longint      cpl_on_cycle = -1;
  int unsigned halted_status;  // STATUS after the clear, before CPL_EN is set again

  function automatic int consumer_at(longint at_cycle);
    int value = 0;
    foreach (consumer_cycle[i]) if (consumer_cycle[i] < at_cycle) value = consumer_value[i];
    return value;
  endfunction

  task automatic write_consumer(int value);
    reg_write(ring_register(RING_COMPLETION, RING_CONS), value);
    consumer_cycle.push_back(axil.last_write_cycle);
    consumer_value.push_back(value);
  endtask

  // Halted completion ring: check the latched record, then retry it with
  // ERR_ACK, or clear the ring when halt_clear asks for it on the first halt.
  // The failed write went to the slot after the last record written, which is
  // ahead of the software's slot when it holds records back (full_wait).
  task automatic service_halt(int slot, int phase, output bit cleared);
    int unsigned value;
    int unsigned status_value;
    int failed_slot = monitor_producer;
    int failed_phase = failed_slot >= slot ? phase : phase ^ 1;
    cleared = 0;
    reg_read(REG_STATUS, status_value);
    if (!(status_value & STATUS_CPL_HALTED)) return;
    if (latched_moved) begin
      fail($sformatf("halt: STATUS.CPL_HALTED still set %0d cycles after the completion ring was cleared and CPL_EN set, ERR_ACK written to go on",
                     cycle - cpl_on_cycle));
      reg_write(REG_ERR_ACK, 1);
      return;
    end
    halts++;
    for (int i = 0; i < 4; i++) reg_read(REG_ERR_REC0 + 4 * i, latched[i]);
    reg_read(REG_ERR_SLOT, value);
    latched_slot = int'(value & 'hFFF);
    latched_valid = 1;
    check(latched_slot == failed_slot, $sformatf("halt: ERR_SLOT %0d, expected %0d", latched_slot, failed_slot));
    check(int'(latched[0] >> 31) == failed_phase, $sformatf("halt: latched PHASE %0d, expected %0d", latched[0] >> 31,
                                                          failed_phase));
    reg_read(ring_register(RING_COMPLETION, RING_PROD), value);
    check(int'(value & 'hFFF) == failed_slot, $sformatf("halt: CPL_PROD %0d, expected %0d", value & 'hFFF, failed_slot));
    reg_read(REG_IRQ_STATUS, value);
    check((value & IRQ_STATUS_CPL_WRITE_ERR) != 0, "halt: CPL_WRITE_ERR not set");
    check(irq_err === 1'b1, "halt: o_irq_err low with CPL_WRITE_ERR enabled");
    reg_write(REG_IRQ_STATUS, IRQ_STATUS_CPL_WRITE_ERR);
    if (halt_clear == 0 || halts > 1) begin
      reg_write(REG_ERR_ACK, 1);
      return;
    end
    clear_completion_ring(halt_clear_field);
    latched_moved = 1;
    cleared = 1;
  endtask

  int extra_cpl_faults;  // record write faults armed by a directed test

  function automatic int pending_cpl_faults();
    int count = extra_cpl_faults - halts;
    foreach (jobs[i]) if (jobs[i].posted && !jobs[i].done && jobs[i].has_fault("cpl_write")) count++;
    return count;
  endfunction

  function automatic cfec_tb_job next_in_ring(int ring);
    if (ring < 0 || ring > 2 || ring_done[ring] >= ring_jobs[ring].size()) return null;
    return ring_jobs[ring][ring_done[ring]];
  endfunction

  function automatic int find_write(longint unsigned address);
    for (int i = memory.write_log.size() - 1; i >= 0; i--)
      if (memory.write_log[i].address == address && memory.write_log[i].resp == RESP_OKAY) return i;
    return -1;
  endfunction

  function automatic longint last_llr_cycle(cfec_tb_job job);
    longint result = -1;
    if (job.ring != RING_DECODE) return -1;
    if (job.src_stream) begin
      if (stream.job_end_cycle.exists(job.number)) return stream.job_end_cycle[job.number];
      return -1;
    end
    foreach (memory.read_log[i]) begin
      longint unsigned low = memory.read_log[i].address;
      longint unsigned high = low + 16 * memory.read_log[i].beats;
      longint unsigned last = job.in_addr + job.e - 1;
      if (memory.read_log[i].id == ID_RD_LLR && last >= low && last < high) result = memory.read_log[i].last_data_cycle;
    end
    return result;
  endfunction

  function automatic void check_payload(cfec_tb_job job, string name);
    int written_bytes = 0;
    if (job.expect_status == STATUS_OK && job.expect_has_payload) begin
      check(job.expect_payload.size() == job.out_bytes,
            $sformatf("%s: expect payload has %0d bytes, job needs %0d", name, job.expect_payload.size(), job.out_bytes));
      foreach (job.expect_payload[i]) begin
        byte unsigned observed = memory.peek(job.out_addr + i);
        if (!memory.was_written(job.out_addr + i))
          fail($sformatf("%s: payload byte %0d not written", name, i));
        else if (observed != job.expect_payload[i])
          fail($sformatf("%s: payload byte %0d is %02h, expected %02h", name, i, observed, job.expect_payload[i]));
      end
    end else begin
      for (int i = 0; i < job.out_bytes; i++) if (memory.was_written(job.out_addr + i)) written_bytes++;
      check(written_bytes == 0, $sformatf("%s: status %s but %0d payload bytes written", name,
                                          status_name(job.expect_status), written_bytes));
    end
    for (int i = job.out_bytes; i < ((job.out_bytes + 15) / 16) * 16 + 16; i++)
      check(!memory.was_written(job.out_addr + i), $sformatf("%s: byte %0d beyond the payload written", name, i));
  endfunction

  // An entry that is not fully written must lie under a write that was
  // answered with an error.
  function automatic bit write_failed_over(longint unsigned low, longint unsigned high);
    for (int i = first_write; i < memory.write_log.size(); i++)
      if (memory.write_log[i].resp != RESP_OKAY && memory.write_log[i].address < high &&
          memory.write_log[i].address + 16 * memory.write_log[i].beats > low)
        return 1;
    return 0;
  endfunction

  function automatic void check_blind_entries(cfec_tb_job job, string name);
    int entry_bytes = 32 * job.candidates.size();
    foreach (job.candidates[c]) begin
      cfec_tb_job candidate = job.candidates[c];
      longint unsigned entry = job.out_addr + 32 * c;
      int unsigned w0 = memory.peek_word(entry);
      int unsigned w1 = memory.peek_word(entry + 4);
      int written = 0;
      string label = $sformatf("%s candidate %0d", name, c);
      for (int i = 0; i < 32; i++) written += memory.was_written(entry + i);
      if (written != 32) begin
        check(job.expect_blind_status == STATUS_WRITE_ERR && written == 0 && write_failed_over(entry, entry + 32),
              $sformatf("%s: %0d of 32 result entry bytes written", label, written));
        continue;
      end
      check(int'(w0 & 'hFF) == candidate.expect_status,
            $sformatf("%s: STATUS %s, expected %s", label, status_name(w0 & 'hFF), status_name(candidate.expect_status)));
      if (candidate.expect_status == STATUS_OK) begin
        check(int'((w0 >> 11) & 1) == candidate.expect_rnti_hit, $sformatf("%s: RNTI_HIT %0d", label, (w0 >> 11) & 1));
        check(int'((w0 >> 8) & 7) == candidate.expect_rnti_idx, $sformatf("%s: RNTI_IDX %0d, expected %0d", label, (w0 >> 8) & 7, candidate.expect_rnti_idx));
        check(int'((w0 >> 12) & 7) == candidate.expect_path, $sformatf("%s: PATH %0d, expected %0d", label, (w0 >> 12) & 7, candidate.expect_path));
        check(int'((w0 >> 16) & 'h3FF) == candidate.expect_metric, $sformatf("%s: METRIC %0d, expected %0d", label, (w0 >> 16) & 'h3FF, candidate.expect_metric));
        check((w0 & 32'hFC00_8000) == 0, $sformatf("%s: reserved bits of word 0 set (%h)", label, w0));
        check(w1 == candidate.expect_rnti, $sformatf("%s: word 1 %h, expected RNTI %h", label, w1, candidate.expect_rnti));
        for (int i = 0; i < 24; i++) begin
          byte unsigned expected = (i < candidate.expect_payload.size()) ? candidate.expect_payload[i] : 8'h00;
          byte unsigned observed = memory.peek(entry + 8 + i);
          check(observed == expected, $sformatf("%s: payload byte %0d is %02h, expected %02h", label, i, observed, expected));
        end
      end else begin
        int nonzero = 0;
        for (int i = 1; i < 32; i++) nonzero += memory.peek(entry + i) != 0;
        check(nonzero == 0, $sformatf("%s: status %s with %0d other bytes not 0", label, status_name(w0 & 'hFF), nonzero));
      end
    end
    for (int i = entry_bytes; i < entry_bytes + 32; i++)
      check(!memory.was_written(job.out_addr + i), $sformatf("%s: byte %0d beyond the last entry written", name, i));
  endfunction

  // A blind descriptor that fails as a whole reads no table and writes no
  // entries. Otherwise every candidate has an entry.
  function automatic bit blind_whole(cfec_tb_job job);
    return job.expect_blind_status inside {STATUS_DESC_READ_ERR, STATUS_UNSUPPORTED, STATUS_PARAM_ERR};
  endfunction

  function automatic void check_blind_untouched(cfec_tb_job job, string name);
    for (int i = first_read; i < memory.read_log.size(); i++)
      if (overlaps(memory.read_log[i].address, memory.read_log[i].address + 16 * memory.read_log[i].beats,
                   job.table_addr, 16 * job.candidates.size()))
        fail($sformatf("%s: status %s but its candidate table was read", name, status_name(job.expect_blind_status)));
    for (int i = 0; i < job.out_bytes + 32; i++)
      check(!memory.was_written(job.out_addr + i), $sformatf("%s: status %s but result byte %0d written", name,
                                                             status_name(job.expect_blind_status), i));
  endfunction

  // Expected record of a descriptor: its own line for a blind search
  function automatic void blind_expectation(cfec_tb_job job, output int status, output int passed);
    status = job.expect_blind_status;
    passed = job.expect_cand_pass;
  endfunction

  function automatic int record_status(cfec_tb_job job);
    return job.ring == RING_BLIND_SEARCH ? job.expect_blind_status : job.expect_status;
  endfunction

  // A blind record carries CYCLES when any candidate reached the decoder
  function automatic bit blind_decoded(cfec_tb_job job);
    if (blind_whole(job)) return 0;
    foreach (job.candidates[c])
      if (job.candidates[c].expect_status inside {STATUS_OK, STATUS_CRC_FAIL}) return 1;
    return 0;
  endfunction

  task automatic process_record(int unsigned word[4], int slot, int phase);
    int         ring = int'((word[0] >> 28) & 3);
    int         index = int'((word[0] >> 16) & 'hFFF);
    int         tag = int'(word[0] & 'hFFFF);
    int         status = int'(word[1] & 'hFF);
    int         rnti_idx = int'((word[1] >> 8) & 7);
    int         rnti_hit = int'((word[1] >> 11) & 1);
    int         path = int'((word[1] >> 12) & 7);
    int         metric = int'((word[1] >> 16) & 'h3FF);
    int         rnti = int'(word[2] & 'hFFFF);
    int         cycles = int'(word[2] >> 16);
    int         cand_pass = int'(word[3] & 'h7F);
    int         attempt = int'((word[3] >> 8) & 'hF);
    int         expect_status;
    int         expect_pass = 0;
    int         log_index;
    string      name;
    cfec_tb_job job;

    records++;
    job = next_in_ring(ring);
    while (job != null && job.optional && tag != job.tag) begin
      $display("job %0d (ring %0d tag %0d) ended without a record, which is allowed for it", job.number, job.ring, job.tag);
      job.dropped = 1;
      dropped++;
      ring_done[ring]++;
      outstanding--;
      job = next_in_ring(ring);
    end
    if (job == null) begin
      fail($sformatf("record slot %0d: unexpected record ring=%0d index=%0d tag=%0d status=%02h", slot, ring, index, tag, status));
      return;
    end
    name = $sformatf("job %0d (ring %0d tag %0d)", job.number, job.ring, job.tag);
    ring_done[ring]++;
    job.done = 1;
    outstanding--;
    job.cycles = cycles;
    job.slot_record = slot;

    // Either outcome of a job queued across a table rewrite
    if (job.alternate != null && !job.expects(status, path, metric) && job.alternate.expects(status, path, metric))
      job.take_alternate();

    // Record fields
    expect_status = job.expect_status;
    if (ring == RING_BLIND_SEARCH) blind_expectation(job, expect_status, expect_pass);
    check(int'(word[0] >> 31) == phase, $sformatf("%s: PHASE %0d, expected %0d", name, word[0] >> 31, phase));
    check(((word[0] >> 30) & 1) == 0, $sformatf("%s: reserved bit 30 set", name));
    check(index == job.slot, $sformatf("%s: INDEX %0d, expected %0d (ring order)", name, index, job.slot));
    if (expect_status == STATUS_DESC_READ_ERR) check(tag == 0, $sformatf("%s: TAG %0d after a failed descriptor fetch, expected 0", name, tag));
    else check(tag == job.tag, $sformatf("%s: TAG %0d, expected %0d", name, tag, job.tag));
    if (ring == RING_DECODE && status == expect_status) begin
      if (status inside {STATUS_OK, STATUS_CRC_FAIL, STATUS_WRITE_ERR}) check(cycles != 0, $sformatf("%s: CYCLES 0 for a decoded job", name));
      else check(cycles == 0, $sformatf("%s: CYCLES %0d for a job that was not decoded", name, cycles));
    end
    if (ring == RING_ENCODE)
      check(rnti_hit == 0 && rnti_idx == 0 && rnti == 0 && path == 0 && metric == 0 && cycles == 0,
            $sformatf("%s: encode record with hit=%0d idx=%0d rnti=%h path=%0d metric=%0d cycles=%0d", name, rnti_hit,
                      rnti_idx, rnti, path, metric, cycles));
    if (ring == RING_BLIND_SEARCH) begin
      if (blind_decoded(job)) check(cycles != 0, $sformatf("%s: CYCLES 0 with candidates decoded", name));
      else check(cycles == 0, $sformatf("%s: CYCLES %0d with no candidate decoded", name, cycles));
      check(rnti_hit == 0 && rnti_idx == 0 && rnti == 0 && path == 0 && metric == 0,
            $sformatf("%s: blind record with result fields hit=%0d idx=%0d rnti=%h path=%0d metric=%0d", name,
                      rnti_hit, rnti_idx, rnti, path, metric));
    end
    check(status == expect_status, $sformatf("%s: STATUS %s (%02h), expected %s (%02h)", name, status_name(status),
                                             status, status_name(expect_status), expect_status));
    if (ring == RING_DECODE && status == STATUS_OK && expect_status == STATUS_OK) begin
      check(rnti_hit == job.expect_rnti_hit, $sformatf("%s: RNTI_HIT %0d, expected %0d", name, rnti_hit, job.expect_rnti_hit));
      check(rnti_idx == job.expect_rnti_idx, $sformatf("%s: RNTI_IDX %0d, expected %0d", name, rnti_idx, job.expect_rnti_idx));
      check(rnti == job.expect_rnti, $sformatf("%s: RNTI %h, expected %h", name, rnti, job.expect_rnti));
      check(path == job.expect_path, $sformatf("%s: PATH %0d, expected %0d", name, path, job.expect_path));
      check(metric == job.expect_metric, $sformatf("%s: METRIC %0d, expected %0d", name, metric, job.expect_metric));
    end
    if (status != STATUS_OK)
      check(rnti_hit == 0 && rnti_idx == 0 && rnti == 0 && path == 0 && metric == 0,
            $sformatf("%s: status %s with result fields hit=%0d idx=%0d rnti=%h path=%0d metric=%0d", name,
                      status_name(status), rnti_hit, rnti_idx, rnti, path, metric));
    if (ring == RING_BLIND_SEARCH) check(cand_pass == expect_pass, $sformatf("%s: CAND_PASS %0d, expected %0d", name, cand_pass, expect_pass));
    else check(cand_pass == 0, $sformatf("%s: CAND_PASS %0d on a non-blind job", name, cand_pass));
    check((word[3] & 32'hFFFF_F080) == 0, $sformatf("%s: reserved bits of word 3 set (%h)", name, word[3]));

    // ATTEMPT and CYCLES
    if (ring == RING_DECODE && status == expect_status && status inside {STATUS_OK, STATUS_CRC_FAIL, STATUS_WRITE_ERR})
      check(attempt == job.expect_attempt, $sformatf("%s: ATTEMPT %0d, expected %0d", name, attempt, job.expect_attempt));
    else check(attempt == 0, $sformatf("%s: ATTEMPT %0d for a job whose decision is not reported", name, attempt));
    if (job.has_record_expect && status == expect_status)
      check(cycles == job.expect_cycles, $sformatf("%s: CYCLES %0d, expected %0d", name, cycles, job.expect_cycles));

    // Memory effects
    if (ring == RING_BLIND_SEARCH && !blind_whole(job)) check_blind_entries(job, name);
    else if (ring == RING_BLIND_SEARCH) check_blind_untouched(job, name);
    else check_payload(job, name);

    // Record written after the job's payload responses
    log_index = find_write(ring_base[RING_COMPLETION] + 16 * slot);
    if (log_index < 0) begin
      fail($sformatf("%s: record seen in memory but no write in the log", name));
    end else begin
      longint record_aw = memory.write_log[log_index].request_cycle;
      job.record_cycle = memory.write_log[log_index].last_data_cycle;
      job.record_request = record_aw;
      foreach (memory.write_log[i]) begin
        longint unsigned low = memory.write_log[i].address;
        longint unsigned high = low + 16 * memory.write_log[i].beats;
        if (i != log_index && i >= first_write && low < job.out_addr + job.out_bytes && high > job.out_addr) begin
          if (memory.write_log[i].request_cycle < record_aw)
            check(memory.write_log[i].response_cycle >= 0 && memory.write_log[i].response_cycle < record_aw,
                  $sformatf("%s: record write at cycle %0d before the B response of its payload write at %h", name,
                            record_aw, low));
          else
            fail($sformatf("%s: payload write at %h after its completion record", name, low));
        end
      end
    end
    for (int i = 0; i < 16; i++)
      check(memory.was_written(ring_base[RING_COMPLETION] + 16 * slot + i), $sformatf("%s: record byte %0d not written", name, i));
    observe_record(job, word, log_index);
    if (ring == RING_BLIND_SEARCH && !blind_whole(job)) observe_entries(job);

    // Latency and decode cycles
    job.last_llr_cycle = last_llr_cycle(job);
    if (serial && latency_limit > 0 && ring == RING_DECODE && !job.queued) begin
      if (job.last_llr_cycle < 0 || status != STATUS_OK)
        fail($sformatf("%s: no latency measured (status %s)", name, status_name(status)));
      else
        check(job.record_cycle - job.last_llr_cycle <= latency_limit,
              $sformatf("%s: latency %0d cycles over the limit of %0d", name, job.record_cycle - job.last_llr_cycle,
                        latency_limit));
    end
    if (job.last_llr_cycle >= 0 && job.record_cycle >= 0) begin
      if (serial && !job.queued) latency_idle_count++;
      if (serial && job.queued) latency_queued_count++;
      $display("CFEC_LATENCY tag=%0d ring=%0d link=%0d a=%0d e=%0d source=%s idle=%0d status=%02h latency=%0d cycles=%0d",
               job.tag, job.ring, job.link, job.a, job.e, job.src_stream ? "stream" : "memory", serial && !job.queued,
               status, job.record_cycle - job.last_llr_cycle, cycles);
    end else begin
      $display("CFEC_CYCLES tag=%0d ring=%0d status=%02h cycles=%0d", job.tag, job.ring, status, cycles);
    end

    if (latched_valid && (latched_moved || slot == latched_slot)) begin
      for (int i = 0; i < 4; i++)
        check(latched[i] == word[i] || (i == 0 && latched_moved && (latched[i] ^ word[i]) == 32'h8000_0000),
              $sformatf("%s: ERR_REC%0d %h, record %h", name, i, latched[i], word[i]));
      if (latched_moved)
        check(slot == 0 && (word[0] >> 31) == 1,
              $sformatf("%s: record of the cleared ring in slot %0d with PHASE %0d, expected slot 0 and PHASE 1", name, slot,
                        word[0] >> 31));
      latched_valid = 0;
      latched_moved = 0;
    end
    if (verbose) $display("record %0d slot %0d: ring %0d index %0d tag %0d status %s cycles %0d attempt %0d", records, slot, ring, index,
                          tag, status_name(status), cycles, attempt);
  endtask

  task automatic collect_records(int total);
    if (irq_driven) collect_on_interrupt(total);
    else collect_by_polling(total);
  endtask

  // The record ring is read only after o_irq_cpl rises. CPL is cleared before
  // the ring is read, so a record written meanwhile raises it again.
  task automatic collect_on_interrupt(int total);
    int size = 1 << ring_log2[RING_COMPLETION];
    int slot = 0;
    int phase = 1;
    longint waited = 0;

    while (records + dropped < total && !abort) begin
      while (irq_cpl !== 1'b1 && !abort) begin
        @(posedge clk);
        waited++;
        if (!halt_hold && ((irq_err === 1'b1 && pending_cpl_faults() > 0) || waited % 4000 == 0)) begin
          bit cleared;
          service_halt(slot, phase, cleared);
          if (cleared) begin
            slot = 0;
            phase = 1;
            size = 1 << ring_log2[RING_COMPLETION];
          end
        end
      end
      if (abort) break;
      interrupts++;
      reg_write(REG_IRQ_STATUS, IRQ_STATUS_CPL);
      forever begin
        int unsigned word[4];
        for (int i = 0; i < 4; i++) word[i] = memory.peek_word(ring_base[RING_COMPLETION] + 16 * slot + 4 * i);
        if (int'(word[0] >> 31) != phase || records + dropped >= total) break;
        process_record(word, slot, phase);
        slot = (slot + 1) % size;
        if (slot == 0) phase ^= 1;
      end
      write_consumer(slot);
      waited = 0;
    end
  endtask

  task automatic collect_by_polling(int total);
    int size = 1 << ring_log2[RING_COMPLETION];
    int slot = 0;
    int phase = 1;
    int idle_cycles = 0;
    int moved = relocations;
    unacknowledged = 0;

    while (records + dropped < total && !abort) begin
      longint unsigned address;
      int unsigned word[4];
      if (moved != relocations) begin
        moved = relocations;
        size = 1 << ring_log2[RING_COMPLETION];
        slot = 0;
        phase = 1;
      end
      address = ring_base[RING_COMPLETION] + 16 * slot;
      for (int i = 0; i < 4; i++) word[i] = memory.peek_word(address + 4 * i);

      if (int'(word[0] >> 31) == phase && (!full_wait || unacknowledged > 0 || ring_full(slot, size, total))) begin
        bit flush;
        process_record(word, slot, phase);
        slot = (slot + 1) % size;
        if (slot == 0) phase ^= 1;
        unacknowledged++;
        idle_cycles = 0;
        if (full_wait) flush = (unacknowledged == size - 1) || (records + dropped == total);
        else flush = (unacknowledged >= drain_batch) || (records + dropped == total);
        if (flush) begin
          if (full_wait && unacknowledged == size - 1) full_seen++;
          if (full_wait) repeat (full_hold) @(posedge clk);
          repeat ($urandom_range(8, 0)) @(posedge clk);
          write_consumer(slot);
          unacknowledged = 0;
        end
      end else begin
        @(posedge clk);
        idle_cycles++;
        if (unacknowledged > 0 && idle_cycles > 30 && !full_wait) begin
          write_consumer(slot);
          unacknowledged = 0;
        end
        if (!halt_hold && ((irq_err === 1'b1 && pending_cpl_faults() > 0) || idle_cycles % 4000 == 0)) begin
          bit cleared;
          service_halt(slot, phase, cleared);
          if (cleared) begin
            slot = 0;
            phase = 1;
            size = 1 << ring_log2[RING_COMPLETION];
            unacknowledged = 0;
          end
        end
      end
    end
  endtask

  // With full_wait, records are taken only once the ring holds size - 1 of
  // them, every remaining job has finished, or every posted job has its record
  // there. The last case comes up when a decode job waits to be posted until
  // the record of the encode job whose codeword it carries has been read.
  function automatic bit ring_full(int slot, int size, int total);
    int present = 0;
    for (int k = 0; k < size - 1; k++) begin
      int s = (slot + k) % size;
      int unsigned w0 = memory.peek_word(ring_base[RING_COMPLETION] + 16 * s);
      int lap_phase = ((records - cpl_origin + k) / size) % 2 == 0 ? 1 : 0;
      if (int'(w0 >> 31) == lap_phase) present++;
      else break;
    end
    return (present == size - 1) || (records + dropped + present == total) || (present > 0 && present == outstanding);
  endfunction

  // ---------------------------------------------------------------------------
  // COVER OBSERVATIONS
  // ---------------------------------------------------------------------------
  // Records and result entries go out one a cycle, because software may read
  // several in one time step
  cover_seen_t cover_queue[$];
  cover_seen_t cover_seen;
  logic        cover_valid = 1'b0;
  int          held_records[3];  // per ring

  always @(posedge clk) begin
    cover_valid <= cover_queue.size() > 0;
    if (cover_queue.size() > 0) cover_seen <= cover_queue.pop_front();
  end

  function automatic bit is_record_write(int index);
    longint unsigned low = ring_base[RING_COMPLETION];
    longint unsigned high = low + (16 << ring_log2[RING_COMPLETION]);
    return memory.write_log[index].address >= low && memory.write_log[index].address < high &&
        memory.write_log[index].resp == RESP_OKAY;
  endfunction

  // The completion ring is full at a cycle when the records written by then
  // reach the slot before CPL_CONS. A record counts as held when the ring was
  // full at some cycle between the last B response of its job's writes and its
  // own AW. Jobs that write nothing cannot be told apart and count as not held.
  function automatic bit record_held(cfec_tb_job job, int record_index);
    int size = 1 << ring_log2[RING_COMPLETION];
    longint record_aw = memory.write_log[record_index].request_cycle;
    longint ready = -1;
    int written = 0;

    for (int i = first_write; i < record_index; i++)
      if (overlaps(memory.write_log[i].address, memory.write_log[i].address + 16 * memory.write_log[i].beats,
                   job.out_addr, job.out_bytes) && memory.write_log[i].response_cycle > ready)
        ready = memory.write_log[i].response_cycle;
    if (ready < 0 || ready >= record_aw) return 0;

    for (int i = first_write; i < record_index; i++)
      if (is_record_write(i) && memory.write_log[i].request_cycle <= ready) written++;
    if ((written + 1) % size == consumer_at(ready + 1)) return 1;
    for (int i = first_write; i < record_index; i++) begin
      if (!is_record_write(i) || memory.write_log[i].request_cycle <= ready) continue;
      written++;
      if ((written + 1) % size == consumer_at(memory.write_log[i].request_cycle + 1)) return 1;
    end
    return 0;
  endfunction

  function automatic cover_seen_t stimulus_seen(cfec_tb_job job);
    cover_seen_t seen = '0;
    seen.ring = 2'(job.ring);
    seen.link = job.ring == RING_BLIND_SEARCH ? 1'b0 : 1'(job.link);
    seen.stream = job.ring == RING_DECODE && job.src_stream;
    seen.a = 11'(job.a);
    seen.e = 14'(job.e);
    seen.sent_known = job.sent_rnti >= 0;
    seen.sent_rnti = 16'(job.sent_rnti);
    seen.block_fail = job.block_fail >= 0 ? 2'(job.block_fail) : 2'b00;
    seen.code_known = job.code_n > 0;
    seen.log2n = job.code_n > 0 ? 4'($clog2(job.code_n)) : 4'd0;
    seen.mode = 2'(job.code_mode);
    return seen;
  endfunction

  function automatic void observe_record(cfec_tb_job job, int unsigned word[4], int record_index);
    cover_seen_t seen = stimulus_seen(job);
    seen.status = word[1][7:0];
    seen.rnti_hit = word[1][11];
    seen.rnti = word[2][15:0];
    seen.held = record_index >= 0 && record_held(job, record_index);
    if (seen.held) held_records[job.ring]++;
    seen.later_lap = records > (1 << ring_log2[RING_COMPLETION]);
    seen.first_status = 8'hFF;
    if (job.ring == RING_BLIND_SEARCH) begin
      seen.count = job.has_fault("count") ? 8'(job.fault_value("count")) : 8'(job.candidates.size());
      if (memory.was_written(job.out_addr)) seen.first_status = memory.peek(job.out_addr);
    end
    cover_queue.push_back(seen);
  endfunction

  function automatic void observe_entries(cfec_tb_job job);
    foreach (job.candidates[c]) begin
      longint unsigned entry = job.out_addr + 32 * c;
      int unsigned w0 = memory.peek_word(entry);
      cover_seen_t seen = stimulus_seen(job.candidates[c]);
      if (!memory.was_written(entry)) continue;
      seen.entry = 1'b1;
      seen.ring = 2'(RING_BLIND_SEARCH);
      seen.status = w0[7:0];
      seen.rnti_hit = w0[11];
      seen.rnti = 16'(memory.peek_word(entry + 4));
      cover_queue.push_back(seen);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // COMPLETION RING MONITOR
  // ---------------------------------------------------------------------------
  // Every record write must land in the next slot and never in a slot that
  // software has not yet consumed.
  bit monitor_enable;
  int monitor_index;
  int monitor_producer;
  int monitor_written;

  always @(posedge clk) begin
    if (monitor_enable && rst_n) begin
      automatic longint unsigned low = ring_base[RING_COMPLETION];
      automatic longint unsigned high = low + (16 << ring_log2[RING_COMPLETION]);
      automatic int size = 1 << ring_log2[RING_COMPLETION];
      while (monitor_index < memory.write_log.size() && memory.write_log[monitor_index].last_data_cycle >= 0) begin
        automatic longint unsigned address = memory.write_log[monitor_index].address;
        if (address >= low && address < high) begin
          automatic int slot = int'((address - low) / 16);
          automatic int consumed = consumer_at(memory.write_log[monitor_index].request_cycle);
          check(address[3:0] == 0 && memory.write_log[monitor_index].beats == 1,
                $sformatf("record write at %h of %0d beats", address, memory.write_log[monitor_index].beats));
          check(slot == monitor_producer, $sformatf("record written to slot %0d, next slot is %0d", slot, monitor_producer));
          check((monitor_producer + 1) % size != consumed,
                $sformatf("record written to slot %0d while the ring is full (CPL_CONS %0d)", slot, consumed));
          if (memory.write_log[monitor_index].resp == RESP_OKAY) begin
            monitor_producer = (monitor_producer + 1) % size;
            monitor_written++;
          end
        end
        monitor_index++;
      end
    end
  end

  // CPL_EN off, a new base or size, zeroed ring memory, CPL_EN on
  task automatic clear_completion_ring(int field_written);
    int unsigned control;
    reg_read(REG_CTRL, control);
    reg_write(REG_CTRL, control & ~CTRL_CPL_EN);
    cpl_off_cycle = axil.last_write_cycle > axil.last_aw_cycle ? axil.last_write_cycle : axil.last_aw_cycle;
    retired_base[RING_COMPLETION].push_back(ring_base[RING_COMPLETION]);
    retired_bytes[RING_COMPLETION].push_back(16 << ring_log2[RING_COMPLETION]);
    if (field_written == 2) begin
      ring_log2[RING_COMPLETION] = ring_log2[RING_COMPLETION] == 2 ? 3 : 2;
      reg_write(ring_register(RING_COMPLETION, RING_SIZE), ring_log2[RING_COMPLETION]);
    end else begin
      ring_base[RING_COMPLETION] ^= 40'h00_0040_0000;
      if (field_written == 0) ring_base[RING_COMPLETION] += 40'h03_0000_0000;
      reg_write(ring_register(RING_COMPLETION, RING_BASE_LO), int'(ring_base[RING_COMPLETION]) & 32'hFFFF_FFF0);
      if (field_written == 0)
        reg_write(ring_register(RING_COMPLETION, RING_BASE_HI), int'(ring_base[RING_COMPLETION] >> 32) & 32'hFF);
    end
    consumer_cycle.push_back(axil.last_write_cycle);
    consumer_value.push_back(0);
    reg_expect(ring_register(RING_COMPLETION, RING_PROD), 32'hFFF, 0, "CPL_PROD after the completion ring was cleared");
    reg_expect(ring_register(RING_COMPLETION, RING_CONS), 32'hFFF, 0, "CPL_CONS after the completion ring was cleared");
    memory.clear_range(ring_base[RING_COMPLETION], 16 << ring_log2[RING_COMPLETION]);
    monitor_producer = 0;
    cpl_origin = records;
    records_base = records;
    reg_read(REG_STATUS, halted_status);
    if (halt_clear == 2) reg_write(REG_ERR_ACK, 1);
    repeat ($urandom_range(200, 20)) @(posedge clk);
    reg_write(REG_CTRL, control | CTRL_CPL_EN);
    cpl_on_cycle = axil.last_aw_cycle < axil.last_write_cycle ? axil.last_aw_cycle : axil.last_write_cycle;
    $display("completion ring cleared through %s at cycle %0d, CPL_EN set at %0d, STATUS %h in between, %0d records before",
             field_written == 2 ? "CPL_SIZE" : field_written == 1 ? "CPL_BASE_LO" : "CPL_BASE_LO and CPL_BASE_HI",
             cpl_off_cycle, cpl_on_cycle, halted_status, records);
  endtask

  // ---------------------------------------------------------------------------
  // PROGRESS WATCHDOG
  // ---------------------------------------------------------------------------
  // No record for stall_limit cycles with jobs still outstanding
  longint last_progress;
  int     progress_records;

  always @(posedge clk) begin
    if (!monitor_enable || abort || records != progress_records || records >= jobs.size()) begin
      last_progress <= cycle;
      progress_records <= records;
    end else if (stall_limit > 0 && cycle - last_progress > stall_limit) begin
      $error("watchdog: no record for %0d cycles, %0d of %0d records collected", stall_limit, records, jobs.size());
      foreach (jobs[i])
        if (jobs[i].posted && !jobs[i].done)
          $display("watchdog: job %0d (ring %0d tag %0d slot %0d) posted at cycle %0d has no record", i, jobs[i].ring,
                   jobs[i].tag, jobs[i].slot, jobs[i].doorbell_cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // CASE RUN
  // ---------------------------------------------------------------------------
  task automatic reset_software();
    records = 0;
    interrupts = 0;
    posted_total = 0;
    records_base = 0;
    ring_posted_base = '{0, 0, 0};
    unacknowledged = 0;
    halts = 0;
    outstanding = 0;
    latched_valid = 0;
    latched_moved = 0;
    cpl_origin = 0;
    dropped = 0;
    cpl_off_cycle = -1;
    cpl_on_cycle = -1;
    for (int r = 0; r < 4; r++) begin
      retired_base[r].delete();
      retired_bytes[r].delete();
    end
    ring_done = '{0, 0, 0};
    held_records = '{0, 0, 0};
    consumer_cycle.delete();
    consumer_value.delete();
    monitor_index = memory.write_log.size();
    monitor_producer = 0;
    monitor_written = 0;
    memory.clear_errors();
    memory.triggers_fired = 0;
    latency_idle_count = 0;
    latency_queued_count = 0;
    foreach (jobs[i]) begin
      jobs[i].posted = 0;
      jobs[i].queued = 0;
      jobs[i].done = 0;
      jobs[i].dropped = 0;
      jobs[i].descriptor_bytes_read = 0;
    end
  endtask

  task automatic start_case();
    reset_software();
    first_read = memory.read_log.size();
    first_write = memory.write_log.size();
    layout();
    setup_rings();
    monitor_enable = 1;
  endtask

  task automatic run_software();
    fork
      post_jobs();
      collect_records(jobs.size());
    join
  endtask

  // Writes of this case since the latest reset whose B response has not been taken
  function automatic int writes_unanswered();
    int count = 0;
    for (int i = first_write; i < memory.write_log.size(); i++)
      if (memory.write_log[i].request_cycle >= release_cycle && memory.write_log[i].response_cycle < 0) count++;
    return count;
  endfunction

  task automatic finish_case();
    int unsigned value;
    int expect_crc_fail = 0;
    int expect_errors = 0;
    int expect_job_err = 0;
    int expect_retries = 0;
    int expect_retry_ok = 0;
    bit retry_case = 0;
    int cpl_faults = 0;

    // Nothing more arrives
    repeat (300) @(posedge clk);

    // A record counts once its B response is back, and the memory can hold a response for up to
    // latency_max cycles, so the counters are read only after every write of the case is answered.
    begin
      int waited = 0;
      int unanswered = writes_unanswered();
      while (unanswered > 0 && waited < 4 * memory.latency_max + 2000) begin
        @(posedge clk);
        waited++;
        unanswered = writes_unanswered();
      end
      check(unanswered == 0, $sformatf("%0d writes without a B response %0d cycles after the last record", unanswered,
                                       waited + 300));
    end
    check(memory.peek_word(ring_base[RING_COMPLETION] + 16 * ((records - cpl_origin) % (1 << ring_log2[RING_COMPLETION]))) >> 31
              != (((records - cpl_origin) / (1 << ring_log2[RING_COMPLETION])) % 2 == 0 ? 1 : 0),
          "a record beyond the last job was written");
    check(monitor_written == records, $sformatf("%0d record writes for %0d records", monitor_written, records));

    foreach (jobs[i]) begin
      int status = record_status(jobs[i]);
      check(jobs[i].done || jobs[i].dropped, $sformatf("job %0d (ring %0d tag %0d) never completed", i, jobs[i].ring, jobs[i].tag));
      if (jobs[i].retries != 0) retry_case = 1;
      if (!jobs[i].done) continue;
      if (status == STATUS_CRC_FAIL) expect_crc_fail++;
      else if (status != STATUS_OK) expect_errors++;
      if (jobs[i].has_fault("cpl_write")) cpl_faults++;
      expect_retries += jobs[i].expect_retries_run;
      if (jobs[i].ring == RING_DECODE && status == STATUS_OK && jobs[i].expect_attempt > 0) expect_retry_ok++;
    end
    check(halts == cpl_faults + extra_cpl_faults,
          $sformatf("%0d completion-ring halts for %0d record write faults", halts, cpl_faults + extra_cpl_faults));

    check(memory.triggers.size() == 0, $sformatf("%0d armed bus faults never hit", memory.triggers.size()));
    check_bus_use(first_read, first_write);

    // Counters and indices
    reg_expect(REG_STAT_JOBS, 32'hFFFF_FFFF, records, "STAT_JOBS");
    reg_expect(REG_STAT_CRC_FAIL, 32'hFFFF_FFFF, expect_crc_fail, "STAT_CRC_FAIL");
    reg_expect(REG_STAT_ERRORS, 32'hFFFF_FFFF, expect_errors, "STAT_ERRORS");
    // The retry counters are read only in a case with retries, so that every other case keeps its
    // bus traffic and cycle counts.
    if (retry_case) begin
      reg_expect(REG_STAT_RETRIES, 32'hFFFF_FFFF, expect_retries, "STAT_RETRIES");
      reg_expect(REG_STAT_RETRY_OK, 32'hFFFF_FFFF, expect_retry_ok, "STAT_RETRY_OK");
    end
    reg_expect(ring_register(RING_COMPLETION, RING_PROD), 32'hFFF, (records - cpl_origin) % (1 << ring_log2[RING_COMPLETION]),
               "CPL_PROD");
    for (int r = 0; r < 3; r++)
      reg_expect(ring_register(r, RING_CONS), 32'hFFF, cons_expect[r] >= 0 ? cons_expect[r] : (ring_jobs[r].size() - ring_posted_base[r]) % (1 << ring_log2[r]),
                 $sformatf("CONS of ring %0d", r));
    reg_expect(REG_STATUS, STATUS_CPL_HALTED, 0, "STATUS.CPL_HALTED");

    // Interrupt state
    reg_read(REG_IRQ_STATUS, value);
    if (!irq_driven) check((value & IRQ_STATUS_CPL) != 0 || records == 0, "IRQ_STATUS.CPL clear after records with COAL_COUNT 1");
    check(((value & IRQ_STATUS_JOB_ERR) != 0) == (expect_errors > 0),
          $sformatf("IRQ_STATUS.JOB_ERR %0d with %0d error completions", (value >> 3) & 1, expect_errors));
    check((value & IRQ_STATUS_CPL_WRITE_ERR) == 0, "IRQ_STATUS.CPL_WRITE_ERR still set after it was cleared");
    begin
      int unsigned drops;
      reg_read(REG_STAT_STREAM_DROP, drops);
      check(((value & IRQ_STATUS_STREAM_DROP) != 0) == (drops != 0),
            $sformatf("IRQ_STATUS.STREAM_DROP %0d with STAT_STREAM_DROP %0d", (value >> 2) & 1, drops));
    end
    check(irq_err === |(value[3:1]), $sformatf("o_irq_err %b with IRQ_STATUS %h, all enabled", irq_err, value));
    check(irq_cpl === value[0], $sformatf("o_irq_cpl %b with IRQ_STATUS %h, all enabled", irq_cpl, value));
  endtask

  // ---------------------------------------------------------------------------
  // BUS USE
  // ---------------------------------------------------------------------------
  // Every read and write must belong to a region the bench laid out, with the
  // client's ID, and every posted descriptor is read exactly once, never
  // before its doorbell.
  function automatic bit overlaps(longint unsigned low, longint unsigned high, longint unsigned region,
                                  int bytes);
    return low < region + bytes && high > region;
  endfunction

  // The ring's present region, or one it was moved away from
  function automatic bit in_ring(int r, longint unsigned low, longint unsigned high);
    int entry_bytes = r == RING_COMPLETION ? 16 : 32;
    if (overlaps(low, high, ring_base[r], entry_bytes << ring_log2[r])) return 1;
    for (int k = 0; k < retired_base[r].size(); k++) if (overlaps(low, high, retired_base[r][k], retired_bytes[r][k])) return 1;
    return 0;
  endfunction

  function automatic void check_bus_use(int read_start, int write_start);
    for (int i = read_start; i < memory.read_log.size(); i++) begin
      longint unsigned low = memory.read_log[i].address;
      longint unsigned high = low + 16 * memory.read_log[i].beats;
      int id = memory.read_log[i].id;
      bit known = 0;
      for (int r = 0; r < 3; r++) begin
        if (in_ring(r, low, high)) begin
          known = 1;
          check(id == ID_RD_DESC, $sformatf("descriptor read at %h with ID %0d", low, id));
          for (longint unsigned address = low; address < high; address += 16) begin
            cfec_tb_job owner = null;
            if (!in_ring(r, address, address + 16)) continue;
            for (int k = 0; k < ring_jobs[r].size(); k++)
              if (ring_jobs[r][k].posted && address >= ring_jobs[r][k].desc_addr && address < ring_jobs[r][k].desc_addr + 32 &&
                  ring_jobs[r][k].doorbell_cycle < memory.read_log[i].request_cycle)
                owner = ring_jobs[r][k];
            if (owner == null) fail($sformatf("ring %0d descriptor at %h read at cycle %0d before its doorbell", r, address,
                                             memory.read_log[i].request_cycle));
            else owner.descriptor_bytes_read += 16;
          end
        end
      end
      foreach (jobs[j]) begin
        cfec_tb_job job = jobs[j];
        if (job.ring == RING_DECODE && !job.src_stream && overlaps(low, high, job.in_addr, job.e)) begin
          known = 1;
          check(id == ID_RD_LLR, $sformatf("LLR read at %h with ID %0d", low, id));
        end
        if (job.ring == RING_ENCODE && overlaps(low, high, job.in_addr, ceil_div(job.a, 8))) begin
          known = 1;
          check(id == ID_RD_PAYLOAD, $sformatf("encoder payload read at %h with ID %0d", low, id));
        end
        if (job.ring == RING_BLIND_SEARCH) begin
          if (overlaps(low, high, job.table_addr, 16 * job.candidates.size())) begin
            known = 1;
            check(id == ID_RD_TABLE, $sformatf("candidate table read at %h with ID %0d", low, id));
          end
          foreach (job.candidates[c])
            if (overlaps(low, high, job.candidates[c].in_addr, job.candidates[c].e)) begin
              known = 1;
              check(id == ID_RD_LLR, $sformatf("candidate LLR read at %h with ID %0d", low, id));
              check(job.candidates[c].expect_status != STATUS_TABLE_ERR,
                    $sformatf("job %0d candidate %0d: LLRs read after its table entry failed", j, c));
            end
        end
      end
      check(known, $sformatf("read of %0d beats at %h outside every buffer", memory.read_log[i].beats, low));
    end

    foreach (jobs[j])
      if (jobs[j].posted && jobs[j].dropped)
        check(jobs[j].descriptor_bytes_read <= 32, $sformatf("descriptor of job %0d (ring %0d slot %0d): %0d bytes read, at most 32 expected",
                                                            j, jobs[j].ring, jobs[j].slot, jobs[j].descriptor_bytes_read));
      else if (jobs[j].posted)
        check(jobs[j].descriptor_bytes_read == 32, $sformatf("descriptor of job %0d (ring %0d slot %0d): %0d bytes read, 32 expected",
                                                            j, jobs[j].ring, jobs[j].slot, jobs[j].descriptor_bytes_read));

    for (int i = write_start; i < memory.write_log.size(); i++) begin
      longint unsigned low = memory.write_log[i].address;
      longint unsigned high = low + 16 * memory.write_log[i].beats;
      int id = memory.write_log[i].id;
      bit known = 0;
      if (in_ring(RING_COMPLETION, low, high)) begin
        known = 1;
        check(id == ID_WR_JOB, $sformatf("record write at %h with ID %0d", low, id));
      end
      foreach (jobs[j])
        if (overlaps(low, high, jobs[j].out_addr, jobs[j].out_bytes)) begin
          known = 1;
          check(id == (jobs[j].ring == RING_ENCODE ? ID_WR_ENC : ID_WR_JOB), $sformatf("payload write at %h with ID %0d", low, id));
        end
      check(known, $sformatf("write of %0d beats at %h outside every buffer", memory.write_log[i].beats, low));
    end
  endfunction

  task automatic run_case();
    start_case();
    run_software();
    finish_case();
  endtask

  // ---------------------------------------------------------------------------
  // CONTROL OUTPUTS
  // ---------------------------------------------------------------------------
  localparam int CONTROL_OUTPUTS = 14;

  bit  wlast_idle_known;  // o_axi_wlast must also be known while WVALID is low
  wire wlast_checked = wlast_idle_known || axi_wvalid !== 1'b0;

  // Outputs that must be known in every cycle out of reset
  wire [0:CONTROL_OUTPUTS-1] control_outputs = {
    axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, axi_awvalid, axi_wvalid,
    wlast_checked ? axi_wlast : 1'b0, axi_bready, axi_arvalid, axi_rready, llr_tready, irq_cpl, irq_err
  };
  string control_names[CONTROL_OUTPUTS] = '{
      "o_axil_awready", "o_axil_wready", "o_axil_bvalid", "o_axil_arready", "o_axil_rvalid",
      "o_axi_awvalid", "o_axi_wvalid", "o_axi_wlast", "o_axi_bready", "o_axi_arvalid",
      "o_axi_rready", "o_llr_tready", "o_irq_cpl", "o_irq_err"
  };
  longint checked_cycles;  // cycles out of reset
  int     unknown_cycles;
  int     unknown_count[CONTROL_OUTPUTS];  // cycles out of reset with each output unknown

  function automatic string unknown_outputs(logic [0:CONTROL_OUTPUTS-1] value);
    string names = "";
    for (int i = 0; i < CONTROL_OUTPUTS; i++) if ($isunknown(value[i])) names = {names, " ", control_names[i]};
    return names;
  endfunction

  function automatic string unknown_summary();
    string text = "";
    for (int i = 0; i < CONTROL_OUTPUTS; i++)
      if (unknown_count[i] > 0) text = {text, $sformatf(" %s %0d", control_names[i], unknown_count[i])};
    return text == "" ? " none" : text;
  endfunction

  // The first ten cycles with an unknown output are reported one by one
  function automatic void report_unknown(logic [0:CONTROL_OUTPUTS-1] value, longint at_cycle);
    unknown_cycles++;
    for (int i = 0; i < CONTROL_OUTPUTS; i++) if ($isunknown(value[i])) unknown_count[i]++;
    if (unknown_cycles <= 10) fail($sformatf("unknown control output at cycle %0d:%s", at_cycle, unknown_outputs(value)));
    else errors++;
  endfunction

  always @(posedge clk) if (rst_n) checked_cycles++;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  wire dut_handshake_outputs = axil_awready | axil_wready | axil_bvalid | axil_arready | axil_rvalid |
      axi_awvalid | axi_wvalid | axi_bready | axi_arvalid | axi_rready | llr_tready;

  // Strict reading of the reset rule: the outputs must already be low in the
  // first cycle in which i_rst_n is low.
  reset_quiet :
  assert property (@(posedge clk) (cycle > 1) && (!rst_n || !rst_previous) |-> !dut_handshake_outputs)
  else fail("reset: a ready or valid output is high during reset or in the first cycle after it");

  read_ready_high :
  assert property (@(posedge clk) rst_n && rst_previous |-> axi_rready && axi_bready)
  else fail("axi: RREADY or BREADY low out of reset");

  // Checked in every cycle out of reset, the first one included
  outputs_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(control_outputs))
  else report_unknown($sampled(control_outputs), $sampled(cycle));

  axil_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axil_bvalid && !axil_bready |=> axil_bvalid && $stable(axil_bresp))
  else fail("axil: B response dropped or changed while stalled");

  axil_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axil_rvalid && !axil_rready |=> axil_rvalid && $stable({axil_rdata, axil_rresp}))
  else fail("axil: R response dropped or changed while stalled");

  axi_r_id_legal :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> axi_arid <= ID_RD_PAYLOAD)
  else fail($sformatf("axi: read ID %0d has no client", axi_arid));

  axi_w_id_legal :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> axi_awid <= ID_WR_ENC)
  else fail($sformatf("axi: write ID %0d has no client", axi_awid));

endmodule
