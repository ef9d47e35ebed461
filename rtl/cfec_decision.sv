// CRC, parity-check and RNTI checks of every path, path selection and payload staging.
module cfec_decision
  import cfec_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // job start
    input  logic                         i_start_valid,
    output logic                         o_start_ready,
    input  dcs_start_t                   i_start,
    // decode-end capture
    input  logic                         i_end_valid,
    input  logic        [ DM_SLOT_W-1:0] i_end_dm_slot,
    input  metric_t                      i_end_metric       [           L],
    input  logic                         i_end_live         [           L],
    input  logic        [          15:0] i_end_cycles,
    // decision memory
    output logic        [ DM_SLOT_W-1:0] o_dm_rd_slot,
    output logic        [    SLOT_W-1:0] o_dm_rd_path,
    output logic        [           3:0] o_dm_rd_row,
    input  logic        [  DM_ROW_W-1:0] i_dm_rd_data,
    // code context
    output logic        [     CTX_W-1:0] o_map_slot,
    output logic        [           3:0] o_map_row,
    input  logic        [  DM_ROW_W-1:0] i_info_row,
    input  logic        [  DM_ROW_W-1:0] i_pc_row,
    // RNTI table
    input  logic        [          15:0] i_rnti             [RNTI_ENTRIES],
    input  logic                         i_rnti_en          [RNTI_ENTRIES],
    // slot release
    output logic                         o_ctx_release_valid,
    output logic        [     CTX_W-1:0] o_ctx_release,
    output logic                         o_dm_release_valid,
    output logic        [ DM_SLOT_W-1:0] o_dm_release,
    // result and payload
    output logic                         o_res_valid,
    input  logic                         i_res_ready,
    output dec_result_t                  o_res,
    output logic                         o_pay_valid,
    input  logic                         i_pay_ready,
    output logic        [AXI_DATA_W-1:0] o_pay_data
);

  localparam int unsigned ROW_W = DM_ROW_W;
  localparam int unsigned ROWS = DM_ROWS_PER_CB;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned POS_W = $clog2(ROW_W);
  localparam int unsigned CNT_W = POS_W + 1;
  localparam int unsigned STAGE_W = K_MAX_DL;  // interleaved bits kept per path
  localparam int unsigned IL_RANGE = 1 << IL_W;  // tables cover every interleaver index
  localparam int unsigned K_IL = K_MAX_DL;
  localparam int unsigned STAGE_SHIFT_W = $clog2(STAGE_W + ROW_W);
  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_W);
  localparam int unsigned ACC_W = BEAT_W + ROW_W;
  localparam int unsigned ACC_SHIFT_W = $clog2(ACC_W + ROW_W);
  localparam int unsigned PAY_BEATS = 8;  // unsegmented uplink payload, A <= 1012
  localparam int unsigned BEAT_IDX_W = $clog2(PAY_BEATS + 1);
  localparam int unsigned DL_CRC_W = 24;
  localparam int unsigned UL_CRC_W = 11;
  localparam int unsigned SHORT_CRC_W = 6;
  localparam int unsigned PC_CLASSES = PC_REG_W;


  typedef logic [DL_CRC_W-1:0] crc_word_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [$clog2(L)-1:0] path_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic [K_W-1:0] offset_t;

  typedef enum logic [2:0] {
    DS_IDLE   = 3'd0,
    DS_MAP    = 3'd1,
    DS_SCAN   = 3'd2,
    DS_DRAIN  = 3'd3,
    DS_CHECK  = 3'd4,
    DS_SELECT = 3'd5,
    DS_STAGE  = 3'd6,
    DS_SEND   = 3'd7
  } state_e;

  // ---------------------------------------------------------------------------
  // TABLES
  // ---------------------------------------------------------------------------
  // class of bit 0 of every row, 64 = 4 mod 5
  function automatic logic [ROWS-1:0][2:0] phase_table();
    logic [ROWS-1:0][2:0] table_value;
    for (int r = 0; r < int'(ROWS); r++) table_value[r] = 3'((4 * r) % int'(PC_CLASSES));
    return table_value;
  endfunction

  localparam logic [ROWS-1:0][2:0] ROW_PHASE = phase_table();

  // interleaver runs
  function automatic int unsigned pattern(input logic [IL_W-1:0] m);
    return int'(cfec_codecon_tables_pkg::INPUT_INTERLEAVER[m]);
  endfunction

  function automatic int unsigned run_count();
    int unsigned count;
    count = 1;
    for (int unsigned m = 1; m < K_IL; m++) begin
      if (pattern(IL_W'(m)) < pattern(IL_W'(m - 1))) count++;
    end
    return count;
  endfunction

  localparam int unsigned RUNS = run_count();

  function automatic logic [RUNS-1:0][IL_W-1:0] run_first_table();
    logic [RUNS-1:0][IL_W-1:0] table_value;
    int unsigned run;
    table_value = '0;
    run = 0;
    for (int unsigned m = 1; m < K_IL; m++) begin
      if (pattern(IL_W'(m)) < pattern(IL_W'(m - 1))) begin
        run++;
        table_value[run] = IL_W'(m);
      end
    end
    return table_value;
  endfunction

  localparam logic [RUNS-1:0][IL_W-1:0] RUN_FIRST = run_first_table();

  function automatic int unsigned run_length(input int unsigned run);
    return ((run + 1 < RUNS) ? int'(RUN_FIRST[run+1]) : K_IL) - int'(RUN_FIRST[run]);
  endfunction

  // first bit of c' in each run, offset by K_IL to stay positive
  function automatic logic [IL_RANGE-1:0][RUNS-1:0][IL_W:0] window_start_table();
    logic [IL_RANGE-1:0][RUNS-1:0][IL_W:0] table_value;
    int unsigned skip;
    int unsigned kept;
    int unsigned run;
    for (int unsigned length = 0; length < IL_RANGE; length++) begin
      skip = (length < K_IL) ? K_IL - length : 0;
      kept = 0;
      run  = 0;
      for (int unsigned m = 0; m < K_IL; m++) begin
        if (pattern(IL_W'(m)) >= skip) kept++;
        if ((m + 1 == K_IL) || (pattern(IL_W'(m + 1)) < pattern(IL_W'(m)))) begin
          table_value[length][run] = (IL_W + 1)'(K_IL + kept - run_length(run));
          run++;
        end
      end
    end
    return table_value;
  endfunction

  localparam logic [IL_RANGE-1:0][RUNS-1:0][IL_W:0] WINDOW_START = window_start_table();

  function automatic logic [RUNS-1:0][IL_W:0] window_low_table();
    logic [RUNS-1:0][IL_W:0] table_value;
    table_value = WINDOW_START[0];
    for (int unsigned length = 1; length < IL_RANGE; length++) begin
      for (int unsigned run = 0; run < RUNS; run++) begin
        if (WINDOW_START[length][run] < table_value[run])
          table_value[run] = WINDOW_START[length][run];
      end
    end
    return table_value;
  endfunction

  localparam logic [RUNS-1:0][IL_W:0] WINDOW_LOW = window_low_table();

  function automatic logic [RUNS-1:0][IL_W:0] window_span_table();
    logic [RUNS-1:0][IL_W:0] table_value;
    table_value = '0;
    for (int unsigned length = 0; length < IL_RANGE; length++) begin
      for (int unsigned run = 0; run < RUNS; run++) begin
        if (WINDOW_START[length][run] - WINDOW_LOW[run] + 1'b1 > table_value[run]) begin
          table_value[run] = WINDOW_START[length][run] - WINDOW_LOW[run] + 1'b1;
        end
      end
    end
    return table_value;
  endfunction

  localparam logic [RUNS-1:0][IL_W:0] WINDOW_SPAN = window_span_table();

  function automatic int unsigned window_floor();
    int unsigned low;
    low = int'(WINDOW_LOW[0]);
    for (int unsigned run = 1; run < RUNS; run++) begin
      if (int'(WINDOW_LOW[run]) < low) low = int'(WINDOW_LOW[run]);
    end
    return low;
  endfunction

  localparam int unsigned WINDOW_FLOOR = window_floor();  // K_IL less the longest run

  // window offset of every run for every K

  function automatic logic [IL_RANGE-1:0][RUNS-1:0][IL_W-1:0] window_shift_table();
    logic [IL_RANGE-1:0][RUNS-1:0][IL_W-1:0] table_value;
    for (int unsigned length = 0; length < IL_RANGE; length++) begin
      for (int unsigned run = 0; run < RUNS; run++) begin
        table_value[length][run] = IL_W'(WINDOW_START[length][run] - WINDOW_LOW[run]);
      end
    end
    return table_value;
  endfunction

  localparam logic [IL_RANGE-1:0][RUNS-1:0][IL_W-1:0] WINDOW_SHIFT = window_shift_table();

  // ---------------------------------------------------------------------------
  // JOB STATE
  // ---------------------------------------------------------------------------
  state_e state_r;
  logic [7:0] rnti_mask_r;
  link_e link_r;
  crc_e crc_kind_r;
  logic [A_W-1:0] payload_bits_r;
  logic [IL_W-1:0] block_bits_r;  // K of a downlink job
  logic [CTX_W-1:0] ctx_r;
  logic [DM_SLOT_W-1:0] dm_r;
  metric_t metric_r[L];
  logic live_r[L];
  logic [15:0] cycles_r;
  logic [15:0] rnti_r[RNTI_ENTRIES];
  logic rnti_en_r[RNTI_ENTRIES];
  logic used_capture_r;

  // decode-end capture per decision-memory slot
  metric_t cap_metric_r[DM_JOBS][L];
  logic cap_live_r[DM_JOBS][L];
  logic [15:0] cap_cycles_r[DM_JOBS];
  logic cap_valid_r[DM_JOBS];

  // row map
  logic [ROW_IDX_W:0] rows_r;
  logic [ROW_IDX_W:0] map_row_r;
  logic map_wait_r;
  row_idx_t map_got_row_r;
  logic map_held_r;
  row_idx_t map_held_row_r;
  row_t info_row_r;
  row_t pc_row_r;
  logic [ROWS-1:0] row_used_r;
  logic [ROWS-1:0] row_info_r;
  logic [ROWS-1:0] row_pay_r;
  count_t row_count_r[ROWS];
  offset_t row_first_r[ROWS];
  offset_t info_total_r;

  // row issue
  row_idx_t issue_row_r;
  row_idx_t issue_row_nxt;
  path_t issue_path_r;
  logic issue_done_r;
  path_t select_r;

  // per-path checks
  logic [STAGE_W-1:0] stage_r[L];
  logic [STAGE_W-1:0] deint_r[L];
  crc_word_t syndrome_r[L];
  crc_word_t crc_r[L];
  logic [PC_CLASSES-1:0] pc_reg_r[L];
  logic pc_fail_r[L];
  logic pass_r[L];
  logic [2:0] rnti_idx_r[L];

  // deinterleaver
  logic [IL_W-1:0] skip_r;  // K_IL - K
  logic [RUNS-1:0][IL_W-1:0] window_shift_r;
  logic expand_valid_r;
  path_t expand_path_r;
  logic block_valid_r;
  path_t block_path_r;
  logic [K_IL-1:0] block_r;
  logic expand_done_r;

  // result and payload
  logic res_valid_r;
  logic res_done_r;
  dec_result_t res_r;
  logic [BEAT_IDX_W-1:0] beats_total_r;
  logic [BEAT_IDX_W-1:0] pay_wr_r;
  logic [BEAT_IDX_W-1:0] pay_rd_r;
  logic [BEAT_W-1:0] pay_mem_r[PAY_BEATS];
  logic [ACC_W-1:0] acc_r;
  logic [7:0] fill_r;
  logic release_r;
  logic awake_r;  // low in reset and in the first cycle after it

  logic is_dl;
  logic start_fire;
  logic pipe_busy;

  assign is_dl = (link_r == LINK_DL);

  // ---------------------------------------------------------------------------
  // READ PIPELINE
  // ---------------------------------------------------------------------------
  // Stage 1 sees the map row, stage 2 the decision row, stage 3 updates the path.
  logic                         issue_valid;
  logic                         issue_payload;
  logic                         issue_last;
  logic                         s1_valid_r;
  logic                         s1_payload_r;
  logic                         s1_last_r;
  path_t                        s1_path_r;
  row_idx_t                     s1_row_r;
  logic                         s2_valid_r;
  logic                         s2_payload_r;
  logic                         s2_last_r;
  path_t                        s2_path_r;
  row_idx_t                     s2_row_r;
  row_t                         s2_info_r;
  logic     [        POS_W-1:0] s2_distance_r [ROW_W];
  row_t                         s2_pc_r;
  row_t                         s2_check_r;
  logic                         s3_valid_r;
  logic                         s3_payload_r;
  logic                         s3_last_r;
  path_t                        s3_path_r;
  row_idx_t                     s3_row_r;
  row_t                         s3_packed_r;
  row_t                         s3_pc_r;
  row_t                         s3_u_r;
  row_t                         s3_before_r;
  logic     [   PC_CLASSES-1:0] s3_total_r;
  count_t                       s3_count_r;
  logic     [STAGE_SHIFT_W-1:0] s3_shift_r;
  count_t                       s3_keep_r;

  assign pipe_busy = s1_valid_r || s2_valid_r || s3_valid_r;

  assign o_dm_rd_slot = dm_r;
  assign o_dm_rd_path = SLOT_W'(issue_path_r);
  assign o_dm_rd_row = issue_row_r;
  assign o_map_slot = ctx_r;

  // The map is read one cycle ahead of the issue and registered as it arrives, so that the
  // popcount and the compaction start from flops.
  assign o_map_row = ((state_r == DS_MAP) && (map_row_r != rows_r)) ?
      map_row_r[ROW_IDX_W-1:0] : issue_row_nxt;

  always_ff @(posedge i_clk) begin
    info_row_r <= i_info_row;
    pc_row_r   <= i_pc_row;
  end

  // The compaction distances depend on the map only, so they are counted one cycle before the
  // decision row arrives.
  logic [POS_W-1:0] compact_distance[ROW_W];
  row_t             packed_nxt;

  cfec_compact #(
      .ROW_W(ROW_W)
  ) u_compact (
      .i_mask         (info_row_r),
      .o_distance     (compact_distance),
      .i_held_mask    (s2_info_r),
      .i_held_distance(s2_distance_r),
      .i_bits         (i_dm_rd_data),
      .o_packed       (packed_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  // stage 1
  always_ff @(posedge i_clk) begin
    s1_payload_r <= issue_payload;
    s1_last_r    <= issue_last;
    s1_path_r    <= issue_path_r;
    s1_row_r     <= issue_row_r;
  end

  // stage 2
  always_ff @(posedge i_clk) begin
    s2_payload_r  <= s1_payload_r;
    s2_last_r     <= s1_last_r;
    s2_path_r     <= s1_path_r;
    s2_row_r      <= s1_row_r;
    s2_pc_r       <= pc_row_r;
    s2_check_r    <= info_row_r | pc_row_r;
    s2_info_r     <= info_row_r;
    s2_distance_r <= compact_distance;
  end

  // Parity-check classes count bit positions mod 5 within the row, and stage 3 adds the
  // offset of the row.
  row_t                  before_nxt;
  logic [PC_CLASSES-1:0] total_nxt;

  always_comb begin
    total_nxt = '0;
    for (int b = 0; b < int'(ROW_W); b++) begin
      before_nxt[b] = total_nxt[b%PC_CLASSES];
      total_nxt[b%PC_CLASSES] = total_nxt[b%PC_CLASSES] ^ (i_dm_rd_data[b] && s2_check_r[b]);
    end
  end

  // The row count and offset are looked up in stage 2 so that the row select stays out of the
  // CRC and payload paths. The map is written in full before the first row issues.
  count_t  s2_count;
  offset_t s2_first;
  offset_t s2_room;
  count_t  s2_keep;

  assign s2_count = row_count_r[s2_row_r];
  assign s2_first = row_first_r[s2_row_r];

  // uplink: keep only bits below A, the CRC bits follow them
  assign s2_room  = offset_t'(payload_bits_r) - s2_first;
  assign s2_keep  = (offset_t'(s2_count) < s2_room) ? s2_count : count_t'(s2_room);

  // stage 3
  always_ff @(posedge i_clk) begin
    s3_payload_r <= s2_payload_r;
    s3_last_r    <= s2_last_r;
    s3_path_r    <= s2_path_r;
    s3_row_r     <= s2_row_r;
    s3_packed_r  <= packed_nxt;
    s3_pc_r      <= s2_pc_r;
    s3_u_r       <= i_dm_rd_data;
    s3_before_r  <= before_nxt;
    s3_total_r   <= total_nxt;
    s3_count_r   <= s2_count;
    s3_shift_r   <= STAGE_SHIFT_W'(s2_first) + STAGE_SHIFT_W'(s2_count);
    s3_keep_r    <= s2_keep;
  end

  // ---------------------------------------------------------------------------
  // PATH UPDATE
  // ---------------------------------------------------------------------------
  logic [              2:0] row_phase;
  logic [              7:0] pc_wide;
  logic [   PC_CLASSES-1:0] pc_rotated;
  logic [   PC_CLASSES-1:0] pc_reg_nxt;
  logic                     pc_fail_nxt;
  // verilator lint_off UNUSEDSIGNAL
  logic [STAGE_W+ROW_W-1:0] stage_shifted;  // low row falls outside the window
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [2:0] class_of(input logic [2:0] phase, input logic [2:0] offset);
    logic [3:0] sum;
    sum = 4'(phase) + 4'(offset);
    return (sum >= 4'(PC_CLASSES)) ? 3'(sum - 4'(PC_CLASSES)) : 3'(sum);
  endfunction

  always_comb begin
    pc_wide   = 8'(pc_reg_r[s3_path_r]);
    row_phase = ROW_PHASE[s3_row_r];
    for (int c = 0; c < int'(PC_CLASSES); c++) begin
      pc_rotated[c] = pc_wide[class_of(row_phase, 3'(c))];
    end

    pc_fail_nxt = pc_fail_r[s3_path_r];
    for (int b = 0; b < int'(ROW_W); b++) begin
      if (s3_pc_r[b] && (s3_u_r[b] != (s3_before_r[b] ^ pc_rotated[b%PC_CLASSES]))) begin
        pc_fail_nxt = 1'b1;
      end
    end

    pc_reg_nxt = pc_reg_r[s3_path_r];
    for (int c = 0; c < int'(PC_CLASSES); c++) begin
      pc_reg_nxt[class_of(row_phase, 3'(c))] = pc_rotated[c] ^ s3_total_r[c];
    end

    stage_shifted = (STAGE_W + ROW_W)'(s3_packed_r) << s3_shift_r;

  end

  // ---------------------------------------------------------------------------
  // DEINTERLEAVER
  // ---------------------------------------------------------------------------
  // The pattern of TS 38.212 Table 5.3.1.1-1 is RUNS increasing runs, and a shorter K keeps the
  // tail of every run. Each run is thus one window of c' at an offset set by K alone, so a shifter
  // per run rebuilds a whole path per cycle. In natural order the CRC weight of every bit is then
  // a constant.
  localparam int unsigned PADDED_W = 2 * K_IL - WINDOW_FLOOR;

  logic      [PADDED_W-1:0] expand_source;
  logic      [    K_IL-1:0] pattern_order;
  logic      [    K_IL-1:0] natural_order;
  logic      [    K_IL-1:0] natural_kept;
  crc_word_t                block_crc;
  crc_word_t                ones_start;
  crc_word_t                crc_nxt;

  assign expand_source = {stage_r[expand_path_r], (K_IL - WINDOW_FLOOR)'(0)};

  for (genvar run = 0; run < int'(RUNS); run++) begin : g_run
    localparam int unsigned FIRST = int'(RUN_FIRST[run]);
    localparam int unsigned LENGTH = run_length(run);
    localparam int unsigned LOW = int'(WINDOW_LOW[run]) - WINDOW_FLOOR;
    localparam int unsigned SPAN = int'(WINDOW_SPAN[run]);

    logic [LENGTH+SPAN-2:0] window;

    assign window = expand_source[LOW+:LENGTH+SPAN-1];
    assign pattern_order[FIRST+:LENGTH] = LENGTH'(window >> window_shift_r[run]);
  end

  always_comb begin
    natural_order = '0;
    for (int unsigned m = 0; m < K_IL; m++) natural_order[pattern(IL_W'(m))] = pattern_order[m];
    for (int unsigned i = 0; i < K_IL; i++) begin
      natural_kept[i] = natural_order[i] && (IL_W'(i) >= skip_r);
    end
  end

  cfec_crc #(
      .ROW_W  (ROW_W),
      .INDEX_W(IL_W),
      .BLOCK_W(K_IL)
  ) u_crc (
      .i_kind  (crc_kind_r),
      .i_value (crc_r[s3_path_r]),
      .i_count (s3_count_r),
      .i_bits  (s3_packed_r),
      .o_value (crc_nxt),
      .i_block (block_r),
      .o_block (block_crc),
      .i_length(block_bits_r),
      .o_ones  (ones_start)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expand_valid_r <= 1'b0;
      block_valid_r  <= 1'b0;
    end else begin
      expand_valid_r <= s3_valid_r && !s3_payload_r && s3_last_r && is_dl;
      block_valid_r  <= expand_valid_r;
    end
  end

  // Each path is expanded the cycle after its last row is written.
  always_ff @(posedge i_clk) begin
    skip_r         <= IL_W'(K_IL) - block_bits_r;
    window_shift_r <= WINDOW_SHIFT[block_bits_r];
    expand_path_r  <= s3_path_r;
    block_path_r   <= expand_path_r;
    block_r        <= natural_kept;
  end

  // ---------------------------------------------------------------------------
  // ROW ITERATION
  // ---------------------------------------------------------------------------
  function automatic logic [ROW_IDX_W:0] first_row(input logic [ROWS-1:0] rows, input int start);
    logic [ROW_IDX_W:0] found;
    found = (ROW_IDX_W + 1)'(ROWS);
    for (int r = ROWS - 1; r >= 0; r--) begin
      if ((r >= start) && rows[r]) found = (ROW_IDX_W + 1)'(r);
    end
    return found;
  endfunction

  logic                 map_arrive;
  logic                 map_last;
  logic   [   ROWS-1:0] row_used_now;
  logic   [ROW_IDX_W:0] scan_first;
  logic   [ROW_IDX_W:0] next_used;
  logic   [ROW_IDX_W:0] pay_first;
  logic   [ROW_IDX_W:0] next_pay;
  logic   [   ROWS-1:0] pay_rows;
  count_t               arrive_count;

  always_comb begin
    arrive_count = '0;
    for (int b = 0; b < int'(ROW_W); b++) begin
      arrive_count = arrive_count + count_t'(info_row_r[b]);
    end

    row_used_now = row_used_r;
    if (map_arrive) row_used_now[map_held_row_r] = |(info_row_r | pc_row_r);

    for (int r = 0; r < int'(ROWS); r++) begin
      pay_rows[r] = row_info_r[r] && (row_first_r[r] < offset_t'(payload_bits_r));
    end
  end

  assign map_arrive = map_held_r;
  assign map_last = map_held_r && ((ROW_IDX_W + 1)'(map_held_row_r) + 1'b1 == rows_r);
  assign scan_first = first_row(row_used_now, 0);
  assign next_used = first_row(row_used_r, int'(issue_row_r) + 1);
  assign pay_first = first_row(pay_rows, 0);
  assign next_pay = first_row(row_pay_r, int'(issue_row_r) + 1);

  assign issue_valid = ((state_r == DS_SCAN) || ((state_r == DS_STAGE) && !is_dl)) && !issue_done_r;
  assign issue_payload = (state_r == DS_STAGE);
  assign issue_last = (next_used == (ROW_IDX_W + 1)'(ROWS));

  // next issue row, also the map read
  always_comb begin
    issue_row_nxt = issue_row_r;
    if (map_last) begin
      issue_row_nxt = scan_first[ROW_IDX_W-1:0];
    end else if ((state_r == DS_SCAN) && issue_valid && (issue_path_r == path_t'(L - 1))) begin
      issue_row_nxt = next_used[ROW_IDX_W-1:0];
    end else if (state_r == DS_SELECT) begin
      issue_row_nxt = pay_first[ROW_IDX_W-1:0];
    end else if ((state_r == DS_STAGE) && issue_valid) begin
      issue_row_nxt = next_pay[ROW_IDX_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // SELECTION
  // ---------------------------------------------------------------------------
  localparam int unsigned SELECT_LEVELS = $clog2(L);
  localparam int unsigned SELECT_W = 1 << SELECT_LEVELS;

  logic          pass_nxt      [              L];
  logic    [2:0] rnti_idx_nxt  [              L];
  logic          found_nxt;
  path_t         select_nxt;
  metric_t       select_metric;
  logic          best_found    [SELECT_LEVELS+1] [SELECT_W];
  metric_t       best_metric   [SELECT_LEVELS+1] [SELECT_W];
  path_t         best_path     [SELECT_LEVELS+1] [SELECT_W];

  always_comb begin
    for (int p = 0; p < L; p++) begin
      rnti_idx_nxt[p] = '0;
      pass_nxt[p] = 1'b0;
      if (is_dl) begin
        for (int e = RNTI_ENTRIES - 1; e >= 0; e--) begin
          if (rnti_en_r[e] && rnti_mask_r[e] &&
              (rnti_r[e] == syndrome_r[p][15:0]) && (syndrome_r[p][23:16] == 8'h00)) begin
            pass_nxt[p] = 1'b1;
            rnti_idx_nxt[p] = 3'(e);
          end
        end
      end else if (crc_kind_r == CRC_6) begin
        pass_nxt[p] = (crc_r[p][SHORT_CRC_W-1:0] == '0) && !pc_fail_r[p];
      end else begin
        pass_nxt[p] = (crc_r[p][UL_CRC_W-1:0] == '0) && !pc_fail_r[p];
      end
      pass_nxt[p] = pass_nxt[p] && live_r[p];
    end
  end

  // Pairwise tree of passing paths. The upper entry of a pair wins only with a strictly smaller
  // metric, so a tie keeps the lowest path.
  always_comb begin
    for (int p = 0; p < int'(SELECT_W); p++) begin
      best_found[0][p]  = 1'b0;
      best_metric[0][p] = '0;
      best_path[0][p]   = path_t'(p);
    end
    for (int p = 0; p < L; p++) begin
      best_found[0][p]  = pass_r[p];
      best_metric[0][p] = metric_r[p];
    end

    for (int level = 0; level < int'(SELECT_LEVELS); level++) begin
      for (int p = 0; p < int'(SELECT_W); p++) begin
        best_found[level+1][p]  = 1'b0;
        best_metric[level+1][p] = '0;
        best_path[level+1][p]   = '0;
      end
      for (int pair = 0; pair < int'(SELECT_W >> (level + 1)); pair++) begin
        if (best_found[level][2*pair+1] && (!best_found[level][2*pair] ||
                                             (best_metric[level][2*pair+1] <
                                              best_metric[level][2*pair]))) begin
          best_found[level+1][pair]  = 1'b1;
          best_metric[level+1][pair] = best_metric[level][2*pair+1];
          best_path[level+1][pair]   = best_path[level][2*pair+1];
        end else begin
          best_found[level+1][pair]  = best_found[level][2*pair];
          best_metric[level+1][pair] = best_metric[level][2*pair];
          best_path[level+1][pair]   = best_path[level][2*pair];
        end
      end
    end

    found_nxt     = best_found[SELECT_LEVELS][0];
    select_nxt    = best_path[SELECT_LEVELS][0];
    select_metric = best_metric[SELECT_LEVELS][0];
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD STAGING
  // ---------------------------------------------------------------------------
  logic [    STAGE_W-1:0] chosen_bits;
  logic [   2*BEAT_W-1:0] chosen_wide;
  logic [     BEAT_W-1:0] dl_beat;
  logic [     BEAT_W-1:0] beat_mask;
  logic [          K_W:0] beat_left;
  row_t                   pay_bits;
  // verilator lint_off UNUSEDSIGNAL
  logic [ACC_W+ROW_W-1:0] acc_shifted;  // low row falls outside the window
  // verilator lint_on UNUSEDSIGNAL
  logic [      ACC_W-1:0] acc_merged;
  logic [            7:0] fill_merged;
  logic                   acc_append;
  logic                   acc_flush;
  logic                   pay_push;
  logic [     BEAT_W-1:0] pay_push_data;

  always_comb begin
    chosen_bits = deint_r[select_r];
    chosen_wide = (2 * BEAT_W)'(chosen_bits);

    beat_left   = (K_W + 1)'(payload_bits_r) - ((K_W + 1)'(pay_wr_r) << BEAT_SHIFT);
    if (beat_left >= (K_W + 1)'(BEAT_W)) begin
      beat_mask = '1;
    end else begin
      beat_mask = ~({BEAT_W{1'b1}} << beat_left[BEAT_SHIFT-1:0]);
    end
    dl_beat = chosen_wide[pay_wr_r[0]*BEAT_W+:BEAT_W] & beat_mask;

    pay_bits = s3_packed_r & ~(row_t'('1) << (CNT_W'(ROW_W) - s3_count_r + s3_keep_r));
    acc_shifted = (ACC_W + ROW_W)'(pay_bits) << (ACC_SHIFT_W'(fill_r) + ACC_SHIFT_W'(s3_count_r));
    acc_merged = acc_r | acc_shifted[ROW_W+:ACC_W];
    fill_merged = fill_r + 8'(s3_keep_r);

    acc_append = s3_valid_r && s3_payload_r;
    acc_flush = (state_r == DS_STAGE) && !is_dl && issue_done_r && !pipe_busy && (fill_r != '0);

    pay_push = 1'b0;
    pay_push_data = '0;
    if ((state_r == DS_STAGE) && is_dl && (pay_wr_r != beats_total_r)) begin
      pay_push = 1'b1;
      pay_push_data = dl_beat;
    end else if (acc_append && (fill_merged >= 8'(BEAT_W))) begin
      pay_push = 1'b1;
      pay_push_data = acc_merged[BEAT_W-1:0];
    end else if (acc_flush) begin
      pay_push = 1'b1;
      pay_push_data = acc_r[BEAT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pay_push) pay_mem_r[pay_wr_r[$clog2(PAY_BEATS)-1:0]] <= pay_push_data;
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic stage_done;

  assign start_fire = i_start_valid && o_start_ready;
  assign o_start_ready = awake_r && (state_r == DS_IDLE) &&
      ((i_start.status != ST_OK) || cap_valid_r[i_start.dm_slot]);
  assign stage_done = (state_r == DS_STAGE) &&
      (is_dl ? (pay_wr_r == beats_total_r) : (issue_done_r && !pipe_busy && (fill_r == '0)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r        <= 1'b0;
      state_r        <= DS_IDLE;
      res_valid_r    <= 1'b0;
      res_done_r     <= 1'b0;
      release_r      <= 1'b0;
      used_capture_r <= 1'b0;
      map_wait_r     <= 1'b0;
      map_held_r     <= 1'b0;
      issue_done_r   <= 1'b0;
      expand_done_r  <= 1'b0;
      pay_wr_r       <= '0;
      pay_rd_r       <= '0;
      beats_total_r  <= '0;
      fill_r         <= '0;
      for (int j = 0; j < int'(DM_JOBS); j++) cap_valid_r[j] <= 1'b0;
    end else begin
      awake_r    <= 1'b1;
      release_r  <= 1'b0;
      map_wait_r <= 1'b0;
      map_held_r <= map_wait_r;

      if (o_res_valid && i_res_ready) begin
        res_valid_r <= 1'b0;
        res_done_r  <= 1'b1;
      end

      if (o_pay_valid && i_pay_ready) pay_rd_r <= pay_rd_r + 1'b1;
      if (pay_push) pay_wr_r <= pay_wr_r + 1'b1;

      if (block_valid_r && (block_path_r == path_t'(L - 1))) expand_done_r <= 1'b1;

      // accumulator of uplink payload bits
      if (acc_append) begin
        if (fill_merged >= 8'(BEAT_W)) begin
          fill_r <= fill_merged - 8'(BEAT_W);
        end else begin
          fill_r <= fill_merged;
        end
      end else if (acc_flush) begin
        fill_r <= '0;
      end

      unique case (state_r)
        DS_IDLE: begin
          if (start_fire) begin
            res_done_r     <= 1'b0;
            pay_wr_r       <= '0;
            pay_rd_r       <= '0;
            beats_total_r  <= '0;
            used_capture_r <= (i_start.status == ST_OK);
            if (i_start.status != ST_OK) begin
              res_valid_r <= 1'b1;
              release_r   <= 1'b1;
              state_r     <= DS_SEND;
            end else if (i_start.code.segmented) begin
              res_valid_r <= 1'b1;
              release_r   <= 1'b1;
              state_r     <= DS_SEND;
            end else begin
              map_wait_r    <= 1'b0;
              issue_done_r  <= 1'b0;
              expand_done_r <= 1'b0;
              fill_r        <= '0;
              state_r       <= DS_MAP;
            end
          end
        end

        DS_MAP: begin
          if (map_row_r != rows_r) begin
            map_wait_r <= 1'b1;
          end
          if (map_last) begin
            if (scan_first == (ROW_IDX_W + 1)'(ROWS)) begin
              issue_done_r  <= 1'b1;
              expand_done_r <= 1'b1;
            end
            state_r <= DS_SCAN;
          end
        end

        DS_SCAN: begin
          if (issue_done_r || ((issue_path_r == path_t'(L - 1)) &&
                               (next_used == (ROW_IDX_W + 1)'(ROWS)))) begin
            issue_done_r <= 1'b1;
            state_r      <= DS_DRAIN;
          end
        end

        DS_DRAIN: begin
          if (!pipe_busy && (!is_dl || expand_done_r)) begin
            state_r <= DS_CHECK;
          end
        end

        DS_CHECK: begin
          state_r <= DS_SELECT;
        end

        DS_SELECT: begin
          res_valid_r  <= 1'b1;
          issue_done_r <= (pay_first == (ROW_IDX_W + 1)'(ROWS));
          if (found_nxt) begin
            beats_total_r <= BEAT_IDX_W'((payload_bits_r + A_W'(BEAT_W - 1)) >> BEAT_SHIFT);
            state_r <= DS_STAGE;
          end else begin
            release_r <= 1'b1;
            state_r   <= DS_SEND;
          end
        end

        DS_STAGE: begin
          if (issue_valid && (next_pay == (ROW_IDX_W + 1)'(ROWS))) begin
            issue_done_r <= 1'b1;
          end
          if (stage_done) begin
            release_r <= 1'b1;
            state_r   <= DS_SEND;
          end
        end

        DS_SEND: begin
          if ((res_done_r || (o_res_valid && i_res_ready)) && (pay_rd_r == beats_total_r)) begin
            state_r <= DS_IDLE;
          end
        end

        default: state_r <= DS_IDLE;
      endcase

      // capture last so that a new capture wins over the release of the same slot
      if (release_r && used_capture_r) cap_valid_r[dm_r] <= 1'b0;
      if (i_end_valid) cap_valid_r[i_end_dm_slot] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DATAPATH REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    // capture
    if (i_end_valid) begin
      cap_metric_r[i_end_dm_slot] <= i_end_metric;
      cap_live_r[i_end_dm_slot]   <= i_end_live;
      cap_cycles_r[i_end_dm_slot] <= i_end_cycles;
    end

    // job start
    if (start_fire) begin
      rnti_mask_r <= i_start.job.rnti_mask;
      link_r <= i_start.code.link;
      crc_kind_r <= i_start.code.crc;
      payload_bits_r <= i_start.code.a;
      block_bits_r <= i_start.code.k[IL_W-1:0];
      ctx_r <= i_start.ctx;
      dm_r <= i_start.dm_slot;
      metric_r <= cap_metric_r[i_start.dm_slot];
      live_r <= cap_live_r[i_start.dm_slot];
      cycles_r <= cap_cycles_r[i_start.dm_slot];
      rnti_r <= i_rnti;
      rnti_en_r <= i_rnti_en;
      rows_r    <= (i_start.code.log2n > LOG2_W'(MAX_FAST_LOG2)) ?
          (ROW_IDX_W + 1)'(1) << (i_start.code.log2n - LOG2_W'(MAX_FAST_LOG2)) :
          (ROW_IDX_W + 1)'(1);
      map_row_r <= '0;
      info_total_r <= '0;
      row_used_r <= '0;
      row_info_r <= '0;
      for (int p = 0; p < L; p++) begin
        stage_r[p]   <= '0;
        deint_r[p]   <= '0;
        crc_r[p]     <= '0;
        pc_reg_r[p]  <= '0;
        pc_fail_r[p] <= 1'b0;
      end
      res_r <= '0;
      res_r.job <= i_start.job;
      res_r.status <= (i_start.status != ST_OK) ? i_start.status : ST_UNSUPPORTED;
    end

    // The syndromes start during the map prescan, from the registered K, to keep the table of
    // leading ones away from the start port.
    if (state_r == DS_MAP) begin
      for (int p = 0; p < L; p++) syndrome_r[p] <= ones_start;
    end

    // map prescan
    if (state_r == DS_MAP) begin
      if (map_row_r != rows_r) begin
        map_row_r     <= map_row_r + 1'b1;
        map_got_row_r <= map_row_r[ROW_IDX_W-1:0];
      end
    end
    map_held_row_r <= map_got_row_r;
    if (map_arrive) begin
      row_count_r[map_held_row_r] <= arrive_count;
      row_first_r[map_held_row_r] <= info_total_r;
      row_used_r                  <= row_used_now;
      row_info_r[map_held_row_r]  <= |info_row_r;
      info_total_r                <= info_total_r + offset_t'(arrive_count);
    end

    // issue position
    issue_row_r <= issue_row_nxt;
    if (map_last) begin
      issue_path_r <= '0;
    end else if ((state_r == DS_SCAN) && issue_valid) begin
      if (issue_path_r == path_t'(L - 1)) begin
        issue_path_r <= '0;
      end else begin
        issue_path_r <= issue_path_r + 1'b1;
      end
    end else if (state_r == DS_SELECT) begin
      issue_path_r <= select_nxt;
      row_pay_r    <= pay_rows;
    end

    // path updates
    if (s3_valid_r && !s3_payload_r) begin
      stage_r[s3_path_r]   <= stage_r[s3_path_r] | stage_shifted[ROW_W+:STAGE_W];
      crc_r[s3_path_r]     <= crc_nxt;
      pc_reg_r[s3_path_r]  <= pc_reg_nxt;
      pc_fail_r[s3_path_r] <= pc_fail_nxt;
    end

    if (block_valid_r) begin
      deint_r[block_path_r]    <= block_r >> skip_r;
      syndrome_r[block_path_r] <= syndrome_r[block_path_r] ^ block_crc;
    end

    // checks and selection
    if (state_r == DS_CHECK) begin
      pass_r     <= pass_nxt;
      rnti_idx_r <= rnti_idx_nxt;
    end
    if (state_r == DS_SELECT) begin
      select_r <= select_nxt;
      if (found_nxt) begin
        res_r.status   <= ST_OK;
        res_r.path     <= 3'(select_nxt);
        res_r.metric   <= select_metric;
        res_r.rnti_hit <= is_dl;
        res_r.rnti_idx <= is_dl ? rnti_idx_r[select_nxt] : 3'd0;
        res_r.rnti     <= is_dl ? rnti_r[rnti_idx_r[select_nxt]] : 16'd0;
      end else begin
        res_r.status <= ST_CRC_FAIL;
      end
      res_r.cycles <= cycles_r;
    end

    // uplink payload accumulator
    if (state_r == DS_SELECT) begin
      acc_r <= '0;
    end else if (acc_append) begin
      if (fill_merged >= 8'(BEAT_W)) begin
        acc_r <= acc_merged >> BEAT_W;
      end else begin
        acc_r <= acc_merged;
      end
    end else if (acc_flush) begin
      acc_r <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign o_res_valid = res_valid_r;
  assign o_res = res_r;
  assign o_pay_valid = res_done_r && (pay_rd_r != pay_wr_r) &&
      ((state_r == DS_STAGE) || (state_r == DS_SEND));
  assign o_pay_data = pay_mem_r[pay_rd_r[$clog2(PAY_BEATS)-1:0]];
  assign o_ctx_release_valid = release_r;
  assign o_ctx_release = ctx_r;
  assign o_dm_release_valid = release_r;
  assign o_dm_release = dm_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  res_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_res_valid && !i_res_ready) |=> (o_res_valid && $stable(
      o_res
  )));

  pay_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pay_valid && !i_pay_ready) |=> (o_pay_valid && $stable(
      o_pay_data
  )));

  pay_after_ok_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pay_valid |-> (res_done_r && (res_r.status == ST_OK)));

  beats_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pay_wr_r <= beats_total_r) && (pay_rd_r <= pay_wr_r));

  release_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_release_valid |=> !o_ctx_release_valid);

  start_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_fire |-> (state_r == DS_IDLE));

  capture_present_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_fire && (i_start.status == ST_OK)) |-> cap_valid_r[i_start.dm_slot]);

  stage_complete_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_done |-> (pay_wr_r == beats_total_r));

  // map row read two cycles before it is used
  logic [3:0] map_read_row_r[2];

  always_ff @(posedge i_clk) begin
    map_read_row_r[0] <= o_map_row;
    map_read_row_r[1] <= map_read_row_r[0];
  end

  map_prescan_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      map_arrive |-> (map_read_row_r[1] == map_held_row_r));

  map_issue_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> (map_read_row_r[1] == s1_row_r));

  dl_length_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_fire && (i_start.status == ST_OK) && (i_start.code.link == LINK_DL)) |->
      (i_start.code.k <= K_W'(K_IL)));

  initial begin
    assert (L >= 2)
    else $error("cfec_decision needs L of at least 2");
  end
`endif

endmodule
