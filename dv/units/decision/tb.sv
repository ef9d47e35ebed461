// Decision unit testbench with behavioural decision memory and code context.
module tb;
  import cfec_pkg::*;

  parameter int L = 2;
  parameter int RANDOM_JOBS = 120;

  localparam int K_IL_MAX = 164;
  localparam logic [15:0] ALL_ROWS = 16'hFFFF;
  localparam logic [15:0] TOP_ROWS = 16'hFFF0;
  // rows that hold information bits in the TS 38.212 sequence for the target codes
  localparam logic [15:0] DCI_ROWS = 16'h00E8;
  localparam logic [15:0] UCI_ROWS = 16'hFEE8;
  localparam int VEC_W = 2048;
  // decision budgets, result handshake to last payload beat
  localparam int DCI_BUDGET = 60;
  localparam int UCI_BUDGET = 150;

  typedef logic [VEC_W-1:0] vec_t;

  typedef enum int {
    PATH_GOOD,
    PATH_BAD_CRC,
    PATH_OTHER_RNTI,
    PATH_BAD_PC
  } path_kind_e;

  // TS 38.212 Table 5.3.1.1-1
  localparam int IL_MAX_TABLE[K_IL_MAX] = '{
      0,
      2,
      4,
      7,
      9,
      14,
      19,
      20,
      24,
      25,
      26,
      28,
      31,
      34,
      42,
      45,
      49,
      50,
      51,
      53,
      54,
      56,
      58,
      59,
      61,
      62,
      65,
      66,
      67,
      69,
      70,
      71,
      72,
      76,
      77,
      81,
      82,
      83,
      87,
      88,
      89,
      91,
      93,
      95,
      98,
      101,
      104,
      106,
      108,
      110,
      111,
      113,
      115,
      118,
      119,
      120,
      122,
      123,
      126,
      127,
      129,
      132,
      134,
      138,
      139,
      140,
      1,
      3,
      5,
      8,
      10,
      15,
      21,
      27,
      29,
      32,
      35,
      43,
      46,
      52,
      55,
      57,
      60,
      63,
      68,
      73,
      78,
      84,
      90,
      92,
      94,
      96,
      99,
      102,
      105,
      107,
      109,
      112,
      114,
      116,
      121,
      124,
      128,
      130,
      133,
      135,
      141,
      6,
      11,
      16,
      22,
      30,
      33,
      36,
      44,
      47,
      64,
      74,
      79,
      85,
      97,
      100,
      103,
      117,
      125,
      131,
      136,
      142,
      12,
      17,
      23,
      37,
      48,
      75,
      80,
      86,
      137,
      143,
      13,
      18,
      38,
      144,
      39,
      145,
      40,
      146,
      41,
      147,
      148,
      149,
      150,
      151,
      152,
      153,
      154,
      155,
      156,
      157,
      158,
      159,
      160,
      161,
      162,
      163
  };

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         start_valid;
  logic                         start_ready;
  dcs_start_t                   start;
  logic                         end_valid;
  logic        [ DM_SLOT_W-1:0] end_dm_slot;
  metric_t                      end_metric        [           L];
  logic                         end_live          [           L];
  logic        [          15:0] end_cycles;
  logic        [   RETRY_W-1:0] end_attempt;
  logic        [ DM_SLOT_W-1:0] dm_rd_slot;
  logic        [    SLOT_W-1:0] dm_rd_path;
  logic        [           3:0] dm_rd_row;
  logic        [  DM_ROW_W-1:0] dm_rd_data;
  logic        [     CTX_W-1:0] map_slot;
  logic        [           3:0] map_row;
  logic        [  DM_ROW_W-1:0] info_row;
  logic        [  DM_ROW_W-1:0] pc_row;
  logic        [          15:0] rnti              [RNTI_ENTRIES];
  logic                         rnti_en           [RNTI_ENTRIES];
  logic                         ctx_release_valid;
  logic        [     CTX_W-1:0] ctx_release;
  logic                         dm_release_valid;
  logic        [ DM_SLOT_W-1:0] dm_release;
  logic                         res_valid;
  logic                         res_ready;
  dec_result_t                  res;
  logic                         pay_valid;
  logic                         pay_ready;
  logic        [AXI_DATA_W-1:0] pay_data;
  logic                         retry_valid;
  logic                         retry_block;
  logic                         stat_retry;

  cfec_decision #(
      .L(L)
  ) u_decision (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start_valid      (start_valid),
      .o_start_ready      (start_ready),
      .i_start            (start),
      .i_end_valid        (end_valid),
      .i_end_dm_slot      (end_dm_slot),
      .i_end_metric       (end_metric),
      .i_end_live         (end_live),
      .i_end_cycles       (end_cycles),
      .i_end_attempt      (end_attempt),
      .o_dm_rd_slot       (dm_rd_slot),
      .o_dm_rd_path       (dm_rd_path),
      .o_dm_rd_row        (dm_rd_row),
      .i_dm_rd_data       (dm_rd_data),
      .o_map_slot         (map_slot),
      .o_map_row          (map_row),
      .i_info_row         (info_row),
      .i_pc_row           (pc_row),
      .i_rnti             (rnti),
      .i_rnti_en          (rnti_en),
      .o_ctx_release_valid(ctx_release_valid),
      .o_ctx_release      (ctx_release),
      .o_dm_release_valid (dm_release_valid),
      .o_dm_release       (dm_release),
      .o_res_valid        (res_valid),
      .i_res_ready        (res_ready),
      .o_res              (res),
      .o_pay_valid        (pay_valid),
      .i_pay_ready        (pay_ready),
      .o_pay_data         (pay_data),
      .o_retry_valid      (retry_valid),
      .o_retry_block      (retry_block),
      .o_stat_retry       (stat_retry)
  );

  // Cycle watchdog: a job must start or finish within this many cycles
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  int unsigned idle_cycles = 0;

  always @(posedge clk) begin
    if ((start_valid && start_ready) || (res_valid && res_ready)) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (idle_cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog, no start or result for %0d cycles", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // DECISION MEMORY AND CODE CONTEXT MODELS
  // ---------------------------------------------------------------------------
  logic [   N_MAX-1:0] dm_bits    [DM_JOBS] [       L];
  logic [   N_MAX-1:0] info_map   [DEC_CTX];
  logic [   N_MAX-1:0] pc_map     [DEC_CTX];
  int                  pi_table   [DEC_CTX] [K_IL_MAX];

  logic [DM_ROW_W-1:0] dm_stage_r;

  always @(posedge clk) begin
    dm_stage_r <= dm_bits[dm_rd_slot][dm_rd_path][dm_rd_row*DM_ROW_W+:DM_ROW_W];
    dm_rd_data <= dm_stage_r;
    info_row   <= info_map[map_slot][map_row*DM_ROW_W+:DM_ROW_W];
    pc_row     <= pc_map[map_slot][map_row*DM_ROW_W+:DM_ROW_W];
  end

  // ---------------------------------------------------------------------------
  // REFERENCE FUNCTIONS
  // ---------------------------------------------------------------------------
  // Bitwise CRC of TS 38.212 clause 5.1, parity bit j returned in bit width-1-j
  function automatic logic [23:0] crc_bits(input vec_t bits, input int count, input int width,
                                           input logic [23:0] poly);
    logic [23:0] register;
    logic        feedback;
    register = '0;
    for (int i = 0; i < count; i++) begin
      feedback = register[width-1] ^ bits[i];
      register = (register << 1) & ((24'd1 << width) - 24'd1);
      if (feedback) register = register ^ poly;
    end
    return register;
  endfunction

  function automatic int crc_width(input crc_e kind);
    return (kind == CRC_24C) ? 24 : (kind == CRC_11) ? 11 : 6;
  endfunction

  function automatic logic [23:0] crc_poly(input crc_e kind);
    return (kind == CRC_24C) ? 24'hB2B117 : (kind == CRC_11) ? 24'h000621 : 24'h000021;
  endfunction

  // parity of the payload as transmitted, leading ones on the downlink
  function automatic logic [23:0] payload_parity(input vec_t payload, input int a,
                                                 input crc_e kind);
    vec_t bits;
    int   lead;
    bits = '0;
    lead = (kind == CRC_24C) ? 24 : 0;
    for (int i = 0; i < lead; i++) bits[i] = 1'b1;
    for (int i = 0; i < a; i++) bits[lead+i] = payload[i];
    return crc_bits(bits, lead + a, crc_width(kind), crc_poly(kind));
  endfunction

  task automatic make_interleaver(input int ctx, input int k);
    int index;
    index = 0;
    for (int m = 0; m < K_IL_MAX; m++) begin
      if (IL_MAX_TABLE[m] >= K_IL_MAX - k) begin
        pi_table[ctx][index] = IL_MAX_TABLE[m] - (K_IL_MAX - k);
        index++;
      end
    end
    for (int m = index; m < K_IL_MAX; m++) pi_table[ctx][m] = 0;
  endtask

  typedef struct {
    logic pass;
    int   rnti_idx;
    vec_t payload;
  } check_t;

  // independent check of one path from its u bits
  function automatic check_t reference_check(input logic [N_MAX-1:0] u, input int ctx,
                                             input code_t code, input logic [7:0] mask);
    check_t        result;
    vec_t          interleaved;
    vec_t          deinterleaved;
    logic   [23:0] parity;
    logic   [15:0] recovered;
    logic   [ 4:0] pc_register;
    logic          rotated;
    int            k;
    int            width;
    int            n;
    result.pass = 1'b0;
    result.rnti_idx = 0;
    result.payload = '0;
    interleaved = '0;
    deinterleaved = '0;
    n = 1 << code.log2n;
    k = 0;
    for (int i = 0; i < n; i++) begin
      if (info_map[ctx][i]) begin
        interleaved[k] = u[i];
        k++;
      end
    end
    if (code.link == LINK_DL) begin
      for (int j = 0; j < int'(code.k); j++) deinterleaved[pi_table[ctx][j]] = interleaved[j];
    end else begin
      deinterleaved = interleaved;
    end
    for (int i = 0; i < int'(code.a); i++) result.payload[i] = deinterleaved[i];
    parity = payload_parity(result.payload, int'(code.a), code.crc);
    width  = crc_width(code.crc);

    if (code.link == LINK_DL) begin
      recovered = '0;
      for (int j = 0; j < 16; j++) begin
        recovered[15-j] = parity[15-j] ^ deinterleaved[int'(code.a)+8+j];
      end
      result.pass = 1'b1;
      for (int j = 0; j < 8; j++) begin
        if (parity[23-j] != deinterleaved[int'(code.a)+j]) result.pass = 1'b0;
      end
      if (result.pass) begin
        result.pass = 1'b0;
        for (int e = RNTI_ENTRIES - 1; e >= 0; e--) begin
          if (rnti_en[e] && mask[e] && (rnti[e] == recovered)) begin
            result.pass = 1'b1;
            result.rnti_idx = e;
          end
        end
      end
    end else begin
      result.pass = 1'b1;
      for (int j = 0; j < width; j++) begin
        if (parity[width-1-j] != deinterleaved[int'(code.a)+j]) result.pass = 1'b0;
      end
      // parity-check register rerun, TS 38.212 clause 5.3.1.2
      pc_register = '0;
      for (int i = 0; i < n; i++) begin
        rotated = pc_register[0];
        pc_register = {rotated, pc_register[4:1]};
        if (pc_map[ctx][i]) begin
          if (u[i] != pc_register[0]) result.pass = 1'b0;
        end else if (info_map[ctx][i]) begin
          pc_register[0] = pc_register[0] ^ u[i];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // JOB BUILDER
  // ---------------------------------------------------------------------------
  code_t            job_code;
  int               job_ctx;
  int               job_slot;
  logic       [7:0] job_mask;
  metric_t          job_metric    [L];
  logic             job_live      [L];
  path_kind_e       job_kind      [L];
  int               job_rnti_entry[L];

  // information bits only in the rows of row_mask
  task automatic place_positions(input int ctx, input int n, input int k, input int pcs,
                                 input logic [15:0] row_mask);
    int position;
    int placed;
    info_map[ctx] = '0;
    pc_map[ctx] = '0;
    placed = 0;
    while (placed < k) begin
      position = $urandom_range(n - 1);
      if (!row_mask[position/64]) continue;
      if (!info_map[ctx][position]) begin
        info_map[ctx][position] = 1'b1;
        placed++;
      end
    end
    placed = 0;
    while (placed < pcs) begin
      position = $urandom_range(n - 1);
      if (!info_map[ctx][position] && !pc_map[ctx][position]) begin
        pc_map[ctx][position] = 1'b1;
        placed++;
      end
    end
  endtask

  // payload, CRC, RNTI scrambling, interleaving, placement and PC bits of one path
  task automatic encode_path(input int slot, input int ctx, input int path, input code_t code,
                             input logic [15:0] scramble, input path_kind_e kind);
    vec_t             payload;
    vec_t             full;
    vec_t             interleaved;
    logic [     23:0] parity;
    logic [N_MAX-1:0] u;
    logic [      4:0] pc_register;
    logic             rotated;
    int               width;
    int               k;
    int               n;
    int               flip;
    int               pc_count;
    int               pc_pick;
    payload = '0;
    for (int i = 0; i < int'(code.a); i++) payload[i] = 1'($urandom);
    parity = payload_parity(payload, int'(code.a), code.crc);
    width  = crc_width(code.crc);
    full   = payload;
    for (int j = 0; j < width; j++) full[int'(code.a)+j] = parity[width-1-j];
    if (code.link == LINK_DL) begin
      for (int j = 0; j < 16; j++) full[int'(code.a)+8+j] = full[int'(code.a)+8+j] ^ scramble[15-j];
    end
    if (kind == PATH_BAD_CRC) begin
      flip = $urandom_range(int'(code.a) + ((code.link == LINK_DL) ? 7 : width - 1));
      full[flip] = !full[flip];
    end
    interleaved = '0;
    if (code.link == LINK_DL) begin
      for (int j = 0; j < int'(code.k); j++) interleaved[j] = full[pi_table[ctx][j]];
    end else begin
      interleaved = full;
    end

    n = 1 << code.log2n;
    u = '0;
    k = 0;
    for (int i = 0; i < n; i++) begin
      if (info_map[ctx][i]) begin
        u[i] = interleaved[k];
        k++;
      end
    end
    pc_register = '0;
    for (int i = 0; i < n; i++) begin
      rotated = pc_register[0];
      pc_register = {rotated, pc_register[4:1]};
      if (pc_map[ctx][i]) begin
        u[i] = pc_register[0];
      end else if (info_map[ctx][i]) begin
        pc_register[0] = pc_register[0] ^ u[i];
      end
    end
    if (kind == PATH_BAD_PC) begin
      pc_count = 0;
      for (int i = 0; i < n; i++) pc_count += int'(pc_map[ctx][i]);
      pc_pick = $urandom_range(pc_count - 1);
      for (int i = 0; i < n; i++) begin
        if (pc_map[ctx][i]) begin
          if (pc_pick == 0) u[i] = !u[i];
          pc_pick--;
        end
      end
    end
    dm_bits[slot][path] = u;
  endtask

  function automatic code_t make_code(input link_e link, input int a, input int log2n);
    code_t code;
    code = '0;
    code.valid = 1'b1;
    code.link = link;
    code.a = A_W'(a);
    code.log2n = LOG2_W'(log2n);
    if (link == LINK_DL) begin
      code.crc = CRC_24C;
      code.k   = K_W'(a + 24);
    end else if (a < 20) begin
      code.crc = CRC_6;
      code.n_pc = 2'd3;
      code.k = K_W'(a + 6);
    end else begin
      code.crc = CRC_11;
      code.k   = K_W'(a + 11);
    end
    code.e = E_W'(1 << log2n);
    return code;
  endfunction

  // RNTI used to scramble a path: its entry's value, or one outside the table
  function automatic logic [15:0] outside_rnti();
    logic [15:0] value;
    logic        clash;
    do begin
      value = 16'($urandom);
      clash = 1'b0;
      for (int e = 0; e < RNTI_ENTRIES; e++) if (rnti[e] == value) clash = 1'b1;
    end while (clash);
    return value;
  endfunction

  task automatic build_job(input link_e link, input int a, input int log2n,
                           input logic [15:0] row_mask);
    logic [15:0] scramble;
    job_code = make_code(link, a, log2n);
    place_positions(job_ctx, 1 << log2n, int'(job_code.k), int'(job_code.n_pc), row_mask);
    if (link == LINK_DL) make_interleaver(job_ctx, int'(job_code.k));
    for (int p = 0; p < L; p++) begin
      if (job_kind[p] == PATH_OTHER_RNTI) begin
        scramble = (job_rnti_entry[p] < 0) ? outside_rnti() : rnti[job_rnti_entry[p]];
      end else begin
        scramble = rnti[job_rnti_entry[p]];
      end
      encode_path(job_slot, job_ctx, p, job_code, scramble, job_kind[p]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // RESULT MONITOR
  // ---------------------------------------------------------------------------
  int errors;
  int jobs_run;
  int ctx_releases;
  int dm_releases;
  int last_ctx_release;
  int last_dm_release;
  int ctx_release_q[$];
  int dm_release_q[$];
  int beats_seen;
  int ready_percent;
  logic [AXI_DATA_W-1:0] beats[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctx_release_valid) begin
        ctx_releases++;
        last_ctx_release = int'(ctx_release);
        ctx_release_q.push_back(int'(ctx_release));
      end
      if (dm_release_valid) begin
        dm_releases++;
        last_dm_release = int'(dm_release);
        dm_release_q.push_back(int'(dm_release));
      end
      if (pay_valid && pay_ready) begin
        beats.push_back(pay_data);
        beats_seen++;
      end
    end
  end

  always @(posedge clk) begin
    res_ready <= ($urandom_range(99) < ready_percent);
    pay_ready <= ($urandom_range(99) < ready_percent);
  end

  // ---------------------------------------------------------------------------
  // JOB RUNNER
  // ---------------------------------------------------------------------------
  int cycle_count;
  int start_cycle;
  int result_cycle;
  int last_latency;
  int last_done;
  int jobs_ok;
  int jobs_failed;

  always @(posedge clk) cycle_count++;

  task automatic run_job(input status_e status, input string name);
    check_t             expected     [L];
    logic               expect_found;
    int                 expect_path;
    dec_result_t        got;
    int                 beat_total;
    int                 wait_cycles;
    logic        [15:0] cycles_value;
    logic        [15:0] tag_sent;
    logic               checked;

    $display("%0t: %s", $time, name);

    // expected outcome from the reference check
    expect_found = 1'b0;
    expect_path = 0;
    checked = (status == ST_OK) && !job_code.segmented;
    for (int p = 0; p < L && checked; p++) begin
      expected[p] = reference_check(dm_bits[job_slot][p], job_ctx, job_code, job_mask);
      if (expected[p].pass && job_live[p] &&
          (!expect_found || (job_metric[p] < job_metric[expect_path]))) begin
        expect_found = 1'b1;
        expect_path  = p;
      end
      // the builder's intent must agree with the independent check
      if ((job_kind[p] == PATH_GOOD) == !expected[p].pass) begin
        if (!((job_kind[p] == PATH_GOOD) && (job_code.link == LINK_DL) &&
              !job_mask[job_rnti_entry[p]]) &&
            !((job_kind[p] == PATH_GOOD) && (job_code.link == LINK_DL) &&
              !rnti_en[job_rnti_entry[p]])) begin
          $error("%s: path %0d built as %s but the reference check says pass=%0b", name, p,
                 job_kind[p].name(), expected[p].pass);
          errors++;
        end
      end
    end

    ctx_releases = 0;
    dm_releases  = 0;
    beats_seen   = 0;
    beats.delete();
    cycles_value = 16'($urandom);

    // decode-end capture
    if (status == ST_OK) begin
      @(posedge clk);
      #1;
      end_valid   = 1'b1;
      end_dm_slot = DM_SLOT_W'(job_slot);
      end_cycles  = cycles_value;
      for (int p = 0; p < L; p++) begin
        end_metric[p] = job_metric[p];
        end_live[p]   = job_live[p];
      end
      @(posedge clk);
      #1;
      end_valid = 1'b0;
      for (int p = 0; p < L; p++) begin
        end_metric[p] = metric_t'($urandom);
        end_live[p]   = 1'($urandom);
      end
    end

    // start
    @(posedge clk);
    #1;
    start = '0;
    tag_sent = 16'($urandom);
    start.job.tag = tag_sent;
    start.job.rnti_mask = job_mask;
    start.job.a = job_code.a;
    start.job.link = job_code.link;
    start.job.status = status;
    start.code = job_code;
    start.ctx = CTX_W'(job_ctx);
    start.dm_slot = DM_SLOT_W'(job_slot);
    start.status = status;
    start.decoded = {1'b0, status == ST_OK};
    start_valid = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!start_ready && (wait_cycles < 100));
    start_cycle = cycle_count;
    #1;
    start_valid = 1'b0;
    start = '0;
    if (wait_cycles >= 100) begin
      $error("%s: start never accepted", name);
      errors++;
      return;
    end

    // result
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (res_valid && (result_cycle < start_cycle)) result_cycle = cycle_count;
    end while (!(res_valid && res_ready) && (wait_cycles < 5000));
    got = res;
    if (wait_cycles >= 5000) begin
      $error("%s: no result", name);
      errors++;
      return;
    end
    last_latency = result_cycle - start_cycle;

    if (got.job.tag != tag_sent) begin
      $error("%s: result carries tag %h, expected %h", name, got.job.tag, tag_sent);
      errors++;
    end

    if (status != ST_OK) begin
      if (got.status != status) begin
        $error("%s: status %s, expected %s", name, got.status.name(), status.name());
        errors++;
      end
      beat_total = 0;
    end else if (!expect_found) begin
      if ((got.status != ST_CRC_FAIL) || (got.path != 0) || (got.metric != 0) ||
          got.rnti_hit || (got.cycles != cycles_value)) begin
        $error("%s: expected CRC_FAIL, got status %s path %0d metric %0d hit %0b cycles %0d", name,
               got.status.name(), got.path, got.metric, got.rnti_hit, got.cycles);
        errors++;
      end
      beat_total = 0;
    end else begin
      if ((got.status != ST_OK) || (int'(got.path) != expect_path) ||
          (got.metric != job_metric[expect_path]) || (got.cycles != cycles_value)) begin
        $error("%s: got status %s path %0d metric %0d cycles %0d, expected OK path %0d metric %0d",
               name, got.status.name(), got.path, got.metric, got.cycles, expect_path,
               job_metric[expect_path]);
        errors++;
      end
      if (job_code.link == LINK_DL) begin
        if (!got.rnti_hit || (int'(got.rnti_idx) != expected[expect_path].rnti_idx) ||
            (got.rnti != rnti[expected[expect_path].rnti_idx])) begin
          $error("%s: RNTI hit %0b entry %0d value %h, expected entry %0d", name, got.rnti_hit,
                 got.rnti_idx, got.rnti, expected[expect_path].rnti_idx);
          errors++;
        end
      end else if (got.rnti_hit) begin
        $error("%s: uplink result with an RNTI hit", name);
        errors++;
      end
      beat_total = (int'(job_code.a) + 127) / 128;
    end

    // payload beats, then a quiet period in which no further beat may appear
    wait_cycles = 0;
    while ((beats_seen < beat_total) && (wait_cycles < 5000)) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);
    if (beats_seen != beat_total) begin
      $error("%s: %0d payload beats, expected %0d", name, beats_seen, beat_total);
      errors++;
    end else begin
      for (int i = 0; i < int'(job_code.a) && beat_total > 0; i++) begin
        if (beats[i/128][i%128] !== expected[expect_path].payload[i]) begin
          $error("%s: payload bit %0d is %b", name, i, beats[i/128][i%128]);
          errors++;
          break;
        end
      end
      for (int b = 0; b < beat_total; b++) begin
        for (int t = 0; t < 128; t++) begin
          if ((b * 128 + t >= int'(job_code.a)) && (beats[b][t] !== 1'b0)) begin
            $error("%s: bit %0d past the payload is set", name, b * 128 + t);
            errors++;
            b = beat_total;
            break;
          end
        end
      end
    end

    // exactly one release of the job's own slots
    if ((ctx_releases != 1) || (dm_releases != 1) || (last_ctx_release != job_ctx) ||
        (last_dm_release != job_slot)) begin
      $error("%s: releases ctx %0d (last %0d) dm %0d (last %0d), expected one of %0d and %0d", name,
             ctx_releases, last_ctx_release, dm_releases, last_dm_release, job_ctx, job_slot);
      errors++;
    end
    if (checked) begin
      if (expect_found) jobs_ok++;
      else jobs_failed++;
    end
    last_done = cycle_count - start_cycle;
    jobs_run++;
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  task automatic default_paths(input int metric_range);
    for (int p = 0; p < L; p++) begin
      job_kind[p] = PATH_GOOD;
      job_live[p] = 1'b1;
      job_metric[p] = metric_t'($urandom_range(metric_range));
      job_rnti_entry[p] = 1;
    end
  endtask

  task automatic next_slots();
    job_ctx  = (job_ctx + 1) % DEC_CTX;
    job_slot = (job_slot + 1) % DM_JOBS;
  endtask

  task automatic program_rnti();
    for (int e = 0; e < RNTI_ENTRIES; e++) begin
      rnti[e] = 16'($urandom);
      rnti_en[e] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // SEGMENTED JOBS
  // ---------------------------------------------------------------------------
  string segmented_file;

  // split job that failed its second load: one decoded block, two releases
  task automatic run_split_empty();
    dec_result_t got;
    int          wait_cycles;
    $display("%0t: split job with a failed second load", $time);
    next_slots();
    default_paths(20);
    ctx_release_q.delete();
    dm_release_q.delete();
    @(posedge clk);
    #1;
    end_valid   = 1'b1;
    end_dm_slot = DM_SLOT_W'(job_slot);
    @(posedge clk);
    #1;
    end_valid = 1'b0;
    start = '0;
    start.job.tag = 16'h5E61;
    start.job.status = ST_LENGTH_ERR;
    start.code = make_code(LINK_UL, 400, 10);
    start.code.segmented = 1'b1;
    start.status = ST_LENGTH_ERR;
    start.ctx = CTX_W'(job_ctx);
    start.dm_slot = DM_SLOT_W'(job_slot);
    start.split = 1'b1;
    start.decoded = 2'b01;
    start_valid = 1'b1;
    do @(posedge clk); while (!start_ready);
    #1;
    start_valid = 1'b0;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!(res_valid && res_ready) && (wait_cycles < 1000));
    got = res;
    repeat (10) @(posedge clk);
    if ((got.status != ST_LENGTH_ERR) || (got.job.tag != 16'h5E61) || (got.cycles != 0) ||
        (ctx_release_q.size() != 2) || (dm_release_q.size() != 2)) begin
      $error("split empty job: status %s, %0d and %0d releases", got.status.name(),
             ctx_release_q.size(), dm_release_q.size());
      errors++;
    end else if ((ctx_release_q[0] != job_ctx) || (dm_release_q[0] != job_slot) ||
                 (ctx_release_q[1] != 0) || (dm_release_q[1] != 0)) begin
      $error("split empty job: released ctx %0d, %0d and slots %0d, %0d", ctx_release_q[0],
             ctx_release_q[1], dm_release_q[0], dm_release_q[1]);
      errors++;
    end

    // the decoded block's capture is given back with its release
    start = '0;
    start.status = ST_OK;
    start.dm_slot = DM_SLOT_W'(job_slot);
    start.decoded = 2'b01;
    repeat (2) @(posedge clk);
    #1;
    if (start_ready) begin
      $error("split empty job: capture of slot %0d still held", job_slot);
      errors++;
    end
    start = '0;
    jobs_run++;
  endtask

  typedef struct {
    string            name;
    int               a;
    int               e;
    code_t            code;
    logic [N_MAX-1:0] info;
    logic [N_MAX-1:0] pc;
    logic [N_MAX-1:0] u          [2][L];
    logic             live       [2][L];
    metric_t          metric     [2][L];
    logic [15:0]      cycles     [2];
    status_e          status;
    int               path;
    int               best_metric;
    int               total_cycles;
    vec_t             payload;
  } split_job_t;

  split_job_t split_jobs[$];

  // segmented jobs ("job") and single code blocks ("single")
  task automatic read_jobs(input string file);
    int         handle;
    string      line;
    string      word;
    split_job_t job;
    int         block;
    int         path;
    int         live;
    int         metric;
    int         value;
    int         crc_code;
    int         log2n;
    int         k;
    int         n_pc;
    int         filler;
    int         status;
    int         vector_paths;
    logic [N_MAX-1:0] bits;
    handle = $fopen(file, "r");
    if (handle == 0) begin
      $error("cannot open %s", file);
      errors++;
      return;
    end
    job.name = "";
    while ($fgets(line, handle) != 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "#") begin
        job.name = line.substr(2, line.len() - 2);
      end else if (word == "param") begin
        void'($sscanf(line, "param L %d", vector_paths));
        if (vector_paths != L) begin
          $error("%s holds paths for L=%0d", file, vector_paths);
          errors++;
        end
      end else if ((word == "job") || (word == "single")) begin
        if ($sscanf(line, "%s %d %d %d %d %d %d %d", word, job.a, job.e, log2n, k, crc_code, n_pc,
                    filler) != 8) begin
          $error("%s: cannot read %s", file, line);
          errors++;
        end
        job.code = '0;
        job.code.valid = 1'b1;
        job.code.segmented = (word == "job");
        job.code.link = LINK_UL;
        job.code.crc = crc_e'(crc_code);
        job.code.n_pc = 2'(n_pc);
        job.code.a = A_W'(job.a);
        job.code.k = K_W'(k);
        job.code.e = E_W'(job.code.segmented ? job.e / 2 : job.e);
        job.code.log2n = LOG2_W'(log2n);
      end else if (word == "map") begin
        void'($sscanf(line, "map %h %h", job.info, job.pc));
      end else if (word == "path") begin
        void'($sscanf(line, "path %d %d %d %d %h", block, path, live, metric, bits));
        job.u[block][path] = bits;
        job.live[block][path] = live[0];
        job.metric[block][path] = metric_t'(metric);
      end else if (word == "cycles") begin
        void'($sscanf(line, "cycles %d %d", block, value));
        job.cycles[block] = 16'(value);
      end else if (word == "expect") begin
        job.payload = '0;
        void'($sscanf(line, "expect %d %d %d %d %h", status, job.path, job.best_metric,
                      job.total_cycles, job.payload));
        job.status = status_e'(status);
      end else if (word == "end") begin
        split_jobs.push_back(job);
      end
    end
    $fclose(handle);
    if (split_jobs.size() == 0) begin
      $error("no jobs in %s", file);
      errors++;
    end
  endtask

  task automatic capture_block(input int slot, input split_job_t job, input int block);
    @(posedge clk);
    #1;
    end_valid   = 1'b1;
    end_dm_slot = DM_SLOT_W'(slot);
    end_cycles  = job.cycles[block];
    for (int p = 0; p < L; p++) begin
      end_metric[p] = job.metric[block][p];
      end_live[p]   = job.live[block][p];
      dm_bits[slot][p] = job.u[block][p];
    end
    @(posedge clk);
    #1;
    end_valid = 1'b0;
  endtask

  task automatic decide_split(input split_job_t job, input int ctx_first, input int ctx_second,
                              input int slot_first, input int slot_second);
    dec_result_t got;
    int          wait_cycles;
    int          beat_total;
    logic [15:0] tag_sent;
    $display("%0t: %s", $time, job.name);
    ctx_release_q.delete();
    dm_release_q.delete();
    beats_seen = 0;
    beats.delete();
    @(posedge clk);
    #1;
    tag_sent = 16'($urandom);
    start = '0;
    start.job.tag = tag_sent;
    start.job.link = LINK_UL;
    start.job.a = A_W'(job.a);
    start.job.e = E_W'(job.e);
    start.code = job.code;
    start.status = ST_OK;
    start.ctx = CTX_W'(ctx_first);
    start.dm_slot = DM_SLOT_W'(slot_first);
    start.split = 1'b1;
    start.decoded = 2'b11;
    start.ctx_second = CTX_W'(ctx_second);
    start.dm_second = DM_SLOT_W'(slot_second);
    start_valid = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!start_ready && (wait_cycles < 100));
    #1;
    start_valid = 1'b0;
    start = '0;
    if (wait_cycles >= 100) begin
      $error("%s: start never accepted", job.name);
      errors++;
      return;
    end

    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!(res_valid && res_ready) && (wait_cycles < 10000));
    got = res;
    if (wait_cycles >= 10000) begin
      $error("%s: no result", job.name);
      errors++;
      return;
    end
    if ((got.status != job.status) || (got.job.tag != tag_sent) ||
        (int'(got.path) != job.path) || (int'(got.metric) != job.best_metric) ||
        (int'(got.cycles) != job.total_cycles) || got.rnti_hit) begin
      $error("%s: got status %s path %0d metric %0d cycles %0d, expected %s path %0d metric %0d cycles %0d",
             job.name, got.status.name(), got.path, got.metric, got.cycles, job.status.name(),
             job.path, job.best_metric, job.total_cycles);
      errors++;
    end
    beat_total = (job.status == ST_OK) ? (job.a + 127) / 128 : 0;

    wait_cycles = 0;
    while ((beats_seen < beat_total) && (wait_cycles < 5000)) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);
    if (beats_seen != beat_total) begin
      $error("%s: %0d payload beats, expected %0d", job.name, beats_seen, beat_total);
      errors++;
    end else begin
      for (int i = 0; i < 128 * beat_total; i++) begin
        if (beats[i/128][i%128] !== ((i < job.a) ? job.payload[i] : 1'b0)) begin
          $error("%s: payload bit %0d is %b", job.name, i, beats[i/128][i%128]);
          errors++;
          break;
        end
      end
    end

    // one release per code block, the first block first
    if ((ctx_release_q.size() != 2) || (dm_release_q.size() != 2) ||
        (ctx_release_q[0] != ctx_first) || (ctx_release_q[1] != ctx_second) ||
        (dm_release_q[0] != slot_first) || (dm_release_q[1] != slot_second)) begin
      $error("%s: releases ctx %p dm %p, expected %0d, %0d and %0d, %0d", job.name, ctx_release_q,
             dm_release_q, ctx_first, ctx_second, slot_first, slot_second);
      errors++;
    end
    if (job.status == ST_OK) jobs_ok++;
    else jobs_failed++;
    jobs_run++;
  endtask

  // Jobs run in pairs with all four code blocks captured before the first decision starts.
  task automatic run_segmented_file(input string file);
    read_jobs(file);
    for (int index = 0; index < split_jobs.size(); index += 2) begin
      info_map[0] = split_jobs[index].info;
      pc_map[0] = split_jobs[index].pc;
      info_map[1] = split_jobs[index].info;
      pc_map[1] = split_jobs[index].pc;
      capture_block(0, split_jobs[index], 0);
      capture_block(1, split_jobs[index], 1);
      if (index + 1 < split_jobs.size()) begin
        info_map[2] = split_jobs[index+1].info;
        pc_map[2] = split_jobs[index+1].pc;
        capture_block(2, split_jobs[index+1], 0);
        capture_block(3, split_jobs[index+1], 1);
      end
      decide_split(split_jobs[index], 0, 1, 0, 1);
      if (index + 1 < split_jobs.size()) begin
        info_map[0] = split_jobs[index+1].info;
        pc_map[0] = split_jobs[index+1].pc;
        decide_split(split_jobs[index+1], 2, 0, 2, 3);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // RETRIES
  // ---------------------------------------------------------------------------
  int retry_verdict_dci;
  int retry_verdict_uci;
  int retry_verdict_split;
  int retry_verdict_large;
  int stat_retries;
  bit retries;  // +retries: the retry jobs after the others

  task automatic encode_paths(input int slot, input int ctx, input code_t code);
    logic [15:0] scramble;
    for (int p = 0; p < L; p++) begin
      scramble = (job_rnti_entry[p] < 0) ? outside_rnti() : rnti[job_rnti_entry[p]];
      encode_path(slot, ctx, p, code, scramble, job_kind[p]);
    end
  endtask

  task automatic end_capture(input int slot, input int attempt, input logic [15:0] cycles);
    @(posedge clk);
    #1;
    end_valid   = 1'b1;
    end_dm_slot = DM_SLOT_W'(slot);
    end_cycles  = cycles;
    end_attempt = RETRY_W'(attempt);
    for (int p = 0; p < L; p++) begin
      end_metric[p] = job_metric[p];
      end_live[p]   = job_live[p];
    end
    @(posedge clk);
    #1;
    end_valid   = 1'b0;
    end_attempt = RETRY_W'($urandom);
    end_cycles  = 16'($urandom);
    for (int p = 0; p < L; p++) begin
      end_metric[p] = metric_t'($urandom);
      end_live[p]   = 1'($urandom);
    end
  endtask

  // lowest-metric passing live path of the slot in hand, from the reference check
  function automatic int reference_best(input int slot, input int ctx, input code_t code,
                                        output check_t best);
    check_t check;
    int     path;
    path = -1;
    best.pass = 1'b0;
    best.rnti_idx = 0;
    best.payload = '0;
    for (int p = 0; p < L; p++) begin
      check = reference_check(dm_bits[slot][p], ctx, code, job_mask);
      if (check.pass && job_live[p] && ((path < 0) || (job_metric[p] < job_metric[path]))) begin
        path = p;
        best = check;
      end
    end
    return path;
  endfunction

  task automatic send_start(input dcs_start_t value, input string name);
    int wait_cycles;
    @(posedge clk);
    #1;
    ctx_release_q.delete();
    dm_release_q.delete();
    beats_seen = 0;
    beats.delete();
    start = value;
    start_valid = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!start_ready && (wait_cycles < 100));
    start_cycle = cycle_count;
    #1;
    start_valid = 1'b0;
    start = '0;
    if (wait_cycles >= 100) begin
      $error("%s: start never accepted", name);
      errors++;
    end
  endtask

  // The job must come back for a retry of the given block, with nothing written or released.
  task automatic expect_retry(input int block, input string name, output int verdict);
    int wait_cycles;
    wait_cycles = 0;
    verdict = 0;
    while (!retry_valid && !res_valid && (wait_cycles < 3000)) begin
      @(posedge clk);
      wait_cycles++;
    end
    verdict = cycle_count - start_cycle;
    if (!retry_valid) begin
      $error("%s: expected a retry of block %0d, got %s", name, block,
             res_valid ? res.status.name() : "nothing");
      errors++;
      return;
    end
    if (int'(retry_block) != block) begin
      $error("%s: retry of block %0d, expected %0d", name, retry_block, block);
      errors++;
    end
    @(posedge clk);
    if (retry_valid) begin
      $error("%s: retry request longer than one cycle", name);
      errors++;
    end
    repeat (40) begin
      @(posedge clk);
      if (res_valid || retry_valid) begin
        $error("%s: output after the retry request", name);
        errors++;
        break;
      end
    end
    if ((beats_seen != 0) || (ctx_release_q.size() != 0) || (dm_release_q.size() != 0)) begin
      $error("%s: %0d beats, %0d and %0d releases for a job sent back", name, beats_seen,
             ctx_release_q.size(), dm_release_q.size());
      errors++;
    end
    jobs_run++;
  endtask

  typedef struct {
    status_e     status;
    int          path;
    metric_t     metric;
    logic [15:0] cycles;
    int          attempt;
    int          a;
    vec_t        payload;
    int          ctx[2];
    int          dm[2];
    int          blocks;
    logic        dl;
    int          rnti_idx;
  } final_t;

  task automatic expect_final(input final_t want, input string name);
    dec_result_t got;
    int          wait_cycles;
    int          beat_total;
    wait_cycles = 0;
    while (!(res_valid && res_ready) && !retry_valid && (wait_cycles < 3000)) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!(res_valid && res_ready)) begin
      $error("%s: no result%s", name, retry_valid ? ", a retry request instead" : "");
      errors++;
      return;
    end
    got = res;
    if ((got.status != want.status) || (int'(got.attempt) != want.attempt) ||
        (got.cycles != want.cycles)) begin
      $error("%s: status %s attempt %0d cycles %0d, expected %s attempt %0d cycles %0d", name,
             got.status.name(), got.attempt, got.cycles, want.status.name(), want.attempt,
             want.cycles);
      errors++;
    end
    if ((want.status == ST_OK) && ((int'(got.path) != want.path) ||
                                   (got.metric != want.metric))) begin
      $error("%s: path %0d metric %0d, expected path %0d metric %0d", name, got.path, got.metric,
             want.path, want.metric);
      errors++;
    end
    if ((want.status == ST_OK) && want.dl && (!got.rnti_hit ||
                                              (int'(got.rnti_idx) != want.rnti_idx))) begin
      $error("%s: RNTI hit %0b entry %0d, expected entry %0d", name, got.rnti_hit, got.rnti_idx,
             want.rnti_idx);
      errors++;
    end
    if ((want.status != ST_OK) && ((got.path != 0) || (got.metric != 0) || got.rnti_hit)) begin
      $error("%s: a failed job reports path %0d metric %0d", name, got.path, got.metric);
      errors++;
    end

    beat_total = (want.status == ST_OK) ? (want.a + 127) / 128 : 0;
    wait_cycles = 0;
    while ((beats_seen < beat_total) && (wait_cycles < 5000)) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (20) @(posedge clk);
    if (beats_seen != beat_total) begin
      $error("%s: %0d payload beats, expected %0d", name, beats_seen, beat_total);
      errors++;
    end else begin
      for (int i = 0; i < 128 * beat_total; i++) begin
        if (beats[i/128][i%128] !== ((i < want.a) ? want.payload[i] : 1'b0)) begin
          $error("%s: payload bit %0d is %b", name, i, beats[i/128][i%128]);
          errors++;
          break;
        end
      end
    end

    // each block released once, the first block first
    if ((ctx_release_q.size() != want.blocks) || (dm_release_q.size() != want.blocks)) begin
      $error("%s: %0d and %0d releases, expected %0d", name, ctx_release_q.size(),
             dm_release_q.size(), want.blocks);
      errors++;
    end else begin
      for (int b = 0; b < want.blocks; b++) begin
        if ((ctx_release_q[b] != want.ctx[b]) || (dm_release_q[b] != want.dm[b])) begin
          $error("%s: release %0d of context %0d slot %0d, expected %0d and %0d", name, b,
                 ctx_release_q[b], dm_release_q[b], want.ctx[b], want.dm[b]);
          errors++;
        end
      end
    end
    if (want.status == ST_OK) jobs_ok++;
    else jobs_failed++;
    jobs_run++;
  endtask

  function automatic logic [15:0] saturate(input int value);
    return (value > 65535) ? 16'hFFFF : 16'(value);
  endfunction

  function automatic dcs_start_t single_start(input int retries_due, input logic [15:0] tag);
    dcs_start_t value;
    value = '0;
    value.job.tag = tag;
    value.job.rnti_mask = job_mask;
    value.job.a = job_code.a;
    value.job.link = job_code.link;
    value.job.status = ST_OK;
    value.code = job_code;
    value.ctx = CTX_W'(job_ctx);
    value.dm_slot = DM_SLOT_W'(job_slot);
    value.status = ST_OK;
    value.decoded = 2'b01;
    value.retry_due = 2'(retries_due);
    return value;
  endfunction

  // One unsegmented job decoded up to three times. Each attempt gets new paths in the same slot,
  // its own cycles, and the retry_due of the pipeline's rule for RETRIES and the list length.
  task automatic run_single_retry(input link_e link, input int a, input int log2n,
                                  input logic [15:0] row_mask, input int retries,
                                  input int listed, input int pass_at, input int base_cycles,
                                  input string name, output int verdict);
    final_t     want;
    check_t     best;
    int         path;
    int         total;
    int         attempt;
    int         stats_before;
    logic [15:0] cycles;
    dcs_start_t value;
    logic [15:0] tag;
    $display("%0t: %s", $time, name);
    next_slots();
    job_mask = 8'hFF;
    tag = 16'($urandom);
    total = 0;
    attempt = 0;
    verdict = 0;
    stats_before = stat_retries;
    forever begin
      // this attempt's paths: every path fails until the passing attempt
      default_paths(1023);
      for (int p = 0; p < L; p++) begin
        job_rnti_entry[p] = $urandom_range(RNTI_ENTRIES - 1);
        job_kind[p] = ((attempt == pass_at) && ($urandom_range(2) != 0)) ? PATH_GOOD :
            PATH_BAD_CRC;
      end
      if (attempt == pass_at) job_kind[$urandom_range(L - 1)] = PATH_GOOD;
      if (attempt == 0) begin
        build_job(link, a, log2n, row_mask);
      end else begin
        encode_paths(job_slot, job_ctx, job_code);
      end
      cycles = 16'(base_cycles + $urandom_range(50));
      total += int'(cycles);
      end_capture(job_slot, attempt, cycles);
      path = reference_best(job_slot, job_ctx, job_code, best);
      if ((path >= 0) != (attempt == pass_at)) begin
        $error("%s: attempt %0d built to %s but the reference check disagrees", name, attempt,
               (attempt == pass_at) ? "pass" : "fail");
        errors++;
      end
      value = single_start(((attempt < retries) && (attempt < listed)) ? 1 : 0, tag);
      send_start(value, $sformatf("%s attempt %0d", name, attempt));
      if ((path < 0) && (attempt < retries) && (attempt < listed)) begin
        expect_retry(0, $sformatf("%s attempt %0d", name, attempt), verdict);
        attempt++;
      end else begin
        want.status = (path >= 0) ? ST_OK : ST_CRC_FAIL;
        want.path = (path >= 0) ? path : 0;
        want.metric = (path >= 0) ? job_metric[path] : '0;
        want.cycles = saturate(total);
        want.attempt = attempt;
        want.a = a;
        want.payload = best.payload;
        want.ctx[0] = job_ctx;
        want.dm[0] = job_slot;
        want.blocks = 1;
        want.dl = (link == LINK_DL);
        want.rnti_idx = best.rnti_idx;
        expect_final(want, $sformatf("%s final", name));
        break;
      end
    end
    if (stat_retries - stats_before != attempt) begin
      $error("%s: %0d retry counts for %0d retries", name, stat_retries - stats_before, attempt);
      errors++;
    end
  endtask

  // Segmented job: block 0 in slot and context of the job, block 1 in the next ones. Each step
  // of the plan names the block decoded again and whether it then passes.
  typedef struct {
    int         block;  // -1: the first decode of both blocks
    logic [1:0] pass;   // per block, its paths pass after this decode
  } seg_step_t;

  task automatic run_split_retry(input int block_a, input int retries, input int listed[2],
                                 input seg_step_t plan[$], input string name, output int verdict);
    code_t       block_code;
    code_t       job_whole;
    final_t      want;
    check_t      best[2];
    int          path[2];
    int          attempts[2];
    int          total[2];
    int          ctx[2];
    int          dm[2];
    logic        passes[2];
    logic [15:0] tag;
    logic [15:0] cycles;
    dcs_start_t  value;
    int          failing;
    int          log2n;
    $display("%0t: %s", $time, name);
    next_slots();
    ctx[0] = job_ctx;
    dm[0]  = job_slot;
    next_slots();
    ctx[1] = job_ctx;
    dm[1]  = job_slot;
    job_mask = 8'hFF;
    log2n = (block_a + 14 <= 512) ? 9 : 10;
    block_code = make_code(LINK_UL, block_a, log2n);
    place_positions(ctx[0], 1 << log2n, int'(block_code.k), int'(block_code.n_pc), ALL_ROWS);
    info_map[ctx[1]] = info_map[ctx[0]];
    pc_map[ctx[1]] = pc_map[ctx[0]];
    job_whole = block_code;
    job_whole.a = A_W'(2 * block_a);
    job_whole.segmented = 1'b1;
    tag = 16'($urandom);
    attempts[0] = 0;
    attempts[1] = 0;
    total[0] = 0;
    total[1] = 0;

    foreach (plan[index]) begin
      for (int b = 0; b < 2; b++) begin
        if ((plan[index].block >= 0) && (plan[index].block != b)) continue;
        default_paths(1023);
        for (int p = 0; p < L; p++) begin
          job_rnti_entry[p] = 0;
          job_kind[p] = (plan[index].pass[b] && ($urandom_range(1) != 0)) ? PATH_GOOD :
              PATH_BAD_CRC;
        end
        if (plan[index].pass[b]) job_kind[$urandom_range(L - 1)] = PATH_GOOD;
        encode_paths(dm[b], ctx[b], block_code);
        if (plan[index].block >= 0) attempts[b]++;
        cycles = 16'(20000 + $urandom_range(9000));
        total[b] += int'(cycles);
        end_capture(dm[b], attempts[b], cycles);
        path[b] = reference_best(dm[b], ctx[b], block_code, best[b]);
        passes[b] = (path[b] >= 0);
        if (passes[b] != plan[index].pass[b]) begin
          $error("%s: step %0d block %0d built to %0b, reference %0b", name, index, b,
                 plan[index].pass[b], passes[b]);
          errors++;
        end
      end

      value = '0;
      value.job.tag = tag;
      value.job.link = LINK_UL;
      value.job.a = job_whole.a;
      value.job.status = ST_OK;
      value.code = job_whole;
      value.status = ST_OK;
      value.ctx = CTX_W'(ctx[0]);
      value.dm_slot = DM_SLOT_W'(dm[0]);
      value.split = 1'b1;
      value.decoded = 2'b11;
      value.ctx_second = CTX_W'(ctx[1]);
      value.dm_second = DM_SLOT_W'(dm[1]);
      for (int b = 0; b < 2; b++) begin
        value.retry_due[b] = (attempts[b] < retries) && (attempts[b] < listed[b]);
      end
      send_start(value, $sformatf("%s step %0d", name, index));

      // the first failing block in block order decides
      failing = !passes[0] ? 0 : (!passes[1] ? 1 : -1);
      if ((failing >= 0) && value.retry_due[failing]) begin
        expect_retry(failing, $sformatf("%s step %0d", name, index), verdict);
        if ((index + 1 >= plan.size()) || (plan[index+1].block != failing)) begin
          $error("%s: plan does not retry block %0d next", name, failing);
          errors++;
          return;
        end
      end else begin
        want.status = (failing < 0) ? ST_OK : ST_CRC_FAIL;
        want.path = (failing < 0) ? path[1] : 0;
        want.metric = (failing < 0) ? job_metric[path[1]] : '0;
        want.cycles = saturate(total[0] + total[1]);
        want.attempt = (attempts[0] > attempts[1]) ? attempts[0] : attempts[1];
        want.a = 2 * block_a;
        want.payload = best[0].payload | (best[1].payload << block_a);
        want.ctx = ctx;
        want.dm = dm;
        want.blocks = 2;
        want.dl = 1'b0;
        want.rnti_idx = 0;
        expect_final(want, $sformatf("%s final", name));
        if (index + 1 != plan.size()) begin
          $error("%s: job ended at step %0d of %0d", name, index, plan.size());
          errors++;
        end
        return;
      end
    end
  endtask

  task automatic run_retries();
    seg_step_t plan[$];
    int        verdict;
    int        listed[2];
    $display("%0t: retries", $time);
    ready_percent = 70;

    // passing on a retry, downlink and uplink
    run_single_retry(LINK_DL, 40, 9, ALL_ROWS, 2, 8, 1, 300, "retry dl pass on 1", verdict);
    run_single_retry(LINK_UL, 200, 10, ALL_ROWS, 8, 8, 3, 900, "retry ul pass on 3", verdict);
    run_single_retry(LINK_UL, 16, 8, ALL_ROWS, 8, 8, 8, 200, "retry ul pass on 8", verdict);
    // a pass on the first attempt ignores the retry due
    run_single_retry(LINK_DL, 64, 9, ALL_ROWS, 4, 8, 0, 300, "retry due, first pass", verdict);
    // failing after every retry, RETRIES or the list running out first
    run_single_retry(LINK_DL, 100, 9, ALL_ROWS, 3, 8, -1, 300, "retry fail, RETRIES 3", verdict);
    run_single_retry(LINK_UL, 120, 9, ALL_ROWS, 8, 2, -1, 300, "retry fail, list of 2", verdict);
    // decode cycles summed to saturation
    run_single_retry(LINK_UL, 60, 9, ALL_ROWS, 8, 8, 4, 20000, "retry cycles saturate", verdict);

    // time from the start to the retry request on the row layouts of the target codes
    ready_percent = 100;
    run_single_retry(LINK_DL, 40, 9, DCI_ROWS, 1, 8, -1, 300, "retry dci verdict", verdict);
    retry_verdict_dci = verdict;
    run_single_retry(LINK_UL, 200, 10, UCI_ROWS, 1, 8, -1, 900, "retry uci verdict", verdict);
    retry_verdict_uci = verdict;
    run_single_retry(LINK_UL, 1012, 10, ALL_ROWS, 1, 8, -1, 900, "retry largest verdict", verdict);
    retry_verdict_large = verdict;
    ready_percent = 70;

    // segmented without retries, and with the second block retried while the first has passed
    // and keeps its slots
    listed = '{8, 8};
    plan = '{'{-1, 2'b01}};
    run_split_retry(100, 0, listed, plan, "split no retries", verdict);
    plan = '{'{-1, 2'b01}, '{1, 2'b10}};
    run_split_retry(100, 2, listed, plan, "split second block retried", verdict);
    // the first block retried twice, then the second once
    plan = '{'{-1, 2'b00}, '{0, 2'b00}, '{0, 2'b01}, '{1, 2'b10}};
    run_split_retry(150, 4, listed, plan, "split both blocks retried", verdict);
    // the first block passes on its retry, and the second fails once its list is used up
    listed = '{8, 1};
    plan = '{'{-1, 2'b00}, '{0, 2'b01}, '{1, 2'b00}};
    run_split_retry(60, 4, listed, plan, "split second block out of list", verdict);
    // the first block fails with no retry left, so the job fails although block 1 has one
    listed = '{0, 8};
    plan = '{'{-1, 2'b00}};
    run_split_retry(200, 3, listed, plan, "split first block no retry", verdict);

    // time to the request for the second block of the largest segmented job
    ready_percent = 100;
    listed = '{8, 8};
    plan = '{'{-1, 2'b01}, '{1, 2'b10}};
    run_split_retry(853, 1, listed, plan, "split verdict", verdict);
    retry_verdict_split = verdict;
    ready_percent = 70;
  endtask

  // ---------------------------------------------------------------------------
  // JOBS OF THE MODEL
  // ---------------------------------------------------------------------------
  string case_file;

  // Unsegmented uplink jobs with their paths and outcome from the model, one at a time.
  task automatic run_case_file(input string file);
    final_t     want;
    split_job_t job;
    read_jobs(file);
    job_mask = 8'hFF;
    foreach (split_jobs[index]) begin
      job = split_jobs[index];
      $display("%0t: %s", $time, job.name);
      if (job.code.segmented) begin
        $error("%s: segmented job in %s", job.name, file);
        errors++;
        continue;
      end
      next_slots();
      job_code = job.code;
      info_map[job_ctx] = job.info;
      pc_map[job_ctx] = job.pc;
      for (int p = 0; p < L; p++) begin
        dm_bits[job_slot][p] = job.u[0][p];
        job_metric[p] = job.metric[0][p];
        job_live[p] = job.live[0][p];
      end
      end_capture(job_slot, 0, job.cycles[0]);
      send_start(single_start(0, 16'($urandom)), job.name);

      want = '{status: job.status, default: 0};
      want.path = job.path;
      want.metric = metric_t'(job.best_metric);
      want.cycles = 16'(job.total_cycles);
      want.a = job.a;
      want.payload = job.payload;
      want.ctx[0] = job_ctx;
      want.dm[0] = job_slot;
      want.blocks = 1;
      expect_final(want, job.name);
    end
  endtask

  // every ready, valid and pulse output, all low in reset and in the first cycle after it
  function automatic logic reset_outputs_active();
    return start_ready || res_valid || pay_valid || ctx_release_valid || dm_release_valid ||
        retry_valid || stat_retry;
  endfunction

  int dl_cycles_worst;
  int ul_cycles_worst;
  int dl_done;
  int ul_done;

  initial begin
    errors = 0;
    jobs_run = 0;
    jobs_ok = 0;
    jobs_failed = 0;
    cycle_count = 0;
    result_cycle = 0;
    job_ctx = 0;
    job_slot = 0;
    ready_percent = 70;
    dl_cycles_worst = 0;
    ul_cycles_worst = 0;
    start_valid = 1'b0;
    start = '0;
    end_valid = 1'b0;
    end_dm_slot = '0;
    end_cycles = '0;
    end_attempt = '0;
    for (int p = 0; p < L; p++) begin
      end_metric[p] = '0;
      end_live[p]   = 1'b0;
    end
    program_rnti();
    if (!$value$plusargs("segmented=%s", segmented_file)) segmented_file = "";
    if (!$value$plusargs("cases=%s", case_file)) case_file = "";
    retries = $test$plusargs("retries");
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    if (reset_outputs_active()) begin
      $error("reset: an output is active in the first cycle after the first reset");
      errors++;
    end
    repeat (2) @(posedge clk);

    if (case_file != "") begin
      run_case_file(case_file);
    end else if (segmented_file == "") begin
      // DCI, every path good, lowest metric wins
      default_paths(20);
      for (int p = 0; p < L; p++) job_rnti_entry[p] = p % RNTI_ENTRIES;
      job_mask = 8'hFF;
      build_job(LINK_DL, 40, 9, TOP_ROWS);
      run_job(ST_OK, "dl all pass");

      // the slot of a finished job waits for its next capture
      start = '0;
      start.status = ST_OK;
      start.dm_slot = DM_SLOT_W'(job_slot);
      start.decoded = 2'b01;
      repeat (2) @(posedge clk);
      #1;
      if (start_ready) begin
        $error("start ready on decision-memory slot %0d without a capture", job_slot);
        errors++;
      end
      start = '0;

      // DCI, two passing paths with equal metrics, the lower slot wins
      next_slots();
      default_paths(0);
      for (int p = 0; p < L; p++) job_metric[p] = metric_t'(5 + 10 * (L - 1 - p));
      job_metric[L-1] = metric_t'(5);
      job_metric[L-2] = metric_t'(5);
      build_job(LINK_DL, 57, 9, ALL_ROWS);
      run_job(ST_OK, "dl tie");

      // DCI, every path fails its CRC
      next_slots();
      default_paths(50);
      for (int p = 0; p < L; p++) job_kind[p] = PATH_BAD_CRC;
      build_job(LINK_DL, 40, 9, TOP_ROWS);
      run_job(ST_OK, "dl all fail");

      // DCI, best path scrambled with an RNTI outside the table
      next_slots();
      default_paths(20);
      job_metric[0] = '0;
      job_kind[0] = PATH_OTHER_RNTI;
      job_rnti_entry[0] = -1;
      build_job(LINK_DL, 40, 9, TOP_ROWS);
      run_job(ST_OK, "dl unprogrammed rnti");

      // DCI, entry disabled or masked off for every path
      next_slots();
      default_paths(20);
      for (int p = 0; p < L; p++) job_rnti_entry[p] = (p % 2 == 0) ? 3 : 4;
      rnti_en[3] = 1'b0;
      job_mask   = 8'hEF;
      build_job(LINK_DL, 64, 8, ALL_ROWS);
      run_job(ST_OK, "dl disabled and masked rnti");
      rnti_en[3] = 1'b1;
      job_mask   = 8'hFF;

      // DCI, the same RNTI in two entries gives the lower entry
      next_slots();
      default_paths(20);
      rnti[6] = rnti[2];
      for (int p = 0; p < L; p++) job_rnti_entry[p] = 6;
      build_job(LINK_DL, 100, 9, ALL_ROWS);
      run_job(ST_OK, "dl duplicate rnti");
      program_rnti();

      // DCI, the best path is dead
      next_slots();
      default_paths(20);
      job_metric[0] = '0;
      job_live[0]   = 1'b0;
      build_job(LINK_DL, 140, 9, ALL_ROWS);
      run_job(ST_OK, "dl dead best path");

      // UCI with CRC11, best path damaged
      next_slots();
      default_paths(20);
      job_metric[0] = '0;
      job_kind[0]   = PATH_BAD_CRC;
      build_job(LINK_UL, 200, 10, TOP_ROWS);
      run_job(ST_OK, "ul crc11");

      // UCI with CRC6 and PC bits, best path violates a PC bit
      next_slots();
      default_paths(20);
      job_metric[0] = '0;
      job_kind[0]   = PATH_BAD_PC;
      build_job(LINK_UL, 16, 8, ALL_ROWS);
      run_job(ST_OK, "ul pc violation");

      // UCI with CRC6, every path violates a PC bit
      next_slots();
      default_paths(20);
      for (int p = 0; p < L; p++) job_kind[p] = PATH_BAD_PC;
      build_job(LINK_UL, 12, 6, ALL_ROWS);
      run_job(ST_OK, "ul all pc violation");

      // UCI, eight payload beats
      next_slots();
      default_paths(3);
      build_job(LINK_UL, 1000, 10, ALL_ROWS);
      run_job(ST_OK, "ul long payload");

      // empty jobs, and a segmented job that this release does not decide
      next_slots();
      job_code = make_code(LINK_DL, 40, 9);
      run_job(ST_LLR_READ_ERR, "empty job");
      next_slots();
      job_code = make_code(LINK_UL, 40, 9);
      run_job(ST_TIMEOUT, "empty uplink job");
      run_split_empty();

      // reset in the middle of an uplink job, then a job right after it
      next_slots();
      default_paths(20);
      build_job(LINK_UL, 200, 10, ALL_ROWS);
      @(posedge clk);
      #1;
      end_valid   = 1'b1;
      end_dm_slot = DM_SLOT_W'(job_slot);
      for (int p = 0; p < L; p++) begin
        end_metric[p] = job_metric[p];
        end_live[p]   = 1'b1;
      end
      @(posedge clk);
      #1;
      end_valid = 1'b0;
      start = '0;
      start.code = job_code;
      start.ctx = CTX_W'(job_ctx);
      start.dm_slot = DM_SLOT_W'(job_slot);
      start.status = ST_OK;
      start.decoded = 2'b01;
      start_valid = 1'b1;
      do @(posedge clk); while (!start_ready);
      #1;
      start_valid = 1'b0;
      repeat (30) @(posedge clk);
      #1;
      rst_n = 1'b0;
      for (int c = 0; c < 4; c++) begin
        @(posedge clk);
        #1;
        if (c == 3) rst_n = 1'b1;
        if (reset_outputs_active()) begin
          $error("reset: an output is active %0d cycles into reset", c);
          errors++;
        end
      end
      if (reset_outputs_active()) begin
        $error("reset: an output is active in the first cycle after reset");
        errors++;
      end

      // Every cycle is looked at, because a retry request or count is a single-cycle pulse.
      for (int c = 0; c < 3; c++) begin
        @(posedge clk);
        if (res_valid || pay_valid || ctx_release_valid || dm_release_valid || retry_valid ||
            stat_retry) begin
          $error("reset: the abandoned job still reports in cycle %0d after reset", c + 1);
          errors++;
        end
      end
      next_slots();
      default_paths(20);
      build_job(LINK_DL, 40, 9, ALL_ROWS);
      run_job(ST_OK, "dl after reset");

      // cycle figures on the row layouts of the target codes
      ready_percent = 100;
      next_slots();
      default_paths(20);
      build_job(LINK_DL, 40, 9, DCI_ROWS);
      run_job(ST_OK, "dci budget");
      dl_cycles_worst = last_latency;
      dl_done = last_done - 20;
      next_slots();
      default_paths(20);
      build_job(LINK_UL, 200, 10, UCI_ROWS);
      run_job(ST_OK, "uci budget");
      ul_cycles_worst = last_latency;
      ul_done = last_done - 20;
      ready_percent = 70;
      if (dl_done > DCI_BUDGET) begin
        $error("DCI decision done after %0d cycles, budget %0d", dl_done, DCI_BUDGET);
        errors++;
      end
      if (ul_done > UCI_BUDGET) begin
        $error("UCI decision done after %0d cycles, budget %0d", ul_done, UCI_BUDGET);
        errors++;
      end

      // every downlink payload size, so that every K of the interleaver is decided
      for (int a = A_MIN; a <= A_MAX_DL; a++) begin
        int log2n;
        next_slots();
        default_paths(1023);
        for (int p = 0; p < L; p++) begin
          job_rnti_entry[p] = $urandom_range(RNTI_ENTRIES - 1);
          if ($urandom_range(3) == 0) job_kind[p] = PATH_BAD_CRC;
        end
        log2n = 6;
        while ((1 << log2n) < a + 24) log2n++;
        build_job(LINK_DL, a, log2n + $urandom_range(9 - log2n), ALL_ROWS);
        run_job(ST_OK, $sformatf("dl size %0d", a));
      end

      // random jobs
      for (int index = 0; index < RANDOM_JOBS; index++) begin
        link_e link;
        int    a;
        int    log2n;
        int    k;
        next_slots();
        link = link_e'($urandom_range(1));
        if (link == LINK_DL) begin
          a = $urandom_range(12, 140);
          k = a + 24;
        end else begin
          a = ($urandom_range(3) == 0) ? $urandom_range(12, 19) : $urandom_range(20, 400);
          k = a + ((a < 20) ? 9 : 11);
        end
        log2n = 5;
        while ((1 << log2n) < k) log2n++;
        log2n = log2n + $urandom_range((link == LINK_DL) ? 9 - log2n : 10 - log2n);
        default_paths($urandom_range(1) ? 3 : 1023);
        job_mask = 8'($urandom) | 8'h01;
        for (int p = 0; p < L; p++) begin
          job_live[p] = ($urandom_range(7) != 0);
          job_rnti_entry[p] = $urandom_range(RNTI_ENTRIES - 1);
          case ($urandom_range(
              5
          ))
            0: job_kind[p] = PATH_BAD_CRC;
            1: begin
              job_kind[p] = PATH_OTHER_RNTI;
              job_rnti_entry[p] = -1;
            end
            2: job_kind[p] = (link == LINK_UL && a < 20) ? PATH_BAD_PC : PATH_GOOD;
            default: job_kind[p] = PATH_GOOD;
          endcase
          if ((link == LINK_UL) && (job_kind[p] == PATH_OTHER_RNTI)) job_kind[p] = PATH_GOOD;
        end
        // upper half of the rows when the bits fit there
        if ((log2n >= 7) && (2 * (k + 3) <= (1 << log2n)) && $urandom_range(1)) begin
          build_job(link, a, log2n, ~((16'd1 << (1 << (log2n - 7))) - 16'd1));
        end else begin
          build_job(link, a, log2n, ALL_ROWS);
        end
        run_job(ST_OK, $sformatf("random %0d", index));
        job_mask = 8'hFF;
      end

      if (retries) run_retries();
    end else begin
      run_segmented_file(segmented_file);
    end

    $display("decision L=%0d: %0d jobs (%0d selected a path, %0d CRC_FAIL), %0d errors", L,
             jobs_run, jobs_ok, jobs_failed, errors);
    if ((segmented_file == "") && (case_file == "")) begin
      $display("decision L=%0d: DCI result after %0d cycles, last beat by %0d", L, dl_cycles_worst,
               dl_done);
      $display("decision L=%0d: UCI result after %0d cycles, last beat by %0d", L, ul_cycles_worst,
               ul_done);
    end
    if ((segmented_file == "") && (case_file == "") && retries) begin
      $display("decision L=%0d: retry request %0d cycles after the start (DCI), %0d (UCI)", L,
               retry_verdict_dci, retry_verdict_uci);
      $display("decision L=%0d: retry request of block 1 of a segmented job (A = 1706) after %0d",
               L, retry_verdict_split);
      $display("decision L=%0d: retry request of an unsegmented uplink job (A = 1012) after %0d", L,
               retry_verdict_large);
    end
    if ((errors != 0) || (jobs_run == 0)) begin
      $error("decision bench failed");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // RETRY COUNT
  // This block stays below the stimulus. The simulator seeds every process from those declared
  // before it, so a process added ahead of the stimulus would change all of its random draws.
  always @(posedge clk) begin
    if (rst_n && stat_retry) stat_retries++;
  end

endmodule
