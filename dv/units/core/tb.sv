// Decoder-core testbench against the model's leaf lists, channel LLRs and decided paths.
module tb
  import cfec_pkg::*;
#(
    parameter int unsigned L    = 2,
    parameter bit          TAIL = 1'b1
);

  localparam int unsigned LEAVES_MAX = N_MAX;
  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned CASES_MAX = 256;
  localparam int unsigned STOP_BOUND = 64;  // cycles from a stop request to its acknowledge
  localparam int unsigned CYCLE_LIMIT = 2_000_000;

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "TEST FAILED: no verdict after %0d cycles", CYCLE_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         start_valid;
  logic                         start_ready;
  dec_start_t                   start;
  logic                         done_valid;
  logic       [           15:0] done_cycles;
  logic                         stop;
  logic                         stop_ack;
  logic                         stop_aborted;
  logic       [      CTX_W-1:0] leaf_slot;
  logic       [LEAF_ADDR_W-1:0] leaf_addr;
  leaf_t                        leaf;
  logic       [        IDX_W:0] leaf_count  [DEC_CTX];
  logic                         sched_done  [DEC_CTX];
  logic       [     HALF_W-1:0] ch_rd_half;
  logic       [            4:0] ch_rd_grp   [      2];
  ch_llr_t                      ch_rd_llr   [      2] [LANES];
  logic                         end_valid;
  logic       [  DM_SLOT_W-1:0] end_dm_slot;
  metric_t                      end_metric  [      L];
  logic                         end_live    [      L];
  logic       [           15:0] end_cycles;
  logic       [    RETRY_W-1:0] end_attempt;
  flip_list_t                   end_flip;
  logic       [  DM_SLOT_W-1:0] dm_rd_slot;
  logic       [     SLOT_W-1:0] dm_rd_path;
  logic       [            3:0] dm_rd_row;
  logic       [   DM_ROW_W-1:0] dm_rd_data;

  cfec_dec_core #(
      .L   (L),
      .TAIL(TAIL)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start_valid(start_valid),
      .o_start_ready(start_ready),
      .i_start      (start),
      .o_done_valid (done_valid),
      .o_done_cycles(done_cycles),
      .i_stop       (stop),
      .o_stop_ack   (stop_ack),
      .o_stop_aborted(stop_aborted),
      .o_leaf_slot  (leaf_slot),
      .o_leaf_addr  (leaf_addr),
      .i_leaf       (leaf),
      .i_leaf_count (leaf_count),
      .i_sched_done (sched_done),
      .o_ch_rd_half (ch_rd_half),
      .o_ch_rd_grp  (ch_rd_grp),
      .i_ch_rd_llr  (ch_rd_llr),
      .o_end_valid  (end_valid),
      .o_end_dm_slot(end_dm_slot),
      .o_end_metric (end_metric),
      .o_end_live   (end_live),
      .o_end_cycles (end_cycles),
      .o_end_attempt(end_attempt),
      .o_end_flip   (end_flip),
      .i_dm_rd_slot (dm_rd_slot),
      .i_dm_rd_path (dm_rd_path),
      .i_dm_rd_row  (dm_rd_row),
      .o_dm_rd_data (dm_rd_data)
  );

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  int                  case_count;
  int                  case_log2n [CASES_MAX];
  int                  case_leaves[CASES_MAX];
  bit                  case_full  [CASES_MAX];  // schedule complete at the start
  leaf_t               case_leaf  [CASES_MAX] [LEAVES_MAX];
  ch_llr_t             case_ch    [CASES_MAX] [     N_MAX];
  logic                exp_live   [CASES_MAX] [         L];
  int                  exp_metric [CASES_MAX] [         L];
  logic    [N_MAX-1:0] exp_u      [CASES_MAX] [         L];
  logic    [    L-1:0] exp_pass   [CASES_MAX];  // model CRC and PC check of each path
  int                  exp_select [CASES_MAX];
  int                  exp_cycles [CASES_MAX];  // the model's replay of the sequencer
  int                  case_attempt[CASES_MAX];
  int                  case_flip_step[CASES_MAX];
  bit                  has_flip   [CASES_MAX];  // flip list of a first attempt given
  int                  exp_flip_count[CASES_MAX];
  int                  exp_flip_step[CASES_MAX] [FLIP_LIST];
  string               case_title [CASES_MAX];
  bit                  expect_flip;  // flip list and attempt of every decode compared

  task automatic load_cases(input string file_name);
    int    fd;
    string line;
    string word;
    int    index;
    case_count = 0;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", file_name);
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      void'($sscanf(line, "%s", word));
      if (word == "#") begin
        case_title[case_count] = line.substr(2, line.len() - 2);
      end else if (word == "param") begin
        int value;
        void'($sscanf(line, "param L %d", value));
        if (value != L) $fatal(1, "cases were written for L = %0d", value);
      end else if (word == "case") begin
        int full;
        if (case_count == CASES_MAX) $fatal(1, "more than %0d cases", CASES_MAX);
        if ($sscanf(line, "case %d %d %d", case_log2n[case_count], case_leaves[case_count], full) != 3)
        begin
          $fatal(1, "case %0d: case line %s", case_count, line);
        end
        case_full[case_count] = full[0];
        exp_select[case_count] = -2;
        exp_cycles[case_count] = -1;
        case_attempt[case_count] = 0;
        case_flip_step[case_count] = 0;
        has_flip[case_count] = 1'b0;
        index = 0;
      end else if (word == "leaf") begin
        int kind;
        int log2size;
        int first;
        int tail;
        int capped;
        int forks;
        if ($sscanf(line, "leaf %d %d %d %d %d %d", kind, log2size, first, tail, capped, forks) != 6)
        begin
          $fatal(1, "case %0d: leaf line %s", case_count, line);
        end
        case_leaf[case_count][index] = '{
            kind: leaf_type_e'(kind),
            log2size: LOG2_W'(log2size),
            first: IDX_W'(first),
            tail: tail[0],
            capped: capped[0],
            forks: SLOT_W'(forks)
        };
        index++;
      end else if (word == "ch") begin
        logic [N_MAX*8-1:0] bytes;
        int                 size;
        size = 1 << case_log2n[case_count];
        void'($sscanf(line, "ch %h", bytes));
        for (int position = 0; position < size; position++) begin
          case_ch[case_count][position] = ch_llr_t'(bytes[(size-1-position)*8+:8]);
        end
      end else if (word == "expect") begin
        int path;
        int live;
        int metric;
        logic [N_MAX-1:0] bits;
        void'($sscanf(line, "expect %d %d %d %h", path, live, metric, bits));
        exp_live[case_count][path]   = live[0];
        exp_metric[case_count][path] = metric;
        exp_u[case_count][path]      = bits;
      end else if (word == "start") begin
        if ($sscanf(
                line, "start %d %d", case_attempt[case_count], case_flip_step[case_count]
            ) != 2) begin
          $fatal(1, "case %0d: start line %s", case_count, line);
        end
      end else if (word == "flip") begin
        int steps[FLIP_LIST];
        if ($sscanf(
                line,
                "flip %d %d %d %d %d %d %d %d %d",
                exp_flip_count[case_count],
                steps[0],
                steps[1],
                steps[2],
                steps[3],
                steps[4],
                steps[5],
                steps[6],
                steps[7]
            ) != 9) begin
          $fatal(1, "case %0d: flip line %s", case_count, line);
        end
        exp_flip_step[case_count] = steps;
        has_flip[case_count] = 1'b1;
      end else if (word == "cycles") begin
        void'($sscanf(line, "cycles %d", exp_cycles[case_count]));
      end else if (word == "pass") begin
        void'($sscanf(line, "pass %h", exp_pass[case_count]));
      end else if (word == "select") begin
        void'($sscanf(line, "select %d", exp_select[case_count]));
      end else if (word == "end") begin
        if (index != case_leaves[case_count]) $fatal(1, "case %0d: leaf count", case_count);
        if (exp_select[case_count] < -1) $fatal(1, "case %0d: no selection line", case_count);
        if (exp_cycles[case_count] < 0) $fatal(1, "case %0d: no cycles line", case_count);
        if (expect_flip && (case_attempt[case_count] == 0) && !has_flip[case_count]) begin
          $fatal(1, "case %0d: no flip line", case_count);
        end
        case_count++;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // CODE CONTEXTS AND CHANNEL BUFFER
  // ---------------------------------------------------------------------------
  // Leaves are kept by first index. Any other index reads as a leaf of no defined kind, which
  // the sequencer's leaf checks reject.
  localparam leaf_t NOT_A_LEAF = '{
      kind: leaf_type_e'(3'd7),
      log2size: '0,
      first: '0,
      tail: 1'b0,
      capped: 1'b0,
      forks: '0
  };

  leaf_t   ctx_leaf  [  DEC_CTX] [N_MAX];
  int      ctx_length[  DEC_CTX];
  ch_llr_t ch_buf    [CH_HALVES] [N_MAX];

  always_ff @(posedge clk) begin
    leaf <= ctx_leaf[leaf_slot][leaf_addr];
    for (int group = 0; group < 2; group++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        ch_rd_llr[group][lane] <= ch_buf[ch_rd_half][ch_rd_grp[group]*LANES+lane];
      end
    end
  end

  // Construction marks rows of 64 indices at a random pace while the decode runs.
  always @(posedge clk) begin
    for (int ctx = 0; ctx < DEC_CTX; ctx++) begin
      if (int'(leaf_count[ctx]) < ctx_length[ctx] && ($urandom_range(3, 0) == 0)) begin
        leaf_count[ctx] <= (int'(leaf_count[ctx]) + DM_ROW_W < ctx_length[ctx]) ?
            leaf_count[ctx] + (IDX_W + 1)'(DM_ROW_W) : (IDX_W + 1)'(ctx_length[ctx]);
      end
      sched_done[ctx] <= (int'(leaf_count[ctx]) == ctx_length[ctx]);
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  int errors;
  int checks;
  int end_case[DM_JOBS];
  int end_seen;
  int done_seen;
  // Leaf trace with +trace_leaves, for calibrating the cycle model
  bit trace_leaves;
  initial trace_leaves = $test$plusargs("trace_leaves");

  always @(posedge clk) begin
    if (trace_leaves && rst_n) begin
      if (u_dut.u_seq.first_issue) $display("TRACE %0d start", cycle);
      if (u_dut.u_seq.issue_leaf) begin
        $display("TRACE %0d leaf %0d %0d %0d %0d", cycle, u_dut.u_seq.cur_first_r,
                 u_dut.u_seq.cur_size_r, u_dut.u_seq.cur_kind_r, u_dut.u_seq.cur_tail_r);
      end
      if (u_dut.upd_valid) $display("TRACE %0d update %0d", cycle, u_dut.upd_last);
    end
  end

  int cycles_seen[CASES_MAX];
  bit cycles_waited[CASES_MAX];
  int pending_case[$];
  int cycle_checks;
  int cycle_skips;
  int flip_checks;

  // A decode that waits for a row of its schedule runs longer than the replay, which assumes a
  // finished construction, so its cycles are not compared.
  bit schedule_wait;

  always @(posedge clk) begin
    // sequencer states from FETCH to LEAF are 1 to 5
    if (rst_n && u_dut.u_seq.counting_r && (int'(u_dut.u_seq.state_r) inside {[1 : 5]}) &&
        !u_dut.u_seq.buf_valid_r &&
        !u_dut.u_seq.fetch_pending_r && !u_dut.u_seq.fetch_done_r &&
        (u_dut.u_seq.leaf_count <= u_dut.u_seq.fetch_addr_r)) begin
      schedule_wait <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && end_valid) begin
      int index;
      index = pending_case.pop_front();
      end_case[end_dm_slot] = index;
      cycles_seen[index] = end_cycles;
      cycles_waited[index] = schedule_wait;
      if (schedule_wait) begin
        cycle_skips++;
      end else begin
        cycle_checks++;
        checks++;
        if (int'(end_cycles) != exp_cycles[index]) begin
          $error("case %0d: %0d decode cycles, model replay %0d", index, end_cycles,
                 exp_cycles[index]);
          errors++;
        end
      end
      schedule_wait = 1'b0;
      if (expect_flip) begin
        checks++;
        if (int'(end_attempt) != case_attempt[index]) begin
          $error("case %0d: attempt %0d, started as %0d", index, end_attempt, case_attempt[index]);
          errors++;
        end
      end
      if (expect_flip && (case_attempt[index] == 0) && has_flip[index]) begin
        flip_checks++;
        checks++;
        if (int'(end_flip.count) != exp_flip_count[index]) begin
          $error("case %0d: %0d flip list entries, model %0d", index, end_flip.count,
                 exp_flip_count[index]);
          errors++;
        end else begin
          for (int entry = 0; entry < exp_flip_count[index]; entry++) begin
            if (int'(end_flip.step[entry]) != exp_flip_step[index][entry]) begin
              $error("case %0d: flip list entry %0d is step %0d, model %0d", index, entry,
                     end_flip.step[entry], exp_flip_step[index][entry]);
              errors++;
            end
          end
        end
      end
      for (int path = 0; path < L; path++) begin
        checks++;
        if (end_live[path] !== exp_live[index][path]) begin
          $error("case %0d path %0d: live %0b, model %0b", index, path, end_live[path],
                 exp_live[index][path]);
          errors++;
        end else if (exp_live[index][path] && (int'(end_metric[path]) != exp_metric[index][path])) begin
          $error("case %0d path %0d: metric %0d, model %0d", index, path, end_metric[path],
                 exp_metric[index][path]);
          errors++;
        end
      end

      // Selection as the decision unit makes it, from the core's metrics and live flags
      begin
        int chosen;
        chosen = -1;
        for (int path = 0; path < L; path++) begin
          if (end_live[path] && exp_pass[index][path] &&
              ((chosen < 0) || (end_metric[path] < end_metric[chosen]))) begin
            chosen = path;
          end
        end
        checks++;
        if (chosen != exp_select[index]) begin
          $error("case %0d: selected path %0d, model %0d", index, chosen, exp_select[index]);
          errors++;
        end
      end
      end_seen++;
    end
    if (rst_n && done_valid) begin
      done_seen++;
      if (done_cycles != end_cycles) begin
        $error("done cycles %0d differ from end cycles %0d", done_cycles, end_cycles);
        errors++;
      end
    end
  end

  // Reads every row of every live path of one finished decode.
  bit rows_pending[DM_JOBS];

  task automatic check_rows(input int slot);
    int index;
    int rows;
    rows_pending[slot] = 1'b1;
    index = end_case[slot];
    rows = ((1 << case_log2n[index]) + DM_ROW_W - 1) / DM_ROW_W;
    for (int path = 0; path < L; path++) begin
      if (exp_live[index][path]) begin
        for (int row = 0; row < rows; row++) begin
          logic [DM_ROW_W-1:0] expect_row;
          int                  width;
          @(negedge clk);
          dm_rd_slot = DM_SLOT_W'(slot);
          dm_rd_path = SLOT_W'(path);
          dm_rd_row  = 4'(row);
          @(negedge clk);
          dm_rd_path = SLOT_W'($urandom_range(L - 1, 0));
          dm_rd_row  = 4'($urandom_range(15, 0));
          @(negedge clk);
          width      = (1 << case_log2n[index]) < DM_ROW_W ? (1 << case_log2n[index]) : DM_ROW_W;
          expect_row = exp_u[index][path][row*DM_ROW_W+:DM_ROW_W];
          checks++;
          for (int offset = 0; offset < width; offset++) begin
            if (dm_rd_data[offset] !== expect_row[offset]) begin
              $error("case %0d path %0d row %0d: u bits %h, model %h", index, path, row,
                     dm_rd_data, expect_row);
              errors++;
              break;
            end
          end
        end
      end
    end
    rows_pending[slot] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic run_case(input int index, input int ctx, input int half, input int slot);
    for (int position = 0; position < (1 << case_log2n[index]); position++) begin
      ch_buf[half][position] = case_ch[index][position];
    end
    for (int position = 0; position < N_MAX; position++) begin
      ctx_leaf[ctx][position] = NOT_A_LEAF;
    end
    for (int entry = 0; entry < case_leaves[index]; entry++) begin
      ctx_leaf[ctx][case_leaf[index][entry].first] = case_leaf[index][entry];
    end
    ctx_length[ctx] = 1 << case_log2n[index];
    leaf_count[ctx] = (case_full[index] || ($urandom_range(1, 0) == 0)) ?
        (IDX_W + 1)'(ctx_length[ctx]) : '0;
    pending_case.push_back(index);

    @(negedge clk);
    start_valid     = 1'b1;
    start.ctx       = CTX_W'(ctx);
    start.half      = HALF_W'(half);
    start.dm_slot   = DM_SLOT_W'(slot);
    start.log2n     = LOG2_W'(case_log2n[index]);
    start.attempt   = RETRY_W'(case_attempt[index]);
    start.flip_step = FORK_STEP_W'(case_flip_step[index]);
    do @(posedge clk); while (!start_ready);
    @(negedge clk);
    start_valid = 1'b0;
  endtask

  task automatic decode_case(input int index, input int ctx, input int half, input int slot);
    int ends;
    int dones;
    ends  = end_seen;
    dones = done_seen;
    run_case(index, ctx, half, slot);
    wait (end_seen == ends + 1);
    wait (done_seen == dones + 1);
  endtask

  // ---------------------------------------------------------------------------
  // STOPS
  // ---------------------------------------------------------------------------
  // With +stops=P a case is stopped with P percent chance, one to three times at random cycles,
  // and started again until a decode runs to its end. After half of the stops another case,
  // a retry where the file has one, decodes in between with its own context, half and slot.
  int stop_percent;
  int stops_sent;
  int stops_aborted;
  int stops_ended;  // the decode had ended before the stop took effect
  int stops_idle;
  int stop_latency_max;
  int interlopers;

  task automatic request_stop(output bit aborted);
    int waited;
    bit idle;
    idle = start_ready;
    stop = 1'b1;
    stops_sent++;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!stop_ack && (waited <= STOP_BOUND + 8));
    aborted = stop_aborted;
    checks++;
    // waited counts the edge of the request cycle, so the latency is one less
    if (!stop_ack || (waited - 1 > STOP_BOUND) || (idle && (waited - 1 > 2))) begin
      $error("stop acknowledged after %0d cycles%s", waited - 1, idle ? ", core idle" : "");
      errors++;
    end
    if (waited - 1 > stop_latency_max) stop_latency_max = waited - 1;
    if (idle) stops_idle++;
    if (idle && aborted) begin
      $error("idle core reports an abandoned decode");
      errors++;
    end
    @(negedge clk);
    stop = 1'b0;
  endtask

  function automatic int pick_other(input int index);
    int retry_cases[$];
    for (int other = 0; other < case_count; other++) begin
      if ((other != index) && (case_attempt[other] != 0)) retry_cases.push_back(other);
    end
    if (retry_cases.size() == 0) return (index + 1) % case_count;
    return retry_cases[$urandom_range(retry_cases.size()-1, 0)];
  endfunction

  task automatic run_interloper(input int index);
    int other;
    int slot;
    other = pick_other(index);
    slot  = (index + 2) % DM_JOBS;
    decode_case(other, (index + 1) % DEC_CTX, (index + 1) % CH_HALVES, slot);
    interlopers++;
    $display("case %0d (%s) decoded while case %0d was stopped", other, case_title[other], index);
    wait (rows_pending.or() == 1'b0);
    check_rows(slot);
  endtask

  task automatic decode_with_stops(input int index, input int ctx, input int half, input int slot);
    int rounds;
    rounds = $urandom_range(3, 1);
    for (int round = 0; round <= rounds; round++) begin
      int ends;
      int dones;
      bit aborted;
      ends  = end_seen;
      dones = done_seen;
      run_case(index, ctx, half, slot);
      if (round == rounds) begin
        wait (end_seen == ends + 1);
        wait (done_seen == dones + 1);
        break;
      end
      // Half of the stops come in the cycle that issues a leaf, which then runs to its update
      // first. That is where the longest waits are.
      if ($urandom_range(1, 0) == 0) begin
        int leaves;
        leaves = $urandom_range(case_leaves[index] - 1, 0);
        do
        @(negedge clk);
        while (!(u_dut.u_seq.issue_leaf && (
        leaves--
        == 0)) && (done_seen == dones));
      end else begin
        repeat ($urandom_range(exp_cycles[index] + 20, 0)) @(negedge clk);
      end
      request_stop(aborted);
      checks++;
      if (!aborted) begin
        // an unstopped decode gives its end capture and done before the acknowledge
        stops_ended++;
        if ((end_seen != ends + 1) || (done_seen != dones + 1)) begin
          $error("case %0d: stop without abandon before the decode ended", index);
          errors++;
        end
        break;
      end
      stops_aborted++;
      if (end_seen != ends) begin
        $error("case %0d: abandoned decode gave an end capture", index);
        errors++;
      end
      pending_case.delete();
      schedule_wait = 1'b0;
      repeat (3) @(negedge clk);
      if ((end_seen != ends) || (done_seen != dones)) begin
        $error("case %0d: end capture or done after the abandon", index);
        errors++;
      end
      if ($urandom_range(1, 0) == 0) run_interloper(index);
    end
  endtask

  initial begin
    string file_name;
    int    seed;
    rst_n       = 1'b0;
    start_valid = 1'b0;
    stop        = 1'b0;
    start       = '0;
    dm_rd_slot  = '0;
    dm_rd_path  = '0;
    dm_rd_row   = '0;
    errors      = 0;
    checks      = 0;
    cycle_checks = 0;
    cycle_skips = 0;
    schedule_wait = 1'b0;
    end_seen    = 0;
    done_seen   = 0;
    foreach (rows_pending[slot]) rows_pending[slot] = 1'b0;
    for (int ctx = 0; ctx < DEC_CTX; ctx++) begin
      leaf_count[ctx] = '0;
      sched_done[ctx] = 1'b0;
      ctx_length[ctx] = 0;
    end
    if (!$value$plusargs("cases=%s", file_name)) begin
      file_name = "build/core/cases.txt";
    end
    if (!$value$plusargs("stops=%d", stop_percent)) stop_percent = 0;
    expect_flip = $test$plusargs("expect_flip");
    flip_checks = 0;
    stops_sent = 0;
    stops_aborted = 0;
    stops_ended = 0;
    stops_idle = 0;
    stop_latency_max = 0;
    interlopers = 0;
    load_cases(file_name);
    if (case_count == 0) $fatal(1, "no cases in %s", file_name);

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Back to back: the rows of case i are read while case i + 1 decodes.
    for (int index = 0; index < case_count; index++) begin
      if ((stop_percent > 0) && ($urandom_range(99, 0) < stop_percent)) begin
        decode_with_stops(index, index % DEC_CTX, index % CH_HALVES, index % DM_JOBS);
      end else begin
        decode_case(index, index % DEC_CTX, index % CH_HALVES, index % DM_JOBS);
      end
      // a stop that finds the core idle
      if ((stop_percent > 0) && (index % 8 == 0)) begin
        bit aborted;
        @(negedge clk);
        request_stop(aborted);
      end
      // The reads of the previous case share the port, so they finish first.
      wait (rows_pending.or() == 1'b0);
      fork
        automatic int slot = index % DM_JOBS;
        check_rows(slot);
      join_none
      $display("case %0d (%s): %0d decode cycles%s", index, case_title[index], cycles_seen[index],
               cycles_waited[index] ? ", waited for the schedule" : "");
    end
    wait fork;

    if (expect_flip) begin
      $display("flip lists compared with the model on %0d cases", flip_checks);
      if (flip_checks == 0) begin
        $error("no flip list compared");
        errors++;
      end
    end
    if (stop_percent > 0) begin
      $display("stops: %0d requested, %0d abandoned a decode, %0d after the decode ended",
               stops_sent, stops_aborted, stops_ended);
      $display("stops: %0d with the core idle, %0d other cases decoded in between", stops_idle,
               interlopers);
      $display("stops: longest wait %0d cycles", stop_latency_max);
      if ((stops_aborted < case_count / 8) || (interlopers == 0) || (stops_idle == 0)) begin
        $error("too few stops of each kind");
        errors++;
      end
    end

    repeat (10) @(posedge clk);
    $display("decode cycles compared with the model on %0d cases, %0d waited for the schedule",
             cycle_checks, cycle_skips);
    if (cycle_checks < case_count / 4) begin
      $error("only %0d of %0d cases had their decode cycles compared", cycle_checks, case_count);
      errors++;
    end
    if (errors != 0 || checks == 0) begin
      $fatal(1, "TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $display("TEST PASSED: %0d cases, %0d checks", case_count, checks);
    $finish;
  end

  // STOP CHECK
  // This block stays below the stimulus. The simulator seeds every process from those declared
  // before it, so a process added ahead of the stimulus would change all of its random draws.
  always @(posedge clk) begin
    if (rst_n && stop && start_ready) begin
      $error("start ready during a stop request");
      errors++;
    end
  end

endmodule
