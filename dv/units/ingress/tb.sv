module tb;
  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int MAX_JOBS = 192;
  localparam int MAX_LLRS = E_MAX + 64;
  localparam int MAX_FRAMES = 192;
  localparam int LANES = STREAM_LANES;
  localparam int ADDR_STEP = 1 << 14;
  localparam int TIMEOUT_CYCLES = 400;
  localparam int TIMEOUT_SLACK = 12;  // job end to load done through the pipeline
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_JOBS = 48;
  localparam int RANDOM_SPLIT_JOBS = 10;
  localparam int FIRST_TAG = 250;  // wraps modulo 256 during the run

  typedef enum int {
    FAULT_NONE,
    FAULT_READ_ERR,
    FAULT_SHORT,
    FAULT_LONG,
    FAULT_NO_TLAST,
    FAULT_TID_CHANGE,
    FAULT_STALE,
    FAULT_STALE_NO_TLAST,
    FAULT_MISSING,
    FAULT_TIMEOUT
  } fault_e;

  typedef enum int {
    FILL_RANDOM,
    FILL_SATURATED,
    FILL_SMALL
  } fill_e;

  // Sub-block interleaver pattern, TS 38.212 Table 5.4.1.1-1
  localparam int PATTERN[32] = '{
      0,
      1,
      2,
      4,
      3,
      5,
      6,
      7,
      8,
      16,
      9,
      17,
      10,
      18,
      11,
      19,
      12,
      20,
      13,
      21,
      14,
      22,
      15,
      23,
      24,
      25,
      26,
      28,
      27,
      29,
      30,
      31
  };

  // ---------------------------------------------------------------------------
  // CLOCK AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  int   cycle;

  always #5 clk = !clk;

  logic                          load_valid;
  logic                          load_ready;
  load_cmd_t                     load;
  logic                          load_done_valid;
  load_done_t                    load_done;
  logic                          release_valid;
  logic       [      HALF_W-1:0] release_half;
  logic                          rd_req_valid;
  logic                          rd_req_ready;
  logic       [  AXI_ADDR_W-1:0] rd_req_addr;
  logic       [   DMA_LEN_W-1:0] rd_req_bytes;
  logic                          rd_data_valid;
  logic                          rd_data_ready;
  logic       [  AXI_DATA_W-1:0] rd_data;
  logic                          rd_data_last;
  logic                          rd_data_err;
  logic                          tvalid;
  logic                          tready;
  logic       [  AXI_DATA_W-1:0] tdata;
  logic       [       LANES-1:0] tkeep;
  logic                          tlast;
  logic       [STREAM_TAG_W-1:0] tid;
  logic       [            31:0] stream_timeout;
  logic                          stream_drop;
  logic       [      HALF_W-1:0] ch_rd_half;
  logic       [             4:0] ch_rd_grp       [2];
  ch_llr_t                       ch_rd_llr       [2] [CH_BANKS];

  cfec_ingress u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_load_valid        (load_valid),
      .o_load_ready        (load_ready),
      .i_load              (load),
      .o_load_done_valid   (load_done_valid),
      .o_load_done         (load_done),
      .i_half_release_valid(release_valid),
      .i_half_release      (release_half),
      .o_rd_req_valid      (rd_req_valid),
      .i_rd_req_ready      (rd_req_ready),
      .o_rd_req_addr       (rd_req_addr),
      .o_rd_req_bytes      (rd_req_bytes),
      .i_rd_data_valid     (rd_data_valid),
      .o_rd_data_ready     (rd_data_ready),
      .i_rd_data           (rd_data),
      .i_rd_data_last      (rd_data_last),
      .i_rd_data_err       (rd_data_err),
      .i_llr_tvalid        (tvalid),
      .o_llr_tready        (tready),
      .i_llr_tdata         (tdata),
      .i_llr_tkeep         (tkeep),
      .i_llr_tlast         (tlast),
      .i_llr_tid           (tid),
      .i_stream_timeout    (stream_timeout),
      .o_stream_drop       (stream_drop),
      .i_ch_rd_half        (ch_rd_half),
      .i_ch_rd_grp         (ch_rd_grp),
      .o_ch_rd_llr         (ch_rd_llr)
  );

  // ---------------------------------------------------------------------------
  // JOB LIST
  // ---------------------------------------------------------------------------
  int job_count;
  string job_name[MAX_JOBS];
  load_cmd_t job_cmd[MAX_JOBS];
  status_e job_expect[MAX_JOBS];
  int job_error_beat[MAX_JOBS];
  int job_after[MAX_JOBS];  // command waits for this many load dones
  bit job_steady[MAX_JOBS];
  bit job_measure[MAX_JOBS];
  int job_llr[MAX_JOBS][MAX_LLRS];
  int job_model[MAX_JOBS][N_MAX];
  int job_first_beat[MAX_JOBS];
  int job_last_beat[MAX_JOBS];
  int job_accept[MAX_JOBS];
  int job_done[MAX_JOBS];
  int job_second[MAX_JOBS];  // entry of the second code block, or -1
  bit job_accepted[MAX_JOBS];
  bit job_done_seen[MAX_JOBS];
  int half_queue[CH_HALVES][$];  // accepted loads of each half, owner first
  int job_release_hold[MAX_JOBS];  // cycles the checker keeps the half, 0 for random
  int split_gap_errors;
  int split_wait_cycles[2];  // beats offered while a second block waited, memory and stream

  // Between the first block's load done and the second block owning its half, no LLR of the
  // job may be taken.
  function automatic bit split_waiting(int job);
    int second;
    int half;
    second = job_second[job];
    if ((second < 0) || !job_done_seen[job] || job_done_seen[second]) return 1'b0;
    if (!job_accepted[second]) return 1'b1;
    half = int'(job_cmd[second].half);
    return (half_queue[half].size() == 0) || (half_queue[half][0] != second);
  endfunction

  function automatic void drop_from_half(int job);
    int half;
    half = int'(job_cmd[job].half);
    foreach (half_queue[half][index]) begin
      if (half_queue[half][index] == job) begin
        half_queue[half].delete(index);
        return;
      end
    end
  endfunction

  int frame_count;
  int frame_tid[MAX_FRAMES];
  int frame_length[MAX_FRAMES];
  bit frame_last[MAX_FRAMES];
  int frame_job[MAX_FRAMES];  // LLR source, -1 for filler
  int frame_after[MAX_FRAMES];  // sent once this many loads are done

  int next_tag;
  int resume_job;  // first command and load done after a reset
  int resume_frame;  // first stream frame after a reset
  int reset_victims;
  int reset_frames;
  bit reset_checked;
  int pending_after;
  int half_count;
  int expected_drops;

  function automatic int scale_llr(int x, int factor, int shift);
    int numerator;
    int quotient;
    int divisor;
    divisor   = 1 << shift;
    numerator = x * factor + ((shift > 0) ? (1 << (shift - 1)) : 0);
    if (numerator >= 0) quotient = numerator / divisor;
    else quotient = -((-numerator + divisor - 1) / divisor);
    if (quotient > 31) quotient = 31;
    if (quotient < -31) quotient = -31;
    return quotient;
  endfunction

  // Expected buffer from TS 38.212 clauses 5.4.1.1 to 5.4.1.3, combined in arrival order
  function automatic void build_model(int job);
    code_t code;
    int    length;
    int    e;
    int    side;
    int    count;
    int    order [MAX_LLRS];
    bit    written [N_MAX];
    int    value;
    int    selected;
    int    position;
    int    sum;

    code = job_cmd[job].code;
    length = 1 << code.log2n;
    e = int'(code.e);

    if (code.link == LINK_UL) begin
      side = 0;
      while (side * (side + 1) / 2 < e) side++;
      count = 0;
      for (int column = 0; column < side; column++) begin
        for (int row = 0; row < side - column; row++) begin
          int row_major;
          row_major = column;
          for (int above = 0; above < row; above++) row_major += side - above;
          if (row_major < e) begin
            order[count] = row_major;
            count++;
          end
        end
      end
      if (count != e) $error("model: triangle gives %0d cells for E=%0d", count, e);
    end else begin
      for (int index = 0; index < e; index++) order[index] = index;
    end

    for (int position_index = 0; position_index < N_MAX; position_index++) begin
      written[position_index] = 1'b0;
      job_model[job][position_index] = (code.mode == RM_SHORTEN) ? 31 : 0;
    end

    for (int arrival = 0; arrival < e; arrival++) begin
      value = scale_llr(job_llr[job][arrival], int'(job_cmd[job].job.factor),
                        int'(job_cmd[job].job.shift));
      if (code.mode == RM_PUNCTURE) selected = order[arrival] + length - e;
      else selected = order[arrival] % length;
      position = PATTERN[(32*selected)/length] * (length / 32) + selected % (length / 32);
      if (written[position]) begin
        sum = job_model[job][position] + value;
        if (sum > 31) sum = 31;
        if (sum < -31) sum = -31;
        job_model[job][position] = sum;
      end else begin
        job_model[job][position] = value;
        written[position] = 1'b1;
      end
    end
  endfunction

  function automatic void add_frame(int tag, int length, bit last, int source, int after);
    frame_tid[frame_count] = tag & 255;
    frame_length[frame_count] = length;
    frame_last[frame_count] = last;
    frame_job[frame_count] = source;
    frame_after[frame_count] = after;
    frame_count++;
  endfunction

  function automatic int add_job(string name, bit stream, link_e link, int a, int e, int factor,
                                 int shift, fill_e fill, fault_e fault, int fault_arg,
                                 bit drain_only, int after, bit steady);
    int        job;
    load_cmd_t cmd;
    int        tag;
    int        first_frame;

    job = job_count;
    job_count++;
    cmd = '0;
    cmd.job.ring = RING_DEC;
    cmd.job.index = RING_IDX_W'(job);
    cmd.job.status = ST_OK;
    cmd.job.link = link;
    cmd.job.src_stream = stream;
    cmd.job.factor = SCALE_W'(factor);
    cmd.job.shift = SHIFT_W'(shift);
    cmd.job.a = A_W'(a);
    cmd.job.e = E_W'(e);
    cmd.job.in_addr = AXI_ADDR_W'(job * ADDR_STEP);
    cmd.code = code_params(link, A_W'(a), E_W'(e));
    cmd.drain_only = drain_only;
    if (!drain_only) begin
      cmd.half = HALF_W'(half_count % 2);
      half_count++;
      if (!cmd.code.valid) $error("case %s: code out of range", name);
    end
    tag = next_tag;
    if (stream) begin
      cmd.job.stream_tag = STREAM_TAG_W'(tag);
      next_tag = (next_tag + 1) & 255;
    end

    job_name[job] = name;
    job_cmd[job] = cmd;
    job_error_beat[job] = (fault == FAULT_READ_ERR) ? fault_arg : -1;
    job_after[job] = after;
    job_steady[job] = steady;
    job_measure[job] = 1'b0;
    job_first_beat[job] = -1;
    job_last_beat[job] = -1;
    job_second[job] = -1;
    job_accepted[job] = 1'b0;
    job_done_seen[job] = 1'b0;
    job_release_hold[job] = 0;

    for (int index = 0; index < MAX_LLRS; index++) begin
      case (fill)
        FILL_SATURATED: job_llr[job][index] = ($urandom_range(0, 1) != 0) ? 127 : -128;
        FILL_SMALL: job_llr[job][index] = int'($urandom_range(0, 16)) - 8;
        default: job_llr[job][index] = int'($urandom_range(0, 255)) - 128;
      endcase
    end
    build_model(job);

    case (fault)
      FAULT_READ_ERR: job_expect[job] = ST_LLR_READ_ERR;
      FAULT_SHORT, FAULT_LONG, FAULT_NO_TLAST, FAULT_TID_CHANGE: job_expect[job] = ST_LENGTH_ERR;
      FAULT_MISSING: job_expect[job] = ST_MISSING_FRAME;
      FAULT_TIMEOUT: job_expect[job] = ST_TIMEOUT;
      default: job_expect[job] = ST_OK;
    endcase

    // Frames of a stream job, in the order they are sent
    first_frame = frame_count;
    if (stream) begin
      case (fault)
        FAULT_SHORT: add_frame(tag, e - fault_arg, 1'b1, job, -1);
        FAULT_LONG: add_frame(tag, e + fault_arg, 1'b1, job, -1);
        FAULT_NO_TLAST: add_frame(tag, e, 1'b0, job, -1);
        FAULT_TID_CHANGE: add_frame(tag, fault_arg, 1'b0, job, -1);
        FAULT_STALE: begin
          add_frame(tag - 5, fault_arg, 1'b1, -1, -1);
          expected_drops++;
          add_frame(tag, e, 1'b1, job, -1);
        end
        FAULT_STALE_NO_TLAST: begin
          add_frame(tag - 9, fault_arg, 1'b0, -1, -1);
          expected_drops++;
          add_frame(tag, e, 1'b1, job, -1);
        end
        FAULT_MISSING: ;
        FAULT_TIMEOUT: ;
        default: add_frame(tag, e, 1'b1, job, -1);
      endcase
    end

    // Frames after a timed-out job wait for its load done
    if ((pending_after >= 0) && (frame_count > first_frame)) begin
      frame_after[first_frame] = pending_after;
      pending_after = -1;
    end
    if (fault == FAULT_TIMEOUT) pending_after = job + 1;
    return job;
  endfunction

  // A segmented job is two commands on one request or frame. The first entry holds the job's
  // LLRs and the second block's buffer is built from the LLRs at E/2 onwards.
  function automatic int add_split_job(string name, bit stream, int a, int e, int factor,
                                       int shift, fault_e fault, int fault_arg, bit hold_second);
    int first;
    int second;
    int e_block;
    int last_beat_of_first;
    int frame_length;

    first = add_job({name, "_block1"}, stream, LINK_UL, a, e, factor, shift, FILL_RANDOM, fault,
                    fault_arg, 1'b0, -1, 0);
    if (!job_cmd[first].code.segmented) $error("case %s: not segmented", name);
    e_block = int'(job_cmd[first].code.e);

    second = job_count;
    job_count++;
    job_name[second] = {name, "_block2"};
    job_cmd[second] = job_cmd[first];
    job_cmd[second].block = 1'b1;
    job_cmd[second].half = HALF_W'(half_count % 2);
    half_count++;
    job_error_beat[second] = -1;
    job_after[second] = hold_second ? (first + 1) : -1;
    job_steady[second] = 1'b0;
    job_measure[second] = 1'b0;
    job_second[first] = second;
    job_second[second] = -1;
    job_accepted[second] = 1'b0;
    job_done_seen[second] = 1'b0;
    job_release_hold[second] = 0;
    for (int index = 0; index < e_block; index++) begin
      job_llr[second][index] = job_llr[first][e_block+index];
    end
    build_model(second);

    // The first block fails only when its own LLRs are hit, and a failed first block of a
    // stream job fails the second with the same status.
    last_beat_of_first = (e_block - 1) / LANES;
    job_expect[second] = job_expect[first];
    case (fault)
      FAULT_READ_ERR: if (fault_arg > last_beat_of_first) job_expect[first] = ST_OK;
      FAULT_SHORT: begin
        frame_length = e - fault_arg;
        if (frame_length > LANES * (last_beat_of_first + 1)) job_expect[first] = ST_OK;
      end
      FAULT_LONG, FAULT_NO_TLAST: job_expect[first] = ST_OK;
      default: ;
    endcase
    return first;
  endfunction

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  function automatic void build_cases();
    int    job;
    link_e link;
    int    a;
    int    e;
    int    k_min;
    code_t code;
    fault_e fault;
    int    fault_arg;
    bit    stream;

    job_count = 0;
    frame_count = 0;
    next_tag = FIRST_TAG;
    pending_after = -1;
    half_count = 0;
    expected_drops = 0;

    // Loads cut by a reset in mid-traffic, then dropped without a load done
    void'(add_job(
        "reset_victim_memory", 0, LINK_UL, 100, 8192, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "reset_victim_stream", 1, LINK_UL, 100, 8192, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    reset_victims = job_count;
    reset_frames = frame_count;
    half_count = 0;

    // Target codes on a quiet bus, for the ingress rate
    job = add_job("dci_stream_rate", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0,
                  job_count, 1);
    job_measure[job] = 1'b1;
    job = add_job("uci_stream_rate", 1, LINK_UL, 200, 1024, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0,
                  job_count, 1);
    job_measure[job] = 1'b1;
    job = add_job("dci_memory_rate", 0, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0,
                  job_count, 1);
    job_measure[job] = 1'b1;
    job = add_job("uci_memory_rate", 0, LINK_UL, 200, 1024, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0,
                  job_count, 1);
    job_measure[job] = 1'b1;

    // Rate-matching modes and boundaries
    void'(add_job("dci_target", 0, LINK_DL, 40, 432, 3, 1, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job("uci_target", 1, LINK_UL, 200, 1024, 3, 1, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job(
        "puncture_edge", 1, LINK_DL, 25, 112, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job("shorten_edge", 0, LINK_DL, 25, 111, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job("ul_shorten", 1, LINK_UL, 300, 700, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job("ul_puncture", 0, LINK_UL, 40, 300, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job(
        "dl_repeat_n_plus_1", 1, LINK_DL, 40, 513, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "ul_repeat_n_plus_1", 0, LINK_UL, 200, 1025, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "dl_repeat_2n_plus_5", 0, LINK_DL, 40, 1029, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "ul_repeat_2n_plus_5", 1, LINK_UL, 100, 2053, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job("ul_smallest", 1, LINK_UL, 12, 21, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job(
        "ul_largest_e", 0, LINK_UL, 100, 8192, 1, 0, FILL_SMALL, FAULT_NONE, 0, 0, -1, 0
    ));

    // Scaling and saturation
    void'(add_job(
        "saturated_dl", 0, LINK_DL, 40, 1100, 1, 0, FILL_SATURATED, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "saturated_ul", 1, LINK_UL, 200, 2500, 1, 0, FILL_SATURATED, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job("scale_shift0", 1, LINK_DL, 60, 300, 1, 0, FILL_SMALL, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job(
        "scale_shift3", 0, LINK_UL, 150, 600, 5, 3, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "scale_large", 1, LINK_DL, 30, 200, 255, 15, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));

    // Memory faults
    void'(add_job(
        "read_error_mid_burst", 0, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_READ_ERR, 10, 0, -1, 0
    ));
    void'(add_job(
        "after_read_error", 0, LINK_UL, 200, 1024, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "read_error_last_beat", 0, LINK_UL, 50, 500, 1, 0, FILL_RANDOM, FAULT_READ_ERR, 31, 0, -1, 0
    ));

    // Stream faults
    void'(add_job(
        "frame_short", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_SHORT, 20, 0, -1, 0
    ));
    void'(add_job("after_short", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0));
    void'(add_job(
        "frame_long", 1, LINK_UL, 200, 1000, 1, 0, FILL_RANDOM, FAULT_LONG, 37, 0, -1, 0
    ));
    void'(add_job(
        "frame_long_one", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_LONG, 1, 0, -1, 0
    ));
    void'(add_job(
        "frame_no_tlast", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NO_TLAST, 0, 0, -1, 0
    ));
    void'(add_job(
        "after_no_tlast", 1, LINK_UL, 200, 1024, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "tid_change", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_TID_CHANGE, 160, 0, -1, 0
    ));
    void'(add_job(
        "after_tid_change", 1, LINK_DL, 60, 500, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job(
        "stale_frame", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_STALE, 100, 0, -1, 0
    ));
    void'(add_job(
        "stale_no_tlast",
        1,
        LINK_UL,
        100,
        400,
        1,
        0,
        FILL_RANDOM,
        FAULT_STALE_NO_TLAST,
        64,
        0,
        -1,
        0
    ));
    void'(add_job(
        "missing_frame", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_MISSING, 0, 0, -1, 0
    ));
    void'(add_job(
        "after_missing", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job("drain_only", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 1, -1, 0));
    void'(add_job(
        "after_drain", 1, LINK_UL, 200, 1024, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));
    void'(add_job("timeout", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_TIMEOUT, 0, 0, -1, 0));
    void'(add_job(
        "after_timeout", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0, -1, 0
    ));

    // Segmented jobs: the split falls inside a beat or on a beat edge, and an odd E leaves a
    // dropped LLR, alone in the last beat for E/2 of 552 and 560.
    void'(add_split_job("split_memory_straddle_odd", 0, 400, 1101, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_stream_straddle_odd", 1, 400, 1101, 3, 1, FAULT_NONE, 0, 0));
    void'(add_split_job("split_memory_edge_odd", 0, 401, 1121, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_stream_edge_odd", 1, 401, 1121, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_memory_lone_odd", 0, 380, 1105, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_stream_lone_odd", 1, 380, 1105, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_stream_even", 1, 1013, 2100, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_memory_largest", 0, 1706, 8192, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_stream_largest", 1, 1706, 8191, 1, 0, FAULT_NONE, 0, 0));
    void'(add_split_job("split_memory_held", 0, 500, 1203, 1, 0, FAULT_NONE, 0, 1));
    void'(add_split_job("split_stream_held", 1, 500, 1203, 1, 0, FAULT_NONE, 0, 1));
    void'(add_split_job("split_stream_held_edge", 1, 401, 1121, 1, 0, FAULT_NONE, 0, 1));

    // The second block's half stays with an earlier job long after the first block is loaded,
    // so the second block waits in mid-frame with no half.
    job = add_job("half_owner_memory", 0, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0,
                  -1, 0);
    job_release_hold[job] = 600;
    void'(add_split_job("split_memory_no_half", 0, 500, 1203, 1, 0, FAULT_NONE, 0, 0));
    job = add_job("half_owner_stream", 1, LINK_DL, 40, 432, 1, 0, FILL_RANDOM, FAULT_NONE, 0, 0,
                  -1, 0);
    job_release_hold[job] = 600;
    void'(add_split_job("split_stream_no_half", 1, 500, 1203, 1, 0, FAULT_NONE, 0, 0));

    // Segmented jobs with faults in either block
    void'(add_split_job("split_read_error_first", 0, 400, 1101, 1, 0, FAULT_READ_ERR, 20, 0));
    void'(add_split_job("split_read_error_split_beat", 0, 400, 1101, 1, 0, FAULT_READ_ERR, 34, 0));
    void'(add_split_job("split_read_error_second", 0, 400, 1101, 1, 0, FAULT_READ_ERR, 60, 1));
    void'(add_split_job("split_short_in_first", 1, 400, 1101, 1, 0, FAULT_SHORT, 700, 0));
    void'(add_split_job("split_short_at_split", 1, 400, 1101, 1, 0, FAULT_SHORT, 551, 1));
    void'(add_split_job("split_short_in_second", 1, 400, 1101, 1, 0, FAULT_SHORT, 100, 0));
    void'(add_split_job("split_short_by_one", 1, 400, 1101, 1, 0, FAULT_SHORT, 1, 0));
    void'(add_split_job("split_long", 1, 400, 1101, 1, 0, FAULT_LONG, 20, 1));
    void'(add_split_job("split_long_by_one", 1, 401, 1121, 1, 0, FAULT_LONG, 1, 0));
    void'(add_split_job("split_missing", 1, 400, 1101, 1, 0, FAULT_MISSING, 0, 0));
    void'(add_split_job("after_split_missing", 1, 400, 1101, 1, 0, FAULT_NONE, 0, 0));

    // Random codes, sources and faults, back to back
    for (int index = 0; index < RANDOM_JOBS; index++) begin
      do begin
        link = ($urandom_range(0, 1) != 0) ? LINK_UL : LINK_DL;
        a = (link == LINK_DL) ? int'($urandom_range(12, 140)) : int'($urandom_range(12, 500));
        k_min = a + ((link == LINK_DL) ? 24 : ((a < 20) ? 9 : 11));
        e = int'($urandom_range(k_min, (link == LINK_DL) ? 1400 : 2600));
        code = code_params(link, A_W'(a), E_W'(e));
      end while (!code.valid || code.segmented);
      stream = ($urandom_range(0, 1) != 0);
      fault = FAULT_NONE;
      fault_arg = 0;
      if ($urandom_range(0, 7) == 0) begin
        if (stream) begin
          fault = ($urandom_range(0, 1) != 0) ? FAULT_SHORT : FAULT_LONG;
          fault_arg = int'($urandom_range(1, 40));
          if ((fault == FAULT_SHORT) && (fault_arg >= e)) fault_arg = 1;
        end else begin
          fault = FAULT_READ_ERR;
          fault_arg = int'($urandom_range(0, (e + 15) / 16 - 1));
        end
      end
      void'(add_job(
          $sformatf(
              "random_%0d", index
          ),
          stream,
          link,
          a,
          e,
          int'($urandom_range(
              1, 12
          )),
          int'($urandom_range(
              0, 4
          )),
          FILL_RANDOM,
          fault,
          fault_arg,
          1'b0,
          -1,
          0
      ));
    end

    for (int index = 0; index < RANDOM_SPLIT_JOBS; index++) begin
      do begin
        a = int'($urandom_range(360, 1706));
        e = int'($urandom_range(1088, 8192));
        code = code_params(LINK_UL, A_W'(a), E_W'(e));
      end while (!code.valid || !code.segmented);
      void'(add_split_job($sformatf("random_split_%0d", index), $urandom_range(0, 1) != 0, a, e,
                          int'($urandom_range(1, 12)), int'($urandom_range(0, 4)), FAULT_NONE, 0,
                          $urandom_range(0, 3) == 0));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // COMMANDS
  // ---------------------------------------------------------------------------
  int done_count;
  int command_index;
  bit command_presented;
  bit running;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load <= '0;
      command_index = resume_job;
      command_presented = 1'b0;
    end else begin
      if (load_valid && load_ready) begin
        job_accept[command_index] = cycle;
        job_accepted[command_index] = 1'b1;
        if (!job_cmd[command_index].drain_only) begin
          half_queue[job_cmd[command_index].half].push_back(command_index);
        end
        command_index++;
        load_valid <= 1'b0;
        command_presented = 1'b0;
      end
      if (running && !command_presented && (command_index < job_count) &&
          (done_count >= job_after[command_index]) && ($urandom_range(
              0, 3
          ) != 0)) begin
        load <= job_cmd[command_index];
        load_valid <= 1'b1;
        command_presented = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MEMORY RESPONDER
  // ---------------------------------------------------------------------------
  int request_addr[$];
  int request_bytes[$];
  int data_beat;
  bit data_presented;

  always @(posedge clk) begin
    int job;
    int beats;
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_data_valid <= 1'b0;
      rd_data <= '0;
      rd_data_last <= 1'b0;
      rd_data_err <= 1'b0;
      data_beat = 0;
      data_presented = 1'b0;
      request_addr.delete();
      request_bytes.delete();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        request_addr.push_back(int'(rd_req_addr));
        request_bytes.push_back(int'(rd_req_bytes));
      end
      rd_req_ready <= ($urandom_range(0, 2) != 0);

      if (data_presented && !rd_data_ready && split_waiting(request_addr[0] / ADDR_STEP)) begin
        split_wait_cycles[0]++;
      end
      if (data_presented && rd_data_ready) begin
        job = request_addr[0] / ADDR_STEP;
        if (split_waiting(job)) begin
          $error("job %0d (%s): LLR beat taken while the second block waits for its half", job,
                 job_name[job]);
          split_gap_errors++;
        end
        if (job_first_beat[job] < 0) job_first_beat[job] = cycle;
        job_last_beat[job] = cycle;
        data_presented = 1'b0;
        rd_data_valid <= 1'b0;
        if (rd_data_last) begin
          void'(request_addr.pop_front());
          void'(request_bytes.pop_front());
          data_beat = 0;
        end else begin
          data_beat++;
        end
      end

      if (!data_presented && (request_addr.size() != 0)) begin
        job = request_addr[0] / ADDR_STEP;
        if (job_steady[job] || ($urandom_range(0, 3) != 0)) begin
          beats = (request_bytes[0] + 15) / 16;
          for (int lane = 0; lane < LANES; lane++) begin
            rd_data[8*lane+:8] <= 8'(job_llr[job][16*data_beat+lane]);
          end
          rd_data_last  <= (data_beat == beats - 1);
          rd_data_err   <= (job_error_beat[job] >= 0) && (data_beat >= job_error_beat[job]);
          rd_data_valid <= 1'b1;
          data_presented = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STREAM SOURCE
  // ---------------------------------------------------------------------------
  int stream_frame;
  int stream_sent;
  int tready_rise;
  int tready_fall;
  int tready_length;  // last completed stretch of tready high
  bit tready_seen;
  int stream_lanes;
  bit stream_presented;

  function automatic int frame_llr(int frame, int index);
    if (frame_job[frame] >= 0) return job_llr[frame_job[frame]][index];
    return int'($urandom_range(0, 255)) - 128;
  endfunction

  always @(posedge clk) begin
    int job;
    bit steady;
    if (!rst_n) begin
      tvalid <= 1'b0;
      tdata <= '0;
      tkeep <= '0;
      tlast <= 1'b0;
      tid <= '0;
      stream_frame = resume_frame;
      stream_sent = 0;
      stream_presented = 1'b0;
      tready_seen = 1'b0;
      tready_rise = 0;
      tready_fall = 0;
      tready_length = 0;
    end else begin
      if (tready && !tready_seen) tready_rise = cycle;
      if (!tready && tready_seen) begin
        tready_fall   = cycle;
        tready_length = cycle - tready_rise;
      end
      tready_seen = tready;
      if (stream_presented && !tready && (frame_job[stream_frame] >= 0) &&
          split_waiting(frame_job[stream_frame])) begin
        split_wait_cycles[1]++;
      end
      if (stream_presented && tready) begin
        job = frame_job[stream_frame];
        if ((job >= 0) && split_waiting(job)) begin
          $error("job %0d (%s): stream beat taken while the second block waits for its half", job,
                 job_name[job]);
          split_gap_errors++;
        end
        if (job >= 0) begin
          if (job_first_beat[job] < 0) job_first_beat[job] = cycle;
          job_last_beat[job] = cycle;
        end
        stream_sent += stream_lanes;
        if (stream_sent >= frame_length[stream_frame]) begin
          stream_frame++;
          stream_sent = 0;
        end
        stream_presented = 1'b0;
        tvalid <= 1'b0;
      end

      if (!stream_presented && (stream_frame < frame_count) &&
          (done_count >= frame_after[stream_frame])) begin
        steady = (frame_job[stream_frame] >= 0) && job_steady[frame_job[stream_frame]];
        if (steady || ($urandom_range(0, 3) != 0)) begin
          stream_lanes = frame_length[stream_frame] - stream_sent;
          if (stream_lanes > LANES) stream_lanes = LANES;
          for (int lane = 0; lane < LANES; lane++) begin
            tdata[8*lane+:8] <= (lane < stream_lanes) ?
                8'(frame_llr(stream_frame, stream_sent + lane)) : 8'h00;
          end
          tkeep <= LANES'((1 << stream_lanes) - 1);
          tlast <= frame_last[stream_frame] &&
              (stream_sent + stream_lanes == frame_length[stream_frame]);
          tid <= STREAM_TAG_W'(frame_tid[stream_frame]);
          tvalid <= 1'b1;
          stream_presented = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOAD DONE AND BUFFER CHECK
  // ---------------------------------------------------------------------------
  int check_queue[$];
  int checked_jobs;
  int expected_checks;
  int mismatches;
  int status_errors;
  int drops;
  int check_job;
  int check_step;
  int check_hold;
  bit check_busy;

  always @(posedge clk) begin
    int job;
    if (!rst_n) begin
      done_count <= resume_job;
      drops <= 0;
    end else begin
      if (stream_drop) drops <= drops + 1;
      if (load_done_valid) begin
        job = done_count;
        job_done[job] = cycle;
        job_done_seen[job] = 1'b1;
        if ((job < job_count) && (load_done.status != ST_OK) && !job_cmd[job].drain_only) begin
          drop_from_half(job);
        end
        if (job >= job_count) begin
          $error("load done without a command");
        end else begin
          if ((load_done.status != job_expect[job]) || (load_done.half != job_cmd[job].half)) begin
            $error("job %0d (%s): status %s half %0d, expected %s half %0d", job, job_name[job],
                   load_done.status.name(), load_done.half, job_expect[job].name(),
                   job_cmd[job].half);
            status_errors++;
          end
          if ((load_done.status == ST_OK) && !job_cmd[job].drain_only) check_queue.push_back(job);

          // A timed-out job holds tready high for exactly its wait
          if ((job_expect[job] == ST_TIMEOUT) &&
              ((tready_length < TIMEOUT_CYCLES) || (tready_length > TIMEOUT_CYCLES + 1) ||
               (cycle - tready_fall > TIMEOUT_SLACK))) begin
            $error(
                "job %0d (%s): tready high for %0d cycles, load done %0d cycles later, expected a wait of %0d",
                job, job_name[job], tready_length, cycle - tready_fall, TIMEOUT_CYCLES);
            status_errors++;
          end
        end
        done_count <= done_count + 1;
      end
    end
  end

  always @(posedge clk) begin
    int group;
    int position;
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_half <= '0;
      ch_rd_half <= '0;
      ch_rd_grp[0] <= '0;
      ch_rd_grp[1] <= '0;
      check_busy = 1'b0;
      check_queue.delete();
      for (int half = 0; half < CH_HALVES; half++) half_queue[half].delete();
    end else begin
      release_valid <= 1'b0;
      if (!check_busy && (check_queue.size() != 0)) begin
        check_job  = check_queue.pop_front();
        check_step = 0;
        check_busy = 1'b1;
        check_hold = (job_release_hold[check_job] != 0) ? job_release_hold[check_job] :
            int'($urandom_range(0, 40));
        ch_rd_half <= job_cmd[check_job].half;
      end else if (check_busy) begin
        if (check_step < 16) begin
          ch_rd_grp[0] <= 5'(2 * check_step);
          ch_rd_grp[1] <= 5'(2 * check_step + 1);
        end
        if ((check_step >= 2) && (check_step < 18)) begin
          for (int port = 0; port < 2; port++) begin
            group = 2 * (check_step - 2) + port;
            for (int lane = 0; lane < CH_BANKS; lane++) begin
              position = group * CH_BANKS + lane;
              if ((position < (1 << job_cmd[check_job].code.log2n)) &&
                  (int'(ch_rd_llr[port][lane]) != job_model[check_job][position])) begin
                if (mismatches < 20) begin
                  $error("job %0d (%s): position %0d reads %0d, expected %0d", check_job,
                         job_name[check_job], position, int'(ch_rd_llr[port][lane]),
                         job_model[check_job][position]);
                end
                mismatches++;
              end
            end
          end
        end
        check_step++;
        if (check_step >= 18) begin
          if (check_hold == 0) begin
            release_valid <= 1'b1;
            release_half  <= job_cmd[check_job].half;
            drop_from_half(check_job);
            checked_jobs++;
            check_busy = 1'b0;
          end else begin
            check_hold--;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  bit reset_late;

  // Every ready and valid output stays low in reset and in the first cycle after it
  always @(posedge clk) begin
    reset_late  <= !rst_n;
    if (!rst_n || reset_late) begin
      if (load_ready || load_done_valid || rd_req_valid || rd_data_ready || tready || stream_drop) begin
        $error("ready or valid output high at cycle %0d around reset", cycle);
        status_errors++;
      end
      if (reset_late && rst_n && (resume_job != 0)) reset_checked <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int beats;
    int span;
    cycle = 0;
    running = 1'b0;
    checked_jobs = 0;
    mismatches = 0;
    status_errors = 0;
    split_gap_errors = 0;
    split_wait_cycles = '{0, 0};
    stream_timeout = TIMEOUT_CYCLES;
    build_cases();
    expected_checks = 0;
    for (int job = 0; job < job_count; job++) begin
      if ((job >= reset_victims) && (job_expect[job] == ST_OK) && !job_cmd[job].drain_only) begin
        expected_checks++;
      end
    end

    resume_job = 0;
    resume_frame = 0;
    reset_checked = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    running = 1'b1;

    // Reset in the middle of both victims, then resume after them
    while ((job_first_beat[0] < 0) && (cycle < WATCHDOG_CYCLES)) @(posedge clk);
    repeat (150) @(posedge clk);
    if ((job_last_beat[1] >= 0) || (done_count != 0)) $error("reset victims finished early");
    rst_n <= 1'b0;
    resume_job = reset_victims;
    resume_frame = reset_frames;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (((done_count < job_count) || (checked_jobs < expected_checks)) &&
           (cycle < WATCHDOG_CYCLES)) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    for (int job = 0; job < job_count; job++) begin
      if (job_measure[job]) begin
        beats = (int'(job_cmd[job].code.e) + 15) / 16;
        span  = job_last_beat[job] - job_first_beat[job] + 1;
        $display(
            "rate %s: %0d beats in %0d cycles, %0d.%02d cycles per beat, done %0d cycles after the last beat, %0d cycles from command",
            job_name[job], beats, span, span / beats, (100 * span / beats) % 100,
            job_done[job] - job_last_beat[job], job_done[job] - job_accept[job]);
      end
    end

    if (cycle >= WATCHDOG_CYCLES) $error("watchdog: %0d of %0d loads done", done_count, job_count);
    if (done_count != job_count) $error("%0d load dones for %0d commands", done_count, job_count);
    if (checked_jobs != expected_checks)
      $error("%0d buffers checked, expected %0d", checked_jobs, expected_checks);
    if (!reset_checked) $error("outputs were not checked after the reset in mid-traffic");
    if (drops != expected_drops) $error("%0d stream drops, expected %0d", drops, expected_drops);
    if (mismatches != 0) $error("%0d buffer mismatches", mismatches);
    if (split_gap_errors != 0) $error("%0d beats taken between code blocks", split_gap_errors);
    if ((split_wait_cycles[0] == 0) || (split_wait_cycles[1] == 0)) begin
      $error("no second block waited for its half with LLRs offered (memory %0d, stream %0d cycles)",
             split_wait_cycles[0], split_wait_cycles[1]);
      split_gap_errors++;
    end
    $display("second blocks waited for a half with LLRs offered: memory %0d, stream %0d cycles",
             split_wait_cycles[0], split_wait_cycles[1]);
    if (status_errors != 0) $error("%0d status mismatches", status_errors);
    $display("%0d jobs, %0d buffers checked, %0d stream drops, %0d mismatches, %0d status errors",
             job_count, checked_jobs, drops, mismatches, status_errors);
    $display("%0d passed, %0d failed", job_count - status_errors - ((mismatches != 0) ? 1 : 0),
             status_errors + ((mismatches != 0) ? 1 : 0));
    if (cycle < WATCHDOG_CYCLES && done_count == job_count && checked_jobs == expected_checks &&
        reset_checked && drops == expected_drops && mismatches == 0 && status_errors == 0 &&
        split_gap_errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED");
    $finish;
  end

endmodule
