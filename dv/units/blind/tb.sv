// Unit testbench of blind search through the job queues and the decoder job pipeline.
module tb
  import cfec_pkg::*;
#(
    parameter bit TAIL = 1'b1
);

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int DEC_JOBS = 40;
  localparam int BLIND_JOBS = 40;
  localparam int WATCHDOG_CYCLES = 1500000;
  localparam logic [39:0] DEC_BASE = 40'h01_0000_1000;
  localparam logic [39:0] BLIND_BASE = 40'h01_0000_2000;
  localparam logic [39:0] CPL_BASE = 40'h02_0000_0000;
  localparam logic [39:0] OUT_BASE = 40'h03_0000_0000;
  localparam logic [39:0] RESULT_BASE = 40'h05_0000_0F00;  // buffers cross 4 KB pages
  localparam logic [39:0] TABLE_BASE = 40'h06_0000_0000;
  localparam logic [39:0] LLR_BASE = 40'h07_0000_0000;
  localparam int STRIDE = 'h1000;
  localparam int CPL_LOG2 = 4;
  localparam int CPL_SIZE = 1 << CPL_LOG2;
  localparam int TAG_BLIND = 'h4000;
  localparam logic [7:0] GUARD = 8'hA5;
  localparam int MEASURE_CANDIDATES = 16;
  localparam int NOMINAL_LOAD = 40;  // 27 beats after 10 cycles of memory latency
  localparam int NOMINAL_BUILD = 44;
  localparam int NOMINAL_DECODE = 3002;
  localparam int NOMINAL_DECISION = 53;
  localparam int RESET_CANDIDATES = 64;

  int unsigned ring_log2[REQ_RINGS] = '{3, 2, 0};
  logic [39:0] ring_base[REQ_RINGS] = '{DEC_BASE, BLIND_BASE, 40'h0};

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND ERRORS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // PLANS
  // ---------------------------------------------------------------------------
  typedef class desc_plan;

  // One decoder job as the bench expects to see it: a decode job, one blind
  // candidate, or a blind descriptor that failed as a whole.
  class work_plan;
    desc_plan owner;
    int unsigned ring;
    int unsigned tag;  // as dispatched, 0 after a failed descriptor read
    int unsigned index;
    int unsigned cand;
    bit last;
    bit entry;
    status_e status;  // at dispatch
    status_e load_status;
    bit crc_fail;
    int unsigned a;
    int unsigned e;
    logic [39:0] in_addr;
    logic [39:0] out_addr;
    logic [7:0] factor;
    logic [3:0] shift;
    bit scale_ovr;
    int unsigned path;
    int unsigned metric;
    int unsigned rnti;
    int unsigned rnti_idx;
    int unsigned cycles;
    int unsigned retries;  // RETRIES of a decode descriptor
    int unsigned attempt;  // attempt of the reported decision
    logic [7:0] payload[];
    logic [127:0] garbage;
    bit write_fault;
    bit entry_retries;  // table entry with RETRIES bits set

    function bit loads();
      return status == ST_OK;
    endfunction

    function bit decoded();
      return (status == ST_OK) && (load_status == ST_OK);
    endfunction

    function status_e result();
      if (status != ST_OK) return status;
      if (load_status != ST_OK) return load_status;
      return crc_fail ? ST_CRC_FAIL : ST_OK;
    endfunction
  endclass

  class desc_plan;
    int unsigned ring;
    int unsigned tag;
    int unsigned index;
    logic [31:0] word[8];
    bit desc_fault;
    int unsigned fault_beat;
    status_e desc_status;  // descriptor as a whole
    int unsigned count;
    int table_fault;  // first table beat with an error, -1 for none
    logic [39:0] table_addr;
    logic [39:0] result_addr;
    work_plan work[$];
    int unsigned entries_acked;
    longint last_ack_cycle;
    bit any_write_fault;
    bit stale;  // posted before a reset
    bit tail_en;
    int unsigned tail_idx;
    longint fetch_cycle = -1;  // edge at which CONS moved past the descriptor
    int window = -1;  // tail rewrite aimed at the fetch, a window_e
  endclass

  desc_plan cpl_expect[REQ_RINGS][$];
  desc_plan dispatch_expect[REQ_RINGS][$];
  work_plan load_expect[$];
  work_plan build_expect[$];
  work_plan decode_expect[$];
  work_plan dcs_expect[$];
  desc_plan desc_at[logic [39:0]];
  desc_plan table_at[logic [39:0]];
  desc_plan stale_plans[$];
  logic [7:0] cfg_factor;
  logic [3:0] cfg_shift;
  int unsigned desc_number = 0;
  int unsigned retries_next = 0;  // RETRIES values 1 to 8 in turn
  // With +retries, random decode descriptors carry RETRIES and ATTEMPT, and the retry phase runs.
  // Without it every RETRIES is 0 and the random draws are those of the bench before retries.
  bit retry_jobs = $test$plusargs("retries");

  function automatic void fill_result(work_plan w);
    w.crc_fail = ($urandom_range(0, 99) < 25);
    w.path = $urandom_range(0, 7);
    w.metric = $urandom_range(0, 1023);
    w.rnti = $urandom_range(0, 65535);
    w.rnti_idx = $urandom_range(0, 7);
    w.cycles = $urandom_range(1, 40000);
    w.payload = new[(w.a + 7) / 8];
    foreach (w.payload[i]) w.payload[i] = 8'($urandom);
    w.garbage = {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // RETRIES of -1 draws the field at random.
  function automatic desc_plan make_decode(bit force_ok, int retries = -1);
    desc_plan d;
    work_plan w;
    int unsigned pick;
    int unsigned retries_pick;
    d = new();
    w = new();
    d.ring = RING_DEC;
    d.tag = ++desc_number;
    d.table_fault = -1;
    w.ring = RING_DEC;
    w.tag = d.tag;
    w.last = 1'b1;
    w.a = $urandom_range(12, 140);
    w.e = w.a + 24 + $urandom_range(0, 500);
    w.in_addr = LLR_BASE + 40'(d.tag * STRIDE);
    w.out_addr = OUT_BASE + 40'(d.tag * STRIDE);
    w.scale_ovr = 1'($urandom_range(0, 1));
    w.factor = 8'($urandom);
    w.shift = 4'($urandom);
    w.status = ST_OK;
    w.load_status = ST_OK;
    pick = force_ok ? 99 : $urandom_range(0, 99);
    if (pick < 8) begin
      d.desc_fault = 1'b1;
      d.fault_beat = $urandom_range(0, 1);
      w.status = ST_DESC_READ_ERR;
      w.tag = 0;
    end else if (pick < 14) begin
      w.a = $urandom_range(141, 300);
      w.status = ST_PARAM_ERR;
    end else if (pick < 20) begin
      w.load_status = ST_LLR_READ_ERR;
    end else if (pick < 25) begin
      w.write_fault = 1'b1;
    end
    fill_result(w);

    // RETRIES above 8 is out of range
    retries_pick = retry_jobs ? $urandom_range(0, 99) : 100;
    if (retries >= 0) begin
      w.retries = retries;
    end else if (w.status == ST_OK) begin
      if (retries_pick < 10) w.retries = $urandom_range(9, 15);
      else if (retries_pick < 50) w.retries = 1 + (retries_next++ % 8);
    end
    if ((w.status == ST_OK) && (w.retries > 8)) w.status = ST_PARAM_ERR;
    if (retry_jobs && w.decoded()) w.attempt = $urandom_range(0, w.retries);

    // A chosen RETRIES reports its last attempt, passed for even values and failed for odd ones
    if ((retries >= 0) && w.decoded()) begin
      w.attempt  = w.retries;
      w.crc_fail = w.retries[0];
    end

    d.word = '{default: 0};
    d.word[0] = {4'h0, w.scale_ovr, 1'b0, 1'b0, 1'b0, 8'h0, 16'(d.tag)};
    d.word[1] = {2'b00, 14'(w.e), 4'(w.retries), 1'b0, 11'(w.a)};
    d.word[2] = {12'b0, w.shift, w.factor, 8'hFF};
    d.word[4] = w.in_addr[31:0];
    d.word[5] = 32'(w.in_addr[39:32]);
    d.word[6] = w.out_addr[31:0];
    d.word[7] = 32'(w.out_addr[39:32]);
    d.desc_status = w.status;
    d.count = 1;
    w.owner = d;
    d.work.push_back(w);
    return d;
  endfunction

  // Candidate table entry and its expected outcome
  function automatic work_plan make_candidate(desc_plan d, int unsigned cand, bit force_ok,
                                              int fixed_a, int fixed_e, int unsigned entry_retries,
                                              output logic [31:0] entry[4]);
    work_plan w;
    int unsigned pick;
    logic [63:0] llr;
    w = new();
    w.owner = d;
    w.ring = RING_BLIND;
    w.tag = d.tag;
    w.cand = cand;
    w.last = (cand == d.count - 1);
    w.entry = 1'b1;
    w.a = (fixed_a > 0) ? fixed_a : $urandom_range(12, 140);
    w.e = (fixed_e > 0) ? fixed_e : w.a + 24 + $urandom_range(0, 600);
    w.in_addr = LLR_BASE + 40'(d.tag * STRIDE) + 40'(cand * 'h400);
    w.out_addr = d.result_addr + 40'(cand * RESULT_BYTES);
    w.status = ST_OK;
    w.load_status = ST_OK;
    llr = 64'(w.in_addr);
    entry[3] = '0;
    entry[2] = '0;
    pick = force_ok ? 99 : $urandom_range(0, 99);
    if (pick < 2) w.a = $urandom_range(0, 11);
    else if (pick < 4) w.a = $urandom_range(141, 2047);
    else if (pick < 5) w.e = 0;
    else if (pick < 6) w.e = $urandom_range(8193, 16383);
    else if (pick < 8) w.e = w.a + 23 - $urandom_range(0, 10);
    else if (pick < 9) entry[3] = 32'h1 << $urandom_range(0, 31);
    else if (pick < 10) entry[2] = 32'h1 << (($urandom_range(0, 1) == 0) ? $urandom_range(11, 15) :
                                             $urandom_range(30, 31));
    else if (pick < 11) llr[$urandom_range(40, 63)] = 1'b1;
    else if (pick < 12) llr[$urandom_range(0, 3)] = 1'b1;
    else if (pick < 20) w.load_status = ST_LLR_READ_ERR;
    if (pick < 12) w.status = ST_PARAM_ERR;

    // Word 2 of an entry has the layout of descriptor word 1, with RETRIES reserved
    if (entry_retries != 0) begin
      entry[2] = entry[2] | (32'(entry_retries) << 12);
      w.status = ST_PARAM_ERR;
      w.entry_retries = 1'b1;
    end
    entry[0] = llr[31:0];
    entry[1] = llr[63:32];
    entry[2] = entry[2] | {2'b00, 14'(w.e), 5'b0, 11'(w.a)};
    if ((d.table_fault >= 0) && (cand >= d.table_fault)) w.status = ST_TABLE_ERR;
    if (w.status != ST_OK) w.load_status = ST_OK;
    fill_result(w);
    return w;
  endfunction

  function automatic desc_plan make_blind(int kind, int unsigned count, int fixed_a, int fixed_e,
                                          int unsigned retries = 0);
    desc_plan d;
    int unsigned pick;
    bit tail_en;
    logic [63:0] table_word;
    logic [63:0] result_word;
    logic [31:0] w1;
    logic [31:0] w2_extra;
    logic [31:0] w3;
    d = new();
    d.ring = RING_BLIND;
    d.tag = TAG_BLIND + (++desc_number);
    d.count = count;
    d.table_fault = -1;
    d.table_addr = TABLE_BASE + 40'(d.tag * STRIDE);
    d.result_addr = RESULT_BASE + 40'(d.tag * 2 * STRIDE);
    table_word = 64'(d.table_addr);
    result_word = 64'(d.result_addr);
    w1 = 32'(count);
    w2_extra = '0;
    w3 = '0;
    tail_en = 1'b0;
    d.desc_status = ST_OK;

    // kind 0 is random, 1 has no fault anywhere, 2 is in tail mode, 3 sets RETRIES in word 1,
    // and 4 sets RETRIES in the table entries
    pick = (kind == 0) ? $urandom_range(0, 99) : ((kind == 2) ? 14 : 99);
    if (kind == 3) begin
      w1 = w1 | (32'(retries) << 12);
      d.desc_status = ST_PARAM_ERR;
    end
    if (pick < 6) begin
      d.desc_fault = 1'b1;
      d.fault_beat = $urandom_range(0, 1);
      d.desc_status = ST_DESC_READ_ERR;
    end else if (pick < 8) begin
      w1 = 32'(($urandom_range(0, 1) == 0) ? 0 : $urandom_range(65, 127));
      d.desc_status = ST_PARAM_ERR;
    end else if (pick < 10) begin
      w1 = w1 | (32'h1 << $urandom_range(7, 31));
      d.desc_status = ST_PARAM_ERR;
    end else if (pick < 11) begin
      w2_extra = 32'h1 << $urandom_range(20, 31);
      d.desc_status = ST_PARAM_ERR;
    end else if (pick < 12) begin
      w3 = 32'h1 << $urandom_range(0, 31);
      d.desc_status = ST_PARAM_ERR;
    end else if (pick < 13) begin
      table_word[($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(40, 63)] = 1'b1;
      d.desc_status = ST_PARAM_ERR;
    end else if (pick < 14) begin
      result_word[($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(40, 63)] = 1'b1;
      d.desc_status = ST_PARAM_ERR;
    end else if (pick < 17) begin
      tail_en = 1'b1;
      if (!TAIL) d.desc_status = ST_UNSUPPORTED;
    end else if (pick < 27) begin
      d.table_fault = $urandom_range(0, count - 1);
    end

    d.word = '{default: 0};
    // SRC_STREAM, STREAM_TAG and LINK are set at random, as the block ignores them
    d.word[0] = {4'($urandom), 1'($urandom), tail_en, 1'($urandom), 1'($urandom), 8'($urandom),
                 16'(d.tag)};
    d.tail_en = tail_en;
    d.tail_idx = d.word[0][31:28];
    d.word[1] = w1;
    d.word[2] = {12'b0, 4'($urandom), 8'($urandom), 8'($urandom)} | w2_extra;
    d.word[3] = w3;
    d.word[4] = table_word[31:0];
    d.word[5] = table_word[63:32];
    d.word[6] = result_word[31:0];
    d.word[7] = result_word[63:32];

    if (d.desc_status != ST_OK) begin
      work_plan w;
      w = new();
      w.owner = d;
      w.ring = RING_BLIND;
      w.tag = d.desc_fault ? 0 : d.tag;
      w.last = 1'b1;
      w.status = d.desc_status;
      w.load_status = ST_OK;
      w.payload = new[0];
      d.work.push_back(w);
    end else begin
      for (int unsigned cand = 0; cand < count; cand++) begin
        logic [31:0] entry[4];
        work_plan w;
        w = make_candidate(d, cand, kind != 0, fixed_a, fixed_e,
                           (kind == 4) ? 1 + (cand + retries) % 15 : 0, entry);
        w.scale_ovr = d.word[0][27];
        w.factor = d.word[2][15:8];
        w.shift = d.word[2][19:16];
        if ((kind == 0) && (w.result() inside {ST_OK, ST_CRC_FAIL}) &&
            ($urandom_range(0, 99) < 3)) begin
          w.write_fault = 1'b1;
        end
        for (int i = 0; i < 16; i++) mem[d.table_addr+40'(16*cand+i)] = entry[i/4][8*(i%4)+:8];
        d.work.push_back(w);
      end
      for (int i = 0; i < 32 * count + 16; i++) mem[d.result_addr+40'(i)] = GUARD;
    end
    return d;
  endfunction

  // Completion record expected for a descriptor
  function automatic cpl_t expected_record(desc_plan d);
    cpl_t record;
    int unsigned pass_count;
    int unsigned cycle_sum;
    bit cand_err;
    bit write_err;
    record = '0;
    record.tag = d.desc_fault ? 16'h0 : 16'(d.tag);
    record.index = RING_IDX_W'(d.index);
    record.ring = ring_e'(d.ring);
    if (d.ring == RING_DEC) begin
      work_plan w;
      w = d.work[0];
      record.status = w.result();
      if (w.decoded()) begin
        record.cycles  = 16'(w.cycles);
        record.attempt = 4'(w.attempt);
      end
      if ((record.status == ST_OK) && w.write_fault) record.status = ST_WRITE_ERR;
      if (record.status == ST_OK) begin
        record.rnti_idx = 3'(w.rnti_idx);
        record.rnti_hit = 1'b1;
        record.rnti = 16'(w.rnti);
        record.path = 3'(w.path);
        record.metric = 10'(w.metric);
      end
      return record;
    end
    if (d.desc_status != ST_OK) begin
      record.status = d.desc_status;
      return record;
    end
    pass_count = 0;
    cycle_sum = 0;
    cand_err = 0;
    write_err = 0;
    foreach (d.work[i]) begin
      status_e result;
      result = d.work[i].result();
      if (result == ST_OK) pass_count++;
      else if (result != ST_CRC_FAIL) cand_err = 1;
      if (d.work[i].decoded()) cycle_sum += d.work[i].cycles;
      write_err |= d.work[i].write_fault;
    end
    record.status = write_err ? ST_WRITE_ERR : (cand_err ? ST_CAND_ERR : ST_OK);
    record.cand_pass = 7'(pass_count);
    record.cycles = (cycle_sum > 65535) ? 16'hFFFF : 16'(cycle_sum);
    return record;
  endfunction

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

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  regs_cfg_t cfg;
  logic [REQ_RINGS-1:0] req_en;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] req_prod;
  logic cpl_en;
  logic [RING_IDX_W-1:0] cpl_cons;

  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] req_cons;
  logic [RING_IDX_W-1:0] cpl_prod;
  logic jobq_idle;
  logic dec_busy;

  logic rd_req_valid[2];
  logic rd_req_ready[2];
  logic [AXI_ADDR_W-1:0] rd_req_addr[2];
  logic [DMA_LEN_W-1:0] rd_req_bytes[2];
  logic rd_data_valid[2];
  logic rd_data_ready[2];
  logic [AXI_DATA_W-1:0] rd_data[2];
  logic rd_data_last[2];
  logic rd_data_err[2];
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

  logic load_valid;
  logic load_ready;
  load_cmd_t load;
  logic load_done_valid;
  load_done_t load_done;
  logic half_release_valid;
  logic [HALF_W-1:0] half_release;
  logic build_valid;
  logic build_ready;
  build_cmd_t build;
  logic dec_start_valid;
  logic dec_start_ready;
  dec_start_t dec_start;
  logic dec_done_valid;
  logic [15:0] dec_done_cycles;
  logic end_valid;
  logic [DM_SLOT_W-1:0] end_dm_slot;
  logic dcs_start_valid;
  logic dcs_start_ready;
  dcs_start_t dcs_start;
  logic ctx_release_valid;
  logic [CTX_W-1:0] ctx_release;
  logic dm_release_valid;
  logic [DM_SLOT_W-1:0] dm_release;
  logic [TAIL_ENTRIES-1:0][$bits(tail_entry_t)-1:0] tail_table;
  logic [39:0] rd_desc_addr;  // descriptor of the beat on the descriptor port

  localparam int RD_DESC_PORT = 0;
  localparam int RD_TABLE_PORT = 1;

  always_comb begin
    cfg = '0;
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      cfg.ring_en[ring]   = req_en[ring];
      cfg.ring_base[ring] = ring_base[ring];
      cfg.ring_log2[ring] = 4'(ring_log2[ring]);
      cfg.req_prod[ring]  = req_prod[ring];
    end
    cfg.ring_en[RING_CPL] = cpl_en;
    cfg.ring_base[RING_CPL] = CPL_BASE;
    cfg.ring_log2[RING_CPL] = 4'(CPL_LOG2);
    cfg.cpl_cons = cpl_cons;
    cfg.scale_factor = cfg_factor;
    cfg.scale_shift = cfg_shift;
    cfg.tail = tail_table;
  end

  cfec_jobq #(
      .TAIL(TAIL)
  ) u_jobq (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cfg                (cfg),
      .o_req_cons           (req_cons),
      .o_cpl_prod           (cpl_prod),
      .o_cpl_halted         (),
      .o_err_rec            (),
      .o_err_slot           (),
      .o_stat_job           (),
      .o_stat_crc_fail      (),
      .o_stat_error         (),
      .o_cpl_written        (),
      .o_job_err_event      (),
      .o_cpl_write_err_event(),
      .o_idle               (jobq_idle),
      .o_rd_req_valid       (rd_req_valid[RD_DESC_PORT]),
      .i_rd_req_ready       (rd_req_ready[RD_DESC_PORT]),
      .o_rd_req_addr        (rd_req_addr[RD_DESC_PORT]),
      .o_rd_req_bytes       (rd_req_bytes[RD_DESC_PORT]),
      .i_rd_data_valid      (rd_data_valid[RD_DESC_PORT]),
      .o_rd_data_ready      (rd_data_ready[RD_DESC_PORT]),
      .i_rd_data            (rd_data[RD_DESC_PORT]),
      .i_rd_data_last       (rd_data_last[RD_DESC_PORT]),
      .i_rd_data_err        (rd_data_err[RD_DESC_PORT]),
      .o_tbl_req_valid      (rd_req_valid[RD_TABLE_PORT]),
      .i_tbl_req_ready      (rd_req_ready[RD_TABLE_PORT]),
      .o_tbl_req_addr       (rd_req_addr[RD_TABLE_PORT]),
      .o_tbl_req_bytes      (rd_req_bytes[RD_TABLE_PORT]),
      .i_tbl_data_valid     (rd_data_valid[RD_TABLE_PORT]),
      .o_tbl_data_ready     (rd_data_ready[RD_TABLE_PORT]),
      .i_tbl_data           (rd_data[RD_TABLE_PORT]),
      .i_tbl_data_last      (rd_data_last[RD_TABLE_PORT]),
      .i_tbl_data_err       (rd_data_err[RD_TABLE_PORT]),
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
      .i_pay_data           (pay_data)
  );

  // The behavioural core ends every decode with a first-attempt capture and an empty flip list,
  // and the decision model asks for no retry. ATTEMPT comes from the decision model's result.
  cfec_dec_ctl u_dec_ctl (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_job_valid         (dec_job_valid),
      .o_job_ready         (dec_job_ready),
      .i_job               (dec_job),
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
      .o_dec_stop          (),
      .i_dec_stop_ack      (1'b0),
      .i_dec_stop_aborted  (1'b0),
      .i_end_valid         (end_valid),
      .i_end_dm_slot       (end_dm_slot),
      .i_end_attempt       ('0),
      .i_end_flip          ('0),
      .o_dcs_start_valid   (dcs_start_valid),
      .i_dcs_start_ready   (dcs_start_ready),
      .o_dcs_start         (dcs_start),
      .i_ctx_release_valid (ctx_release_valid),
      .i_ctx_release       (ctx_release),
      .i_dm_release_valid  (dm_release_valid),
      .i_dm_release        (dm_release),
      .i_retry_valid       (1'b0),
      .i_retry_block       (1'b0),
      .o_busy              (dec_busy)
  );

  // ---------------------------------------------------------------------------
  // ENVIRONMENT MODES
  // ---------------------------------------------------------------------------
  bit nominal = 1'b0;  // fixed latencies, every ready high
  bit posting = 1'b0;
  desc_plan to_post[REQ_RINGS][$];

  function automatic bit chance(int unsigned percent);
    return nominal || ($urandom_range(0, 99) < percent);
  endfunction

  // ---------------------------------------------------------------------------
  // SOFTWARE: REQUEST RINGS
  // ---------------------------------------------------------------------------
  int unsigned sw_prod[REQ_RINGS];
  int unsigned doorbell_delay;

  task automatic post(desc_plan d);
    logic [39:0] addr;
    d.index = sw_prod[d.ring];
    addr = ring_base[d.ring] + 40'(d.index * DESC_BYTES);
    for (int i = 0; i < DESC_BYTES; i++) mem[addr+40'(i)] = d.word[i/4][8*(i%4)+:8];
    desc_at[addr] = d;
    if (d.ring == RING_BLIND) table_at[d.table_addr] = d;
    foreach (d.work[i]) begin
      d.work[i].index = d.index;
      if (d.ring == RING_DEC) begin
        for (int j = 0; j <= d.work[i].payload.size(); j++) mem[d.work[i].out_addr+40'(j)] = GUARD;
      end
    end
    cpl_expect[d.ring].push_back(d);
    dispatch_expect[d.ring].push_back(d);
    sw_prod[d.ring] = (sw_prod[d.ring] + 1) % (1 << ring_log2[d.ring]);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req_prod <= '0;
      for (int ring = 0; ring < REQ_RINGS; ring++) sw_prod[ring] = 0;
    end else if (posting) begin
      for (int ring = 0; ring < 2; ring++) begin
        int unsigned size;
        size = 1 << ring_log2[ring];
        if ((to_post[ring].size() != 0) && (((sw_prod[ring] + 1) % size) != req_cons[ring]) &&
            chance(30)) begin
          post(to_post[ring].pop_front());
        end
        if (chance(20)) req_prod[ring] <= RING_IDX_W'(sw_prod[ring]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE: COMPLETION RING
  // ---------------------------------------------------------------------------
  int unsigned sw_cons = 0;
  bit sw_phase = 1'b1;
  int unsigned consumed = 0;
  int unsigned consume_wait = 0;
  int unsigned status_seen[16];
  int unsigned blind_status_seen[16];
  int unsigned entries_checked = 0;
  int unsigned decode_retries_rejected = 0;
  int unsigned blind_retries_rejected = 0;
  int unsigned entry_retries_rejected = 0;
  int unsigned attempt_ok = 0;  // decode records with ATTEMPT above 0
  int unsigned attempt_crc_fail = 0;

  task automatic check_entries(desc_plan d);
    foreach (d.work[i]) begin
      work_plan w;
      logic [39:0] addr;
      logic [255:0] want;
      logic [255:0] got;
      status_e result;
      w = d.work[i];
      addr = d.result_addr + 40'(32 * i);
      result = w.result();
      want = '0;
      want[7:0] = result;
      if (result == ST_OK) begin
        want[10:8] = 3'(w.rnti_idx);
        want[11] = 1'b1;
        want[14:12] = 3'(w.path);
        want[25:16] = 10'(w.metric);
        want[47:32] = 16'(w.rnti);
        for (int bit_index = 0; bit_index < w.a; bit_index++) begin
          want[64+bit_index] = w.payload[bit_index/8][bit_index%8];
        end
      end
      for (int j = 0; j < 32; j++) got[8*j+:8] = mem_read(addr + 40'(j));
      if (got != want) begin
        fail($sformatf("tag %0h candidate %0d entry %h, expected %h", d.tag, i, got, want));
      end
      entries_checked++;
    end
    if (mem_read(d.result_addr + 40'(32 * d.count)) != GUARD) begin
      fail($sformatf("tag %0h wrote past its result buffer", d.tag));
    end
  endtask

  task automatic check_record(cpl_t record);
    desc_plan d;
    cpl_t want;
    if (record.phase != sw_phase) fail($sformatf("slot %0d phase %0d", sw_cons, record.phase));
    if (record.ring > RING_BLIND || cpl_expect[record.ring].size() == 0) begin
      fail($sformatf("record for ring %0d with nothing expected: %h", record.ring, record));
      return;
    end
    d = cpl_expect[record.ring].pop_front();
    want = expected_record(d);
    want.phase = record.phase;
    if (record != want) begin
      fail($sformatf("ring %0d record %h, expected %h", record.ring, record, want));
    end
    status_seen[want.status[3:0]]++;
    if ((d.ring == RING_DEC) && (d.work[0].retries > 8) && (want.status == ST_PARAM_ERR)) begin
      decode_retries_rejected++;
    end
    if ((d.ring == RING_DEC) && (want.attempt != 0)) begin
      if (want.status == ST_OK) attempt_ok++;
      if (want.status == ST_CRC_FAIL) attempt_crc_fail++;
    end
    if ((d.ring == RING_BLIND) && (d.word[1][15:12] != 0) && (want.status == ST_PARAM_ERR)) begin
      blind_retries_rejected++;
    end
    if ((d.ring == RING_BLIND) && (d.desc_status == ST_OK)) begin
      foreach (d.work[i]) begin
        if (d.work[i].entry_retries && (d.work[i].result() == ST_PARAM_ERR)) entry_retries_rejected++;
      end
    end
    if (d.ring == RING_BLIND) begin
      if (d.desc_status == ST_OK) begin
        foreach (d.work[i]) blind_status_seen[d.work[i].result()]++;
      end
      if (d.desc_status != ST_OK) begin
        if (mem_read(d.result_addr) != 8'h00 && mem.exists(d.result_addr)) begin
          fail($sformatf("tag %0h failed as a whole but wrote an entry", d.tag));
        end
      end else if (want.status != ST_WRITE_ERR) begin
        check_entries(d);
      end
    end else begin
      work_plan w;
      w = d.work[0];
      for (int i = 0; i < w.payload.size(); i++) begin
        logic [7:0] byte_want;
        byte_want = (want.status == ST_OK) ? w.payload[i] : GUARD;
        if ((want.status == ST_OK) && (i == w.payload.size() - 1) && (w.a % 8 != 0)) begin
          byte_want = byte_want & 8'((1 << (w.a % 8)) - 1);
        end
        if ((want.status != ST_WRITE_ERR) && (mem_read(w.out_addr + 40'(i)) != byte_want)) begin
          fail($sformatf("tag %0h payload byte %0d", d.tag, i));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req_en <= '0;
      cpl_en <= 1'b0;
      cpl_cons <= '0;
      sw_cons = 0;
      sw_phase = 1'b1;
    end else begin
      req_en <= 3'b011;
      cpl_en <= 1'b1;
      if (consume_wait != 0) begin
        consume_wait--;
      end else if (32'(cpl_prod) != sw_cons) begin
        check_record(cpl_t'(mem_read16(CPL_BASE + 40'(sw_cons * CPL_BYTES))));
        consumed++;
        sw_cons = (sw_cons + 1) % CPL_SIZE;
        if (sw_cons == 0) sw_phase = !sw_phase;
        cpl_cons <= RING_IDX_W'(sw_cons);
        consume_wait = nominal ? 0 : (($urandom_range(0, 19) == 0) ? $urandom_range(50, 400) :
            $urandom_range(0, 4));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE: TAIL TABLE
  // ---------------------------------------------------------------------------
  typedef struct {
    longint from;  // first fetch edge that copies the value
    logic [$bits(tail_entry_t)-1:0] value;
  } tail_value_t;

  // Rewrites aimed at the fetch of a tail-mode descriptor, one per descriptor in turn
  typedef enum int {
    WINDOW_BEFORE,  // lands between the two beats, so the copy holds it
    WINDOW_SAME,  // lands at the fetch edge, too late for the copy
    WINDOW_AFTER,  // lands one edge after the fetch
    WINDOW_KINDS
  } window_e;

  tail_value_t tail_history[TAIL_ENTRIES][$];
  int unsigned tail_rewrites = 0;
  int unsigned tail_builds = 0;
  int unsigned tail_builds_stale = 0;  // the table had moved on by the build
  int unsigned window_next = 0;
  int unsigned window_checked[WINDOW_KINDS];
  desc_plan aim_after;
  desc_plan fetched;

  // Entry as copied by a fetch at the edge that ends the given cycle
  function automatic tail_entry_t tail_at(int unsigned entry, longint fetch_cycle);
    tail_entry_t value;
    value = '0;
    foreach (tail_history[entry][i]) begin
      if (tail_history[entry][i].from <= fetch_cycle) begin
        value = tail_entry_t'(tail_history[entry][i].value);
      end
    end
    return value;
  endfunction

  task automatic rewrite_tail(int unsigned entry);
    logic [$bits(tail_entry_t)-1:0] value;
    value = tail_table[entry];
    while (value == tail_table[entry]) value = $bits(tail_entry_t)'({$urandom, $urandom});
    tail_table[entry] <= value;
    tail_history[entry].push_back('{cycle + 1, value});
    tail_rewrites++;
  endtask

  // Entries are also rewritten at random, so a long search sees its entry change between
  // candidates.
  always @(posedge clk) begin
    if (!rst_n) begin
      aim_after = null;
    end else begin
      desc_plan d;
      d = null;
      if (rd_data_valid[RD_DESC_PORT] && rd_data_ready[RD_DESC_PORT] &&
          desc_at.exists(rd_desc_addr)) begin
        d = desc_at[rd_desc_addr];
      end
      if (aim_after != null) begin
        rewrite_tail(aim_after.tail_idx);
        aim_after = null;
      end
      if ((d != null) && d.tail_en) begin
        if (!rd_data_last[RD_DESC_PORT]) begin
          d.window = window_next % WINDOW_KINDS;
          window_next++;
          if (d.window == WINDOW_BEFORE) rewrite_tail(d.tail_idx);
        end else if (d.window == WINDOW_SAME) begin
          rewrite_tail(d.tail_idx);
        end else if (d.window == WINDOW_AFTER) begin
          aim_after = d;
        end
      end
      if ($urandom_range(0, 299) == 0) rewrite_tail($urandom_range(0, TAIL_ENTRIES - 1));
    end
  end

  // The copy is taken at the edge that accepts the last beat, and CONS must pass the descriptor
  // at that edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      fetched = null;
    end else begin
      if ((fetched != null) && (32'(req_cons[fetched.ring]) !=
                                (fetched.index + 1) % (1 << ring_log2[fetched.ring]))) begin
        fail($sformatf("tag %0h fetched but CONS of ring %0d is %0d", fetched.tag, fetched.ring,
                       req_cons[fetched.ring]));
      end
      fetched = null;
      if (rd_data_valid[RD_DESC_PORT] && rd_data_ready[RD_DESC_PORT] &&
          rd_data_last[RD_DESC_PORT]) begin
        if (!desc_at.exists(rd_desc_addr)) begin
          fail($sformatf("descriptor at %h fetched unposted", rd_desc_addr));
        end else begin
          fetched = desc_at[rd_desc_addr];
          fetched.fetch_cycle = cycle;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DISPATCH MONITOR
  // ---------------------------------------------------------------------------
  // Checks ring order at the controller input, keeps a descriptor's candidates together, and
  // checks that the rings take turns at job boundaries when both have a job to offer.
  desc_plan blind_open;
  int unsigned blind_next_cand;
  int last_unit_ring = -1;
  bit offer_open = 1'b0;
  int unsigned contested = 0;
  int unsigned dispatched_blind = 0;
  int unsigned retries_dispatched[16];

  always @(posedge clk) begin
    if (!rst_n) begin
      blind_open = null;
      blind_next_cand = 0;
      last_unit_ring = -1;
      offer_open = 1'b0;
    end else begin
      if (dec_job_valid && !offer_open && (blind_open == null) && u_jobq.fetch_job_valid &&
          u_jobq.cand_valid) begin
        contested++;
        if (int'(dec_job.ring) == last_unit_ring) begin
          fail($sformatf("ring %0d served twice in a row while the other ring waited", dec_job.ring));
        end
      end
      offer_open = dec_job_valid && !dec_job_ready;

      if (dec_job_valid && dec_job_ready) begin
        desc_plan d;
        work_plan w;
        if (blind_open != null && dec_job.ring != RING_BLIND) begin
          fail("decode job dispatched inside a blind descriptor");
        end
        if (blind_open != null) begin
          d = blind_open;
        end else if (dispatch_expect[dec_job.ring].size() == 0) begin
          fail($sformatf("job of ring %0d dispatched with nothing expected", dec_job.ring));
          d = null;
        end else begin
          d = dispatch_expect[dec_job.ring].pop_front();
          blind_next_cand = 0;
        end
        if (d != null) begin
          w = d.work[blind_next_cand];
          if (dec_job.tag != 16'(w.tag) || dec_job.index != RING_IDX_W'(w.index) ||
              dec_job.status != w.status || dec_job.cand_last != w.last ||
              (d.ring == RING_BLIND && (dec_job.cand_index != 6'(w.cand) ||
                                        dec_job.cand_entry != w.entry))) begin
            fail($sformatf("ring %0d job %p, expected tag %0h cand %0d status %0h", dec_job.ring,
                           dec_job, w.tag, w.cand, w.status));
          end
          if ((d.ring == RING_BLIND) && (dec_job.retries != '0)) begin
            fail($sformatf("tag %0h cand %0d dispatched with RETRIES %0d", w.tag, w.cand,
                           dec_job.retries));
          end
          if ((d.ring == RING_DEC) && (w.status == ST_OK)) begin
            if (32'(dec_job.retries) != w.retries) begin
              fail($sformatf("tag %0h RETRIES %0d, expected %0d", w.tag, dec_job.retries,
                             w.retries));
            end
            retries_dispatched[w.retries]++;
          end
          if (w.status == ST_OK) begin
            if (32'(dec_job.a) != w.a || 32'(dec_job.e) != w.e || dec_job.in_addr != w.in_addr ||
                dec_job.out_addr != w.out_addr || dec_job.link != LINK_DL || dec_job.src_stream) begin
              fail($sformatf("tag %0h cand %0d job fields %p", w.tag, w.cand, dec_job));
            end
            if (dec_job.factor != (w.scale_ovr ? w.factor : cfg_factor) ||
                dec_job.shift != (w.scale_ovr ? w.shift : cfg_shift)) begin
              fail($sformatf("tag %0h cand %0d scaling", w.tag, w.cand));
            end
          end
          if (w.loads()) begin
            load_expect.push_back(w);
            build_expect.push_back(w);
          end
          if (w.decoded()) decode_expect.push_back(w);
          dcs_expect.push_back(w);
          if (d.ring == RING_BLIND) dispatched_blind++;
          blind_next_cand++;
          blind_open = (d.ring == RING_BLIND && !w.last) ? d : null;
          if (blind_open == null) last_unit_ring = d.ring;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA READS: DESCRIPTORS AND CANDIDATE TABLES
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    int fault_beat;
  } read_t;

  read_t read_q[2][$];
  read_t read_cur[2];
  bit read_active[2];
  int unsigned read_beat[2];
  int unsigned read_wait[2];
  bit read_err[2];
  int unsigned table_reads = 0;

  for (genvar port = 0; port < 2; port++) begin : g_read
    always @(posedge clk) begin
      if (!rst_n) begin
        rd_req_ready[port] <= 1'b0;
        rd_data_valid[port] <= 1'b0;
        rd_data[port] <= '0;
        rd_data_last[port] <= 1'b0;
        rd_data_err[port] <= 1'b0;
        read_q[port].delete();
        read_active[port] = 0;
      end else begin
        if (rd_req_valid[port] && rd_req_ready[port]) begin
          read_t request;
          request.addr = rd_req_addr[port];
          request.beats = (32'(rd_req_bytes[port]) + 15) / 16;
          request.fault_beat = -1;
          if (port == RD_DESC_PORT) begin
            if (!desc_at.exists(rd_req_addr[port]) || rd_req_bytes[port] != DESC_BYTES) begin
              fail($sformatf("descriptor read %h of %0d bytes", rd_req_addr[port],
                             rd_req_bytes[port]));
            end else if (desc_at[rd_req_addr[port]].desc_fault) begin
              request.fault_beat = desc_at[rd_req_addr[port]].fault_beat;
            end
          end else begin
            desc_plan d;
            table_reads++;
            if (!table_at.exists(rd_req_addr[port])) begin
              fail($sformatf("table read at %h of no posted descriptor", rd_req_addr[port]));
            end else begin
              d = table_at[rd_req_addr[port]];
              if (d.stale) fail($sformatf("table of tag %0h read after reset", d.tag));
              if (d.desc_status != ST_OK) fail($sformatf("table of failed tag %0h read", d.tag));
              if (32'(rd_req_bytes[port]) != 16 * d.count) begin
                fail($sformatf("table read of %0d bytes for %0d candidates", rd_req_bytes[port],
                               d.count));
              end
              request.fault_beat = d.table_fault;
            end
          end
          read_q[port].push_back(request);
        end
        rd_req_ready[port] <= chance(75);

        if (rd_data_valid[port] && rd_data_ready[port]) begin
          read_beat[port]++;
          if (read_beat[port] == read_cur[port].beats) read_active[port] = 0;
        end
        if (!read_active[port] && read_q[port].size() != 0) begin
          read_cur[port] = read_q[port].pop_front();
          read_active[port] = 1;
          read_beat[port] = 0;
          read_err[port] = 0;
          read_wait[port] = nominal ? 10 : $urandom_range(0, 30);
        end
        if (!rd_data_valid[port] || rd_data_ready[port]) begin
          rd_data_valid[port] <= 1'b0;
          if (read_active[port] && read_wait[port] != 0) begin
            read_wait[port]--;
          end else if (read_active[port] && chance(75)) begin
            if (read_beat[port] == read_cur[port].fault_beat) read_err[port] = 1;
            rd_data_valid[port] <= 1'b1;
            rd_data[port] <= mem_read16(read_cur[port].addr + 40'(16 * read_beat[port]));
            if (port == RD_DESC_PORT) rd_desc_addr <= read_cur[port].addr;
            rd_data_last[port] <= (read_beat[port] + 1 == read_cur[port].beats);
            rd_data_err[port] <= read_err[port];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA WRITES
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int unsigned bytes;
    int unsigned beats;
    int unsigned beat;
    bit fault;
    desc_plan owner;  // blind descriptor of a result entry
  } write_t;

  typedef struct {
    longint due;
    bit err;
    desc_plan owner;
  } done_t;

  write_t write_q[$];
  done_t done_q[$];
  longint last_due = 0;
  int unsigned entry_writes[logic [39:0]];
  int unsigned records_checked_late = 0;

  function automatic bit in_range(logic [39:0] addr, logic [39:0] base, longint span);
    return (addr >= base) && (40'(addr - base) < 40'(span));
  endfunction

  function automatic desc_plan result_owner(logic [39:0] addr);
    foreach (cpl_expect[RING_BLIND][i]) begin
      desc_plan d;
      d = cpl_expect[RING_BLIND][i];
      if (d.desc_status == ST_OK && in_range(addr, d.result_addr, 32 * d.count)) return d;
    end
    foreach (stale_plans[i]) begin
      if (in_range(addr, stale_plans[i].result_addr, 32 * stale_plans[i].count)) begin
        return stale_plans[i];
      end
    end
    return null;
  endfunction

  // A blind record carries the entries of its descriptor, so every entry write must be done.
  function automatic void check_record_write(logic [127:0] data);
    cpl_t record;
    record = cpl_t'(data);
    if (record.ring != RING_BLIND) return;
    foreach (cpl_expect[RING_BLIND][i]) begin
      desc_plan d;
      d = cpl_expect[RING_BLIND][i];
      if (RING_IDX_W'(d.index) == record.index) begin
        if (d.desc_status != ST_OK) return;
        if (d.entries_acked != d.count) begin
          fail($sformatf("record of tag %0h with %0d of %0d entry writes done", d.tag,
                         d.entries_acked, d.count));
        end
        records_checked_late++;
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      write_q.delete();
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        write_t request;
        request.addr = wr_req_addr;
        request.bytes = wr_req_bytes;
        request.beats = (request.bytes + 15) / 16;
        request.beat = 0;
        request.fault = 0;
        request.owner = null;
        if (in_range(wr_req_addr, CPL_BASE, CPL_SIZE * CPL_BYTES)) begin
          if (request.bytes != CPL_BYTES) fail("record write is not 16 bytes");
        end else if (in_range(wr_req_addr, OUT_BASE, 64'h1_0000_0000)) begin
          int unsigned tag;
          tag = (wr_req_addr - OUT_BASE) / STRIDE;
          request.fault = 0;
          foreach (cpl_expect[RING_DEC][i]) begin
            if (cpl_expect[RING_DEC][i].tag == tag) request.fault = cpl_expect[RING_DEC][i].work[0].write_fault;
          end
        end else begin
          desc_plan d;
          d = result_owner(wr_req_addr);
          if (d == null) begin
            fail($sformatf("write to unknown address %h", wr_req_addr));
          end else if (d.stale) begin
            fail($sformatf("result entry of tag %0h written after reset", d.tag));
          end else begin
            int unsigned cand;
            cand = (wr_req_addr - d.result_addr) / 32;
            if (wr_req_addr != d.result_addr + 40'(32 * cand) || request.bytes != RESULT_BYTES) begin
              fail($sformatf("result write %h of %0d bytes", wr_req_addr, request.bytes));
            end
            if (entry_writes.exists(wr_req_addr)) fail($sformatf("entry %h written twice", wr_req_addr));
            entry_writes[wr_req_addr] = 1;
            request.fault = d.work[cand].write_fault;
            request.owner = d;
          end
        end
        write_q.push_back(request);
      end

      if (wr_data_valid && wr_data_ready) begin
        if (write_q.size() == 0) begin
          fail("write data without a request");
        end else begin
          if (in_range(write_q[0].addr, CPL_BASE, CPL_SIZE * CPL_BYTES)) check_record_write(wr_data);
          for (int lane = 0; lane < 16; lane++) begin
            int unsigned offset;
            offset = write_q[0].beat * 16 + lane;
            if (offset < write_q[0].bytes) mem[write_q[0].addr+40'(offset)] = wr_data[8*lane+:8];
          end
          write_q[0].beat++;
          if (write_q[0].beat == write_q[0].beats) begin
            done_t done;
            done.due  = ((cycle > last_due) ? cycle : last_due) + (nominal ? 10 : $urandom_range(1, 30));
            done.err  = write_q[0].fault;
            done.owner = write_q[0].owner;
            last_due  = done.due;
            done_q.push_back(done);
            void'(write_q.pop_front());
          end
        end
      end

      wr_req_ready  <= chance(75);
      wr_data_ready <= (write_q.size() != 0) && chance(75);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      done_q.delete();
      last_due = 0;
    end else begin
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      if (done_q.size() != 0 && done_q[0].due <= cycle) begin
        wr_done_valid <= 1'b1;
        wr_done_err   <= done_q[0].err;
        if (done_q[0].owner != null) begin
          done_q[0].owner.entries_acked++;
          done_q[0].owner.last_ack_cycle = cycle;
        end
        void'(done_q.pop_front());
      end
    end
  end

  // A blind record may be requested only after the done of every entry write, which the DMA
  // gives once the last B response of the write has arrived.
  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready && in_range(wr_req_addr, CPL_BASE, CPL_SIZE * CPL_BYTES) &&
        cpl_expect[RING_BLIND].size() != 0) begin
      foreach (cpl_expect[RING_BLIND][i]) begin
        desc_plan d;
        d = cpl_expect[RING_BLIND][i];
        if ((d.desc_status == ST_OK) && (d.entries_acked == d.count) && (d.last_ack_cycle >= cycle)) begin
          fail($sformatf("record write in the cycle of the last entry done of tag %0h", d.tag));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INGRESS
  // ---------------------------------------------------------------------------
  typedef struct {
    work_plan w;
    logic [HALF_W-1:0] half;
    longint due;
  } ingress_t;

  ingress_t ingress_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      load_ready <= 1'b0;
      load_done_valid <= 1'b0;
      load_done <= '0;
      ingress_q.delete();
    end else begin
      load_done_valid <= 1'b0;
      if (load_valid && load_ready) begin
        ingress_t entry;
        if (load_expect.size() == 0) begin
          fail("load without a job");
        end else begin
          entry.w = load_expect.pop_front();
          entry.half = load.half;
          entry.due = cycle + (nominal ? NOMINAL_LOAD : $urandom_range(2, 80));
          if (load.drain_only || load.job.tag != 16'(entry.w.tag) ||
              load.job.cand_index != 6'(entry.w.cand) || load.job.in_addr != entry.w.in_addr ||
              32'(load.code.e) != entry.w.e || 32'(load.code.a) != entry.w.a) begin
            fail($sformatf("load %p, expected tag %0h cand %0d", load.job, entry.w.tag, entry.w.cand));
          end
          ingress_q.push_back(entry);
        end
      end
      load_ready <= chance(70);

      if (ingress_q.size() != 0 && ingress_q[0].due <= cycle) begin
        ingress_t entry;
        entry = ingress_q.pop_front();
        load_done_valid  <= 1'b1;
        load_done.half   <= entry.half;
        load_done.status <= entry.w.load_status;
        if (ingress_q.size() != 0 && ingress_q[0].due <= cycle) ingress_q[0].due = cycle + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CODE CONSTRUCTION
  // ---------------------------------------------------------------------------
  int unsigned build_wait = 0;

  // Every candidate carries the entry copied when CONS passed its descriptor, and 0 without
  // TAIL_EN.
  task automatic check_tail(work_plan w);
    desc_plan d;
    tail_entry_t want;
    d = w.owner;
    want = d.tail_en ? tail_at(d.tail_idx, d.fetch_cycle) : '0;
    if (build.tail_en != d.tail_en) begin
      fail($sformatf("tag %0h cand %0d build tail_en %0d", w.tag, w.cand, build.tail_en));
    end
    if (d.fetch_cycle < 0) begin
      fail($sformatf("tag %0h cand %0d built before its fetch", w.tag, w.cand));
    end else if (build.tail != want) begin
      fail($sformatf("tag %0h cand %0d build tail entry %h, copied %h", w.tag, w.cand, build.tail,
                     want));
    end
    if (build.tail_en) begin
      tail_builds++;
      if (build.tail != tail_entry_t'(tail_table[d.tail_idx])) tail_builds_stale++;
      if (d.window >= 0) window_checked[d.window]++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      build_ready <= 1'b0;
      build_wait = 0;
    end else begin
      if (build_valid && build_ready) begin
        work_plan w;
        if (build_expect.size() == 0) begin
          fail("build without a job");
        end else begin
          w = build_expect.pop_front();
          if (32'(build.code.a) != w.a || 32'(build.code.e) != w.e || build.code.link != LINK_DL) begin
            fail($sformatf("tag %0h cand %0d build %p", w.tag, w.cand, build.code));
          end
          check_tail(w);
        end
        build_wait = nominal ? NOMINAL_BUILD : $urandom_range(0, 60);
      end
      if (build_wait != 0) build_wait--;
      build_ready <= (build_wait == 0) && chance(50);
    end
  end

  // ---------------------------------------------------------------------------
  // DECODER CORE
  // ---------------------------------------------------------------------------
  bit core_busy = 0;
  int unsigned core_wait = 0;
  logic [DM_SLOT_W-1:0] core_dm;
  longint start_at[$];
  longint done_at[$];
  work_plan started[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_start_ready <= 1'b0;
      dec_done_valid  <= 1'b0;
      dec_done_cycles <= '0;
      end_valid <= 1'b0;
      end_dm_slot <= '0;
      core_busy = 0;
    end else begin
      dec_done_valid <= 1'b0;
      end_valid <= 1'b0;
      if (dec_start_valid && dec_start_ready) begin
        if (decode_expect.size() == 0) begin
          fail("decode without a job");
        end else begin
          started.push_back(decode_expect.pop_front());
          start_at.push_back(cycle);
        end
        core_busy = 1;
        core_dm = dec_start.dm_slot;
        core_wait = nominal ? NOMINAL_DECODE - 1 : $urandom_range(10, 400);
      end else if (core_busy && core_wait != 0) begin
        // The end capture comes in the cycle before the done
        core_wait--;
        if (core_wait == 0) begin
          end_valid <= 1'b1;
          end_dm_slot <= core_dm;
        end
      end else if (core_busy) begin
        core_busy = 0;
        dec_done_valid  <= 1'b1;
        dec_done_cycles <= 16'($urandom);
        done_at.push_back(cycle);
      end
      dec_start_ready <= !core_busy && (nominal || ($urandom_range(0, 1) == 0));
    end
  end

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  typedef enum int {
    DCS_IDLE,
    DCS_WORK,
    DCS_RESULT,
    DCS_PAY
  } dcs_state_e;

  dcs_state_e dcs_state = DCS_IDLE;
  dcs_start_t dcs_cur;
  work_plan dcs_plan;
  int unsigned dcs_wait = 0;
  int unsigned pay_beat = 0;

  function automatic logic [127:0] payload_beat(work_plan w, int unsigned beat);
    logic [127:0] value;
    int unsigned bits_left;
    value = '0;
    for (int i = 0; i < 16; i++) begin
      if (beat * 16 + i < w.payload.size()) value[8*i+:8] = w.payload[beat*16+i];
    end
    // Stray bits past A, which must never reach memory
    bits_left = w.a - beat * 128;
    if (bits_left < 128) value = value | (w.garbage << bits_left);
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dcs_start_ready <= 1'b0;
      dec_res_valid <= 1'b0;
      dec_res <= '0;
      pay_valid <= 1'b0;
      pay_data <= '0;
      ctx_release_valid <= 1'b0;
      ctx_release <= '0;
      dm_release_valid <= 1'b0;
      dm_release <= '0;
      dcs_state = DCS_IDLE;
    end else begin
      ctx_release_valid <= 1'b0;
      dm_release_valid  <= 1'b0;
      case (dcs_state)
        DCS_IDLE: begin
          if (dcs_start_valid && dcs_start_ready) begin
            dcs_cur = dcs_start;
            dcs_start_ready <= 1'b0;
            if (dcs_expect.size() == 0) begin
              fail("decision without a job");
              dcs_plan = null;
            end else begin
              dcs_plan = dcs_expect.pop_front();
              if (dcs_start.job.tag != 16'(dcs_plan.tag) || dcs_start.job.cand_index != 6'(dcs_plan.cand) ||
                  dcs_start.status != (dcs_plan.decoded() ? ST_OK :
                                       (dcs_plan.status != ST_OK ? dcs_plan.status : dcs_plan.load_status))) begin
                fail($sformatf("decision of tag %0h cand %0d status %0h, expected tag %0h cand %0d",
                               dcs_start.job.tag, dcs_start.job.cand_index, dcs_start.status,
                               dcs_plan.tag, dcs_plan.cand));
              end
            end
            dcs_wait = nominal ? NOMINAL_DECISION : $urandom_range(0, 60);
            dcs_state = DCS_WORK;
          end else begin
            dcs_start_ready <= chance(50);
          end
        end
        DCS_WORK: begin
          if (dcs_wait != 0) begin
            dcs_wait--;
          end else begin
            // Releases of every start, empty jobs included
            ctx_release_valid <= 1'b1;
            ctx_release <= dcs_cur.ctx;
            dm_release_valid <= 1'b1;
            dm_release <= dcs_cur.dm_slot;
            dec_res_valid <= 1'b1;
            dec_res <= '0;
            dec_res.job <= dcs_cur.job;
            dec_res.status <= dcs_cur.status;
            if (dcs_plan != null && dcs_cur.status == ST_OK) begin
              dec_res.status <= dcs_plan.crc_fail ? ST_CRC_FAIL : ST_OK;
              dec_res.cycles <= 16'(dcs_plan.cycles);
              dec_res.attempt <= 4'(dcs_plan.attempt);
              // Present even for a failed CRC, where neither record nor entry may carry them
              dec_res.rnti_hit <= 1'b1;
              dec_res.rnti_idx <= 3'(dcs_plan.rnti_idx);
              dec_res.rnti <= 16'(dcs_plan.rnti);
              dec_res.path <= 3'(dcs_plan.path);
              dec_res.metric <= 10'(dcs_plan.metric);
            end
            dcs_state = DCS_RESULT;
          end
        end
        DCS_RESULT: begin
          if (dec_res_valid && dec_res_ready) begin
            dec_res_valid <= 1'b0;
            pay_beat = 0;
            dcs_state = (dec_res.status == ST_OK) ? DCS_PAY : DCS_IDLE;
          end
        end
        default: begin
          if (pay_valid && pay_ready) pay_beat++;
          if (!pay_valid || pay_ready) begin
            pay_valid <= 1'b0;
            if (pay_beat * 128 >= dcs_plan.a) begin
              dcs_state = DCS_IDLE;
            end else if (chance(70)) begin
              pay_valid <= 1'b1;
              pay_data  <= payload_beat(dcs_plan, pay_beat);
            end
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // RESET CHECKS
  // ---------------------------------------------------------------------------
  logic rst_seen = 1'b0;
  bit first_cycle_checked = 1'b0;

  // Nothing may be requested in reset or in the first cycle after it.
  always @(posedge clk) begin
    rst_seen <= rst_n;
    if (rst_n && !rst_seen) begin
      if (rd_req_valid[0] || rd_req_valid[1] || wr_req_valid || wr_data_valid || dec_job_valid ||
          pay_ready || dec_res_ready) begin
        fail("valid or ready output in the first cycle after reset");
      end
      first_cycle_checked = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  task automatic wait_drained(string what);
    longint limit;
    limit = cycle + WATCHDOG_CYCLES;
    while (((cpl_expect[RING_DEC].size() + cpl_expect[RING_BLIND].size()) != 0 ||
            to_post[RING_DEC].size() != 0 || to_post[RING_BLIND].size() != 0) && cycle < limit) begin
      @(posedge clk);
    end
    if (cycle >= limit) begin
      fail($sformatf("watchdog: %s left %0d decode and %0d blind records after %0d cycles", what,
                     cpl_expect[RING_DEC].size(), cpl_expect[RING_BLIND].size(), cycle));
    end
    repeat (40) @(posedge clk);
    if (!jobq_idle || dec_busy) fail($sformatf("%s: not idle at the end", what));
    if (load_expect.size() != 0 || build_expect.size() != 0 || decode_expect.size() != 0 ||
        dcs_expect.size() != 0) begin
      fail($sformatf("%s: decoder pipeline left jobs behind", what));
    end
  endtask

  longint measure_idle_max = 0;
  real measure_idle_mean = 0.0;
  real measure_period = 0.0;

  initial begin
    desc_plan big;
    int unsigned candidate_jobs;
    cfg_factor = 8'($urandom);
    cfg_shift  = 4'($urandom);
    for (int i = 0; i < TAIL_ENTRIES; i++) begin
      tail_table[i] = {$urandom, $urandom, $urandom};
      tail_history[i].push_back('{0, tail_table[i]});
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic on both rings
    for (int i = 0; i < DEC_JOBS; i++) to_post[RING_DEC].push_back(make_decode(0));
    for (int i = 0; i < BLIND_JOBS; i++) begin
      int unsigned count;
      count = (i % 5 == 0) ? $urandom_range(40, 64) : $urandom_range(1, 12);
      if (i == 1) count = 64;
      to_post[RING_BLIND].push_back(make_blind((i % 8 == 3) ? 2 : 0, count, 0, 0));
    end
    posting = 1'b1;
    wait_drained("random traffic");
    candidate_jobs = dispatched_blind;

    // RETRIES 0 to 15 in decode descriptors, and set in blind descriptors and table entries
    if (retry_jobs) begin
      for (int retries = 0; retries < 16; retries++) begin
        to_post[RING_DEC].push_back(make_decode(1, retries));
        if (retries != 0) begin
          to_post[RING_BLIND].push_back(make_blind(3, $urandom_range(1, 4), 0, 0, retries));
        end
      end
      to_post[RING_BLIND].push_back(make_blind(4, 15, 0, 0));
      wait_drained("retries");
    end

    // Back-to-back DCI candidates at fixed latencies
    nominal = 1'b1;
    start_at.delete();
    done_at.delete();
    started.delete();
    to_post[RING_BLIND].push_back(make_blind(1, MEASURE_CANDIDATES, 40, 432));
    wait_drained("measurement");
    begin
      longint idle_sum;
      int unsigned pairs;
      idle_sum = 0;
      pairs = 0;
      for (int k = 0; k + 1 < started.size(); k++) begin
        longint idle;
        idle = start_at[k+1] - done_at[k] - 1;
        idle_sum += idle;
        pairs++;
        if (idle > measure_idle_max) measure_idle_max = idle;
      end
      if (pairs != MEASURE_CANDIDATES - 1) fail($sformatf("measurement saw %0d decodes", started.size()));
      else begin
        measure_idle_mean = real'(idle_sum) / pairs;
        measure_period = real'(start_at[pairs] - start_at[0]) / pairs;
      end
      // The next candidate must be loaded and built before the decoder finishes.
      if (measure_idle_max > 1) fail($sformatf("decoder idle for %0d cycles between candidates", measure_idle_max));
    end
    nominal = 1'b0;

    // Reset in the middle of a search, then a new search posted in the first cycle after it
    big = make_blind(1, RESET_CANDIDATES, 0, 0);
    to_post[RING_BLIND].push_back(big);
    to_post[RING_DEC].push_back(make_decode(1));
    while (big.entries_acked < 5 && cycle < 4 * WATCHDOG_CYCLES) @(posedge clk);
    if (big.entries_acked < 5) fail("watchdog: the search before reset never started");
    @(negedge clk);
    rst_n = 1'b0;
    posting = 1'b0;
    foreach (cpl_expect[ring]) begin
      foreach (cpl_expect[ring][i]) begin
        cpl_expect[ring][i].stale = 1'b1;
        stale_plans.push_back(cpl_expect[ring][i]);
      end
      cpl_expect[ring].delete();
      dispatch_expect[ring].delete();
      to_post[ring].delete();
    end
    load_expect.delete();
    build_expect.delete();
    decode_expect.delete();
    dcs_expect.delete();
    desc_at.delete();
    for (int i = 0; i < CPL_SIZE * CPL_BYTES; i++) mem[CPL_BASE+40'(i)] = 8'h00;
    repeat (4) @(posedge clk);
    to_post[RING_BLIND].push_back(make_blind(0, 9, 0, 0));
    to_post[RING_BLIND].push_back(make_blind(1, 5, 0, 0));
    to_post[RING_DEC].push_back(make_decode(1));
    @(negedge clk);
    rst_n = 1'b1;
    // First cycle after reset: the new descriptors are posted and their doorbells rung at once
    post(to_post[RING_BLIND].pop_front());
    post(to_post[RING_DEC].pop_front());
    req_prod[RING_BLIND] = RING_IDX_W'(sw_prod[RING_BLIND]);
    req_prod[RING_DEC] = RING_IDX_W'(sw_prod[RING_DEC]);
    req_en = 3'b011;
    cpl_en = 1'b1;
    posting = 1'b1;
    wait_drained("after reset");
    if (!first_cycle_checked) fail("first cycle after reset not checked");

    // Coverage of the cases the run claims
    if (candidate_jobs < 200) fail($sformatf("only %0d blind jobs dispatched", candidate_jobs));
    if (contested < 5) fail($sformatf("rings contended at only %0d job boundaries", contested));
    foreach (blind_status_seen[i]) begin
      if ((i inside {ST_OK, ST_CRC_FAIL, ST_LLR_READ_ERR, ST_PARAM_ERR, ST_TABLE_ERR}) &&
          blind_status_seen[i] == 0) begin
        fail($sformatf("no result entry with status %0h", i));
      end
    end
    // Only a build without tail mode has descriptors that are unsupported
    foreach (status_seen[i]) begin
      if ((i inside {ST_OK, ST_DESC_READ_ERR, ST_PARAM_ERR, ST_WRITE_ERR, ST_CAND_ERR} ||
           (i == ST_UNSUPPORTED && !TAIL)) && status_seen[i] == 0) begin
        fail($sformatf("no record with status %0h", i));
      end
    end
    if (TAIL && (tail_builds == 0)) fail("no build in tail mode");
    if (TAIL && (tail_builds_stale == 0)) fail("no tail build after its entry was rewritten");
    foreach (window_checked[i]) begin
      if (TAIL && (window_checked[i] == 0)) begin
        fail($sformatf("no tail build with rewrite window %0d", i));
      end
    end
    if (records_checked_late == 0) fail("no blind record write was checked against its entries");
    if (retry_jobs) begin
      for (int retries = 0; retries <= 8; retries++) begin
        if (retries_dispatched[retries] == 0) fail($sformatf("no decode job with RETRIES %0d", retries));
      end
      if (decode_retries_rejected < 7 || blind_retries_rejected < 15 || entry_retries_rejected < 15) begin
        fail($sformatf("RETRIES rejected in %0d decode and %0d blind descriptors and %0d entries",
                       decode_retries_rejected, blind_retries_rejected, entry_retries_rejected));
      end
      if (attempt_ok == 0 || attempt_crc_fail == 0) begin
        fail($sformatf("decode records with ATTEMPT above 0: %0d OK, %0d CRC_FAIL", attempt_ok,
                       attempt_crc_fail));
      end
    end

    $display("blind: %0d records, %0d entries checked, %0d table reads, %0d contested boundaries",
             consumed, entries_checked, table_reads, contested);
    $display("blind: entry status OK %0d CRC %0d LLR %0d PARAM %0d TABLE %0d",
             blind_status_seen[ST_OK], blind_status_seen[ST_CRC_FAIL],
             blind_status_seen[ST_LLR_READ_ERR], blind_status_seen[ST_PARAM_ERR],
             blind_status_seen[ST_TABLE_ERR]);
    $display("blind: record status OK %0d DESC %0d PARAM %0d UNSUP %0d WRITE %0d CAND_ERR %0d",
             status_seen[ST_OK], status_seen[ST_DESC_READ_ERR], status_seen[ST_PARAM_ERR],
             status_seen[ST_UNSUPPORTED], status_seen[ST_WRITE_ERR], status_seen[ST_CAND_ERR]);
    $display("blind: %0d tail builds, %0d after a rewrite, windows before/at/after %0d/%0d/%0d",
             tail_builds, tail_builds_stale, window_checked[WINDOW_BEFORE],
             window_checked[WINDOW_SAME], window_checked[WINDOW_AFTER]);
    if (retry_jobs) begin
      $display("blind: RETRIES rejected in %0d decode and %0d blind descriptors and %0d entries, ATTEMPT above 0 in %0d OK and %0d CRC_FAIL records",
               decode_retries_rejected, blind_retries_rejected, entry_retries_rejected, attempt_ok,
               attempt_crc_fail);
    end
    $display("blind: %0d DCI candidates at fixed latencies, decoder idle mean %0.2f max %0d cycles, %0.1f cycles per candidate",
             MEASURE_CANDIDATES, measure_idle_mean, measure_idle_max, measure_period);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog for the whole run
  initial begin
    #(64'd10 * 64'd6 * WATCHDOG_CYCLES);
    fail("watchdog: run did not finish");
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
