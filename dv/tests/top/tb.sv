module tb
  import cfec_pkg::*;
  import cfec_tb_pkg::*;
#(
    parameter int unsigned L       = 8,
    parameter bit          ENCODER = 1'b1,
    parameter bit          TAIL    = 1'b1
);

  cfec_tb_harness #(
      .L      (L),
      .ENCODER(ENCODER),
      .TAIL   (TAIL)
  ) harness ();

  import "DPI-C" context function void cfec_sw_start(input int l, input int encoder, input int tail, input int which);
  import "DPI-C" context function int cfec_sw_step(input int read_data, input int resp,
                                                   output int op, output int offset, output int data);
  import "DPI-C" context function int cfec_sw_failures();

  string test_name = "case";
  string case_path;

  // Case run of the test
  int case_passes = 1;
  bit software_beside;  // a branch of the test runs beside the software
  bit case_finished = 1;  // finish_case checks the run
  bit software_done;
  bit test_ended;  // the setup found errors, so the case is not run
  bit encode_pages;  // every encode job writes from the start of a 4 KB page

  // Second case file
  string       alternate_path;
  cfec_tb_job  alternates[$];
  int          alternate_offset[$];
  int unsigned alternate_value[$];
  int          rewrite_after = -1;

  localparam int TAIL_WORDS = TAIL_S_WORDS + 1;

  function automatic void fail(string message);
    harness.fail(message);
  endfunction

  function automatic void check(bit condition, string message);
    harness.check(condition, message);
  endfunction

  // ---------------------------------------------------------------------------
  // REGISTER TABLE
  // ---------------------------------------------------------------------------
  typedef struct {
    int          offset;
    int unsigned mask;  // writable bits, 0 for read-only
    int unsigned reset;
    int unsigned reset_mask;  // bits whose reset value the specification fixes
    string       name;
  } register_t;

  register_t registers[$];

  // The retry counters have a table of their own, which the retry tests read. The register and
  // reset tests read only the table above, to keep their bus traffic.
  register_t retry_registers[$];

  function automatic register_t register_entry(int offset, int unsigned mask, int unsigned reset,
                                               int unsigned reset_mask, string name);
    register_t entry;
    entry.offset = offset;
    entry.mask = mask;
    entry.reset = reset;
    entry.reset_mask = reset_mask;
    entry.name = name;
    return entry;
  endfunction

  function automatic void add_register(int offset, int unsigned mask, int unsigned reset,
                                       int unsigned reset_mask, string name);
    registers.push_back(register_entry(offset, mask, reset, reset_mask, name));
  endfunction

  function automatic void build_register_table();
    int unsigned cap_mask = 32'hFFFF_FFFF;
    int unsigned cap_value = 32'h33 | CAP_RETRY | (int'(ENCODER) << 2) | (int'(TAIL) << 3) | (L << 8) | (10 << 12) | (12 << 16);
    string ring_names[4] = '{"DEC", "BLIND", "ENC", "CPL"};
    registers.delete();
    add_register(REG_ID, 0, 32'hCFEC_0101, 32'hFFFF_FFFF, "ID");
    add_register(REG_CAP, 0, cap_value, cap_mask, "CAP");
    add_register(REG_CTRL, 32'hF, 0, 32'hFFFF_FFFF, "CTRL");
    add_register(REG_STATUS, 0, 0, 32'hFFFF_FFF7, "STATUS");
    add_register(REG_LLR_SCALE, 32'hFFF, 1, 32'hFFFF_FFFF, "LLR_SCALE");
    add_register(REG_STREAM_TIMEOUT, 32'hFFFF_FFFF, 0, 32'hFFFF_FFFF, "STREAM_TIMEOUT");
    add_register(REG_IRQ_STATUS, 0, 0, 32'hFFFF_FFFF, "IRQ_STATUS");
    add_register(REG_IRQ_ENABLE, 32'hF, 0, 32'hFFFF_FFFF, "IRQ_ENABLE");
    add_register(REG_COAL_COUNT, 32'hFF, 1, 32'hFFFF_FFFF, "COAL_COUNT");
    add_register(REG_COAL_TIMER, 32'hFFFF, 0, 32'hFFFF_FFFF, "COAL_TIMER");
    for (int i = 0; i < 4; i++) add_register(REG_ERR_REC0 + 4 * i, 0, 0, 32'hFFFF_FFFF, $sformatf("ERR_REC%0d", i));
    add_register(REG_ERR_SLOT, 0, 0, 32'hFFFF_FFFF, "ERR_SLOT");
    add_register(REG_STAT_JOBS, 0, 0, 32'hFFFF_FFFF, "STAT_JOBS");
    add_register(REG_STAT_CRC_FAIL, 0, 0, 32'hFFFF_FFFF, "STAT_CRC_FAIL");
    add_register(REG_STAT_STREAM_DROP, 0, 0, 32'hFFFF_FFFF, "STAT_STREAM_DROP");
    add_register(REG_STAT_ERRORS, 0, 0, 32'hFFFF_FFFF, "STAT_ERRORS");
    for (int r = 0; r < 4; r++) begin
      add_register(ring_register(r, RING_BASE_LO), 32'hFFFF_FFF0, 0, 32'hFFFF_FFFF, {ring_names[r], "_BASE_LO"});
      add_register(ring_register(r, RING_BASE_HI), 32'hFF, 0, 32'hFFFF_FFFF, {ring_names[r], "_BASE_HI"});
      add_register(ring_register(r, RING_SIZE), 32'hF, 0, 32'hFFFF_FFFF, {ring_names[r], "_SIZE"});
      add_register(ring_register(r, RING_PROD), r == RING_COMPLETION ? 0 : 32'hFFF, 0, 32'hFFFF_FFFF, {ring_names[r], "_PROD"});
      add_register(ring_register(r, RING_CONS), r == RING_COMPLETION ? 32'hFFF : 0, 0, 32'hFFFF_FFFF, {ring_names[r], "_CONS"});
    end
    for (int i = 0; i < 8; i++) add_register(REG_RNTI0 + 4 * i, 32'h1_FFFF, 0, 32'hFFFF_FFFF, $sformatf("RNTI%0d", i));
    for (int i = 0; i < 16; i++) begin
      add_register(REG_TAIL_T0 + REG_TAIL_STRIDE * i, 32'hF7FF, 0, 32'hFFFF_FFFF, $sformatf("TAIL_T%0d", i));
      for (int word = 0; word < TAIL_S_WORDS; word++)
        add_register(REG_TAIL_T0 + REG_TAIL_STRIDE * i + 4 * (word + 1), 32'h83FF_83FF, 0, 32'hFFFF_FFFF,
                     $sformatf("TAIL_S%0d%0d_%0d", 2 * word, 2 * word + 1, i));
    end

    retry_registers.delete();
    retry_registers.push_back(register_entry(REG_STAT_RETRIES, 0, 0, 32'hFFFF_FFFF, "STAT_RETRIES"));
    retry_registers.push_back(register_entry(REG_STAT_RETRY_OK, 0, 0, 32'hFFFF_FFFF, "STAT_RETRY_OK"));
  endfunction

  function automatic int tail_offset(int entry, int word);
    return REG_TAIL_T0 + REG_TAIL_STRIDE * entry + 4 * word;
  endfunction

  function automatic bit is_mapped(int offset);
    if (offset == REG_ERR_ACK) return 1;
    foreach (registers[i]) if (registers[i].offset == offset) return 1;
    return 0;
  endfunction

  function automatic bit is_retry_register(int offset);
    foreach (retry_registers[i]) if (retry_registers[i].offset == offset) return 1;
    return 0;
  endfunction

  task automatic check_reset_values(string when);
    foreach (registers[i])
      harness.reg_expect(registers[i].offset, registers[i].reset_mask, registers[i].reset,
                         {registers[i].name, " reset value ", when});
  endtask

  task automatic check_retry_reset_values(string when);
    foreach (retry_registers[i])
      harness.reg_expect(retry_registers[i].offset, retry_registers[i].reset_mask, retry_registers[i].reset,
                         {retry_registers[i].name, " reset value ", when});
  endtask

  function automatic bit case_has_retries();
    foreach (harness.jobs[i]) if (harness.jobs[i].retries != 0) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // TEST: REGISTERS
  // ---------------------------------------------------------------------------
  task automatic test_registers();
    int unsigned value;
    logic [1:0] resp;
    int unmapped[$];

    check_reset_values("after reset");

    // Read-write fields
    foreach (registers[i]) begin
      if (registers[i].mask == 0 || registers[i].offset == REG_CTRL) continue;
      if (registers[i].offset[3:0] == 4'h8 && registers[i].offset >= 'h100 && registers[i].offset < 'h180) begin
        harness.reg_write(registers[i].offset, 32'hFFFF_FFFF);
        harness.reg_expect(registers[i].offset, 32'hFFFF_FFFF, 12, {registers[i].name, " saturates at 12"});
        harness.reg_write(registers[i].offset, 7);
        harness.reg_expect(registers[i].offset, 32'hFFFF_FFFF, 7, registers[i].name);
        continue;
      end
      harness.reg_write(registers[i].offset, 32'hFFFF_FFFF);
      harness.reg_expect(registers[i].offset, 32'hFFFF_FFFF, registers[i].mask, {registers[i].name, " all ones"});
      harness.reg_write(registers[i].offset, 32'hA5C3_5A3C);
      harness.reg_expect(registers[i].offset, 32'hFFFF_FFFF, 32'hA5C3_5A3C & registers[i].mask, {registers[i].name, " pattern"});
    end

    // Byte strobes
    harness.reg_write(REG_STREAM_TIMEOUT, 32'h1122_3344);
    harness.axil.write_strobe(REG_STREAM_TIMEOUT, 32'hAABB_CCDD, 4'b0101, resp);
    harness.reg_expect(REG_STREAM_TIMEOUT, 32'hFFFF_FFFF, 32'h11BB_33DD, "STREAM_TIMEOUT after strobes 0101");

    // Read-only registers ignore writes
    foreach (registers[i]) begin
      if (registers[i].mask != 0) continue;
      harness.reg_read(registers[i].offset, value);
      harness.axil.write_strobe(registers[i].offset, 32'hFFFF_FFFF, 4'hF, resp);
      harness.reg_expect(registers[i].offset, 32'hFFFF_FFFF, value, {registers[i].name, " after a write"});
    end

    // RW1C bits cannot be set by software
    harness.reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    harness.reg_expect(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after writing ones");
    check(harness.irq_cpl === 1'b0 && harness.irq_err === 1'b0, "interrupt raised by a register write");

    // ERR_ACK without a halt is ignored
    harness.reg_write(REG_ERR_ACK, 1);
    harness.reg_expect(REG_STATUS, STATUS_CPL_HALTED, 0, "STATUS.CPL_HALTED after ERR_ACK");

    // Unmapped offsets answer SLVERR and change nothing
    foreach (registers[i]) if (registers[i].mask != 0) harness.reg_write(registers[i].offset, 0);
    for (int offset = 0; offset < 'h1000; offset += 4) if (!is_mapped(offset)) unmapped.push_back(offset);
    // The retry counters took two offsets of the gap after STAT_ERRORS. They stay in the sweep, so
    // that the test keeps its accesses, and answer OKAY as read-only registers.
    foreach (unmapped[i]) begin
      logic [1:0] answer = is_retry_register(unmapped[i]) ? RESP_OKAY : RESP_SLVERR;
      harness.axil.read_expect_resp(unmapped[i], answer);
      harness.axil.write_expect(unmapped[i], 32'hFFFF_FFFF, answer);
    end
    foreach (registers[i])
      if (registers[i].mask != 0)
        harness.reg_expect(registers[i].offset, 32'hFFFF_FFFF, 0, {registers[i].name, " after unmapped writes"});
    harness.reg_expect(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after unmapped writes");
    harness.reg_expect(REG_STATUS, 32'h7, 0, "STATUS after unmapped writes");

    // Address bits [1:0] are ignored
    harness.reg_write(REG_STREAM_TIMEOUT + 2, 32'h0000_BEEF);
    harness.reg_expect(REG_STREAM_TIMEOUT + 1, 32'hFFFF_FFFF, 32'h0000_BEEF, "STREAM_TIMEOUT through byte address");

    // BASE and SIZE are held while enabled; a write while disabled clears the indices
    for (int r = 0; r < 4; r++) begin
      int unsigned enable = 32'h1 << r;
      int index_offset = ring_register(r, r == RING_COMPLETION ? RING_CONS : RING_PROD);
      harness.reg_write(ring_register(r, RING_BASE_LO), 32'h0001_0000);
      harness.reg_write(ring_register(r, RING_BASE_HI), 32'h12);
      harness.reg_write(ring_register(r, RING_SIZE), 3);
      harness.reg_write(REG_CTRL, enable);
      harness.reg_write(ring_register(r, RING_BASE_LO), 32'h0002_0000);
      harness.reg_write(ring_register(r, RING_BASE_HI), 32'h34);
      harness.reg_write(ring_register(r, RING_SIZE), 5);
      harness.reg_expect(ring_register(r, RING_BASE_LO), 32'hFFFF_FFFF, 32'h0001_0000, $sformatf("BASE_LO of ring %0d while enabled", r));
      harness.reg_expect(ring_register(r, RING_BASE_HI), 32'hFFFF_FFFF, 32'h12, $sformatf("BASE_HI of ring %0d while enabled", r));
      harness.reg_expect(ring_register(r, RING_SIZE), 32'hFFFF_FFFF, 3, $sformatf("SIZE of ring %0d while enabled", r));
      harness.reg_write(REG_CTRL, 0);
      if (r != RING_COMPLETION) begin
        harness.reg_write(index_offset, 5);
        harness.reg_expect(index_offset, 32'hFFF, 5, $sformatf("PROD of disabled ring %0d", r));
      end else begin
        harness.reg_write(index_offset, 5);
        harness.reg_expect(index_offset, 32'hFFF, 5, "CPL_CONS of the disabled ring");
      end
      harness.reg_write(ring_register(r, RING_BASE_LO), 32'h0003_0000);
      harness.reg_expect(ring_register(r, RING_BASE_LO), 32'hFFFF_FFFF, 32'h0003_0000, $sformatf("BASE_LO of disabled ring %0d", r));
      harness.reg_expect(index_offset, 32'hFFF, 0, $sformatf("index of ring %0d after a BASE write", r));
      harness.reg_write(index_offset, 6);
      harness.reg_write(ring_register(r, RING_SIZE), 2);
      harness.reg_expect(index_offset, 32'hFFF, 0, $sformatf("index of ring %0d after a SIZE write", r));
      harness.reg_write(ring_register(r, RING_SIZE), 0);
      harness.reg_write(ring_register(r, RING_BASE_LO), 0);
      harness.reg_write(ring_register(r, RING_BASE_HI), 0);
    end

    // Read and write of one register presented in the same cycle
    for (int trial = 0; trial < 4; trial++) begin
      int unsigned old_value = 32'h100 + trial;
      int unsigned new_value = 32'h200 + trial;
      int unsigned observed;
      logic [1:0] read_resp;
      longint write_done;
      harness.reg_write(REG_STREAM_TIMEOUT, old_value);
      fork
        harness.axil.write_strobe(REG_STREAM_TIMEOUT, new_value, 4'hF, resp, 1);
        harness.axil.read_resp(REG_STREAM_TIMEOUT, observed, read_resp, 1);
      join
      write_done = harness.axil.last_aw_cycle > harness.axil.last_write_cycle ? harness.axil.last_aw_cycle : harness.axil.last_write_cycle;
      if (harness.axil.last_ar_cycle <= write_done)
        check(observed == old_value, $sformatf("read accepted at cycle %0d with the write at %0d returns %h, expected the old %h",
                                               harness.axil.last_ar_cycle, write_done, observed, old_value));
      else
        check(observed == new_value, $sformatf("read after the write returns %h, expected %h", observed, new_value));
      harness.reg_expect(REG_STREAM_TIMEOUT, 32'hFFFF_FFFF, new_value, "STREAM_TIMEOUT after the concurrent write");
    end
    harness.reg_write(REG_STREAM_TIMEOUT, 0);
  endtask

  // ---------------------------------------------------------------------------
  // TEST: REGISTERS THROUGH THE C HEADER
  // ---------------------------------------------------------------------------
  // Program 0 is the register test, 1 the retry registers
  task automatic run_register_software(int which, output int accesses, output int failures);
    int op;
    int offset;
    int data;
    int unsigned read_data = 0;
    logic [1:0] resp = 0;
    accesses = 0;
    cfec_sw_start(int'(L), int'(ENCODER), int'(TAIL), which);
    while (cfec_sw_step(int'(read_data), int'(resp), op, offset, data) != 0) begin
      accesses++;
      if (op == 1) begin
        harness.axil.write_strobe(offset, data, 4'hF, resp);
        read_data = 0;
      end else begin
        harness.axil.read_resp(offset, read_data, resp);
      end
    end
    failures = cfec_sw_failures();
  endtask

  task automatic test_software_header();
    int accesses;
    int failures;
    run_register_software(0, accesses, failures);
    check(accesses > 100, $sformatf("C register test made only %0d accesses", accesses));
    check(failures == 0, $sformatf("C register test: %0d failures", failures));
    $display("C register test: %0d accesses, %0d failures", accesses, failures);
  endtask

  // ---------------------------------------------------------------------------
  // TEST: RETRY REGISTERS
  // ---------------------------------------------------------------------------
  task automatic test_retry_registers();
    logic [1:0] resp;
    int accesses;
    int failures;
    int probed = 0;

    check_retry_reset_values("after reset");
    harness.reg_expect(REG_CAP, CAP_RETRY, CAP_RETRY, "CAP.RETRY");

    // Read-only counters
    foreach (retry_registers[i]) begin
      harness.axil.write_strobe(retry_registers[i].offset, 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == RESP_OKAY, $sformatf("%s: write answered %0d", retry_registers[i].name, resp));
      harness.reg_expect(retry_registers[i].offset, 32'hFFFF_FFFF, 0, {retry_registers[i].name, " after a write"});
    end

    // Unmapped from the counters to the ring registers
    for (int offset = REG_STAT_RETRY_OK + 4; offset < REG_RING_BASE; offset += 4) begin
      harness.axil.read_expect_resp(offset, RESP_SLVERR);
      harness.axil.write_expect(offset, 32'hFFFF_FFFF, RESP_SLVERR);
      probed++;
    end
    check_retry_reset_values("after the unmapped writes");

    // Through the C header
    run_register_software(1, accesses, failures);
    check(accesses >= 10, $sformatf("C retry register test made only %0d accesses", accesses));
    check(failures == 0, $sformatf("C retry register test: %0d failures", failures));
    $display("retry registers: %0d unmapped offsets probed, C test with %0d accesses and %0d failures", probed,
             accesses, failures);
  endtask

  // ---------------------------------------------------------------------------
  // TEST: RESET IN MID-TRAFFIC
  // ---------------------------------------------------------------------------
  // A blind descriptor with some result entries written and at least two
  // candidates still to go
  // An encode job whose payload has been read and whose codeword is not
  // complete in memory
  function automatic bit encode_in_progress();
    foreach (harness.ring_jobs[RING_ENCODE][i]) begin
      cfec_tb_job job = harness.ring_jobs[RING_ENCODE][i];
      bit payload_read = 0;
      if (!job.posted || job.done) continue;
      foreach (harness.memory.read_log[r])
        if (harness.memory.read_log[r].address == job.in_addr) payload_read = 1;
      if (payload_read && !harness.memory.was_written(job.out_addr + job.out_bytes - 1)) return 1;
    end
    return 0;
  endfunction

  function automatic bit blind_in_progress();
    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      int written = 0;
      if (job.ring != RING_BLIND_SEARCH || !job.posted || job.done) continue;
      foreach (job.candidates[c]) written += harness.memory.was_written(job.out_addr + 32 * c);
      if (written > 0 && written + 2 <= job.candidates.size()) return 1;
    end
    return 0;
  endfunction

  int first_stream = -1;
  int first_low = 6;  // reset cycles before the stream is flushed
  int middle_low = 2;

  task automatic reset_setup();
    int low;

    // The reset lasts exactly +reset_cycles when given
    if ($value$plusargs("reset_cycles=%d", low)) begin
      first_low = low > 3 ? low - 3 : 0;
      middle_low = low >= 3 ? 2 : low - 1;
    end
    if ($test$plusargs("reset_in_halt")) harness.halt_hold = 1;

    foreach (harness.jobs[i])
      if (first_stream < 0 && harness.jobs[i].ring == RING_DECODE && harness.jobs[i].src_stream) first_stream = i;
    if (first_stream >= 0 && harness.jobs[first_stream].fault_kind.size() != 0)
      fail("reset test: the first stream job carries a fault");

    // The test posts the jobs itself and resets while the first decode job retries
    if ($test$plusargs("reset_in_retry")) begin
      if (!retried_head_ok(harness.ring_jobs[RING_DECODE].size() > 0 ? harness.ring_jobs[RING_DECODE][0] : null)) begin
        fail("reset test: the first decode job must fail four or more retries, and +latency_limit must be given");
        test_ended = 1;
      end
      harness.manual_all = 1;
    end
  endtask

  task automatic enter_reset();
    harness.abort = 1;
    @(posedge harness.clk);
    harness.rst_n <= 1'b0;
    repeat (first_low) @(posedge harness.clk);
  endtask

  // The first decode job goes alone, so that it finds the decoder idle, and the others follow once
  // it is loaded
  task automatic retry_reset_traffic();
    cfec_tb_job first = harness.ring_jobs[RING_DECODE][0];
    int producer[3] = '{0, 0, 0};
    longint first_loaded;
    longint reset_cycle;
    post_decode_head(1, producer);
    wait_loaded(first);
    post_rest(1, producer);
    wait_for_retry(first, first_loaded, reset_cycle);
  endtask

  // Runs beside the software until a decode is under way with the bus busy
  task automatic reset_traffic();
    int waited = 0;
    bit busy;
    if ($test$plusargs("reset_in_retry")) begin
      retry_reset_traffic();
      enter_reset();
      return;
    end
    while (harness.records < 1 && waited < 500_000) begin
      @(posedge harness.clk);
      waited++;
    end
    // A random point in a later decode, with the bus busy
    repeat ($urandom_range(1500, 100)) @(posedge harness.clk);
    if ($test$plusargs("reset_in_blind")) begin
      waited = 0;
      while (!blind_in_progress() && waited < 500_000) begin
        @(posedge harness.clk);
        waited++;
      end
      if (!blind_in_progress()) fail("reset test: no blind search in progress to reset under");
      else repeat ($urandom_range(200, 0)) @(posedge harness.clk);
    end
    if ($test$plusargs("reset_in_halt")) begin
      int unsigned status_value = 0;
      waited = 0;
      // Polled with gaps, so that the software's own accesses get the bus
      while (!(status_value & STATUS_CPL_HALTED) && waited < 20000) begin
        repeat (20) @(posedge harness.clk);
        harness.reg_read(REG_STATUS, status_value);
        waited++;
      end
      if (!(status_value & STATUS_CPL_HALTED)) fail("reset test: the completion ring never halted");
      repeat ($urandom_range(300, 0)) @(posedge harness.clk);
      harness.reg_expect(REG_STATUS, STATUS_CPL_HALTED, STATUS_CPL_HALTED, "STATUS.CPL_HALTED before the reset");
    end
    waited = 0;
    busy = $test$plusargs("reset_in_halt");
    while (!busy && waited < 2000) begin
      int unsigned status_value;
      harness.reg_read(REG_STATUS, status_value);
      if ($test$plusargs("reset_in_encode"))
        busy = (status_value & STATUS_ENC_BUSY) != 0 && encode_in_progress();
      else
        busy = (status_value & STATUS_DEC_BUSY) != 0 &&
            (harness.memory.reads_in_flight > 0 || harness.memory.write_queue.size() > 0 || harness.llr_tvalid);
      waited++;
    end
    if (harness.records < 1) fail("reset test: no job completed before the reset");
    if ($test$plusargs("reset_in_blind") && !blind_in_progress()) fail("reset test: the blind search ended before the reset");
    if ($test$plusargs("reset_in_encode") && !encode_in_progress()) fail("reset test: no encode job in progress at the reset");
    if (!busy) fail("reset test: no decode with bus traffic to reset under");
    $display("reset at cycle %0d: %0d records, %0d reads in flight, %0d writes open, stream valid %b", harness.cycle,
             harness.records, harness.memory.reads_in_flight, harness.memory.write_queue.size(), harness.llr_tvalid);
    enter_reset();
  endtask

  task automatic reset_restart();
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    int unsigned read_data;
    int reads_before;
    int writes_before;
    int beats_before;

    harness.stream.flush();
    repeat (middle_low) @(posedge harness.clk);
    // Past the edge that lowered the reset, so that the access below is not
    // counted as cut by it
    if (middle_low == 0) #1;
    harness.halt_hold = 0;

    // Access and stream beat in the first cycle after reset
    harness.stream.valid_percent = 100;
    // Without a stream job in the case, a lone beat must wait untaken
    if (first_stream >= 0) begin
      harness.stream.push_frame(harness.jobs[first_stream].stream_tag, harness.jobs[first_stream].llr,
                                harness.jobs[first_stream].e, 1, first_stream);
      harness.skip_first_frame = 1;
    end else begin
      byte unsigned lone[$];
      harness.stream.push_frame(0, lone, 16, 1, -1);
    end
    fork
      harness.axil.write_strobe(REG_IRQ_ENABLE, 32'h5, 4'hF, write_resp, 1);
      harness.axil.read_resp(REG_LLR_SCALE, read_data, read_resp, 1);
      begin
        @(posedge harness.clk);
        harness.rst_n <= 1'b1;
        harness.release_cycle = harness.cycle + 1;
      end
    join
    check(write_resp == RESP_OKAY, $sformatf("write in the first cycle after reset: resp %0d", write_resp));
    check(read_resp == RESP_OKAY && read_data == 1,
          $sformatf("read in the first cycle after reset: resp %0d data %h", read_resp, read_data));
    check(harness.axil.last_aw_cycle > harness.release_cycle && harness.axil.last_ar_cycle > harness.release_cycle,
          "AXI4-Lite access accepted in the first cycle after reset");
    harness.reg_expect(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 5, "IRQ_ENABLE written in the first cycle after reset");
    harness.reg_write(REG_IRQ_ENABLE, 0);
    harness.abort = 0;

    // Nothing of the old jobs survives
    beats_before = harness.stream.beats_sent;
    reads_before = harness.memory.read_log.size();
    writes_before = harness.memory.write_log.size();
    check_reset_values("after a reset in mid-traffic");
    if (case_has_retries()) check_retry_reset_values("after a reset in mid-traffic");
    repeat (500) @(posedge harness.clk);
    check(harness.memory.read_log.size() == reads_before && harness.memory.write_log.size() == writes_before,
          $sformatf("%0d reads and %0d writes issued after reset with every ring disabled",
                    harness.memory.read_log.size() - reads_before, harness.memory.write_log.size() - writes_before));
    check(harness.irq_cpl === 1'b0 && harness.irq_err === 1'b0, "interrupt high after reset");
    check(harness.stream.beats_sent == beats_before, "stream beat taken after reset with no stream job waiting");
    check(harness.llr_tready === 1'b0, "o_llr_tready high with no stream job waiting");
    // The lone beat may only be withdrawn in reset
    if (first_stream < 0) begin
      @(posedge harness.clk);
      harness.rst_n <= 1'b0;
      harness.stream.flush();
      repeat (4) @(posedge harness.clk);
      harness.rst_n <= 1'b1;
      repeat (2) @(posedge harness.clk);
    end

    // The case runs again from scratch
    software_beside = 0;
    case_finished = 1;
    harness.manual_all = 0;
  endtask

  // ---------------------------------------------------------------------------
  // TEST: RESET FROM UNKNOWN STATE
  // ---------------------------------------------------------------------------
  // Runs in place of the bench's own first reset, so every flop and macro
  // output is still unknown when i_rst_n is first sampled low. The harness
  // checks the control outputs in every cycle after the release.
  task automatic test_reset_from_x();
    int reset_cycles = 8;
    int unsigned id;
    logic [1:0] resp;

    harness.wlast_idle_known = 1;
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    if (reset_cycles < 1) fail("reset_from_x: +reset_cycles must be at least 1");

    // i_rst_n is low from time 0
    repeat (reset_cycles) begin
      @(posedge harness.clk);
      check(harness.dut_handshake_outputs === 1'b0,
            $sformatf("reset_from_x: a ready or valid output is %b in reset at cycle %0d", harness.dut_handshake_outputs,
                      harness.cycle));
    end
    harness.rst_n <= 1'b1;
    harness.release_cycle = harness.cycle + 1;

    // ID read presented in the second cycle after reset
    harness.axil.read_resp(REG_ID, id, resp, 1);
    check(resp == RESP_OKAY && id == 32'hCFEC_0101,
          $sformatf("reset_from_x: ID reads %h with resp %0d, 0xCFEC0101 expected", id, resp));

    check_reset_values("after reset from unknown state");
    if ($test$plusargs("retry_registers")) check_retry_reset_values("after reset from unknown state");
    repeat (1000) @(posedge harness.clk);

    check(harness.checked_cycles > 1000, $sformatf("reset_from_x: %0d cycles checked", harness.checked_cycles));
    $display("reset_from_x: %0d reset cycles, control outputs checked in %0d cycles after the release, unknown in %0d",
             reset_cycles, harness.checked_cycles, harness.unknown_cycles);
    $display("reset_from_x: cycles with an unknown output:%s", harness.unknown_summary());
  endtask

  // ---------------------------------------------------------------------------
  // TEST: INTERRUPT COALESCING
  // ---------------------------------------------------------------------------
  int coal_count = 3;
  int coal_timer = 150;
  int coal_records;  // records handled in count mode, the rest in timer mode
  int coal_seen = 0;
  int coal_raised_count = 0;
  int coal_raised_timer = 0;

  task automatic coalescing_start();
    harness.reg_write(REG_IRQ_ENABLE, IRQ_STATUS_CPL);
    harness.reg_write(REG_COAL_COUNT, coal_records > 0 ? coal_count : 255);
    harness.reg_write(REG_COAL_TIMER, coal_records > 0 ? 0 : coal_timer);
  endtask

  task automatic coalescing_branch();
    while (coal_seen < harness.jobs.size()) begin
      @(posedge harness.clk);
      if (harness.records > coal_seen) begin
        cfec_tb_job job;
        longint written;
        coal_seen = harness.records;
        job = harness.jobs[0];
        foreach (harness.jobs[i]) if (harness.jobs[i].done && harness.jobs[i].record_cycle > job.record_cycle) job = harness.jobs[i];
        written = job.record_cycle;

        if (coal_seen <= coal_records) begin
          // Count: CPL on every third record, checked once its B response is in
          int log_index = harness.find_write(harness.ring_base[RING_COMPLETION] + 16 * job.slot_record);
          while (log_index >= 0 && harness.memory.write_log[log_index].response_cycle < 0) @(posedge harness.clk);
          repeat (20) @(posedge harness.clk);
          if (coal_seen % coal_count == 0) begin
            check(harness.irq_cpl === 1'b1, $sformatf("coalescing: o_irq_cpl low after record %0d with COAL_COUNT %0d", coal_seen, coal_count));
            harness.reg_expect(REG_IRQ_STATUS, IRQ_STATUS_CPL, IRQ_STATUS_CPL, "IRQ_STATUS.CPL");
            harness.reg_write(REG_IRQ_STATUS, IRQ_STATUS_CPL);
            check(harness.irq_cpl === 1'b0, "coalescing: o_irq_cpl high after the W1C clear");
            coal_raised_count++;
            if (coal_seen == coal_records) begin
              harness.reg_write(REG_COAL_COUNT, 255);
              harness.reg_write(REG_COAL_TIMER, coal_timer);
            end
          end else begin
            check(harness.irq_cpl === 1'b0, $sformatf("coalescing: o_irq_cpl high after record %0d with COAL_COUNT %0d", coal_seen, coal_count));
          end
        end else begin
          // Timer: CPL a fixed time after the first record of the count. The
          // record counts as written between its last W beat and its B
          // response, so the window spans both.
          longint rise = -1;
          longint response;
          int log_index = harness.find_write(harness.ring_base[RING_COMPLETION] + 16 * job.slot_record);
          while (log_index >= 0 && (harness.memory.write_log[log_index].response_cycle < 0 ||
                                    harness.cycle < harness.memory.write_log[log_index].response_cycle + coal_timer + 20)) begin
            @(posedge harness.clk);
            if (rise < 0 && harness.irq_cpl === 1'b1) rise = harness.cycle;
          end
          response = log_index >= 0 ? harness.memory.write_log[log_index].response_cycle : -1;
          if (response < 0) fail($sformatf("coalescing: no B response for record %0d", coal_seen));
          else if (rise < 0) fail($sformatf("coalescing: no interrupt %0d cycles after the B response of record %0d with COAL_TIMER %0d", coal_timer + 20, coal_seen, coal_timer));
          else begin
            check(rise >= written + coal_timer - 2 && rise <= response + coal_timer + 12,
                  $sformatf("coalescing: timer interrupt %0d cycles after the last W beat of record %0d (B after %0d), COAL_TIMER %0d",
                            rise - written, coal_seen, response - written, coal_timer));
            coal_raised_timer++;
          end
          harness.reg_write(REG_IRQ_STATUS, IRQ_STATUS_CPL);
          check(harness.irq_cpl === 1'b0, "coalescing: o_irq_cpl high after the W1C clear");
        end
      end
    end
  endtask

  task automatic check_coalescing();
    check(coal_raised_count == coal_records / coal_count,
          $sformatf("coalescing: %0d count interrupts seen, %0d expected", coal_raised_count, coal_records / coal_count));
    check(coal_raised_timer > 0, "coalescing: the case has too few jobs to test the timer");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: COMPLETION WRITE-BACK HELD BY CPL_EN
  // ---------------------------------------------------------------------------
  int     cpl_pause_cycles = 5000;
  int     cpl_held_min = 0;  // jobs that must be loaded and held when the pause ends
  longint cpl_resumed;

  task automatic completion_pause_branch();
    int unsigned running = CTRL_DEC_EN | CTRL_BLIND_EN | CTRL_ENC_EN | CTRL_CPL_EN;
    longint paused;
    int writes = 0;
    int records_before;
    while (harness.records < 1) @(posedge harness.clk);
    harness.reg_write(REG_CTRL, running & ~CTRL_CPL_EN);
    paused = harness.axil.last_write_cycle;
    records_before = harness.records;
    repeat (cpl_pause_cycles) @(posedge harness.clk);
    harness.reg_write(REG_CTRL, running);
    cpl_resumed = harness.axil.last_write_cycle;

    // A write already under way when CPL_EN fell may finish
    foreach (harness.memory.write_log[i])
      if (harness.memory.write_log[i].request_cycle > paused + 4 && harness.memory.write_log[i].request_cycle <= cpl_resumed) writes++;
    check(writes == 0, $sformatf("completion_pause: %0d writes while CPL_EN was clear", writes));
    check(harness.records <= records_before + 1, $sformatf("completion_pause: %0d records while CPL_EN was clear",
                                                            harness.records - records_before));
  endtask

  task automatic check_completion_pause();
    int held = 0;

    // Jobs loaded but not completed when the write-back resumes are held in
    // the pipeline behind it
    foreach (harness.jobs[i])
      if (harness.jobs[i].last_llr_cycle >= 0 && harness.jobs[i].last_llr_cycle < cpl_resumed &&
          harness.jobs[i].record_cycle > cpl_resumed)
        held++;
    $display("completion_pause: %0d jobs loaded and held at the end of the %0d-cycle pause", held, cpl_pause_cycles);
    check(held >= cpl_held_min, $sformatf("completion_pause: %0d jobs held at the end of the pause, %0d needed", held,
                                      cpl_held_min));
  endtask

  // ---------------------------------------------------------------------------
  // TEST: BLIND RECORD HELD BY A FULL COMPLETION RING
  // ---------------------------------------------------------------------------
  // A blind record that waits for a slot comes long after the B response of
  // its last result entry. The wait is taken to the AW of the record's own
  // write, because a later lap writes the same slot again.
  task automatic check_blind_held();
    longint longest = -1;
    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      longint last_entry = -1;
      if (job.ring != RING_BLIND_SEARCH || !job.done || harness.blind_whole(job)) continue;
      foreach (harness.memory.write_log[w])
        if (harness.overlaps(harness.memory.write_log[w].address,
                             harness.memory.write_log[w].address + 16 * harness.memory.write_log[w].beats,
                             job.out_addr, job.out_bytes) &&
            harness.memory.write_log[w].response_cycle > last_entry)
          last_entry = harness.memory.write_log[w].response_cycle;
      if (last_entry >= 0 && job.record_request >= 0 && job.record_request - last_entry > longest)
        longest = job.record_request - last_entry;
    end
    $display("completion_full: longest wait of a blind record after its last entry %0d cycles, %0d blind records held",
             longest, harness.held_records[RING_BLIND_SEARCH]);
    check(harness.held_records[RING_BLIND_SEARCH] > 0,
          "completion_full: no blind record waited while the completion ring was full");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: BLIND-SEARCH THROUGHPUT
  // ---------------------------------------------------------------------------
  // Candidates of one code leave the decoder at a steady rate, so the spacing
  // of their result-entry writes is the cost of a candidate. CYCLES gives the
  // decode cycles, and the rest of each candidate's cost is the decoder's start,
  // end and idle cycles.
  function automatic longint entry_write_cycle(cfec_tb_job job, int candidate);
    longint unsigned entry = job.out_addr + 32 * candidate;
    foreach (harness.memory.write_log[w])
      if (harness.memory.write_log[w].address <= entry &&
          harness.memory.write_log[w].address + 16 * harness.memory.write_log[w].beats > entry)
        return harness.memory.write_log[w].request_cycle;
    return -1;
  endfunction

  int overhead_limit = -1;

  task automatic check_blind_throughput();
    cfec_tb_job decode_job;
    cfec_tb_job single;
    cfec_tb_job search;
    longint entry_cycle[$];
    longint decode_spacing[$];
    int skip = 4;  // the first entries include the pipeline fill
    real decode_per_candidate;
    real cycles_per_candidate;
    real overhead;

    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      if (job.ring == RING_DECODE) begin
        if (decode_job == null) decode_job = job;
        else decode_spacing.push_back(entry_write_cycle(job, 0) - entry_write_cycle(decode_job, 0));
        decode_job = job;
      end else if (job.ring == RING_BLIND_SEARCH && job.candidates.size() == 1) single = job;
      else if (job.ring == RING_BLIND_SEARCH && (search == null || job.candidates.size() > search.candidates.size())) search = job;
    end
    if (decode_job == null || single == null || search == null || search.candidates.size() <= skip + 1) begin
      fail("blind_throughput: the case needs a decode job, a one-candidate and a long blind descriptor");
      return;
    end
    foreach (search.candidates[c]) begin
      entry_cycle.push_back(entry_write_cycle(search, c));
      if (entry_cycle[c] < 0) fail($sformatf("blind_throughput: no write of entry %0d", c));
    end
    if (harness.errors > 0) return;

    decode_per_candidate = real'(search.cycles) / search.candidates.size();
    cycles_per_candidate = real'(entry_cycle[$] - entry_cycle[skip]) / (search.candidates.size() - 1 - skip);
    overhead = cycles_per_candidate - decode_per_candidate;
    $display("CFEC_BLIND candidates=%0d decode_job_cycles=%0d one_candidate_cycles=%0d search_cycles=%0d",
             search.candidates.size(), decode_job.cycles, single.cycles, search.cycles);
    $display("CFEC_BLIND decode_cycles_per_candidate=%.2f cycles_per_candidate=%.2f overhead_per_candidate=%.2f",
             decode_per_candidate, cycles_per_candidate, overhead);
    $display("CFEC_BLIND first_entry_after_doorbell=%0d record_after_doorbell=%0d", entry_cycle[0] - search.doorbell_cycle,
             search.record_cycle - search.doorbell_cycle);
    for (int c = 1; c < entry_cycle.size(); c++) $display("CFEC_BLIND_ENTRY %0d spacing=%0d", c, entry_cycle[c] - entry_cycle[c-1]);
    foreach (decode_spacing[i]) $display("CFEC_DECODE_JOB %0d spacing=%0d", i + 1, decode_spacing[i]);

    check(single.cycles == decode_job.cycles,
          $sformatf("blind_throughput: one candidate takes %0d decode cycles, the decode job of its code %0d", single.cycles,
                    decode_job.cycles));
    check(search.cycles == search.candidates.size() * single.cycles,
          $sformatf("blind_throughput: CYCLES %0d for %0d candidates of %0d cycles each", search.cycles,
                    search.candidates.size(), single.cycles));
    // Back-to-back decode jobs of the same code pay the same start and end
    // cycles, so a candidate that costs more has idled
    check(decode_spacing.size() > 3, "blind_throughput: the case needs four or more decode jobs of the candidate code");
    if (decode_spacing.size() > 3) begin
      real job_spacing = real'(decode_spacing[$]);
      for (int i = 2; i < decode_spacing.size(); i++) if (decode_spacing[i] < job_spacing) job_spacing = decode_spacing[i];
      $display("CFEC_BLIND decode_job_spacing=%.2f idle_per_candidate=%.2f", job_spacing, cycles_per_candidate - job_spacing);
      check(cycles_per_candidate <= job_spacing,
            $sformatf("blind_throughput: %.2f cycles per candidate, back-to-back decode jobs of its code take %.2f",
                      cycles_per_candidate, job_spacing));
    end
    if (overhead_limit >= 0)
      check(overhead <= overhead_limit,
            $sformatf("blind_throughput: %.2f cycles per candidate beyond its decode cycles, limit %0d", overhead,
                      overhead_limit));
  endtask

  // ---------------------------------------------------------------------------
  // TEST: LOAD DURING THE PREVIOUS DECODE
  // ---------------------------------------------------------------------------
  // Jobs are posted in pairs at nominal latency. The second job of a pair must
  // have all its LLRs read before the first job's record is written.
  task automatic check_load_overlap();
    int pairs = 0;
    for (int i = 0; i + 1 < harness.ring_jobs[RING_DECODE].size(); i += 2) begin
      cfec_tb_job first = harness.ring_jobs[RING_DECODE][i];
      cfec_tb_job second = harness.ring_jobs[RING_DECODE][i + 1];
      if (first.src_stream || second.src_stream) continue;
      pairs++;
      $display("CFEC_OVERLAP first a=%0d e=%0d second a=%0d e=%0d: second loaded %0d cycles before the first record",
               first.a, first.e, second.a, second.e, first.record_cycle - second.last_llr_cycle);
      check(second.last_llr_cycle >= 0 && second.last_llr_cycle < first.record_cycle,
            $sformatf("load_overlap: job %0d (A=%0d E=%0d) loaded at cycle %0d, after the record of job %0d at %0d",
                      second.number, second.a, second.e, second.last_llr_cycle, first.number, first.record_cycle));
    end
    check(pairs > 0, "load_overlap: the case has no pair of memory jobs");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: DECODE CYCLES OF SEGMENTED JOBS
  // ---------------------------------------------------------------------------
  // CYCLES does not depend on the LLRs and sums the decode cycles of the job's
  // code blocks. A block of a segmented job has the code of the unsegmented
  // job of ceil(A/2) and floor(E/2), so a decoded segmented job must report
  // twice that job's CYCLES, also when its first block fails.
  function automatic bit decoded_job(cfec_tb_job job);
    return job.done && (job.expect_status inside {STATUS_OK, STATUS_CRC_FAIL});
  endfunction

  // The tail table does not change during these cases
  function automatic bit same_entry(cfec_tb_job one, cfec_tb_job other);
    return one.tail_en == other.tail_en && (!one.tail_en || one.tail_idx == other.tail_idx);
  endfunction

  function automatic bit segmented_job(cfec_tb_job job);
    return job.link == 1 && (job.a >= 1013 || (job.a >= 360 && job.e >= 1088));
  endfunction

  task automatic check_segment_cycles();
    int failed_checked = 0;

    foreach (harness.ring_jobs[RING_DECODE][i]) begin
      cfec_tb_job job = harness.ring_jobs[RING_DECODE][i];
      cfec_tb_job block = null;
      if (!decoded_job(job)) continue;

      // same code, same cycles
      for (int k = 0; k < i; k++) begin
        cfec_tb_job other = harness.ring_jobs[RING_DECODE][k];
        if (decoded_job(other) && other.link == job.link && other.a == job.a && other.e == job.e && same_entry(job, other))
          check(other.cycles == job.cycles,
                $sformatf("segment_cycles: job %0d (A=%0d E=%0d) CYCLES %0d, job %0d of the same code %0d",
                          job.number, job.a, job.e, job.cycles, other.number, other.cycles));
      end

      if (!segmented_job(job)) continue;
      foreach (harness.ring_jobs[RING_DECODE][k]) begin
        cfec_tb_job other = harness.ring_jobs[RING_DECODE][k];
        if (decoded_job(other) && !segmented_job(other) && other.link == job.link &&
            other.a == ceil_div(job.a, 2) && other.e == job.e / 2 && same_entry(job, other))
          block = other;
      end
      if (block == null) begin
        fail($sformatf("segment_cycles: no decoded job of A=%0d E=%0d for the blocks of job %0d",
                       ceil_div(job.a, 2), job.e / 2, job.number));
        continue;
      end
      $display("CFEC_SEGMENT job=%0d a=%0d e=%0d tail=%0d status=%s cycles=%0d block_cycles=%0d", job.number, job.a,
               job.e, job.tail_en ? job.tail_idx : -1, status_name(job.expect_status), job.cycles, block.cycles);
      check(job.cycles == 2 * block.cycles,
            $sformatf("segment_cycles: job %0d (A=%0d E=%0d, %s) CYCLES %0d, expected twice the %0d of one block",
                      job.number, job.a, job.e, status_name(job.expect_status), job.cycles, block.cycles));
      if (job.expect_status == STATUS_CRC_FAIL) failed_checked++;
    end
    check(failed_checked > 0, "segment_cycles: the case has no failing segmented job with a job of its block code");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: ENCODE THROUGHPUT
  // ---------------------------------------------------------------------------
  // Encode jobs of one code go in one doorbell at nominal latency. The spacing
  // of their codeword writes is the cost of a job at the ports.
  task automatic check_encode_throughput();
    cfec_tb_job previous;
    int codes = 0;

    foreach (harness.ring_jobs[RING_ENCODE][i]) begin
      cfec_tb_job job = harness.ring_jobs[RING_ENCODE][i];
      longint spacing_sum = 0;
      int spacing_count = 0;
      int first = i;
      if (previous != null && previous.a == job.a && previous.e == job.e && previous.link == job.link) continue;
      previous = job;
      for (int k = i + 1; k < harness.ring_jobs[RING_ENCODE].size(); k++) begin
        cfec_tb_job next = harness.ring_jobs[RING_ENCODE][k];
        if (next.a != job.a || next.e != job.e || next.link != job.link) break;
        // the first two jobs of a run include the pipeline fill
        if (k - first >= 3) begin
          spacing_sum += entry_write_cycle(next, 0) - entry_write_cycle(harness.ring_jobs[RING_ENCODE][k - 1], 0);
          spacing_count++;
        end
      end
      if (spacing_count == 0) continue;
      codes++;
      $display("CFEC_ENCODE link=%0d a=%0d e=%0d jobs=%0d cycles_per_job=%.1f cycles_at_32_bits=%.1f bits_per_cycle=%.1f",
               job.link, job.a, job.e, spacing_count + 3, real'(spacing_sum) / spacing_count, real'(job.e) / 32,
               real'(job.e) * spacing_count / spacing_sum);
    end
    check(codes > 0, "encode_throughput: the case has no run of four or more encode jobs of one code");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: REGISTER ACCESSES DURING TRAFFIC
  // ---------------------------------------------------------------------------
  // Software takes records on the completion interrupt, while a second thread
  // changes the coalescing, pauses rings through CTRL, writes RNTI and tail
  // entries that no job reads (and the others with their own values), writes
  // read-only registers and the bases and sizes of enabled rings, and reads
  // registers. No record may change.
  int churn_operations[12] = '{default: 0};
  bit churn_error_ack = 1;

  function automatic int unsigned setup_value_of(int offset, int unsigned fallback);
    int unsigned value = fallback;
    foreach (harness.setup_offset[i]) if (harness.setup_offset[i] == offset) value = harness.setup_value[i];
    return value;
  endfunction

  function automatic bit tail_entry_used(int entry);
    foreach (harness.jobs[i]) if (harness.jobs[i].tail_en && harness.jobs[i].tail_idx == entry) return 1;
    return 0;
  endfunction

  function automatic int unsigned ring_field(int ring, int field);
    case (field)
      RING_BASE_LO: return int'(harness.ring_base[ring]) & 32'hFFFF_FFF0;
      RING_BASE_HI: return int'(harness.ring_base[ring] >> 32) & 32'hFF;
      default: return harness.ring_log2[ring];
    endcase
  endfunction

  task automatic register_churn(bit error_ack, ref int operations[12]);
    int unsigned all_enabled = CTRL_DEC_EN | CTRL_BLIND_EN | CTRL_ENC_EN | CTRL_CPL_EN;
    int unsigned value;
    logic [1:0] resp;
    int read_only[$] = '{REG_ID, REG_CAP, REG_STATUS, REG_ERR_REC0, REG_ERR_REC0 + 4, REG_ERR_REC0 + 8,
                         REG_ERR_REC0 + 12, REG_ERR_SLOT, REG_STAT_JOBS, REG_STAT_CRC_FAIL, REG_STAT_STREAM_DROP,
                         REG_STAT_ERRORS, ring_register(RING_DECODE, RING_CONS),
                         ring_register(RING_BLIND_SEARCH, RING_CONS), ring_register(RING_ENCODE, RING_CONS),
                         ring_register(RING_COMPLETION, RING_PROD)};
    int unmapped[$] = '{'h018, 'h034, 'h058, 'h078, 'h114, 'h134, 'h154, 'h174, 'h180, 'h220, 'h2FC, 'h314, 'h500, 'hFFC};

    while (!software_done) begin
      int operation = $urandom_range(error_ack ? 11 : 10, 0);
      repeat ($urandom_range(50, 0)) @(posedge harness.clk);
      if (software_done) break;
      operations[operation]++;
      case (operation)
        // Coalescing, never without a timer so that every record raises CPL
        0: begin
          harness.reg_write(REG_COAL_COUNT, $urandom_range(4, 0) == 0 ? $urandom_range(255, 0) : $urandom_range(6, 0));
          harness.reg_write(REG_COAL_TIMER, $urandom_range(2000, 1));
        end

        // Rings paused and resumed
        1: begin
          int unsigned paused = all_enabled & ~(int'($urandom_range(15, 1)));
          harness.reg_write(REG_CTRL, paused);
          repeat ($urandom_range(400, 0)) @(posedge harness.clk);
          harness.reg_write(REG_CTRL, all_enabled);
        end

        // RNTI entries, disabled ones with any value
        2: begin
          int entry = $urandom_range(7, 0);
          int unsigned programmed = setup_value_of(REG_RNTI0 + 4 * entry, 0);
          if (programmed[16]) harness.reg_write(REG_RNTI0 + 4 * entry, programmed);
          else harness.reg_write(REG_RNTI0 + 4 * entry, $urandom() & 32'hFFFF);
          harness.reg_expect(REG_RNTI0 + 4 * entry, 32'h1_0000, programmed & 32'h1_0000, "RNTI ENABLE after a rewrite");
        end

        // Tail entries, those no job names with any value
        3: begin
          int entry = $urandom_range(15, 0);
          int word = $urandom_range(TAIL_WORDS - 1, 0);
          int offset = tail_offset(entry, word);
          if (tail_entry_used(entry)) harness.reg_write(offset, setup_value_of(offset, 0));
          else harness.reg_write(offset, $urandom());
        end

        // Rewrites with the same value, some through byte strobes
        4: begin
          harness.reg_write(REG_LLR_SCALE, setup_value_of(REG_LLR_SCALE, 1));
          harness.axil.write_strobe(REG_STREAM_TIMEOUT, setup_value_of(REG_STREAM_TIMEOUT, 0), 4'($urandom_range(15, 0)), resp);
          check(resp == RESP_OKAY, "register churn: STREAM_TIMEOUT write answered an error");
          harness.reg_write(REG_IRQ_ENABLE, 32'hF);
          harness.reg_write(REG_IRQ_STATUS, 0);
        end

        // Read-only registers
        5: begin
          int offset = read_only[$urandom_range(read_only.size() - 1, 0)];
          harness.reg_write(offset, $urandom());
          harness.reg_expect(REG_ID, 32'hFFFF_FFFF, 32'hCFEC_0101, "ID after a write to a read-only register");
        end

        // Base and size of enabled rings
        6: begin
          int ring = $urandom_range(3, 0);
          int fields[3] = '{RING_BASE_LO, RING_BASE_HI, RING_SIZE};
          int field = fields[$urandom_range(2, 0)];
          harness.reg_write(ring_register(ring, field), $urandom());
          harness.reg_expect(ring_register(ring, field), 32'hFFFF_FFFF, ring_field(ring, field),
                             $sformatf("field %h of enabled ring %0d after a write", field, ring));
        end

        // Unmapped offsets
        7: begin
          int offset = unmapped[$urandom_range(unmapped.size() - 1, 0)];
          harness.axil.write_expect(offset, $urandom(), RESP_SLVERR);
          harness.axil.read_expect_resp(offset, RESP_SLVERR);
        end

        // Reads
        8: begin
          harness.reg_read(registers[$urandom_range(registers.size() - 1, 0)].offset, value);
          harness.reg_read(REG_IRQ_STATUS, value);
          harness.reg_read(REG_STATUS, value);
        end

        // Ring indices
        9: begin
          for (int r = 0; r < 3; r++) harness.reg_read(ring_register(r, RING_CONS), value);
          harness.reg_read(ring_register(RING_COMPLETION, RING_PROD), value);
        end

        // CTRL rewritten with its own value
        10: harness.reg_write(REG_CTRL, all_enabled);

        // ERR_ACK with no halted record
        11: harness.reg_write(REG_ERR_ACK, 1);
      endcase
    end
  endtask

  task automatic busy_registers_setup();
    foreach (harness.jobs[i]) if (harness.jobs[i].has_fault("cpl_write")) churn_error_ack = 0;
    harness.irq_driven = 1;
  endtask

  task automatic busy_registers_start();
    harness.reg_write(REG_COAL_COUNT, 4);
    harness.reg_write(REG_COAL_TIMER, 300);
  endtask

  task automatic check_busy_registers();
    int total = 0;
    foreach (churn_operations[i]) total += churn_operations[i];
    $display("busy_registers: %0d register operations (%0d pauses, %0d base or size writes, %0d read-only writes), %0d interrupts for %0d records",
             total, churn_operations[1], churn_operations[6], churn_operations[5], harness.interrupts, harness.records);
    check(total >= 50, $sformatf("busy_registers: only %0d register operations during the case", total));
    check(harness.interrupts > 1, "busy_registers: fewer than two completion interrupts");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: RNTI ENTRY REWRITTEN WHILE JOBS RUN
  // ---------------------------------------------------------------------------
  // Two case files hold the same jobs and differ in one RNTI register. The
  // register is switched between its two values at random times while the
  // jobs run. A job takes the table as it stands when its decision starts, so
  // its record must be that of a value the register held between its doorbell
  // and its record.
  int          toggle_offset = -1;
  int unsigned toggle_values[2];
  longint      switch_cycle[$];
  int          switch_state[$];
  int          toggle_differ = 0;

  function automatic bit rnti_toggle_arguments();
    if (!$value$plusargs("alternate=%s", alternate_path)) fail("rnti_toggle: no +alternate=PATH given");
    return harness.errors == 0;
  endfunction

  task automatic rnti_toggle_setup();
    foreach (alternate_offset[j])
      foreach (harness.setup_offset[i])
        if (harness.setup_offset[i] == alternate_offset[j] && harness.setup_value[i] != alternate_value[j]) begin
          if (toggle_offset >= 0) fail("rnti_toggle: the case files differ in more than one register");
          toggle_offset = alternate_offset[j];
          toggle_values[0] = harness.setup_value[i];
          toggle_values[1] = alternate_value[j];
        end
    if (toggle_offset < REG_RNTI0 || toggle_offset >= REG_RNTI0 + 32) fail($sformatf("rnti_toggle: the case files differ at %h, not in an RNTI register", toggle_offset));
    if (alternates.size() != harness.jobs.size()) fail("rnti_toggle: the case files hold different jobs");
    if (harness.errors > 0) begin
      test_ended = 1;
      return;
    end

    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      bit same = job.expects(alternates[i].expect_status, alternates[i].expect_path, alternates[i].expect_metric) &&
          same_bytes(job.expect_payload, alternates[i].expect_payload) && job.expect_rnti == alternates[i].expect_rnti &&
          job.expect_rnti_idx == alternates[i].expect_rnti_idx;
      if (job.ring == RING_BLIND_SEARCH) begin
        check(same && job.expect_blind_status == alternates[i].expect_blind_status &&
              job.expect_cand_pass == alternates[i].expect_cand_pass,
              $sformatf("rnti_toggle: blind job %0d differs between the files", i));
        foreach (job.candidates[c])
          check(job.candidates[c].expects(alternates[i].candidates[c].expect_status, alternates[i].candidates[c].expect_path,
                                          alternates[i].candidates[c].expect_metric),
                $sformatf("rnti_toggle: candidate %0d of blind job %0d differs between the files", c, i));
      end else if (!same) begin
        job.alternate = alternates[i];
        toggle_differ++;
      end
    end
    check(toggle_differ > 0, "rnti_toggle: no job depends on the register");
  endtask

  task automatic rnti_toggle_start();
    switch_cycle.push_back(harness.cycle);
    switch_state.push_back(0);
  endtask

  task automatic rnti_toggle_branch();
    while (!software_done) begin
      repeat ($urandom_range(600, 10)) @(posedge harness.clk);
      if (software_done) break;
      harness.reg_write(toggle_offset, toggle_values[switch_state[$] ^ 1]);
      switch_cycle.push_back(harness.axil.last_write_cycle);
      switch_state.push_back(switch_state[$] ^ 1);
    end
  endtask

  task automatic check_rnti_toggle();
    int taken[2] = '{0, 0};

    // The value taken must be one the register held while the job was in flight
    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      int held[2] = '{0, 0};
      int state;
      if (job.alternate == null || !job.done) continue;
      state = job.took_alternate ? 1 : 0;
      taken[state]++;
      foreach (switch_cycle[k]) begin
        longint ended = k + 1 < switch_cycle.size() ? switch_cycle[k + 1] : harness.cycle;
        if (ended + 2 >= job.doorbell_cycle && switch_cycle[k] <= job.record_cycle + 2) held[switch_state[k]] = 1;
      end
      check(held[state], $sformatf("rnti_toggle: job %0d (tag %0d) took value %h, which the register never held between its doorbell at %0d and its record at %0d",
                                   i, job.tag, toggle_values[state], job.doorbell_cycle, job.record_cycle));
    end
    $display("rnti_toggle: register %h switched %0d times, %0d jobs depend on it, %0d took %h and %0d took %h", toggle_offset,
             switch_cycle.size() - 1, toggle_differ, taken[0], toggle_values[0], taken[1], toggle_values[1]);
    check(switch_cycle.size() > 3, "rnti_toggle: the register was switched fewer than three times");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: TAIL-MODE SAVING
  // ---------------------------------------------------------------------------
  // The case holds each code twice, without and then with its tail entry.
  task automatic check_tail_saving();
    real total = 0.0;
    real average;
    int codes = 0;

    if (harness.jobs.size() == 0 || harness.jobs.size() % 2 != 0)
      fail($sformatf("tail_saving: %0d jobs, expected pairs", harness.jobs.size()));

    for (int i = 0; i + 1 < harness.jobs.size(); i += 2) begin
      cfec_tb_job plain = harness.jobs[i];
      cfec_tb_job tailed = harness.jobs[i + 1];
      int unsigned t;
      int unsigned s_words[TAIL_S_WORDS];
      string s_list = "";
      real saving;
      if (plain.tail_en || !tailed.tail_en || plain.ring != RING_DECODE || tailed.ring != RING_DECODE ||
          plain.link != tailed.link || plain.a != tailed.a || plain.e != tailed.e) begin
        fail($sformatf("tail_saving: jobs %0d and %0d are not one code without and with tail mode", i, i + 1));
        continue;
      end
      if (!plain.done || !tailed.done || plain.cycles == 0 || tailed.cycles == 0) begin
        fail($sformatf("tail_saving: no decode cycles for jobs %0d and %0d", i, i + 1));
        continue;
      end

      harness.reg_read(REG_TAIL_T0 + REG_TAIL_STRIDE * tailed.tail_idx, t);
      for (int word = 0; word < TAIL_S_WORDS; word++)
        harness.reg_read(REG_TAIL_T0 + REG_TAIL_STRIDE * tailed.tail_idx + 4 * (word + 1), s_words[word]);
      for (int slot = 0; slot < 2 * TAIL_S_WORDS; slot++) begin
        int unsigned half = (s_words[slot / 2] >> (16 * (slot % 2))) & 'hFFFF;
        if (half[15]) s_list = {s_list, s_list.len() ? "," : "", $sformatf("%0d", half & 'h3FF)};
      end
      saving = 100.0 * (real'(plain.cycles) - real'(tailed.cycles)) / real'(plain.cycles);
      $display("TAIL_SAVING %s A=%0d E=%0d T=%0d S=%s FORKS=%0d: %0d cycles without tail mode, %0d with, saving %.1f%%",
               plain.link ? "UL" : "DL", plain.a, plain.e, t & 'h7FF, s_list.len() ? s_list : "none",
               (t >> 12) & 'hF, plain.cycles, tailed.cycles, saving);
      total += saving;
      codes++;
    end

    if (codes == 0) return;
    average = total / codes;
    $display("TAIL_SAVING average over %0d codes: %.1f%%, target 10.0%%", codes, average);
    check(average >= 10.0, $sformatf("tail_saving: average decode-cycle saving %.1f%% is below 10%%", average));
  endtask

  // ---------------------------------------------------------------------------
  // TEST: TAIL-TABLE REWRITE WITH JOBS QUEUED
  // ---------------------------------------------------------------------------
  // Two case files hold the same jobs and differ in the five registers of one
  // tail entry. The first +rewrite_after jobs of the decode ring are posted,
  // and once CONS has passed every one of them that names the entry, the entry
  // is rewritten and the rest are posted. A job posted before must use the old
  // entry, also when it is decoded after the rewrite, and a job posted after
  // must use the new one. Jobs on other entries may still wait for their fetch,
  // and the blind and encode rings run throughout.
  function automatic bit same_bytes(byte unsigned one[$], byte unsigned other[$]);
    if (one.size() != other.size()) return 0;
    foreach (one[i]) if (one[i] != other[i]) return 0;
    return 1;
  endfunction

  int          rewrite_offsets[$];
  int unsigned rewrite_values[$];
  int          rewrite_entry = -1;
  int          rewrite_passed = 0;  // CONS must reach this before the rewrite
  int unsigned rewrite_consumer = 0;
  int unsigned rewrite_consumer_after;
  longint      rewrite_end = -1;

  function automatic bit tail_rewrite_arguments();
    if (!$value$plusargs("alternate=%s", alternate_path)) fail("tail_rewrite: no +alternate=PATH given");
    if (!$value$plusargs("rewrite_after=%d", rewrite_after)) fail("tail_rewrite: no +rewrite_after=JOBS given");
    return harness.errors == 0;
  endfunction

  task automatic tail_rewrite_setup();
    // The rewrite is every register the two files set differently
    foreach (alternate_offset[j]) begin
      bit same = 0;
      foreach (harness.setup_offset[i])
        if (harness.setup_offset[i] == alternate_offset[j] && harness.setup_value[i] == alternate_value[j]) same = 1;
      if (same) continue;
      rewrite_offsets.push_back(alternate_offset[j]);
      rewrite_values.push_back(alternate_value[j]);
    end
    foreach (rewrite_offsets[i]) begin
      int this_entry = (rewrite_offsets[i] - REG_TAIL_T0) / REG_TAIL_STRIDE;
      if (rewrite_offsets[i] < REG_TAIL_T0 || this_entry > 15 || rewrite_offsets[i] - tail_offset(this_entry, 0) >= 4 * TAIL_WORDS)
        fail($sformatf("tail_rewrite: the case files differ at %h, not in a tail register", rewrite_offsets[i]));
      else if (rewrite_entry >= 0 && this_entry != rewrite_entry)
        fail($sformatf("tail_rewrite: the case files differ in entries %0d and %0d", rewrite_entry, this_entry));
      rewrite_entry = this_entry;
    end
    if (rewrite_offsets.size() != TAIL_WORDS)
      fail($sformatf("tail_rewrite: the case files differ in %0d registers, not the %0d of one entry", rewrite_offsets.size(), TAIL_WORDS));
    if (alternates.size() != harness.jobs.size()) fail("tail_rewrite: the case files hold different jobs");
    foreach (harness.jobs[i])
      if (harness.jobs[i].ring != RING_DECODE && harness.jobs[i].tail_en && harness.jobs[i].tail_idx == rewrite_entry)
        fail($sformatf("tail_rewrite: job %0d outside the decode ring names the rewritten entry", i));
    if (rewrite_after <= 0 || rewrite_after >= harness.ring_jobs[RING_DECODE].size())
      fail($sformatf("tail_rewrite: +rewrite_after=%0d with %0d decode jobs", rewrite_after,
                     harness.ring_jobs[RING_DECODE].size()));
    if (harness.errors > 0) begin
      test_ended = 1;
      return;
    end

    // Expected entry of each job
    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      bit names = job.tail_en && job.tail_idx == rewrite_entry;
      if (!names) begin
        check(job.expects(alternates[i].expect_status, alternates[i].expect_path, alternates[i].expect_metric) &&
              same_bytes(job.expect_payload, alternates[i].expect_payload),
              $sformatf("tail_rewrite: job %0d names no rewritten entry, but the files expect different records", i));
      end else if (job.position < rewrite_after) begin
        rewrite_passed = job.position + 1;
      end else begin
        job.alternate = alternates[i];
        job.take_alternate();
        job.alternate = null;
      end
    end

    harness.ring_log2[RING_DECODE] = 5;
    harness.hold_at = rewrite_after;
  endtask

  task automatic tail_rewrite_branch();
    int waited = 0;
    while (rewrite_consumer < rewrite_passed && waited < 20000) begin
      repeat (2) @(posedge harness.clk);
      harness.reg_read(ring_register(RING_DECODE, RING_CONS), rewrite_consumer);
      rewrite_consumer &= 'hFFF;
      waited++;
    end
    foreach (rewrite_offsets[i]) harness.reg_write(rewrite_offsets[i], rewrite_values[i]);
    rewrite_end = harness.axil.last_write_cycle;
    harness.reg_read(ring_register(RING_DECODE, RING_CONS), rewrite_consumer_after);
    rewrite_consumer_after &= 'hFFF;
    $display("tail_rewrite: entry %0d rewritten by cycle %0d, CONS %0d before and %0d after, %0d jobs posted",
             rewrite_entry, rewrite_end, rewrite_consumer, rewrite_consumer_after, rewrite_after);
    harness.hold_at = -1;
  endtask

  task automatic check_tail_rewrite();
    int queued = 0;

    harness.hold_at = -1;

    check(rewrite_consumer >= rewrite_passed, $sformatf("tail_rewrite: CONS %0d never passed the %0d jobs before the rewrite", rewrite_consumer, rewrite_passed));
    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      if (!job.tail_en) continue;
      $display("TAIL_REWRITE job %0d: entry %0d, doorbell %0d, record %0d, expects the %s entry", i, job.tail_idx,
               job.doorbell_cycle, job.record_cycle, job.took_alternate ? "new" : "old");
      if (job.ring == RING_DECODE && job.tail_idx == rewrite_entry && job.position < rewrite_after &&
          job.record_cycle > rewrite_end)
        queued++;
    end
    check(queued > 0, "tail_rewrite: no job on the rewritten entry was decoded after the rewrite");
    check(rewrite_consumer_after < rewrite_after,
          $sformatf("tail_rewrite: CONS %0d passed every posted descriptor before the rewrite ended", rewrite_consumer_after));
  endtask

  // ---------------------------------------------------------------------------
  // TEST: REQUEST RING MOVED WITH DESCRIPTOR READS IN FLIGHT
  // ---------------------------------------------------------------------------
  // The first +move_after jobs of ring +move_ring go to the old ring in two
  // doorbells. While a descriptor read of the second doorbell is in flight,
  // the ring is disabled and moved with +setup_writes writes (BASE_LO, then
  // BASE_HI, then SIZE), and its other jobs go to the new ring. The other
  // rings run as usual. A descriptor whose read was issued before the clear
  // must complete with the model's record. One whose read was not yet issued
  // may end without a record, because the enable write lands a few cycles
  // after its AXI4-Lite handshake.
  function automatic bit read_covers(int index, longint unsigned low, int bytes);
    return harness.overlaps(harness.memory.read_log[index].address,
                            harness.memory.read_log[index].address + 16 * harness.memory.read_log[index].beats, low, bytes);
  endfunction

  function automatic bit descriptor_read_open(int ring, int first, int count);
    for (int i = harness.first_read; i < harness.memory.read_log.size(); i++)
      if (harness.memory.read_log[i].id == ID_RD_DESC && harness.memory.read_log[i].last_data_cycle < 0)
        for (int k = first; k < first + count; k++)
          if (read_covers(i, harness.ring_jobs[ring][k].desc_addr, 32)) return 1;
    return 0;
  endfunction

  function automatic bit old_ring_read_open(longint unsigned base, int bytes);
    for (int i = harness.first_read; i < harness.memory.read_log.size(); i++)
      if (harness.memory.read_log[i].last_data_cycle < 0 && read_covers(i, base, bytes)) return 1;
    return 0;
  endfunction

  task automatic read_ring_index(int ring, int field, output int unsigned value);
    harness.reg_read(ring_register(ring, field), value);
    value &= 'hFFF;
  endtask

  // Jobs first to first + count - 1 of the ring into the slots from producer
  // on, one doorbell for every run of free slots
  task automatic post_ring(int ring, int first, int count, ref int producer);
    int size = 1 << harness.ring_log2[ring];
    int next = first;
    int unsigned consumer = 0;
    int waited = 0;
    while (next < first + count && waited < 2000) begin
      int free_slots;
      read_ring_index(ring, RING_CONS, consumer);
      free_slots = (int'(consumer) - producer - 1 + size) % size;
      if (free_slots == 0) begin
        repeat (50) @(posedge harness.clk);
        waited++;
        continue;
      end
      for (int k = 0; k < free_slots && next < first + count; k++) begin
        cfec_tb_job job = harness.ring_jobs[ring][next];
        harness.write_descriptor(job, producer);
        harness.arm_faults(job);
        job.posted = 1;
        job.queued = harness.outstanding > 0;
        harness.outstanding++;
        producer = (producer + 1) % size;
        next++;
      end
      harness.reg_write(ring_register(ring, RING_PROD), producer);
      for (int k = first; k < next; k++)
        if (harness.ring_jobs[ring][k].doorbell_cycle < 0) harness.ring_jobs[ring][k].doorbell_cycle = harness.axil.last_write_cycle;
    end
    if (next < first + count) fail($sformatf("ring %0d stayed full, %0d jobs not posted", ring, first + count - next));
  endtask

  int              move_ring = RING_DECODE;
  int              move_writes = 2;
  int              move_after = -1;
  int              first_batch;
  int              moved;
  int              in_flight = 0;
  int              unread = 0;
  int              in_flight_jobs[$];
  longint unsigned old_base;
  int              old_bytes;

  task automatic ring_move_setup();
    void'($value$plusargs("move_ring=%d", move_ring));
    void'($value$plusargs("setup_writes=%d", move_writes));
    void'($value$plusargs("move_after=%d", move_after));
    if (move_ring < 0 || move_ring > 2) fail($sformatf("ring_move: +move_ring=%0d", move_ring));
    else if (move_after < 2 || move_after >= harness.ring_jobs[move_ring].size() || move_after >= (1 << harness.ring_log2[move_ring]))
      fail($sformatf("ring_move: +move_after=%0d with %0d jobs on ring %0d", move_after, harness.ring_jobs[move_ring].size(), move_ring));
    if (move_writes < 1 || move_writes > 3) fail($sformatf("ring_move: +setup_writes=%0d", move_writes));
    if (harness.errors > 0) begin
      test_ended = 1;
      return;
    end
    first_batch = move_after / 2;
    moved = harness.ring_jobs[move_ring].size() - move_after;
    for (int k = 0; k < harness.ring_jobs[move_ring].size(); k++) harness.ring_jobs[move_ring][k].doorbell_cycle = -1;

    harness.manual_ring = move_ring;
  endtask

  task automatic ring_move_start();
    old_base = harness.ring_base[move_ring];
    old_bytes = 32 << harness.ring_log2[move_ring];
  endtask

  task automatic ring_move_branch();
    int producer = 0;
    int fetched = 0;
    int waited = 0;
    int unsigned control;
    int unsigned value;
    longint clear_start;
    longint clear_end;
    // Old ring: the first doorbell fetched, the second in flight
    post_ring(move_ring, 0, first_batch, producer);
    value = 0;
    while (value != first_batch && waited < 5000) begin
      read_ring_index(move_ring, RING_CONS, value);
      waited++;
    end
    check(value == first_batch, $sformatf("ring_move: CONS %0d, never reached the %0d jobs of the first doorbell", value, first_batch));
    post_ring(move_ring, first_batch, move_after - first_batch, producer);
    waited = 0;
    while (!descriptor_read_open(move_ring, first_batch, move_after - first_batch) && waited < 20000) begin
      @(posedge harness.clk);
      waited++;
    end
    if (!descriptor_read_open(move_ring, first_batch, move_after - first_batch))
      fail("ring_move: no descriptor read of the second doorbell was in flight");

    // Clear and move
    harness.reg_read(REG_CTRL, control);
    harness.reg_write(REG_CTRL, control & ~(32'h1 << move_ring));
    clear_start = harness.axil.last_aw_cycle < harness.axil.last_write_cycle ? harness.axil.last_aw_cycle : harness.axil.last_write_cycle;
    clear_end = harness.axil.last_aw_cycle > harness.axil.last_write_cycle ? harness.axil.last_aw_cycle : harness.axil.last_write_cycle;
    harness.retired_base[move_ring].push_back(old_base);
    harness.retired_bytes[move_ring].push_back(old_bytes);
    harness.ring_base[move_ring] = old_base ^ 40'h00_0040_0000;
    if (move_writes >= 2) harness.ring_base[move_ring] += 40'h03_0000_0000;
    harness.reg_write(ring_register(move_ring, RING_BASE_LO), int'(harness.ring_base[move_ring]) & 32'hFFFF_FFF0);
    if (move_writes >= 2) harness.reg_write(ring_register(move_ring, RING_BASE_HI), int'(harness.ring_base[move_ring] >> 32) & 32'hFF);
    if (move_writes >= 3) begin
      harness.ring_log2[move_ring] = harness.ring_log2[move_ring] - 1;
      harness.reg_write(ring_register(move_ring, RING_SIZE), harness.ring_log2[move_ring]);
    end
    read_ring_index(move_ring, RING_CONS, value);
    check(value == 0, $sformatf("ring_move: CONS %0d right after the move, expected 0", value));
    read_ring_index(move_ring, RING_PROD, value);
    check(value == 0, $sformatf("ring_move: PROD %0d right after the move, expected 0", value));

    // What the old ring had done at the clear
    for (int k = 0; k < move_after; k++) begin
      cfec_tb_job job = harness.ring_jobs[move_ring][k];
      int bytes_back = 0;
      bit requested = 0;
      for (int i = harness.first_read; i < harness.memory.read_log.size(); i++) begin
        if (!read_covers(i, job.desc_addr, 32)) continue;
        if (harness.memory.read_log[i].valid_cycle <= clear_end) requested = 1;
        if (harness.memory.read_log[i].last_data_cycle >= 0 && harness.memory.read_log[i].last_data_cycle < clear_start)
          bytes_back += 16 * harness.memory.read_log[i].beats;
      end
      if (bytes_back >= 32) begin
        fetched++;
        continue;
      end
      job.optional = 1;
      if (requested) begin
        in_flight++;
        in_flight_jobs.push_back(k);
      end else begin
        unread++;
      end
    end
    $display("ring_move: ring %0d cleared at cycle %0d, %0d descriptors fetched, %0d in flight, %0d not read",
             move_ring, clear_end, fetched, in_flight, unread);
    check(in_flight > 0, "ring_move: no descriptor read in flight at the clear");

    // Old reads back, nothing posted to the new ring
    waited = 0;
    while (old_ring_read_open(old_base, old_bytes) && waited < 20000) begin
      @(posedge harness.clk);
      waited++;
    end
    check(!old_ring_read_open(old_base, old_bytes), "ring_move: a read of the old ring never returned");
    repeat (50) @(posedge harness.clk);
    read_ring_index(move_ring, RING_CONS, value);
    check(value == 0, $sformatf("ring_move: CONS %0d after the old reads returned, expected 0", value));
    read_ring_index(move_ring, RING_PROD, value);
    check(value == 0, $sformatf("ring_move: PROD %0d after the old reads returned, expected 0", value));
    for (int i = harness.first_read; i < harness.memory.read_log.size(); i++)
      if (read_covers(i, old_base, old_bytes) && harness.memory.read_log[i].valid_cycle > clear_end + 2)
        fail($sformatf("ring_move: descriptor read at %h issued at cycle %0d, after the enable was cleared at %0d",
                       harness.memory.read_log[i].address, harness.memory.read_log[i].valid_cycle, clear_end));

    // New ring
    harness.reg_write(REG_CTRL, control);
    producer = 0;
    post_ring(move_ring, move_after, moved, producer);
  endtask

  task automatic check_ring_move();
    int completed_in_flight = 0;
    for (int k = 0; k < move_after; k++)
      if (harness.ring_jobs[move_ring][k].optional && harness.ring_jobs[move_ring][k].done) completed_in_flight++;
    foreach (in_flight_jobs[i]) begin
      cfec_tb_job job = harness.ring_jobs[move_ring][in_flight_jobs[i]];
      check(job.done, $sformatf("ring_move: job %0d of ring %0d (tag %0d), read in flight at the clear, never completed",
                                in_flight_jobs[i], move_ring, job.tag));
    end
    $display("ring_move: %0d of the %0d descriptors in flight or unread at the clear completed, %0d jobs on the new ring",
             completed_in_flight, in_flight + unread, moved);
  endtask

  // ---------------------------------------------------------------------------
  // TEST: LLR_SCALE REWRITTEN WITH JOBS QUEUED
  // ---------------------------------------------------------------------------
  // Two case files hold the same jobs and differ in LLR_SCALE. The first
  // +rewrite_after jobs are posted, and LLR_SCALE is rewritten +rewrites times,
  // to the new value and back, each time while a queued job's LLRs are being
  // read. A job takes the value when CONS moves past its descriptor, so each of
  // these jobs must match one of the files, and the values that the jobs in
  // ring order used must follow the rewrites in order. Once they have all
  // completed, the rest are posted and must match the new file exactly.
  function automatic bit llr_loading(cfec_tb_job job);
    bit started = 0;
    bit finished = 0;
    int from = harness.memory.read_log.size() - 64;
    if (from < harness.first_read) from = harness.first_read;
    for (int i = from; i < harness.memory.read_log.size(); i++) begin
      if (harness.memory.read_log[i].id != ID_RD_LLR || !read_covers(i, job.in_addr, job.e)) continue;
      started = 1;
      if (read_covers(i, job.in_addr + job.e - 1, 1) && harness.memory.read_log[i].last_data_cycle >= 0) finished = 1;
    end
    return started && !finished;
  endfunction

  function automatic int loading_job(int limit);
    for (int k = 0; k < limit; k++) begin
      cfec_tb_job job = harness.ring_jobs[RING_DECODE][k];
      if (job.posted && !job.done && !job.src_stream && llr_loading(job)) return k;
    end
    return -1;
  endfunction

  int unsigned scale_old = 0;
  int unsigned scale_new = 0;
  int          scale_rewrites = 3;
  bit          either[$];  // both files expect the same record
  longint      epoch_start[$];
  int unsigned epoch_value[$];

  function automatic bit scale_rewrite_arguments();
    if (!$value$plusargs("alternate=%s", alternate_path)) fail("scale_rewrite: no +alternate=PATH given");
    if (!$value$plusargs("rewrite_after=%d", rewrite_after)) fail("scale_rewrite: no +rewrite_after=JOBS given");
    void'($value$plusargs("rewrites=%d", scale_rewrites));
    if (scale_rewrites % 2 == 0) fail($sformatf("scale_rewrite: +rewrites=%0d must be odd to end on the new value", scale_rewrites));
    return harness.errors == 0;
  endfunction

  task automatic scale_rewrite_setup();
    int differing = 0;

    // The files differ in LLR_SCALE alone
    foreach (alternate_offset[j]) begin
      foreach (harness.setup_offset[i]) begin
        if (harness.setup_offset[i] != alternate_offset[j] || harness.setup_value[i] == alternate_value[j]) continue;
        differing++;
        if (alternate_offset[j] != REG_LLR_SCALE)
          fail($sformatf("scale_rewrite: the case files differ at %h, not in LLR_SCALE", alternate_offset[j]));
        scale_old = harness.setup_value[i];
        scale_new = alternate_value[j];
      end
    end
    if (differing != 1) fail($sformatf("scale_rewrite: the case files differ in %0d registers", differing));
    if (alternates.size() != harness.jobs.size() || harness.ring_jobs[RING_DECODE].size() != harness.jobs.size())
      fail("scale_rewrite: the case files hold different jobs, or jobs outside the decode ring");
    if (rewrite_after < 2 || rewrite_after >= harness.jobs.size() || rewrite_after >= 32)
      fail($sformatf("scale_rewrite: +rewrite_after=%0d with %0d jobs", rewrite_after, harness.jobs.size()));
    if (harness.errors > 0) begin
      test_ended = 1;
      return;
    end

    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      either.push_back(job.expects(alternates[i].expect_status, alternates[i].expect_path, alternates[i].expect_metric) &&
                       same_bytes(job.expect_payload, alternates[i].expect_payload));
      job.alternate = alternates[i];
      if (i >= rewrite_after) begin
        job.take_alternate();
        job.alternate = null;
      end
    end

    harness.ring_log2[RING_DECODE] = 5;
    harness.hold_at = rewrite_after;
  endtask

  task automatic scale_rewrite_branch();
    int waited = 0;
    for (int r = 0; r < scale_rewrites; r++) begin
      int loading = -1;
      waited = 0;
      while (waited < 200_000) begin
        loading = harness.records < rewrite_after - 1 ? loading_job(rewrite_after) : -1;
        if (loading >= 0) break;
        @(posedge harness.clk);
        waited++;
      end
      if (loading < 0) begin
        fail($sformatf("scale_rewrite: no queued job loading its LLRs for rewrite %0d", r + 1));
        break;
      end
      harness.reg_write(REG_LLR_SCALE, r % 2 == 0 ? scale_new : scale_old);
      epoch_start.push_back(harness.axil.last_aw_cycle > harness.axil.last_write_cycle ? harness.axil.last_aw_cycle :
                            harness.axil.last_write_cycle);
      epoch_value.push_back(r % 2 == 0 ? scale_new : scale_old);
      $display("scale_rewrite: LLR_SCALE %h at cycle %0d, job %0d loading, %0d records", epoch_value[$], epoch_start[$],
               loading, harness.records);
      repeat ($urandom_range(700, 200)) @(posedge harness.clk);
    end
    waited = 0;
    while (harness.records < rewrite_after && waited < 500_000) begin
      @(posedge harness.clk);
      waited++;
    end
    check(harness.records >= rewrite_after, "scale_rewrite: the queued jobs never completed");
    harness.reg_expect(REG_LLR_SCALE, 32'hFFFF_FFFF, scale_new, "LLR_SCALE after the rewrites");
    harness.hold_at = -1;
  endtask

  task automatic check_scale_rewrite();
    int epoch = 0;
    int queued = 0;

    // Values in ring order against the rewrites, each job taking its value between
    // its doorbell and its record. Two cycles are allowed around every rewrite.
    if (epoch_start.size() == 0) return;
    for (int i = 0; i < rewrite_after; i++) begin
      cfec_tb_job job = harness.ring_jobs[RING_DECODE][i];
      int unsigned used = job.took_alternate ? scale_new : scale_old;
      int chosen = -1;
      if (!job.done) continue;
      if (job.doorbell_cycle < epoch_start[0] && job.record_cycle > epoch_start[0]) queued++;
      for (int e = epoch; e <= epoch_start.size() && chosen < 0; e++) begin
        longint from = e == 0 ? 0 : epoch_start[e-1] - 2;
        longint till = e == epoch_start.size() ? job.record_cycle : epoch_start[e] + 2;
        int unsigned standing = e == 0 ? scale_old : epoch_value[e-1];
        if ((either[i] || standing == used) && from <= job.record_cycle && till >= job.doorbell_cycle) chosen = e;
      end
      $display("SCALE_REWRITE job %0d: doorbell %0d, record %0d, %s value, interval %0d", i, job.doorbell_cycle,
               job.record_cycle, either[i] ? "either" : job.took_alternate ? "new" : "old", chosen);
      if (chosen < 0)
        fail($sformatf("scale_rewrite: job %0d (doorbell %0d, record %0d) used LLR_SCALE %h, which did not stand after the value of the job before it",
                       i, job.doorbell_cycle, job.record_cycle, used));
      else epoch = chosen;
    end
    check(queued > 0, "scale_rewrite: no job was queued across the first rewrite");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: HALTED COMPLETION RING CLEARED
  // ---------------------------------------------------------------------------
  // The record in slot 2 on the second lap of a four-slot ring fails. Software
  // clears CPL_EN, moves the ring (+clear_field: 0 BASE_LO and BASE_HI, 1
  // BASE_LO, 2 SIZE), writes ERR_ACK with +err_ack, and sets CPL_EN again. The
  // halted record must come back in slot 0 of the cleared ring with PHASE 1,
  // and the later records must follow it.
  bit first_seen = 0;

  task automatic completion_clear_setup();
    int field_written = 0;
    void'($value$plusargs("clear_field=%d", field_written));
    harness.ring_log2[RING_COMPLETION] = 2;
    harness.halt_clear = $test$plusargs("err_ack") ? 2 : 1;
    harness.halt_clear_field = field_written;
    if (harness.jobs.size() < 9) fail("completion_clear: the case needs at least 9 jobs");
    if (harness.errors > 0) test_ended = 1;
  endtask

  task automatic completion_clear_start();
    harness.memory.add_write_trigger(harness.ring_base[RING_COMPLETION] + 32, harness.ring_base[RING_COMPLETION] + 48,
                                     RESP_SLVERR, 1, 32'h8000_0000, 32'h0000_0000);
    harness.extra_cpl_faults = 1;
  endtask

  task automatic completion_clear_branch();
    int waited = 0;
    while (!(harness.cpl_on_cycle >= 0 && harness.records > harness.cpl_origin) && waited < 2_000_000) begin
      @(posedge harness.clk);
      waited++;
    end
    if (harness.cpl_on_cycle < 0) fail("completion_clear: the completion ring was never cleared");
    else begin
      int unsigned value;
      first_seen = harness.records > harness.cpl_origin;
      harness.reg_read(REG_STATUS, value);
      check((value & STATUS_CPL_HALTED) == 0, "completion_clear: STATUS.CPL_HALTED still set after the record was written again");
      harness.reg_read(REG_IRQ_STATUS, value);
      check((value & IRQ_STATUS_CPL_WRITE_ERR) == 0, "completion_clear: CPL_WRITE_ERR set again after the clear");
      check(harness.irq_err === |(value[3:1]), $sformatf("completion_clear: o_irq_err %b with IRQ_STATUS %h", harness.irq_err, value));
    end
  endtask

  task automatic check_completion_clear();
    int written_between = 0;
    check(first_seen, "completion_clear: no record in the cleared ring");
    check(harness.memory.triggers_fired == 1, $sformatf("completion_clear: %0d of 1 record faults hit", harness.memory.triggers_fired));
    foreach (harness.memory.write_log[i])
      if (i >= harness.first_write && harness.in_ring(RING_COMPLETION, harness.memory.write_log[i].address,
                                                      harness.memory.write_log[i].address + 16) &&
          harness.memory.write_log[i].valid_cycle > harness.cpl_off_cycle + 2 &&
          harness.memory.write_log[i].valid_cycle < harness.cpl_on_cycle)
        written_between++;
    check(written_between == 0, $sformatf("completion_clear: %0d record writes started while CPL_EN was clear", written_between));
    $display("completion_clear: STATUS %h between the clear and CPL_EN, %0d records after the clear, %0d in all",
             harness.halted_status, harness.records - harness.cpl_origin, harness.records);
  endtask

  // ---------------------------------------------------------------------------
  // TEST: PAYLOAD WRITES HELD BY CPL_EN
  // ---------------------------------------------------------------------------
  // CPL_EN is cleared +pauses times for +pause_cycles each, in turn while a
  // decode payload burst is still sending its data under W backpressure, while
  // a payload address waits for AWREADY, while a payload burst waits for its B
  // response, and while a record write waits for its data or B response. With +split_payloads every payload of two beats or more
  // crosses a 4 KB boundary and goes out in two bursts. From the B response of
  // the CTRL write until CPL_EN is set again, the bursts of at most one more
  // ID 0 write may be presented on AW: one record, or one payload in one burst
  // or in two bursts split at a 4 KB boundary.
  function automatic bit payload_address(longint unsigned low, int beats);
    for (int k = 0; k < harness.ring_jobs[RING_DECODE].size(); k++)
      if (harness.overlaps(low, low + 16 * beats, harness.ring_jobs[RING_DECODE][k].out_addr, harness.ring_jobs[RING_DECODE][k].out_bytes))
        return 1;
    return 0;
  endfunction

  // First burst of the payload that a write belongs to
  function automatic longint payload_start(longint unsigned low, int beats);
    longint first = -1;
    for (int k = 0; k < harness.ring_jobs[RING_DECODE].size(); k++) begin
      cfec_tb_job job = harness.ring_jobs[RING_DECODE][k];
      if (!harness.overlaps(low, low + 16 * beats, job.out_addr, job.out_bytes)) continue;
      for (int i = harness.first_write; i < harness.memory.write_log.size(); i++)
        if (harness.overlaps(harness.memory.write_log[i].address,
                             harness.memory.write_log[i].address + 16 * harness.memory.write_log[i].beats, job.out_addr,
                             job.out_bytes) && (first < 0 || harness.memory.write_log[i].valid_cycle < first))
          first = harness.memory.write_log[i].valid_cycle;
    end
    return first;
  endfunction

  // 0: data still going out, 1: address not yet accepted, 2: data out, no B
  // yet, 3: a record write accepted and not answered
  function automatic bit payload_stage(int kind);
    if (kind == 1)
      return harness.axi_awvalid === 1'b1 && harness.axi_awready === 1'b0 &&
          payload_address(harness.axi_awaddr, int'(harness.axi_awlen) + 1);
    for (int i = harness.first_write; i < harness.memory.write_log.size(); i++) begin
      if (kind == 3 && harness.memory.write_log[i].response_cycle < 0 &&
          harness.in_ring(RING_COMPLETION, harness.memory.write_log[i].address, harness.memory.write_log[i].address + 16))
        return 1;
      if (!payload_address(harness.memory.write_log[i].address, harness.memory.write_log[i].beats)) continue;
      if (kind == 0 && harness.memory.write_log[i].last_data_cycle < 0) return 1;
      if (kind == 2 && harness.memory.write_log[i].last_data_cycle >= 0 && harness.memory.write_log[i].response_cycle < 0) return 1;
    end
    return 0;
  endfunction

  int     payload_pauses = 3;
  int     payload_pause_cycles = 10000;
  int     payload_held_min = 0;
  longint payload_paused[$];
  longint payload_resumed[$];

  task automatic payload_pause_branch();
    int unsigned running = CTRL_DEC_EN | CTRL_BLIND_EN | CTRL_ENC_EN | CTRL_CPL_EN;
    string stage_names[4] = '{"payload data going out", "payload address waiting", "payload B response pending",
                              "a record write open"};
    int kinds = 4;
    for (int p = 0; p < payload_pauses; p++) begin
      int waited = 0;
      while (!payload_stage(p % kinds) && waited < 1_000_000) begin
        @(posedge harness.clk);
        waited++;
      end
      if (!payload_stage(p % kinds)) begin
        fail($sformatf("payload_pause: no moment with %s for pause %0d", stage_names[p % kinds], p + 1));
        break;
      end
      harness.reg_write(REG_CTRL, running & ~CTRL_CPL_EN);
      payload_paused.push_back(harness.axil.last_b_cycle);
      $display("payload_pause: CPL_EN cleared at cycle %0d with %s, %0d records", payload_paused[$], stage_names[p % kinds],
               harness.records);
      repeat (payload_pause_cycles) @(posedge harness.clk);
      harness.reg_write(REG_CTRL, running);
      payload_resumed.push_back(harness.axil.last_aw_cycle < harness.axil.last_write_cycle ? harness.axil.last_aw_cycle :
                        harness.axil.last_write_cycle);
    end
  endtask

  task automatic check_payload_pause();
    int bursts = 0;
    int held_most = 0;

    foreach (payload_paused[p]) begin
      int held = 0;
      int started = 0;
      longint nearest = -1;  // the first write presented after the B response of the clear
      longint first_payload = -1;
      longint unsigned next_address = 0;
      bit record_seen = 0;
      for (int i = harness.first_write; i < harness.memory.write_log.size(); i++) begin
        longint valid = harness.memory.write_log[i].valid_cycle;
        longint unsigned address = harness.memory.write_log[i].address;
        int beats = harness.memory.write_log[i].beats;
        if (valid <= payload_paused[p] || valid >= payload_resumed[p] || harness.memory.write_log[i].id != 0) continue;
        if (nearest < 0 || valid < nearest) nearest = valid;
        started++;
        if (harness.in_ring(RING_COMPLETION, address, address + 16)) begin
          check(started == 1, $sformatf("payload_pause: record write at cycle %0d, %0d cycles after the B response of the clear, is write %0d of the pause",
                                        valid, valid - payload_paused[p], started));
          record_seen = 1;
        end else if (payload_address(address, beats)) begin
          longint first = payload_start(address, beats);
          if (first_payload < 0) begin
            check(!record_seen, $sformatf("payload_pause: payload write at %h after a record write in the pause", address));
            first_payload = first;
          end else begin
            check(first == first_payload && started == 2 && address == next_address && address % 4096 == 0,
                  $sformatf("payload_pause: payload write at %h, cycle %0d, is not the 4 KB continuation of the one write allowed after the clear",
                            address, valid));
          end
          next_address = address + 16 * beats;
        end else begin
          fail($sformatf("payload_pause: write at %h at cycle %0d, %0d cycles after the B response of the clear", address, valid,
                         valid - payload_paused[p]));
        end
      end
      foreach (harness.jobs[i])
        if (harness.jobs[i].last_llr_cycle >= 0 && harness.jobs[i].last_llr_cycle < payload_resumed[p] &&
            harness.jobs[i].record_cycle > payload_resumed[p])
          held++;
      if (held > held_most) held_most = held;
      $display("payload_pause: pause %0d from cycle %0d to %0d, %0d writes started in it, the first %0d cycles after the clear, %0d jobs loaded and held at its end",
               p + 1, payload_paused[p], payload_resumed[p], started, nearest < 0 ? -1 : nearest - payload_paused[p], held);
    end
    for (int i = harness.first_write; i < harness.memory.write_log.size(); i++)
      bursts += payload_address(harness.memory.write_log[i].address, harness.memory.write_log[i].beats);
    $display("payload_pause: %0d payload bursts for %0d jobs", bursts, harness.ring_jobs[RING_DECODE].size());
    check(payload_paused.size() == payload_pauses, $sformatf("payload_pause: %0d of %0d pauses made", payload_paused.size(), payload_pauses));
    check(held_most >= payload_held_min, $sformatf("payload_pause: at most %0d jobs held at the end of a pause, %0d needed", held_most,
                                           payload_held_min));
  endtask

  // ---------------------------------------------------------------------------
  // TEST: TAIL-TABLE REGISTERS
  // ---------------------------------------------------------------------------
  function automatic int unsigned tail_mask(int word);
    return word == 0 ? 32'h0000_F7FF : 32'h83FF_83FF;
  endfunction

  function automatic string tail_name(int entry, int word);
    string names[TAIL_WORDS] = '{"TAIL_T", "TAIL_S01", "TAIL_S23", "TAIL_S45", "TAIL_S67"};
    return $sformatf("%s(%0d)", names[word], entry);
  endfunction

  function automatic int unsigned tail_pattern(int entry, int word, int seed);
    return (32'h9E37_79B9 * (entry * TAIL_WORDS + word + 1) ^ (seed * 32'h85EB_CA6B)) & tail_mask(word);
  endfunction

  task automatic expect_tail_table(int seed, string when);
    for (int entry = 0; entry < 16; entry++)
      for (int word = 0; word < TAIL_WORDS; word++)
        harness.reg_expect(tail_offset(entry, word), 32'hFFFF_FFFF, seed < 0 ? 0 : tail_pattern(entry, word, seed),
                           {tail_name(entry, word), " ", when});
  endtask

  task automatic fill_tail_table(int seed);
    for (int entry = 0; entry < 16; entry++)
      for (int word = 0; word < TAIL_WORDS; word++) harness.reg_write(tail_offset(entry, word), tail_pattern(entry, word, seed));
  endtask

  task automatic test_tail_registers();
    logic [1:0] resp;
    int holes[$];

    expect_tail_table(-1, "after reset");

    // Every bit of every register alone
    for (int entry = 0; entry < 16; entry++)
      for (int word = 0; word < TAIL_WORDS; word++) begin
        int offset = tail_offset(entry, word);
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          harness.reg_write(offset, 32'h1 << bit_index);
          harness.reg_expect(offset, 32'hFFFF_FFFF, (32'h1 << bit_index) & tail_mask(word),
                             $sformatf("%s with bit %0d written", tail_name(entry, word), bit_index));
        end
        harness.reg_write(offset, 32'hFFFF_FFFF);
        harness.reg_expect(offset, 32'hFFFF_FFFF, tail_mask(word), {tail_name(entry, word), " all ones"});
        harness.reg_write(offset, 0);
      end

    // Distinct values everywhere, read after all are written
    fill_tail_table(1);
    expect_tail_table(1, "after the whole table was written");

    // Byte strobes, every pattern on every register
    for (int entry = 0; entry < 16; entry++)
      for (int word = 0; word < TAIL_WORDS; word++) begin
        int offset = tail_offset(entry, word);
        for (int strobe = 0; strobe < 16; strobe++) begin
          int unsigned old_value = tail_pattern(entry, word, 2 + strobe);
          int unsigned new_value = ~old_value;
          int unsigned bytes = 0;
          for (int b = 0; b < 4; b++) if (strobe[b]) bytes |= 32'hFF << (8 * b);
          harness.reg_write(offset, old_value);
          harness.axil.write_strobe(offset, new_value, 4'(strobe), resp);
          check(resp == RESP_OKAY, $sformatf("%s: strobes %b answered %0d", tail_name(entry, word), 4'(strobe), resp));
          harness.reg_expect(offset, 32'hFFFF_FFFF, ((old_value & ~bytes) | (new_value & bytes)) & tail_mask(word),
                             $sformatf("%s after strobes %b", tail_name(entry, word), 4'(strobe)));
        end
      end

    // Holes of every entry and the words around the table
    for (int entry = 0; entry < 16; entry++)
      for (int word = TAIL_WORDS; word < REG_TAIL_STRIDE / 4; word++) holes.push_back(tail_offset(entry, word));
    holes.push_back(REG_TAIL_T0 + 16 * REG_TAIL_STRIDE);
    holes.push_back(REG_TAIL_T0 + 16 * REG_TAIL_STRIDE + 4);
    holes.push_back(REG_TAIL_T0 + 16 * REG_TAIL_STRIDE + 'h20);
    holes.push_back(REG_TAIL_T0 - 4);
    fill_tail_table(3);
    foreach (holes[i]) begin
      harness.axil.read_expect_resp(holes[i], RESP_SLVERR);
      harness.axil.write_expect(holes[i], 32'hFFFF_FFFF, RESP_SLVERR);
      harness.axil.write_strobe(holes[i], 32'h0, 4'hF, resp);
      check(resp == RESP_SLVERR, $sformatf("write of 0 to %h answered %0d", holes[i], resp));
    end
    expect_tail_table(3, "after writes to the holes");
    $display("tail_registers: %0d holes and offsets past the table answered", holes.size());

    // A reset clears the table
    harness.apply_reset(8);
    repeat (3) @(posedge harness.clk);
    expect_tail_table(-1, "after a second reset");
  endtask

  // ---------------------------------------------------------------------------
  // CHECK: CYCLES OF ONE CODE AND ONE ENTRY
  // ---------------------------------------------------------------------------
  // Decode cycles depend on the code and the leaf schedule, never on the LLRs.
  // Two tail entries give one schedule when T, the valid S indices and the
  // effective cap are the same. T = 0 gives the schedule without tail mode, and
  // FORKS of 0 or L - 1 and above give no cap.
  int unsigned tail_words_set[16][TAIL_WORDS];

  function automatic void collect_tail_words();
    tail_words_set = '{default: '{default: 0}};
    foreach (harness.setup_offset[i]) begin
      int offset = harness.setup_offset[i];
      if (offset >= REG_TAIL_T0 && offset < REG_TAIL_T0 + 16 * REG_TAIL_STRIDE && (offset - REG_TAIL_T0) % REG_TAIL_STRIDE < 4 * TAIL_WORDS)
        tail_words_set[(offset - REG_TAIL_T0) / REG_TAIL_STRIDE][((offset - REG_TAIL_T0) % REG_TAIL_STRIDE) / 4] = harness.setup_value[i];
    end
  endfunction

  function automatic string schedule_key(cfec_tb_job job);
    int unsigned t_word;
    int unsigned forks;
    int indices[$];
    string key;
    key = $sformatf("%0d/%0d/%0d", job.link, job.a, job.e);
    if (!job.tail_en) return key;
    t_word = tail_words_set[job.tail_idx][0];
    if ((t_word & 'h7FF) == 0) return key;
    forks = (t_word >> 12) & 'hF;
    if (forks >= L - 1) forks = 0;
    for (int slot = 0; slot < 8; slot++) begin
      int unsigned half = (tail_words_set[job.tail_idx][1 + slot / 2] >> (16 * (slot % 2))) & 'hFFFF;
      if (half[15]) indices.push_back(half & 'h3FF);
    end
    indices.sort();
    key = {key, $sformatf(" T=%0d FORKS=%0d S=", t_word & 'h7FF, forks)};
    foreach (indices[i]) if (i == 0 || indices[i] != indices[i - 1]) key = {key, $sformatf("%0d,", indices[i])};
    return key;
  endfunction

  task automatic check_schedule_cycles();
    int cycles_of[string];
    int job_of[string];
    int compared = 0;
    collect_tail_words();
    foreach (harness.ring_jobs[RING_DECODE][i]) begin
      cfec_tb_job job = harness.ring_jobs[RING_DECODE][i];
      string key;
      if (!decoded_job(job)) continue;
      key = schedule_key(job);
      if (!cycles_of.exists(key)) begin
        cycles_of[key] = job.cycles;
        job_of[key] = job.number;
        continue;
      end
      compared++;
      check(cycles_of[key] == job.cycles,
            $sformatf("same_cycles: job %0d (%s) CYCLES %0d, job %0d of the same schedule %0d", job.number, key,
                      job.cycles, job_of[key], cycles_of[key]));
    end
    foreach (cycles_of[key]) $display("CFEC_SCHEDULE %s cycles=%0d", key, cycles_of[key]);
    check(compared > 0, "same_cycles: no two decoded jobs share a schedule");
  endtask

  // ---------------------------------------------------------------------------
  // BATCHES
  // ---------------------------------------------------------------------------
  // A case with batch lines goes out one batch at a time, each batch once every
  // record of the one before is in, at nominal memory latency. Within a batch a
  // job on another ring than the job before it is posted only once that job is
  // loaded, so that the decoder takes them in file order. A hold batch is posted
  // with CPL_EN clear, which is set again once the batch's stream frame is in.
  localparam int HOLD_MARGIN = 100;  // cycles from the end of the held frame to CPL_EN

  int     batch_total;
  longint hold_release[int];  // batch: cycle of the CTRL write that set CPL_EN again
  int     retry_cost;
  int     retry_hold;

  function automatic void batch_members(int number, ref cfec_tb_job members[$]);
    members.delete();
    foreach (harness.jobs[i]) if (harness.jobs[i].batch == number) members.push_back(harness.jobs[i]);
  endfunction

  // Last LLR of a decode job, or of the first candidate of a blind descriptor
  function automatic longint loaded_cycle(cfec_tb_job job);
    longint result = -1;
    if (job.ring == RING_DECODE) return harness.last_llr_cycle(job);
    if (job.ring != RING_BLIND_SEARCH) return -1;
    for (int i = harness.first_read; i < harness.memory.read_log.size(); i++)
      if (harness.memory.read_log[i].id == ID_RD_LLR && harness.memory.read_log[i].last_data_cycle >= 0 &&
          read_covers(i, job.candidates[0].in_addr + job.candidates[0].e - 1, 1))
        result = harness.memory.read_log[i].last_data_cycle;
    return result;
  endfunction

  task automatic wait_loaded(cfec_tb_job job);
    int waited = 0;
    while (loaded_cycle(job) < 0 && waited < 50000 && !harness.abort) begin
      @(posedge harness.clk);
      waited++;
    end
    if (loaded_cycle(job) < 0) fail($sformatf("job %0d (ring %0d tag %0d) never loaded", job.number, job.ring, job.tag));
  endtask

  task automatic wait_drained();
    int waited = 0;
    while (harness.outstanding > 0 && waited < 500000 && !harness.abort) begin
      @(posedge harness.clk);
      waited++;
    end
    if (harness.outstanding > 0) fail($sformatf("%0d jobs without a record after %0d cycles", harness.outstanding, waited));
  endtask

  task automatic post_job(cfec_tb_job job, ref int producer[3]);
    harness.write_descriptor(job, producer[job.ring]);
    harness.arm_faults(job);
    job.posted = 1;
    job.queued = harness.outstanding > 0;
    harness.outstanding++;
    harness.posted_total++;
    harness.push_frames(job);
    producer[job.ring] = (producer[job.ring] + 1) % (1 << harness.ring_log2[job.ring]);
  endtask

  task automatic ring_doorbell(int ring, int producer, ref cfec_tb_job rung[$]);
    if (rung.size() == 0) return;
    harness.reg_write(ring_register(ring, RING_PROD), producer);
    foreach (rung[i]) rung[i].doorbell_cycle = harness.axil.last_write_cycle;
    rung.delete();
  endtask

  task automatic post_batch(int number, ref int producer[3]);
    cfec_tb_job members[$];
    cfec_tb_job rung[$];
    cfec_tb_job streamed = null;
    batch_members(number, members);
    if (members.size() == 0) return;
    if (members[0].batch_hold) harness.reg_write(REG_CTRL, CTRL_DEC_EN | CTRL_BLIND_EN | CTRL_ENC_EN);
    foreach (members[k]) begin
      if (k > 0 && members[k].ring != members[k - 1].ring) begin
        ring_doorbell(members[k - 1].ring, producer[members[k - 1].ring], rung);
        wait_loaded(members[k - 1]);
      end
      post_job(members[k], producer);
      rung.push_back(members[k]);
      if (members[k].src_stream) streamed = members[k];
    end
    ring_doorbell(members[$].ring, producer[members[$].ring], rung);
    if (!members[0].batch_hold) return;
    if (streamed == null) begin
      fail($sformatf("batch %0d is held without a stream job", number));
    end else begin
      wait_loaded(streamed);
      repeat (HOLD_MARGIN) @(posedge harness.clk);
    end
    harness.reg_write(REG_CTRL, CTRL_DEC_EN | CTRL_BLIND_EN | CTRL_ENC_EN | CTRL_CPL_EN);
    hold_release[number] = harness.axil.last_write_cycle;
  endtask

  task automatic batches_setup();
    batch_total = 0;
    foreach (harness.jobs[i]) begin
      if (harness.jobs[i].batch < 0) fail($sformatf("batches: job %0d has no batch line", i));
      else if (harness.jobs[i].batch >= batch_total) batch_total = harness.jobs[i].batch + 1;
    end
    if (test_name == "retry_latency" &&
        (!$value$plusargs("retry_cost=%d", retry_cost) || !$value$plusargs("retry_hold=%d", retry_hold)))
      fail("retry_latency: +retry_cost and +retry_hold must be given");
    if (harness.errors > 0) begin
      test_ended = 1;
      return;
    end
    harness.memory.nominal = 1;
    harness.axil.gap_max = 0;
    harness.stream.valid_percent = 100;
    harness.manual_all = 1;
  endtask

  task automatic post_batches();
    int producer[3] = '{0, 0, 0};
    for (int b = 0; b < batch_total && !harness.abort; b++) begin
      wait_drained();
      post_batch(b, producer);
    end
  endtask

  // Decode cycles of a job's first attempt, from its CYCLES and ATTEMPT. Every
  // retry takes 3 cycles more.
  function automatic int first_attempt_cycles(cfec_tb_job job);
    return (job.expect_cycles - 3 * job.expect_attempt) / (job.expect_attempt + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // TEST: A RETRY STOPS THE NEXT BLOCK
  // ---------------------------------------------------------------------------
  // Batches in pairs: a DCI without retries and the next job, then a DCI that
  // passes on retry r (r below RETRIES, so that a further retry was still
  // possible) and the same next job. The next job is loaded before the first
  // attempt of the DCI can end, so it is ready when the first decision fails.
  // Once the DCI's last retry has decoded, the next job starts again as it did
  // behind the DCI without retries, so its record follows the DCI's record by
  // the same number of cycles. A pipeline that held the next job until the
  // decision was final would add a decision time, which the test bounds by half
  // of the measured cost of a retry beyond its decode. A retry that let the
  // next job run to its end instead of stopping it would leave that job only
  // its decision after the DCI's record, so the spacing is bounded from below
  // by the same margin.
  //
  // The hold batch holds the write-back of a quick job, so that the DCI's
  // decision waits while block 0 of a segmented stream job decodes and block 1
  // loads. Block 1 can load only once block 0 has decoded, and the decoder
  // serves one block at a time, so a frame that ends within two DCI attempts
  // and one block after the DCI's last LLR leaves no room for a retry before
  // block 1 was loaded. With two or more retries, block 1 is decoding when a
  // later decision of the DCI fails. A stopped block 1 decodes again after the
  // last retry, so the segmented record must follow the DCI's by more than half
  // a block decode. Left running, it would be decided right behind the DCI.
  task automatic check_next_stop(int number, ref cfec_tb_job members[$], ref cfec_tb_job references[$]);
    cfec_tb_job first;
    cfec_tb_job next;
    cfec_tb_job first_reference;
    cfec_tb_job next_reference;
    int tries;
    int decode;
    longint first_loaded;
    longint next_loaded;
    longint reference_loaded;
    longint reference_next_loaded;
    longint spacing;
    longint reference_spacing;
    real overhead;

    if (members.size() != 2 || references.size() != 2) begin
      fail($sformatf("retry_stop: batch %0d or its reference does not hold two jobs", number));
      return;
    end
    first = members[0];
    next = members[1];
    first_reference = references[0];
    next_reference = references[1];
    tries = first.expect_attempt;
    decode = first_attempt_cycles(first);
    first_loaded = loaded_cycle(first);
    next_loaded = loaded_cycle(next);
    reference_loaded = loaded_cycle(first_reference);
    reference_next_loaded = loaded_cycle(next_reference);
    spacing = next.record_cycle - first.record_cycle;
    reference_spacing = next_reference.record_cycle - first_reference.record_cycle;
    overhead = tries > 0 ? real'((first.record_cycle - first_loaded) - (first_reference.record_cycle - reference_loaded) -
                               tries * (decode + 3)) / tries : 0.0;
    $display("CFEC_RETRY_STOP batch=%0d next_ring=%0d next_stream=%0d retries=%0d decode=%0d next_loaded=%0d spacing=%0d reference_spacing=%0d overhead_per_retry=%.1f",
             number, next.ring, next.src_stream, tries, decode, next_loaded - first_loaded, spacing, reference_spacing, overhead);

    check(first.expect_status == STATUS_OK && tries >= 1 && tries < first.retries,
          $sformatf("retry_stop: batch %0d: the first job must pass on a retry before its last", number));
    check(first_reference.retries == 0 && first_reference.expect_status == STATUS_OK,
          $sformatf("retry_stop: batch %0d: the reference job must pass without retries", number));
    check(first.done && next.done && first_reference.done && next_reference.done,
          $sformatf("retry_stop: batch %0d: a record is missing", number));
    check(first_loaded >= 0 && next_loaded >= 0 && next_loaded < first_loaded + decode,
          $sformatf("retry_stop: batch %0d: next job loaded %0d cycles after the retried job, whose first attempt takes %0d",
                    number, next_loaded - first_loaded, decode));
    check(reference_loaded >= 0 && reference_next_loaded >= 0 && reference_next_loaded < reference_loaded + decode,
          $sformatf("retry_stop: batch %0d: next job of the reference loaded %0d cycles after the job before it", number,
                    reference_next_loaded - reference_loaded));
    check(spacing > 0, $sformatf("retry_stop: batch %0d: the next job completed before the retried job", number));
    check(overhead > 0.0, $sformatf("retry_stop: batch %0d: retries cost %.1f cycles each beyond their decode", number, overhead));
    check(real'(spacing - reference_spacing) <= overhead / 2.0,
          $sformatf("retry_stop: batch %0d: the next job completes %0d cycles after the retried job, %0d after a job without retries; it did not restart when the last retry ended (a retry costs %.1f beyond its decode)",
                    number, spacing, reference_spacing, overhead));
    check(real'(reference_spacing - spacing) <= overhead / 2.0,
          $sformatf("retry_stop: batch %0d: the next job completes %0d cycles after the retried job, %0d after a job without retries; it was not decoded again after the last retry (a retry costs %.1f beyond its decode)",
                    number, spacing, reference_spacing, overhead));
  endtask

  task automatic check_block_stop(int number, ref cfec_tb_job members[$]);
    cfec_tb_job first;
    cfec_tb_job segmented;
    int tries;
    int decode;
    int block_decode;
    longint first_loaded;
    longint frame_end;

    if (members.size() != 3 || !members[2].src_stream) begin
      fail($sformatf("retry_stop: batch %0d must hold a quick job, the retried job and a segmented stream job", number));
      return;
    end
    first = members[1];
    segmented = members[2];
    tries = first.expect_attempt;
    decode = first_attempt_cycles(first);
    block_decode = segmented.expect_cycles / 2;
    first_loaded = loaded_cycle(first);
    frame_end = loaded_cycle(segmented);
    $display("CFEC_RETRY_STOP batch=%0d held retries=%0d decode=%0d block_decode=%0d frame_end=%0d room=%0d released=%0d spacing=%0d",
             number, tries, decode, block_decode, frame_end - first_loaded, 2 * decode + block_decode + 3,
             hold_release[number] - first_loaded, segmented.record_cycle - first.record_cycle);

    check(first.expect_status == STATUS_OK && tries >= 2 && tries < first.retries,
          $sformatf("retry_stop: batch %0d: the retried job must pass on retry 2 or later, before its last", number));
    check(segmented.retries == 0 && segmented.expect_attempt == 0 && segmented.expect_status == STATUS_OK,
          $sformatf("retry_stop: batch %0d: the segmented job must pass without retries", number));
    check(first_loaded >= 0 && frame_end >= 0 && frame_end - first_loaded <= 2 * decode + block_decode + 3,
          $sformatf("retry_stop: batch %0d: block 1 loaded %0d cycles after the retried job, room for a retry before it (%0d)",
                    number, frame_end - first_loaded, 2 * decode + block_decode + 3));
    check(hold_release.exists(number) && frame_end < hold_release[number] && first.record_cycle > hold_release[number],
          $sformatf("retry_stop: batch %0d: CPL_EN set before block 1 was loaded", number));
    check(segmented.done && first.done && segmented.record_cycle - first.record_cycle > block_decode / 2,
          $sformatf("retry_stop: batch %0d: the segmented record follows the retried job's by %0d cycles, block 1 was not decoded again",
                    number, segmented.record_cycle - first.record_cycle));
  endtask

  task automatic check_retry_stop();
    int compared = 0;
    int held = 0;
    for (int b = 0; b < batch_total; b++) begin
      cfec_tb_job members[$];
      cfec_tb_job references[$];
      batch_members(b, members);
      if (members.size() == 0) continue;
      if (members[0].batch_hold) begin
        check_block_stop(b, members);
        held++;
      end else if (members[0].batch_reference >= 0) begin
        batch_members(members[0].batch_reference, references);
        check_next_stop(b, members, references);
        compared++;
      end
    end
    check(compared > 0 && held > 0, $sformatf("retry_stop: %0d compared and %0d held batches", compared, held));
  endtask

  // ---------------------------------------------------------------------------
  // TEST: LATENCY WITH RETRIES
  // ---------------------------------------------------------------------------
  // A failing job and a clean job queued behind it, first with RETRIES 0 and then
  // with retries. Against the first pair, the job retried n times may complete at
  // most n times +retry_cost cycles later, and the job behind it at most that
  // plus +retry_hold, the retry cost and load hold of the code in the interface
  // specification. The job with RETRIES 0 finds the decoder idle and must meet
  // +latency_limit.
  //
  // A batch may hold more queued jobs, and a job with retries may pass at once
  // (n = 0). Every queued job's record is also timed from the first job's last
  // LLR, because a load that waits for a held half starts late and its own
  // latency hides the wait.
  task automatic check_retry_latency();
    int compared = 0;
    for (int b = 0; b < batch_total; b++) begin
      cfec_tb_job members[$];
      cfec_tb_job references[$];
      cfec_tb_job failing;
      cfec_tb_job queued;
      cfec_tb_job failing_reference;
      cfec_tb_job queued_reference;
      longint latency;
      longint queued_latency;
      longint reference_latency;
      longint reference_queued_latency;
      int tries;
      int decode;
      int bound;
      batch_members(b, members);
      if (members.size() == 0 || members[0].batch_reference < 0) continue;
      batch_members(members[0].batch_reference, references);
      if (members.size() < 2 || references.size() != members.size()) begin
        fail($sformatf("retry_latency: batch %0d or its reference does not hold two or more jobs", b));
        continue;
      end
      failing = members[0];
      queued = members[members.size() - 1];
      failing_reference = references[0];
      queued_reference = references[references.size() - 1];
      tries = failing.expect_retries_run;
      decode = failing_reference.expect_cycles;
      bound = tries * retry_cost;
      latency = failing.record_cycle - failing.last_llr_cycle;
      queued_latency = queued.record_cycle - queued.last_llr_cycle;
      reference_latency = failing_reference.record_cycle - failing_reference.last_llr_cycle;
      reference_queued_latency = queued_reference.record_cycle - queued_reference.last_llr_cycle;
      $display("CFEC_RETRY_LATENCY batch=%0d status=%s retries=%0d decode=%0d latency=%0d reference=%0d queued=%0d queued_reference=%0d bound=%0d",
               b, status_name(failing.expect_status), tries, decode, latency, reference_latency, queued_latency,
               reference_queued_latency, bound);
      check(failing.retries > 0 && failing_reference.retries == 0 && failing_reference.a == failing.a && failing_reference.e == failing.e,
            $sformatf("retry_latency: batch %0d must give RETRIES to the job of batch %0d", b, members[0].batch_reference));
      check(failing.last_llr_cycle >= 0 && queued.last_llr_cycle >= 0 && failing_reference.last_llr_cycle >= 0 &&
            queued_reference.last_llr_cycle >= 0, $sformatf("retry_latency: batch %0d: a latency was not measured", b));
      check(latency - reference_latency <= bound,
            $sformatf("retry_latency: batch %0d: %0d retries add %0d cycles, bound %0d", b, tries, latency - reference_latency, bound));
      check(queued_latency - reference_queued_latency <= bound + retry_hold,
            $sformatf("retry_latency: batch %0d: the queued job waits %0d cycles more, bound %0d", b,
                      queued_latency - reference_queued_latency, bound + retry_hold));

      // Queued records from the first job's last LLR
      for (int k = 1; k < members.size(); k++) begin
        longint delay = (members[k].record_cycle - failing.last_llr_cycle) -
                        (references[k].record_cycle - failing_reference.last_llr_cycle);
        $display("CFEC_RETRY_QUEUED batch=%0d job=%0d delay=%0d bound=%0d", b, members[k].number, delay, bound + retry_hold);
        check(members[k].done && references[k].done && delay <= bound + retry_hold,
              $sformatf("retry_latency: batch %0d: queued job %0d completes %0d cycles later from the first job's last LLR, bound %0d",
                        b, members[k].number, delay, bound + retry_hold));
      end

      if (harness.latency_limit > 0) begin
        check(reference_latency <= harness.latency_limit,
              $sformatf("retry_latency: batch %0d: latency %0d with RETRIES 0, limit %0d", b, reference_latency, harness.latency_limit));
        check(latency <= harness.latency_limit + bound,
              $sformatf("retry_latency: batch %0d: latency %0d, limit %0d and %0d for the retries", b, latency,
                        harness.latency_limit, bound));
      end
      compared++;
    end
    check(compared > 0, "retry_latency: no batch with a reference");
  endtask

  // ---------------------------------------------------------------------------
  // TEST: RING CLEAR OR BUS ERRORS WHILE A RETRY RUNS
  // ---------------------------------------------------------------------------
  // The first decode job of the case fails every one of four or more retries.
  // It is posted alone (with the job after it for a clear), and the event comes
  // +latency_limit to +latency_limit + D cycles after its last LLR: its first
  // decision is then made, and its last retry cannot have ended, because the
  // decoder needs D + n (D + 3) cycles for its attempts. A clear disables and
  // moves the decode ring, and every other job goes to the new ring. For bus
  // errors every other job is posted at the event, so that their descriptor and
  // LLR read errors come while the retries run.
  function automatic bit retried_head_ok(cfec_tb_job first);
    return first != null && first.retries != 0 && first.expect_status == STATUS_CRC_FAIL && first.expect_attempt >= 4 &&
        harness.latency_limit > 0;
  endfunction

  function automatic int retries_end(cfec_tb_job job);
    int decode = first_attempt_cycles(job);
    return decode + job.expect_attempt * (decode + 3);
  endfunction

  task automatic wait_for_retry(cfec_tb_job first, output longint first_loaded, output longint event_cycle);
    int decode = first_attempt_cycles(first);
    longint target;
    wait_loaded(first);
    first_loaded = loaded_cycle(first);
    target = first_loaded + harness.latency_limit + $urandom_range(decode, 0);
    while (harness.cycle < target && !harness.abort) @(posedge harness.clk);
    event_cycle = harness.cycle;
    check(!first.done, $sformatf("retry event: job %0d completed before the event", first.number));
    check(event_cycle - first_loaded < retries_end(first) - decode,
          $sformatf("retry event: %0d cycles after the last LLR, the retries may have ended", event_cycle - first_loaded));
    $display("retry event at cycle %0d, %0d cycles after the last LLR of job %0d, whose attempts need %0d", event_cycle,
             event_cycle - first_loaded, first.number, retries_end(first));
  endtask

  // The first count decode jobs in one doorbell
  task automatic post_decode_head(int count, ref int producer[3]);
    cfec_tb_job rung[$];
    for (int k = 0; k < count; k++) begin
      post_job(harness.ring_jobs[RING_DECODE][k], producer);
      rung.push_back(harness.ring_jobs[RING_DECODE][k]);
    end
    ring_doorbell(RING_DECODE, producer[RING_DECODE], rung);
  endtask

  // Every other job, one doorbell a ring
  task automatic post_rest(int decode_from, ref int producer[3]);
    cfec_tb_job rung[$];
    for (int r = 0; r < 3; r++) begin
      for (int k = r == RING_DECODE ? decode_from : 0; k < harness.ring_jobs[r].size(); k++) begin
        post_job(harness.ring_jobs[r][k], producer);
        rung.push_back(harness.ring_jobs[r][k]);
      end
      ring_doorbell(r, producer[r], rung);
    end
  endtask

  string           event_kind = "";
  int              event_old_jobs;
  longint          event_first_loaded = -1;
  longint          event_cycle = -1;
  longint unsigned event_old_base;

  task automatic retry_event_setup();
    void'($value$plusargs("retry_event=%s", event_kind));
    if (event_kind != "clear" && event_kind != "bus_error") fail($sformatf("retry_event: +retry_event=%s", event_kind));
    if (!retried_head_ok(harness.ring_jobs[RING_DECODE].size() > 0 ? harness.ring_jobs[RING_DECODE][0] : null))
      fail("retry_event: the first decode job must fail four or more retries, and +latency_limit must be given");
    if (harness.errors > 0) begin
      test_ended = 1;
      return;
    end
    event_old_jobs = event_kind == "clear" ? 2 : 1;
    harness.manual_all = 1;
  endtask

  task automatic retry_event_branch();
    cfec_tb_job first = harness.ring_jobs[RING_DECODE][0];
    int producer[3] = '{0, 0, 0};
    int unsigned control;
    int unsigned value;

    post_decode_head(event_old_jobs, producer);
    wait_for_retry(first, event_first_loaded, event_cycle);

    if (event_kind == "clear") begin
      read_ring_index(RING_DECODE, RING_CONS, value);
      check(value == event_old_jobs, $sformatf("retry_event: CONS %0d before the clear, expected %0d", value, event_old_jobs));
      harness.reg_read(REG_CTRL, control);
      harness.reg_write(REG_CTRL, control & ~CTRL_DEC_EN);
      harness.retired_base[RING_DECODE].push_back(event_old_base);
      harness.retired_bytes[RING_DECODE].push_back(32 << harness.ring_log2[RING_DECODE]);
      harness.ring_base[RING_DECODE] = event_old_base ^ 40'h00_0040_0000;
      harness.reg_write(ring_register(RING_DECODE, RING_BASE_LO), int'(harness.ring_base[RING_DECODE]) & 32'hFFFF_FFF0);
      read_ring_index(RING_DECODE, RING_CONS, value);
      check(value == 0, $sformatf("retry_event: CONS %0d after the clear", value));
      read_ring_index(RING_DECODE, RING_PROD, value);
      check(value == 0, $sformatf("retry_event: PROD %0d after the clear", value));
      check(!first.done, "retry_event: the retried job completed during the clear");
      harness.reg_write(REG_CTRL, control);
      producer[RING_DECODE] = 0;
      harness.cons_expect[RING_DECODE] =
          (harness.ring_jobs[RING_DECODE].size() - event_old_jobs) % (1 << harness.ring_log2[RING_DECODE]);
    end

    post_rest(event_old_jobs, producer);
  endtask

  // Decode-ring read errors behind the retried job, while its retries still ran
  task automatic check_retry_event();
    cfec_tb_job first = harness.ring_jobs[RING_DECODE][0];
    int faults_seen = 0;
    if (event_kind != "bus_error") return;
    for (int i = harness.first_read; i < harness.memory.read_log.size(); i++) begin
      longint at = harness.memory.read_log[i].last_data_cycle;
      if (harness.memory.read_log[i].resp == RESP_OKAY) continue;
      $display("retry event: read error at %h, ID %0d, %0d cycles after the last LLR of job %0d", harness.memory.read_log[i].address,
               harness.memory.read_log[i].id, at - event_first_loaded, first.number);
      foreach (harness.ring_jobs[RING_DECODE][k]) begin
        cfec_tb_job job = harness.ring_jobs[RING_DECODE][k];
        if (read_covers(i, job.desc_addr, 32) || (!job.src_stream && read_covers(i, job.in_addr, job.e))) begin
          faults_seen++;
          check(at >= event_cycle && at - event_first_loaded < retries_end(first),
                $sformatf("retry_event: read error of job %0d at %0d cycles after the last LLR of job %0d, outside its retries",
                          k, at - event_first_loaded, first.number));
        end
      end
    end
    check(faults_seen >= 2, $sformatf("retry_event: %0d decode-ring read errors seen, expected 2", faults_seen));
  endtask

  // ---------------------------------------------------------------------------
  // CASE RUN
  // ---------------------------------------------------------------------------
  // A Verilator build copies a task into each of its calls, and the harness
  // tasks that load and run a case are large. Every test therefore reaches them
  // through the main block below, with its own steps in the dispatch tasks
  // here. A step must keep its process and its place among the fork branches,
  // because each process draws its own random numbers.
  function automatic bit alternate_arguments();
    bit ready;
    case (test_name)
      "rnti_toggle": ready = rnti_toggle_arguments();
      "tail_rewrite": ready = tail_rewrite_arguments();
      "scale_rewrite": ready = scale_rewrite_arguments();
      default: return 0;
    endcase
    if (!ready) test_ended = 1;
    return ready;
  endfunction

  // Encode outputs moved to fresh 4 KB pages. The old buffers stay allocated and no random
  // number is drawn, so the rest of the layout is unchanged.
  function automatic void place_encode_pages();
    foreach (harness.jobs[i]) begin
      cfec_tb_job job = harness.jobs[i];
      if (job.ring != RING_ENCODE) continue;
      job.out_addr = ((harness.next_free + 4095) / 4096) * 4096;
      harness.next_free = job.out_addr + 4096;
      harness.memory.clear_range(job.out_addr, ((job.out_bytes + 15) / 16) * 16 + 16);
    end
  endfunction

  // Right after start_case
  task automatic case_started();
    if (encode_pages) place_encode_pages();
    case (test_name)
      "completion_error": begin
        // First lap at slot 1, second lap at slot 2
        harness.memory.add_write_trigger(harness.ring_base[RING_COMPLETION] + 16, harness.ring_base[RING_COMPLETION] + 32,
                                         RESP_SLVERR, 1, 32'h8000_0000, 32'h8000_0000);
        harness.memory.add_write_trigger(harness.ring_base[RING_COMPLETION] + 32, harness.ring_base[RING_COMPLETION] + 48,
                                         RESP_SLVERR, 1, 32'h8000_0000, 32'h0000_0000);
        harness.extra_cpl_faults = 2;
      end
      "coalescing": coalescing_start();
      "busy_registers": busy_registers_start();
      "rnti_toggle": rnti_toggle_start();
      "ring_move": ring_move_start();
      "completion_clear": completion_clear_start();
      "retry_event": event_old_base = harness.ring_base[RING_DECODE];
      default: ;
    endcase
  endtask

  // Beside the software
  task automatic software_branch();
    case (test_name)
      "reset": reset_traffic();
      "coalescing": coalescing_branch();
      "completion_pause": completion_pause_branch();
      "busy_registers": register_churn(churn_error_ack, churn_operations);
      "rnti_toggle": rnti_toggle_branch();
      "tail_rewrite": tail_rewrite_branch();
      "ring_move": ring_move_branch();
      "scale_rewrite": scale_rewrite_branch();
      "completion_clear": completion_clear_branch();
      "payload_pause": payload_pause_branch();
      "retry_stop", "retry_latency": post_batches();
      "retry_event": retry_event_branch();
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // TEST SELECTION
  // ---------------------------------------------------------------------------
  initial begin
    int seed_value;
    int value;
    string load_path;

    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("watchdog=%d", value)) harness.watchdog_limit = value;
    if ($value$plusargs("ring_log2=%d", value)) for (int r = 0; r < 3; r++) harness.ring_log2[r] = value;
    if ($value$plusargs("cpl_log2=%d", value)) harness.ring_log2[RING_COMPLETION] = value;
    if ($value$plusargs("latency_min=%d", value)) harness.memory.latency_min = value;
    if ($value$plusargs("latency_max=%d", value)) harness.memory.latency_max = value;
    if ($value$plusargs("ready_percent=%d", value)) harness.memory.ready_percent = value;
    if ($value$plusargs("wready_percent=%d", value)) harness.memory.wready_percent = value;
    if ($value$plusargs("valid_percent=%d", value)) harness.stream.valid_percent = value;
    if ($value$plusargs("no_interleave=%d", value)) harness.memory.interleave = (value == 0);
    if ($value$plusargs("latency_limit=%d", value)) harness.latency_limit = value;
    if ($test$plusargs("page_aligned")) harness.page_aligned = 1;
    if ($test$plusargs("encode_pages")) encode_pages = 1;
    if ($test$plusargs("split_payloads")) harness.split_payloads = 1;
    if ($test$plusargs("decerr")) harness.fault_resp = RESP_DECERR;
    if ($test$plusargs("verbose")) harness.verbose = 1;
    if ($value$plusargs("stall_limit=%d", value)) harness.stall_limit = value;
    if ($value$plusargs("doorbell_repeat=%d", value)) harness.doorbell_repeat = value;
    build_register_table();

    // This test makes the first reset itself
    if (test_name == "reset_from_x") begin
      test_reset_from_x();
      harness.finish_test(test_name);
    end

    harness.apply_reset(8);
    repeat (3) @(posedge harness.clk);

    // Case files, with a second file read between two loads of the case
    if (!(test_name inside {"registers", "software_header", "tail_registers", "retry_registers"})) begin
      if (!$value$plusargs("case=%s", case_path)) fail("no +case=PATH given");
      else load_path = case_path;
    end
    for (int stage = 0; stage == 0 || load_path != ""; stage++) begin
      if (load_path != "") harness.load_case(load_path);
      load_path = "";
      if (stage == 0) begin
        if (alternate_arguments()) load_path = alternate_path;
      end else if (stage == 1) begin
        alternates = harness.jobs;
        alternate_offset = harness.setup_offset;
        alternate_value = harness.setup_value;
        load_path = case_path;
      end
    end

    // Setup
    if (!test_ended)
      case (test_name)
        "case": ;

        "latency": begin
          harness.serial = 1;
          harness.memory.nominal = 1;
          harness.stream.valid_percent = 100;
          harness.axil.gap_max = 0;
        end

        // Jobs are posted in pairs, so the second of each pair waits behind the
        // first. The limit applies to the first only.
        "latency_queued": begin
          harness.serial = 1;
          harness.serial_batch = 2;
          harness.memory.nominal = 1;
          harness.axil.gap_max = 0;
          if (harness.jobs.size() < 2) fail("latency_queued: the case needs at least 2 jobs");
        end

        "ring_wrap": begin
          for (int r = 0; r < 4; r++) harness.ring_log2[r] = 1;
          if (harness.jobs.size() < 3) fail("ring_wrap: the case needs at least 3 jobs");
        end

        "completion_full": begin
          harness.ring_log2[RING_COMPLETION] = 2;
          harness.full_wait = 1;
          if (harness.jobs.size() < 4) fail("completion_full: the case needs at least 4 jobs");
        end

        "completion_error": begin
          automatic int size = 4;
          harness.ring_log2[RING_COMPLETION] = 2;
          if (harness.jobs.size() < size + 3) fail($sformatf("completion_error: the case needs at least %0d jobs", size + 3));
        end

        "coalescing": begin
          coal_records = 2 * coal_count;
          if ($test$plusargs("timer_only")) coal_records = 0;
          harness.serial = 1;
          software_beside = 1;
          case_finished = 0;
        end

        "blind_throughput": begin
          void'($value$plusargs("overhead_limit=%d", overhead_limit));
          // Each ring's jobs go in one doorbell, and the rings one after the other
          harness.serial = 1;
          harness.serial_batch = 64;
          for (int r = 0; r < 3; r++) harness.ring_log2[r] = 7;
          harness.memory.nominal = 1;
          harness.axil.gap_max = 0;
        end

        "load_overlap": begin
          harness.serial = 1;
          harness.serial_batch = 2;
          harness.memory.nominal = 1;
          harness.axil.gap_max = 0;
        end

        "segment_cycles": ;

        "encode_throughput": begin
          harness.serial = 1;
          harness.serial_batch = 64;
          for (int r = 0; r < 3; r++) harness.ring_log2[r] = 7;
          harness.memory.nominal = 1;
          harness.axil.gap_max = 0;
        end

        "completion_pause": begin
          void'($value$plusargs("pause_cycles=%d", cpl_pause_cycles));
          void'($value$plusargs("held_jobs=%d", cpl_held_min));
          software_beside = 1;
        end

        // The case runs once up to the reset and then again from scratch
        "reset": begin
          reset_setup();
          software_beside = 1;
          case_finished = 0;
          case_passes = 2;
        end

        "busy_registers": begin
          busy_registers_setup();
          software_beside = 1;
        end

        // Every ring moved after each +relocate_every descriptors
        "relocate": begin
          if (!$value$plusargs("relocate_every=%d", value)) fail("relocate: no +relocate_every=DESCRIPTORS given");
          harness.relocate_every = value;
          harness.relocate_sizes = $test$plusargs("relocate_sizes");
        end

        "rnti_toggle": begin
          rnti_toggle_setup();
          software_beside = 1;
        end

        "registers": begin
          test_registers();
          case_passes = 0;
        end

        "software_header": begin
          test_software_header();
          case_passes = 0;
        end

        "tail_saving": begin
          harness.serial = 1;
          harness.memory.nominal = 1;
        end

        "tail_rewrite": begin
          tail_rewrite_setup();
          software_beside = 1;
        end

        "tail_registers": begin
          test_tail_registers();
          case_passes = 0;
        end

        "ring_move": begin
          ring_move_setup();
          software_beside = 1;
        end

        "scale_rewrite": begin
          scale_rewrite_setup();
          software_beside = 1;
        end

        "completion_clear": begin
          completion_clear_setup();
          software_beside = 1;
        end

        "payload_pause": begin
          void'($value$plusargs("pauses=%d", payload_pauses));
          void'($value$plusargs("pause_cycles=%d", payload_pause_cycles));
          void'($value$plusargs("held_jobs=%d", payload_held_min));
          harness.axil.gap_max = 0;
          software_beside = 1;
        end

        "retry_registers": begin
          test_retry_registers();
          case_passes = 0;
        end

        // One batch at a time, posted by the test
        "retry_stop", "retry_latency": begin
          batches_setup();
          software_beside = 1;
        end

        "retry_event": begin
          retry_event_setup();
          software_beside = 1;
        end

        default: begin
          fail($sformatf("unknown test %s", test_name));
          case_passes = 0;
        end
      endcase

    // Case run
    for (int pass = 0; pass < case_passes && !test_ended; pass++) begin
      harness.start_case();
      case_started();
      if (software_beside) begin
        software_done = 0;
        fork
          begin
            harness.run_software();
            software_done = 1;
          end
          software_branch();
        join
      end else begin
        harness.run_software();
      end
      if (case_finished) begin
        if (test_name == "ring_move") harness.cons_expect[move_ring] = moved % (1 << harness.ring_log2[move_ring]);
        harness.finish_case();
      end
      if (pass + 1 < case_passes) reset_restart();
    end

    // Checks
    if (!test_ended)
      case (test_name)
        "case": if ($test$plusargs("same_cycles")) check_schedule_cycles();

        "latency":
          if (harness.latency_limit > 0)
            check(harness.latency_idle_count == harness.jobs.size(),
                  $sformatf("latency: %0d of %0d jobs measured", harness.latency_idle_count, harness.jobs.size()));

        "latency_queued": begin
          check(harness.latency_queued_count == harness.jobs.size() / 2,
                $sformatf("latency_queued: %0d queued jobs measured, %0d expected", harness.latency_queued_count,
                          harness.jobs.size() / 2));
          check(harness.latency_idle_count == harness.jobs.size() - harness.jobs.size() / 2,
                $sformatf("latency_queued: %0d idle jobs measured", harness.latency_idle_count));
        end

        "completion_full": begin
          check(harness.full_seen > 0, "completion_full: the completion ring never filled");
          $display("completion_full: records held while the ring was full: %0d decode, %0d blind, %0d encode",
                   harness.held_records[RING_DECODE], harness.held_records[RING_BLIND_SEARCH],
                   harness.held_records[RING_ENCODE]);
          check(harness.held_records.sum() > 0, "completion_full: no record waited while the completion ring was full");
          if ($test$plusargs("blind_held")) check_blind_held();
        end

        "completion_error":
          check(harness.memory.triggers_fired == 2, $sformatf("completion_error: %0d of 2 record faults hit", harness.memory.triggers_fired));

        "coalescing": check_coalescing();

        "blind_throughput": check_blind_throughput();

        "load_overlap": check_load_overlap();

        "segment_cycles": check_segment_cycles();

        "encode_throughput": check_encode_throughput();

        "completion_pause": check_completion_pause();

        "busy_registers": check_busy_registers();

        "relocate": begin
          check(harness.relocations > 0, "relocate: the rings were never moved");
          harness.relocate_every = 0;
        end

        "rnti_toggle": check_rnti_toggle();

        "tail_saving": check_tail_saving();

        "tail_rewrite": check_tail_rewrite();

        "ring_move": check_ring_move();

        "scale_rewrite": check_scale_rewrite();

        "completion_clear": check_completion_clear();

        "payload_pause": check_payload_pause();

        "retry_stop": check_retry_stop();

        "retry_latency": check_retry_latency();

        "retry_event": check_retry_event();

        default: ;
      endcase

    harness.finish_test(test_name);
  end

endmodule
