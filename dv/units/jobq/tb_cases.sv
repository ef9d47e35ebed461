// Directed cases of the job queues, each started from reset.
module tb_cases;
  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int CASE_CYCLES = 5000;
  localparam logic [39:0] DEC_BASE = 40'h01_0000_1000;
  localparam logic [39:0] DEC_BASE_MOVED = 40'h01_0000_8000;
  localparam logic [39:0] CPL_BASE = 40'h02_0000_0000;
  localparam logic [39:0] CPL_BASE_MOVED = 40'h02_0000_1000;
  localparam logic [39:0] OUT_BASE = 40'h03_0000_0000;
  localparam logic [39:0] LLR_BASE = 40'h04_0000_0000;
  localparam int OUT_STRIDE = 'h100;
  localparam int CPL_LOG2 = 3;

  typedef enum int {
    WINDOW_BEFORE,  // lands at the edge that takes the first beat
    WINDOW_SAME  // lands at the edge that takes the second beat, too late for the copy
  } window_e;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND ERRORS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string case_name = "reset";

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d, %s: %s", cycle, case_name, message);
  endtask

  // Waits for a condition, and a case that does not reach it within CASE_CYCLES fails.
  `define WAIT_FOR(condition, what) \
    begin \
      longint deadline; \
      deadline = cycle + CASE_CYCLES; \
      while (!(condition) && (cycle < deadline)) @(posedge clk); \
      if (!(condition)) fail($sformatf("watchdog: no %s", what)); \
    end

  // ---------------------------------------------------------------------------
  // REGISTERS AS SOFTWARE SETS THEM
  // ---------------------------------------------------------------------------
  regs_cfg_t cfg;
  logic [RINGS-1:0] ring_en;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] ring_base;
  logic [RINGS-1:0][3:0] ring_log2;
  logic [RINGS-1:0] ring_clear;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] req_prod;
  logic [RING_IDX_W-1:0] cpl_cons;
  logic [SCALE_W-1:0] scale_factor;
  logic [SHIFT_W-1:0] scale_shift;
  logic err_ack;

  always_comb begin
    cfg = '0;
    cfg.ring_en = ring_en;
    cfg.ring_base = ring_base;
    cfg.ring_log2 = ring_log2;
    cfg.ring_clear = ring_clear;
    cfg.req_prod = req_prod;
    cfg.cpl_cons = cpl_cons;
    cfg.scale_factor = scale_factor;
    cfg.scale_shift = scale_shift;
    cfg.err_ack = err_ack;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] req_cons;
  logic [RING_IDX_W-1:0] cpl_prod;
  logic cpl_halted;
  cpl_t err_rec;
  logic [RING_IDX_W-1:0] err_slot;
  logic stat_job;
  logic cpl_write_err_event;

  logic rd_req_valid;
  logic rd_req_ready;
  logic [AXI_ADDR_W-1:0] rd_req_addr;
  logic rd_data_valid;
  logic rd_data_ready;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_data_last;

  logic wr_req_valid;
  logic wr_req_ready;
  logic [AXI_ADDR_W-1:0] wr_req_addr;
  logic [DMA_LEN_W-1:0] wr_req_bytes;
  logic wr_data_valid;
  logic wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic wr_done_valid;
  logic wr_done_err;

  logic dec_job_valid;
  logic dec_job_ready;
  job_t dec_job;
  logic dec_res_valid;
  logic dec_res_ready;
  dec_result_t dec_res;
  logic pay_valid;
  logic pay_ready;
  logic [AXI_DATA_W-1:0] pay_data;

  cfec_jobq u_jobq (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cfg                (cfg),
      .o_req_cons           (req_cons),
      .o_cpl_prod           (cpl_prod),
      .o_cpl_halted         (cpl_halted),
      .o_err_rec            (err_rec),
      .o_err_slot           (err_slot),
      .o_stat_job           (stat_job),
      .o_stat_crc_fail      (),
      .o_stat_error         (),
      .o_stat_retry_ok      (),
      .o_cpl_written        (),
      .o_job_err_event      (),
      .o_cpl_write_err_event(cpl_write_err_event),
      .o_idle               (),
      .o_rd_req_valid       (rd_req_valid),
      .i_rd_req_ready       (rd_req_ready),
      .o_rd_req_addr        (rd_req_addr),
      .o_rd_req_bytes       (),
      .i_rd_data_valid      (rd_data_valid),
      .o_rd_data_ready      (rd_data_ready),
      .i_rd_data            (rd_data),
      .i_rd_data_last       (rd_data_last),
      .i_rd_data_err        (1'b0),
      .o_tbl_req_valid      (),
      .i_tbl_req_ready      (1'b1),
      .o_tbl_req_addr       (),
      .o_tbl_req_bytes      (),
      .i_tbl_data_valid     (1'b0),
      .o_tbl_data_ready     (),
      .i_tbl_data           ('0),
      .i_tbl_data_last      (1'b0),
      .i_tbl_data_err       (1'b0),
      .o_wr_req_valid       (wr_req_valid),
      .i_wr_req_ready       (wr_req_ready),
      .o_wr_req_addr        (wr_req_addr),
      .o_wr_req_bytes       (wr_req_bytes),
      .o_wr_data_valid      (wr_data_valid),
      .i_wr_data_ready      (wr_data_ready),
      .o_wr_data            (wr_data),
      .i_wr_done_valid      (wr_done_valid),
      .i_wr_done_err        (wr_done_err),
      .o_dec_job_valid      (dec_job_valid),
      .i_dec_job_ready      (dec_job_ready),
      .o_dec_job            (dec_job),
      .i_dec_res_valid      (dec_res_valid),
      .o_dec_res_ready      (dec_res_ready),
      .i_dec_res            (dec_res),
      .i_pay_valid          (pay_valid),
      .o_pay_ready          (pay_ready),
      .i_pay_data           (pay_data),
      .o_enc_job_valid      (),
      .i_enc_job_ready      (1'b0),
      .o_enc_job            (),
      .i_enc_done_valid     (1'b0),
      .o_enc_done_ready     (),
      .i_enc_done           ('0)
  );

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  logic [7:0] mem[logic [39:0]];

  function automatic logic [7:0] mem_read(logic [39:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic logic [127:0] mem_read16(logic [39:0] addr);
    logic [127:0] value;
    for (int i = 0; i < 16; i++) value[8*i+:8] = mem_read(addr + 40'(i));
    return value;
  endfunction

  // Downlink decode descriptor from memory, with its own LLR and payload buffers
  task automatic post(logic [39:0] base, int unsigned slot, int unsigned tag, int unsigned a,
                      bit scale_ovr = 1'b0, logic [7:0] factor = '0, logic [3:0] shift = '0);
    logic [31:0] word [8];
    logic [39:0] addr;
    word[0] = {4'h0, scale_ovr, 1'b0, 1'b0, 1'b0, 8'h00, 16'(tag)};
    word[1] = {2'b00, 14'd432, 5'b0, 11'(a)};
    word[2] = {12'h0, shift, factor, 8'h01};
    word[3] = '0;
    {word[5], word[4]} = 64'(LLR_BASE + 40'(tag * 'h1000));
    {word[7], word[6]} = 64'(OUT_BASE + 40'(tag * OUT_STRIDE));
    addr = base + 40'(slot * DESC_BYTES);
    for (int i = 0; i < DESC_BYTES; i++) mem[addr+40'(i)] = word[i/4][8*(i%4)+:8];
  endtask

  // ---------------------------------------------------------------------------
  // DESCRIPTOR READS
  // ---------------------------------------------------------------------------
  logic [39:0] read_q[$];
  int unsigned read_beat;
  int unsigned reads_requested;
  bit read_hold;  // holds the read data back
  int unsigned rd_tag;  // tag of the descriptor on rd_data

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_data_last  <= 1'b0;
      read_q.delete();
      read_beat = 0;
      reads_requested = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        read_q.push_back(rd_req_addr);
        reads_requested++;
      end
      rd_req_ready  <= 1'b1;
      rd_data_valid <= 1'b0;
      rd_data_last  <= 1'b0;
      if (!rd_data_ready) fail("descriptor data not taken");
      if (!read_hold && (read_q.size() != 0)) begin
        rd_data_valid <= 1'b1;
        rd_data <= mem_read16(read_q[0] + 40'(16 * read_beat));
        rd_data_last <= (read_beat == 1);
        rd_tag <= {mem_read(read_q[0] + 40'd1), mem_read(read_q[0])};
        if (read_beat == 1) begin
          read_beat = 0;
          void'(read_q.pop_front());
        end else begin
          read_beat = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LLR_SCALE AND ITS WINDOWS
  // ---------------------------------------------------------------------------
  typedef struct {
    longint from;  // first edge that sees the value
    logic [SCALE_W+SHIFT_W-1:0] value;
  } scale_value_t;

  scale_value_t scale_history[$];
  window_e scale_window[int];  // rewrite aimed at the fetch of a tag
  longint fetch_cycle[int];  // edge that took the second beat of a tag
  logic [SCALE_W+SHIFT_W-1:0] scale_next;

  task automatic set_scale(logic [SCALE_W+SHIFT_W-1:0] value);
    {scale_shift, scale_factor} <= value;
    scale_history.push_back('{cycle + 1, value});
  endtask

  function automatic logic [SCALE_W+SHIFT_W-1:0] scale_at(longint at_cycle);
    logic [SCALE_W+SHIFT_W-1:0] value;
    value = 'x;
    foreach (scale_history[i]) begin
      if (scale_history[i].from <= at_cycle) value = scale_history[i].value;
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_data_valid && rd_data_ready) begin
      if (rd_data_last) fetch_cycle[rd_tag] = cycle;
      if (scale_window.exists(rd_tag)) begin
        if ((!rd_data_last && (scale_window[rd_tag] == WINDOW_BEFORE)) ||
            (rd_data_last && (scale_window[rd_tag] == WINDOW_SAME))) begin
          set_scale(scale_next);
          scale_next = scale_next + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DECODER
  // ---------------------------------------------------------------------------
  job_t taken[$];  // every job taken, in order
  job_t pending[$];  // taken jobs waiting for their result
  status_e result_status[int];  // by tag, CRC_FAIL when absent
  bit dec_accept;
  bit offer_held;
  job_t offer_last;
  int unsigned results_taken;
  int unsigned pay_beats;
  int unsigned pay_index;
  int unsigned pay_tag;

  function automatic logic [127:0] payload_beat(int unsigned tag, int unsigned beat);
    return {4{16'(tag), 16'(beat)}} ^ 128'h5A5A_0F0F_3C3C_A5A5_9696_C3C3_7E7E_1818;
  endfunction

  function automatic dec_result_t result_of(job_t job);
    dec_result_t result;
    result = '0;
    result.job = job;
    result.status = result_status.exists(int'(job.tag)) ? result_status[int'(job.tag)] :
        ST_CRC_FAIL;
    result.cycles = 16'h0100 + job.tag;
    if (result.status == ST_OK) begin
      result.rnti_hit = 1'b1;
      result.rnti_idx = 3'(job.tag);
      result.rnti = 16'hC000 + job.tag;
      result.path = 3'(job.tag >> 3);
      result.metric = metric_t'(job.tag * 3);
    end
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_job_ready <= 1'b0;
      dec_res_valid <= 1'b0;
      pay_valid <= 1'b0;
      taken.delete();
      pending.delete();
      offer_held = 1'b0;
      results_taken = 0;
      pay_beats = 0;
      pay_index = 0;
    end else begin
      // The offer holds still until it is taken
      if (offer_held && (!dec_job_valid || (dec_job != offer_last))) begin
        fail($sformatf("offered job changed while held: %p, then %p", offer_last, dec_job));
      end
      offer_held = dec_job_valid && !dec_job_ready;
      offer_last = dec_job;
      if (dec_job_valid && dec_job_ready) begin
        taken.push_back(dec_job);
        pending.push_back(dec_job);
      end
      dec_job_ready <= dec_accept;

      // Results in order, each followed by its payload beats
      if (pay_valid && pay_ready) pay_index++;
      if (dec_res_valid && dec_res_ready) begin
        dec_res_valid <= 1'b0;
        results_taken++;
        pay_tag   = dec_res.job.tag;
        pay_index = 0;
        pay_beats = (dec_res.status == ST_OK) ? (32'(dec_res.job.a) + 127) / 128 : 0;
      end else if (!dec_res_valid && (pay_index >= pay_beats) && (pending.size() != 0)) begin
        dec_res_valid <= 1'b1;
        dec_res <= result_of(pending.pop_front());
      end
      pay_valid <= (pay_index < pay_beats);
      pay_data  <= payload_beat(pay_tag, pay_index);
    end
  end

  // ---------------------------------------------------------------------------
  // JOB WRITES
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int unsigned bytes;
    int unsigned beat;
    bit record;
    bit err;
    longint cycle;  // of the request
    logic [127:0] data;  // first beat
  } write_t;

  write_t write_q[$];
  write_t writes[$];  // every write, complete or not, in request order
  write_t records[$];  // record writes whose data arrived
  longint done_due[$];
  bit done_err[$];
  bit wr_req_accept;
  bit wr_data_accept;
  int unsigned fail_record;  // record write number that gets an error, 0 for none
  int unsigned record_requests;
  logic cpl_en_before;
  logic wr_req_held;  // request offered and not taken in the last cycle
  int unsigned write_err_events;
  int unsigned stat_jobs;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      write_q.delete();
      writes.delete();
      records.delete();
      done_due.delete();
      done_err.delete();
      record_requests = 0;
      cpl_en_before = 1'b0;
      wr_req_held = 1'b0;
      write_err_events = 0;
      stat_jobs = 0;
    end else begin
      // No write is requested after a cycle with CPL_EN low, apart from one already offered
      if (wr_req_valid && !wr_req_held && !cpl_en_before) begin
        fail($sformatf("write %h requested after CPL_EN was cleared", wr_req_addr));
      end
      cpl_en_before = ring_en[RING_CPL];
      wr_req_held   = wr_req_valid && !wr_req_ready;
      write_err_events += int'(cpl_write_err_event);
      stat_jobs += int'(stat_job);

      if (wr_req_valid && wr_req_ready) begin
        write_t request;
        request.addr = wr_req_addr;
        request.bytes = wr_req_bytes;
        request.beat = 0;
        request.record = (wr_req_addr[39:32] == CPL_BASE[39:32]);
        request.err = 1'b0;
        request.cycle = cycle;
        if (request.record) begin
          record_requests++;
          request.err = (record_requests == fail_record);
          if (request.bytes != CPL_BYTES) fail("record write is not 16 bytes");
        end
        write_q.push_back(request);
      end

      if (wr_data_valid && wr_data_ready) begin
        if (write_q.size() == 0) begin
          fail("write data without a request");
        end else begin
          for (int lane = 0; lane < 16; lane++) begin
            if ((write_q[0].beat * 16 + lane) < write_q[0].bytes) begin
              mem[write_q[0].addr+40'(write_q[0].beat*16+lane)] = wr_data[8*lane+:8];
            end
          end
          if (write_q[0].beat == 0) write_q[0].data = wr_data;
          write_q[0].beat++;
          if (write_q[0].beat == (write_q[0].bytes + 15) / 16) begin
            writes.push_back(write_q[0]);
            if (write_q[0].record) records.push_back(write_q[0]);
            done_due.push_back(cycle + 4);
            done_err.push_back(write_q[0].err);
            void'(write_q.pop_front());
          end
        end
      end

      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      if ((done_due.size() != 0) && (done_due[0] <= cycle)) begin
        wr_done_valid <= 1'b1;
        wr_done_err   <= done_err.pop_front();
        void'(done_due.pop_front());
      end

      wr_req_ready  <= wr_req_accept;
      wr_data_ready <= wr_data_accept && (write_q.size() != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  function automatic cpl_t expected_record(int unsigned tag, int unsigned index, bit phase);
    dec_result_t result;
    cpl_t record;
    job_t job;
    job = '0;
    job.tag = 16'(tag);
    result = result_of(job);
    record = '0;
    record.tag = 16'(tag);
    record.index = RING_IDX_W'(index);
    record.ring = RING_DEC;
    record.phase = phase;
    record.status = result.status;
    record.cycles = result.cycles;
    if (result.status == ST_OK) begin
      record.rnti_idx = result.rnti_idx;
      record.rnti_hit = 1'b1;
      record.rnti = result.rnti;
      record.path = result.path;
      record.metric = result.metric;
    end
    return record;
  endfunction

  task automatic check_record(int unsigned number, logic [39:0] base, int unsigned slot,
                              int unsigned tag, int unsigned index, bit phase);
    cpl_t want;
    want = expected_record(tag, index, phase);
    if (number >= records.size()) begin
      fail($sformatf("record %0d missing", number));
    end else if ((records[number].addr != base + 40'(slot * CPL_BYTES)) ||
                 (cpl_t'(records[number].data) != want)) begin
      fail($sformatf(
           "record %0d at %h is %h, expected %h at %h",
           number,
           records[number].addr,
           records[number].data,
           want,
           base + 40'(slot * CPL_BYTES)
           ));
    end
  endtask

  task automatic check_job(int unsigned number, int unsigned tag, int unsigned index);
    if (number >= taken.size()) begin
      fail($sformatf("job %0d never reached the decoder", number));
    end else if ((32'(taken[number].tag) != tag) || (32'(taken[number].index) != index) ||
                 (taken[number].ring != RING_DEC) || (taken[number].status != ST_OK)) begin
      fail($sformatf(
           "job %0d is tag %0h index %0d, expected tag %0h index %0d",
           number,
           taken[number].tag,
           taken[number].index,
           tag,
           index
           ));
    end
  endtask

  task automatic check_payload(int unsigned tag, int unsigned a);
    for (int i = 0; i < (a + 7) / 8; i++) begin
      logic [7:0] want;
      want = payload_beat(tag, i / 16) [8*(i%16)+:8];
      if ((i == (a + 7) / 8 - 1) && (a % 8 != 0)) want &= 8'((1 << (a % 8)) - 1);
      if (mem_read(OUT_BASE + 40'(tag * OUT_STRIDE + i)) != want) begin
        fail($sformatf(
             "tag %0h payload byte %0d is %h, expected %h",
             tag,
             i,
             mem_read(
                 OUT_BASE + 40'(tag * OUT_STRIDE + i)
             ),
             want
             ));
      end
    end
  endtask

  // CONS of the decode ring stays at this value while cons_watch is set
  bit cons_watch;
  int unsigned cons_expected;

  always @(posedge clk) begin
    if (rst_n && cons_watch && (32'(req_cons[RING_DEC]) != cons_expected)) begin
      fail($sformatf("DEC_CONS %0d, expected %0d", req_cons[RING_DEC], cons_expected));
      cons_watch = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCES
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_case(string name);
    case_name = name;
    @(posedge clk);
    rst_n <= 1'b0;
    ring_en <= '0;
    ring_clear <= '0;
    req_prod <= '0;
    cpl_cons <= '0;
    err_ack <= 1'b0;
    ring_base <= '0;
    ring_log2 <= '0;
    ring_base[RING_DEC] <= DEC_BASE;
    ring_log2[RING_DEC] <= 4'd2;
    ring_base[RING_CPL] <= CPL_BASE;
    ring_log2[RING_CPL] <= 4'(CPL_LOG2);
    scale_history.delete();
    set_scale(12'h001);
    read_hold = 1'b0;
    dec_accept = 1'b1;
    wr_req_accept = 1'b1;
    wr_data_accept = 1'b1;
    fail_record = 0;
    cons_watch = 1'b0;
    result_status.delete();
    scale_window.delete();
    fetch_cycle.delete();
    mem.delete();
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    ring_en[RING_CPL] <= 1'b1;
  endtask

  // Consumes every record as it lands
  always @(posedge clk) begin
    if (rst_n) cpl_cons <= cpl_prod;
  end

  // A setup write to a disabled ring, which sets its indices to 0. CPL_CONS follows CPL_PROD here.
  task automatic clear_ring(int unsigned ring, logic [39:0] base);
    @(posedge clk);
    ring_base[ring]  <= base;
    ring_clear[ring] <= 1'b1;
    if (ring != RING_CPL) req_prod[ring] <= '0;
    @(posedge clk);
    ring_clear[ring] <= 1'b0;
  endtask

  // Reads of slots 0 and 1 go out, the ring is cleared the given number of times, and then the
  // reads return. Their descriptors complete as jobs of the old ring, and CONS of the new ring
  // moves only for its own read.
  task automatic case_stale_reads(int unsigned clears);
    int unsigned tag_old;
    int unsigned tag_new;
    start_case($sformatf("stale reads, %0d clears", clears));
    tag_old = 'h100 + clears * 'h10;
    tag_new = tag_old + 8;
    post(DEC_BASE, 0, tag_old, 40);
    post(DEC_BASE, 1, tag_old + 1, 40);
    read_hold = 1'b1;
    @(posedge clk);
    ring_en[RING_DEC]  <= 1'b1;
    req_prod[RING_DEC] <= 12'd2;
    `WAIT_FOR(reads_requested == 2, "two descriptor reads")
    @(posedge clk);
    ring_en[RING_DEC] <= 1'b0;
    wait_cycles(3);
    for (int i = 0; i < clears; i++) begin
      clear_ring(RING_DEC, DEC_BASE_MOVED);
      wait_cycles(2);
    end
    cons_expected = 0;
    cons_watch = 1'b1;
    wait_cycles(200);
    read_hold = 1'b0;
    `WAIT_FOR(taken.size() == 2, "jobs of the old descriptors")
    wait_cycles(50);
    cons_watch = 1'b0;
    check_job(0, tag_old, 0);
    check_job(1, tag_old + 1, 1);
    if (reads_requested != 2) fail($sformatf("%0d descriptor reads", reads_requested));

    post(DEC_BASE_MOVED, 0, tag_new, 40);
    @(posedge clk);
    ring_en[RING_DEC]  <= 1'b1;
    req_prod[RING_DEC] <= 12'd1;
    `WAIT_FOR(taken.size() == 3, "job of the new ring")
    check_job(2, tag_new, 0);
    if (req_cons[RING_DEC] != 12'd1)
      fail($sformatf("DEC_CONS %0d, expected 1", req_cons[RING_DEC]));
    `WAIT_FOR(records.size() == 3, "three records")
    check_record(0, CPL_BASE, 0, tag_old, 0, 1'b1);
    check_record(1, CPL_BASE, 1, tag_old + 1, 1, 1'b1);
    check_record(2, CPL_BASE, 2, tag_new, 0, 1'b1);
  endtask

  // The first job waits at the decoder while LLR_SCALE is rewritten, and later rewrites land
  // just before and at the fetch edge of their descriptors. Every job carries the value that
  // stood when CONS moved past its descriptor, or its own with SCALE_OVR.
  task automatic case_scale();
    int unsigned tags[6];
    start_case("LLR_SCALE rewrites");
    ring_log2[RING_DEC] <= 4'd3;
    scale_next = 12'h520;
    foreach (tags[i]) tags[i] = 'h200 + i;
    post(DEC_BASE, 0, tags[0], 40);
    post(DEC_BASE, 1, tags[1], 40);
    post(DEC_BASE, 2, tags[2], 40);
    post(DEC_BASE, 3, tags[3], 40);
    post(DEC_BASE, 4, tags[4], 40, 1'b1, 8'h9C, 4'h6);
    post(DEC_BASE, 5, tags[5], 40);
    scale_window[tags[2]] = WINDOW_BEFORE;
    scale_window[tags[3]] = WINDOW_SAME;
    scale_window[tags[5]] = WINDOW_SAME;
    dec_accept = 1'b0;
    @(posedge clk);
    set_scale(12'h3_40);
    @(posedge clk);
    ring_en[RING_DEC]  <= 1'b1;
    req_prod[RING_DEC] <= 12'd6;
    `WAIT_FOR(dec_job_valid, "job offered")
    wait_cycles(20);
    set_scale(12'h7_F1);
    wait_cycles(20);
    set_scale(12'h2_0A);
    wait_cycles(20);
    dec_accept = 1'b1;
    `WAIT_FOR(taken.size() == 6, "six jobs")
    foreach (tags[i]) begin
      logic [SCALE_W+SHIFT_W-1:0] want;
      if (i >= taken.size()) break;
      want = (i == 4) ? 12'h6_9C : scale_at(fetch_cycle[tags[i]]);
      if ((taken[i].tag != 16'(tags[i])) || ({taken[i].shift, taken[i].factor} != want)) begin
        fail($sformatf(
             "job %0h has shift %0h factor %0h, expected tag %0h shift %0h factor %0h",
             taken[i].tag,
             taken[i].shift,
             taken[i].factor,
             tags[i],
             want[11:8],
             want[7:0]
             ));
      end
    end
    // The windows must have landed where they were aimed
    if (scale_at(fetch_cycle[tags[2]]) == scale_at(fetch_cycle[tags[2]] - 1)) begin
      fail("no rewrite before the fetch edge of the third descriptor");
    end
    if (scale_at(fetch_cycle[tags[3]] + 1) == scale_at(fetch_cycle[tags[3]])) begin
      fail("no rewrite at the fetch edge of the fourth descriptor");
    end
    `WAIT_FOR(records.size() == 6, "six records")
  endtask

  // A record write fails on the second lap and halts the ring, which is then cleared. Once
  // CPL_EN is set the record is written again into slot 0 of the moved ring with PHASE 1,
  // with ERR_ACK never written or written only after the clear.
  task automatic case_halt_clear(bit ack_after_clear);
    cpl_t halted_record;
    logic [RING_IDX_W-1:0] halted_slot;
    int unsigned jobs;
    int unsigned write_errors;
    start_case($sformatf("halted ring cleared, ERR_ACK %s", ack_after_clear ? "after" : "never"));
    ring_log2[RING_DEC] <= 4'd4;
    jobs = 11;
    fail_record = jobs;
    for (int i = 0; i < jobs; i++) post(DEC_BASE, i, 'h300 + i, 40);
    @(posedge clk);
    ring_en[RING_DEC]  <= 1'b1;
    req_prod[RING_DEC] <= 12'(jobs);
    `WAIT_FOR(cpl_halted, "halt")
    wait_cycles(1);
    halted_record = cpl_t'(records[jobs-1].data);
    halted_slot   = err_slot;
    if ((err_slot != 12'd2) || (err_rec != halted_record) || (halted_record.phase != 1'b0)) begin
      fail($sformatf("ERR_SLOT %0d ERR_REC %h, failed write %h", err_slot, err_rec, halted_record));
    end
    check_record(jobs - 1, CPL_BASE, 2, 'h300 + jobs - 1, jobs - 1, 1'b0);
    write_errors = write_err_events;
    if (write_errors != 1) fail($sformatf("%0d record write errors raised", write_errors));
    wait_cycles(10);

    @(posedge clk);
    ring_en[RING_CPL] <= 1'b0;
    wait_cycles(3);
    clear_ring(RING_CPL, CPL_BASE_MOVED);
    @(posedge clk);
    if (cpl_halted) fail("CPL_HALTED still set after the ring clear");
    if (cpl_prod != '0) fail($sformatf("CPL_PROD %0d after the ring clear", cpl_prod));
    if (ack_after_clear) begin
      wait_cycles(2);
      err_ack <= 1'b1;
      @(posedge clk);
      err_ack <= 1'b0;
    end
    wait_cycles(10);
    if (records.size() != jobs) fail("record written while CPL_EN was low");
    @(posedge clk);
    ring_en[RING_CPL] <= 1'b1;
    `WAIT_FOR(records.size() == jobs + 1, "record written again")
    `WAIT_FOR(cpl_prod == 12'd1, "CPL_PROD of 1")
    wait_cycles(50);
    halted_record.phase = 1'b1;
    if (records.size() != jobs + 1)
      fail($sformatf("%0d records, expected %0d", records.size(), jobs + 1));
    else if ((records[jobs].addr != CPL_BASE_MOVED) || (cpl_t'(records[jobs].data) != halted_record))
      fail($sformatf(
           "record %h at %h written again, expected %h at %h",
           records[jobs].data,
           records[jobs].addr,
           halted_record,
           CPL_BASE_MOVED
           ));
    if (cpl_halted) fail("CPL_HALTED set after the record was written again");
    if (write_err_events != write_errors) fail("record write error raised after the clear");
    if ((err_slot != halted_slot) || (err_rec != cpl_t'(records[jobs-1].data))) begin
      fail("ERR_REC or ERR_SLOT changed by the ring clear");
    end
    if (stat_jobs != jobs) fail($sformatf("%0d records counted, expected %0d", stat_jobs, jobs));
  endtask

  // The W channel holds the first payload write while the second job waits in write-back, and
  // CPL_EN is cleared. Once W moves again the first write completes, and nothing more is
  // requested until CPL_EN is set.
  task automatic case_cpl_en_payload();
    int unsigned writes_before;
    start_case("payload writes after CPL_EN is cleared");
    ring_log2[RING_DEC] <= 4'd3;
    for (int i = 0; i < 3; i++) begin
      post(DEC_BASE, i, 'h400 + i, 140);
      result_status['h400+i] = ST_OK;
    end
    wr_data_accept = 1'b0;
    @(posedge clk);
    ring_en[RING_DEC]  <= 1'b1;
    req_prod[RING_DEC] <= 12'd3;
    `WAIT_FOR(results_taken == 2, "second result taken")
    wait_cycles(10);
    if (write_q.size() != 1) fail($sformatf("%0d writes waiting for W", write_q.size()));
    @(posedge clk);
    ring_en[RING_CPL] <= 1'b0;
    wait_cycles(5);
    wr_data_accept = 1'b1;
    writes_before  = writes.size();
    `WAIT_FOR(writes.size() == writes_before + 1, "first payload write")
    wait_cycles(300);
    if ((writes.size() != 1) || writes[0].record || (write_q.size() != 0)) begin
      fail($sformatf("%0d writes while CPL_EN was low", writes.size() + write_q.size()));
    end
    @(posedge clk);
    ring_en[RING_CPL] <= 1'b1;
    `WAIT_FOR(records.size() == 3, "three records")
    for (int i = 0; i < 3; i++) begin
      check_record(i, CPL_BASE, i, 'h400 + i, i, 1'b1);
      check_payload('h400 + i, 140);
    end
    if (writes.size() != 6) fail($sformatf("%0d writes, expected 6", writes.size()));
  endtask

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  initial begin
    for (int clears = 1; clears <= 3; clears++) case_stale_reads(clears);
    case_scale();
    case_halt_clear(1'b0);
    case_halt_clear(1'b1);
    case_cpl_en_payload();
    wait_cycles(20);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
