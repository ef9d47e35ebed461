// Row reads of every path, payload extraction and downlink deinterleaving.
module cfec_decision_extract
  import cfec_pkg::*;
  import cfec_decision_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // job
    input  decision_state_e                  i_state,
    input  logic                             i_job_start,
    input  logic            [    LOG2_W-1:0] i_log2n,
    input  logic                             i_dl,
    input  logic            [       A_W-1:0] i_payload_bits,
    input  logic            [      IL_W-1:0] i_block_bits,
    input  logic            [ $clog2(L)-1:0] i_select,
    // decision memory
    output logic            [    SLOT_W-1:0] o_dm_rd_path,
    output logic            [           3:0] o_dm_rd_row,
    input  logic            [  DM_ROW_W-1:0] i_dm_rd_data,
    // code context
    output logic            [           3:0] o_map_row,
    input  logic            [  DM_ROW_W-1:0] i_info_row,
    input  logic            [  DM_ROW_W-1:0] i_pc_row,
    // sequencing
    output logic                             o_map_last,
    output logic                             o_scan_done,
    output logic                             o_expand_done,
    output logic                             o_issue_done,
    output logic                             o_pipe_busy,
    // row step
    output logic                             o_row_valid,
    output logic                             o_row_payload,
    output logic            [ $clog2(L)-1:0] o_row_path,
    output row_idx_t                         o_row_index,
    output row_t                             o_row_packed,
    output row_t                             o_row_pc,
    output row_t                             o_row_bits,
    output row_t                             o_row_before,
    output logic            [PC_CLASSES-1:0] o_row_total,
    output count_t                           o_row_count,
    output count_t                           o_row_keep,
    output logic                             o_row_lead,     // the row holds c'[0]
    // deinterleaved paths
    output logic                             o_block_valid,
    output logic            [ $clog2(L)-1:0] o_block_path,
    output logic            [      K_IL-1:0] o_block,
    output stage_t                           o_deint       [L]
);

  localparam int unsigned IL_RANGE = 1 << IL_W;  // tables cover every interleaver index
  localparam int unsigned STAGE_SHIFT_W = $clog2(STAGE_W + ROW_W);

  typedef logic [$clog2(L)-1:0] path_t;
  typedef logic [K_W-1:0] offset_t;

  // ---------------------------------------------------------------------------
  // INTERLEAVER TABLES
  // ---------------------------------------------------------------------------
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
  // The pattern and run lengths are copied once, because a package-table read per loop
  // pass costs the linter several gigabytes in this constant function.
  function automatic logic [IL_RANGE-1:0][RUNS-1:0][IL_W:0] window_start_table();
    logic        [IL_RANGE-1:0][RUNS-1:0][IL_W:0] table_value;
    int unsigned                                  value      [K_IL];
    int unsigned                                  run_size   [RUNS];
    int unsigned                                  skip;
    int unsigned                                  kept;
    int unsigned                                  run;
    for (int unsigned m = 0; m < K_IL; m++) begin
      value[m] = pattern(IL_W'(m));
    end
    for (int unsigned index = 0; index < RUNS; index++) begin
      run_size[index] = run_length(index);
    end

    for (int unsigned length = 0; length < IL_RANGE; length++) begin
      skip = (length < K_IL) ? K_IL - length : 0;
      kept = 0;
      run  = 0;
      for (int unsigned m = 0; m < K_IL; m++) begin
        if (value[m] >= skip) kept++;
        if ((m + 1 == K_IL) || (value[m+1] < value[m])) begin
          table_value[length][run] = (IL_W + 1)'(K_IL + kept - run_size[run]);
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
  // ROW MAP
  // ---------------------------------------------------------------------------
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
  logic expand_done_r;

  // interleaved and deinterleaved bits
  stage_t stage_r[L];
  stage_t deint_r[L];

  // deinterleaver
  logic [IL_W-1:0] skip_r;  // K_IL - K
  logic [RUNS-1:0][IL_W-1:0] window_shift_r;
  logic expand_valid_r;
  path_t expand_path_r;
  logic block_valid_r;
  path_t block_path_r;
  logic [K_IL-1:0] block_r;

  logic map_pending;

  assign map_pending = (map_row_r != rows_r);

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
  logic                         s3_lead_r;

  assign o_pipe_busy = s1_valid_r || s2_valid_r || s3_valid_r;

  assign o_dm_rd_path = SLOT_W'(issue_path_r);
  assign o_dm_rd_row = issue_row_r;

  // The map is read one cycle ahead of the issue and registered as it arrives, so that the
  // popcount and the compaction start from flops.
  assign o_map_row = ((i_state == DS_MAP) && map_pending) ?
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
    s2_info_r     <= info_row_r;
    s2_distance_r <= compact_distance;
  end

  // Parity-check classes count bit positions mod 5 within the row, and the check stage adds the
  // offset of the row.
  row_t                  before_nxt;
  logic [PC_CLASSES-1:0] total_nxt;

  always_comb begin
    total_nxt = '0;
    for (int b = 0; b < int'(ROW_W); b++) begin
      before_nxt[b] = total_nxt[b%PC_CLASSES];
      total_nxt[b%PC_CLASSES] = total_nxt[b%PC_CLASSES] ^ (i_dm_rd_data[b] && s2_info_r[b]);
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
  assign s2_room  = offset_t'(i_payload_bits) - s2_first;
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
    s3_lead_r    <= (s2_first == '0) && (s2_count != '0);
  end

  assign o_row_valid   = s3_valid_r;
  assign o_row_payload = s3_payload_r;
  assign o_row_path    = s3_path_r;
  assign o_row_index   = s3_row_r;
  assign o_row_packed  = s3_packed_r;
  assign o_row_pc      = s3_pc_r;
  assign o_row_bits    = s3_u_r;
  assign o_row_before  = s3_before_r;
  assign o_row_total   = s3_total_r;
  assign o_row_count   = s3_count_r;
  assign o_row_keep    = s3_keep_r;
  assign o_row_lead    = s3_lead_r;

  // ---------------------------------------------------------------------------
  // PATH STAGING
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  logic [STAGE_W+ROW_W-1:0] stage_shifted;  // low row falls outside the window
  // verilator lint_on UNUSEDSIGNAL

  assign stage_shifted = (STAGE_W + ROW_W)'(s3_packed_r) << s3_shift_r;

  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      for (int p = 0; p < L; p++) stage_r[p] <= '0;
    end
    if (s3_valid_r && !s3_payload_r) begin
      stage_r[s3_path_r] <= stage_r[s3_path_r] | stage_shifted[ROW_W+:STAGE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // DEINTERLEAVER
  // ---------------------------------------------------------------------------
  // The pattern of TS 38.212 Table 5.3.1.1-1 is RUNS increasing runs, and a shorter K keeps the
  // tail of every run. Each run is thus one window of c' at an offset set by K alone, so a shifter
  // per run rebuilds a whole path per cycle. In natural order the CRC weight of every bit is then
  // a constant.
  localparam int unsigned PADDED_W = 2 * K_IL - WINDOW_FLOOR;

  logic [PADDED_W-1:0] expand_source;
  logic [    K_IL-1:0] pattern_order;
  logic [    K_IL-1:0] natural_order;
  logic [    K_IL-1:0] natural_kept;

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expand_valid_r <= 1'b0;
      block_valid_r  <= 1'b0;
    end else begin
      expand_valid_r <= s3_valid_r && !s3_payload_r && s3_last_r && i_dl;
      block_valid_r  <= expand_valid_r;
    end
  end

  // Each path is expanded the cycle after its last row is written.
  always_ff @(posedge i_clk) begin
    skip_r         <= IL_W'(K_IL) - i_block_bits;
    window_shift_r <= WINDOW_SHIFT[i_block_bits];
    expand_path_r  <= s3_path_r;
    block_path_r   <= expand_path_r;
    block_r        <= natural_kept;
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      for (int p = 0; p < L; p++) deint_r[p] <= '0;
    end
    if (block_valid_r) deint_r[block_path_r] <= block_r >> skip_r;
  end

  assign o_block_valid = block_valid_r;
  assign o_block_path  = block_path_r;
  assign o_block       = block_r;
  assign o_deint       = deint_r;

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
      pay_rows[r] = row_info_r[r] && (row_first_r[r] < offset_t'(i_payload_bits));
    end
  end

  assign map_arrive = map_held_r;
  assign map_last = map_held_r && ((ROW_IDX_W + 1)'(map_held_row_r) + 1'b1 == rows_r);
  assign scan_first = first_row(row_used_now, 0);
  assign next_used = first_row(row_used_r, int'(issue_row_r) + 1);
  assign pay_first = first_row(pay_rows, 0);
  assign next_pay = first_row(row_pay_r, int'(issue_row_r) + 1);

  assign issue_valid = ((i_state == DS_SCAN) || ((i_state == DS_STAGE) && !i_dl)) && !issue_done_r;
  assign issue_payload = (i_state == DS_STAGE);
  assign issue_last = (next_used == (ROW_IDX_W + 1)'(ROWS));

  // next issue row, also the map read
  always_comb begin
    issue_row_nxt = issue_row_r;
    if (map_last) begin
      issue_row_nxt = scan_first[ROW_IDX_W-1:0];
    end else if ((i_state == DS_SCAN) && issue_valid && (issue_path_r == path_t'(L - 1))) begin
      issue_row_nxt = next_used[ROW_IDX_W-1:0];
    end else if (i_state == DS_SELECT) begin
      issue_row_nxt = pay_first[ROW_IDX_W-1:0];
    end else if ((i_state == DS_STAGE) && issue_valid) begin
      issue_row_nxt = next_pay[ROW_IDX_W-1:0];
    end
  end

  assign o_map_last = map_last;
  assign o_scan_done = issue_done_r || ((issue_path_r == path_t'(L - 1)) &&
                                        (next_used == (ROW_IDX_W + 1)'(ROWS)));
  assign o_expand_done = expand_done_r;
  assign o_issue_done = issue_done_r;

  // ---------------------------------------------------------------------------
  // SEQUENCING
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_wait_r    <= 1'b0;
      map_held_r    <= 1'b0;
      issue_done_r  <= 1'b0;
      expand_done_r <= 1'b0;
    end else begin
      map_wait_r <= (i_state == DS_MAP) && map_pending;
      map_held_r <= map_wait_r;

      if (block_valid_r && (block_path_r == path_t'(L - 1))) expand_done_r <= 1'b1;

      unique case (i_state)
        DS_MAP: begin
          if (map_last && (scan_first == (ROW_IDX_W + 1)'(ROWS))) begin
            issue_done_r  <= 1'b1;
            expand_done_r <= 1'b1;
          end
        end

        DS_SCAN: begin
          if (o_scan_done) issue_done_r <= 1'b1;
        end

        DS_SELECT: begin
          issue_done_r <= (pay_first == (ROW_IDX_W + 1)'(ROWS));
        end

        DS_STAGE: begin
          if (issue_valid && (next_pay == (ROW_IDX_W + 1)'(ROWS))) issue_done_r <= 1'b1;
        end

        default: ;
      endcase

      // also the second code block of a segmented job, which starts from DS_STAGE
      if (i_job_start) begin
        issue_done_r  <= 1'b0;
        expand_done_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MAP AND ISSUE REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      rows_r    <= (i_log2n > LOG2_W'(MAX_FAST_LOG2)) ?
          (ROW_IDX_W + 1)'(1) << (i_log2n - LOG2_W'(MAX_FAST_LOG2)) :
          (ROW_IDX_W + 1)'(1);
      map_row_r <= '0;
      info_total_r <= '0;
      row_used_r <= '0;
      row_info_r <= '0;
    end

    // map prescan
    if ((i_state == DS_MAP) && map_pending) begin
      map_row_r     <= map_row_r + 1'b1;
      map_got_row_r <= map_row_r[ROW_IDX_W-1:0];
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
    end else if ((i_state == DS_SCAN) && issue_valid) begin
      if (issue_path_r == path_t'(L - 1)) begin
        issue_path_r <= '0;
      end else begin
        issue_path_r <= issue_path_r + 1'b1;
      end
    end else if (i_state == DS_SELECT) begin
      issue_path_r <= i_select;
      row_pay_r    <= pay_rows;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // map row read two cycles before it is used
  logic [3:0] map_read_row_r[2];

  always_ff @(posedge i_clk) begin
    map_read_row_r[0] <= o_map_row;
    map_read_row_r[1] <= map_read_row_r[0];
  end

  map_prescan_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      map_arrive |-> (map_read_row_r[1] == map_held_row_r));

  map_issue_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      s1_valid_r |-> (map_read_row_r[1] == s1_row_r));
`endif

endmodule
