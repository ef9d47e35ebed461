module tb #(
    parameter bit ENCODER = 1'b1
);
  import cfec_pkg::*;

  localparam int unsigned ROWS = N_MAX / DM_ROW_W;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned BLOCKS = 32;
  localparam int unsigned RANDOM_CASES = 240;
  localparam int unsigned BUILD_TIMEOUT = 400;
  localparam int unsigned CYCLE_LIMIT = 1_000_000;
  localparam int unsigned IL_GROUPS = (K_MAX_DL + ENC_IL_LANES - 1) / ENC_IL_LANES;

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "TEST FAILED: no verdict after %0d cycles", CYCLE_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic build_valid = 1'b0;
  logic build_ready;
  build_cmd_t build = '0;
  logic build_done_valid;
  logic [CTX_W-1:0] build_done_slot;
  code_t ctx_code[DEC_CTX];
  logic [IDX_W:0] leaf_count[DEC_CTX];
  logic sched_done[DEC_CTX];
  logic [CTX_W-1:0] leaf_slot = '0;
  logic [LEAF_ADDR_W-1:0] leaf_addr = '0;
  leaf_t leaf;
  logic [CTX_W-1:0] map_slot = '0;
  logic [ROW_ADDR_W-1:0] map_row = '0;
  logic [DM_ROW_W-1:0] info_row;
  logic [DM_ROW_W-1:0] pc_row;

  logic enc_build_valid = 1'b0;
  logic enc_build_ready;
  code_t enc_build_code = '0;
  logic enc_build_done;
  logic enc_req_valid = 1'b0;
  logic enc_req_ready;
  logic enc_req_il = 1'b0;
  logic [ENC_CTX_ADDR_W-1:0] enc_req_addr = '0;
  logic enc_rsp_valid;
  logic [DM_ROW_W-1:0] enc_info_row;
  logic [DM_ROW_W-1:0] enc_pc_row;
  logic [ENC_IL_LANES-1:0][IL_W-1:0] enc_il;

  cfec_codecon #(
      .ENCODER(ENCODER)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_build_valid     (build_valid),
      .o_build_ready     (build_ready),
      .i_build           (build),
      .o_build_done_valid(build_done_valid),
      .o_build_done_slot (build_done_slot),
      .o_ctx_code        (ctx_code),
      .o_leaf_count      (leaf_count),
      .o_sched_done      (sched_done),
      .i_leaf_slot       (leaf_slot),
      .i_leaf_addr       (leaf_addr),
      .o_leaf            (leaf),
      .i_map_slot        (map_slot),
      .i_map_row         (map_row),
      .o_info_row         (info_row),
      .o_pc_row           (pc_row),
      .i_enc_build_valid  (enc_build_valid),
      .o_enc_build_ready  (enc_build_ready),
      .i_enc_build_code   (enc_build_code),
      .o_enc_build_done   (enc_build_done),
      .i_enc_ctx_req_valid(enc_req_valid),
      .o_enc_ctx_req_ready(enc_req_ready),
      .i_enc_ctx_req_il   (enc_req_il),
      .i_enc_ctx_req_addr (enc_req_addr),
      .o_enc_ctx_rsp_valid(enc_rsp_valid),
      .o_enc_ctx_info_row (enc_info_row),
      .o_enc_ctx_pc_row   (enc_pc_row),
      .o_enc_ctx_il       (enc_il)
  );

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int cases_passed = 0;
  int cases_failed = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("%s", what);
      end
    end
  endfunction

  // Handshake outputs stay low through reset.
  always @(negedge clk) begin
    if (!rst_n) begin
      check(!build_ready && !build_done_valid && !enc_build_ready && !enc_build_done &&
            !enc_req_ready && !enc_rsp_valid, "handshake output high in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // TABLES FROM THE INDEPENDENT IMPLEMENTATION
  // ---------------------------------------------------------------------------
  string expected_dir = "build/codecon";
  int reliability[N_MAX];
  int subblock[BLOCKS];

  task automatic read_table(input int file, input string name, input int length,
                            output int values[]);
    string word;
    int count;
    int status;
    values = new[length];
    status = $fscanf(file, "%s %d", word, count);
    if ((status != 2) || (word != name) || (count != length)) begin
      $fatal(1, "table %s missing or malformed in %s", name, expected_dir);
    end
    for (int entry = 0; entry < length; entry++) begin
      status = $fscanf(file, "%d", values[entry]);
      if (status != 1) begin
        $fatal(1, "table %s truncated", name);
      end
    end
  endtask

  task automatic load_tables();
    int file;
    int values[];
    file = $fopen({expected_dir, "/tables.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/tables.txt", expected_dir);
    end
    read_table(file, "reliability", N_MAX, values);
    foreach (reliability[entry]) reliability[entry] = values[entry];
    read_table(file, "subblock", BLOCKS, values);
    foreach (subblock[entry]) subblock[entry] = values[entry];
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE CONSTRUCTION
  // ---------------------------------------------------------------------------
  // Written from TS 38.212 clauses 5.3.1.2, 5.4.1.1 and 6.3.1.3.1.
  function automatic int subblock_output(input int n, input int length);
    int block_size;
    block_size = length / BLOCKS;
    return subblock[(BLOCKS*n)/length] * block_size + (n % block_size);
  endfunction

  function automatic int weight(input int index);
    int ones;
    ones = 0;
    for (int bit_index = 0; bit_index < IDX_W; bit_index++) begin
      ones += (index >> bit_index) & 1;
    end
    return ones;
  endfunction

  function automatic void reference(input code_t code, output bit info[N_MAX],
                                    output bit pc[N_MAX]);
    int length;
    int k;
    int e;
    int low_count;
    int best;
    int chosen[$];
    bit frozen_tmp[N_MAX];
    real bound;

    length = 1 << code.log2n;
    k = int'(code.k);
    e = int'(code.e);
    foreach (info[index]) begin
      info[index] = 1'b0;
      pc[index] = 1'b0;
      frozen_tmp[index] = 1'b0;
    end

    // Rate-matching exclusions
    if (e < length) begin
      if (16 * k <= 7 * e) begin
        for (int n = 0; n < length - e; n++) begin
          frozen_tmp[subblock_output(n, length)] = 1'b1;
        end
        if (4 * e >= 3 * length) begin
          bound = 3.0 * length / 4.0 - e / 2.0;
        end else begin
          bound = 9.0 * length / 16.0 - e / 4.0;
        end
        low_count = int'($ceil(bound));
        for (int index = 0; index < low_count; index++) begin
          frozen_tmp[index] = 1'b1;
        end
      end else begin
        for (int n = e; n < length; n++) begin
          frozen_tmp[subblock_output(n, length)] = 1'b1;
        end
      end
    end

    // Most reliable K + n_PC
    for (int position = N_MAX - 1; position >= 0; position--) begin
      if ((reliability[position] < length) && !frozen_tmp[reliability[position]] &&
          (chosen.size() < k + int'(code.n_pc))) begin
        chosen.push_back(reliability[position]);
      end
    end
    foreach (chosen[rank]) info[chosen[rank]] = 1'b1;

    // Parity-check bits
    for (int rank = k + int'(code.n_wm); rank < k + int'(code.n_pc); rank++) begin
      pc[chosen[rank]] = 1'b1;
    end
    if (code.n_wm) begin
      best = 0;
      for (int rank = 1; rank < k; rank++) begin
        if (weight(chosen[rank]) < weight(chosen[best])) begin
          best = rank;
        end
      end
      pc[chosen[best]] = 1'b1;
    end
    foreach (pc[index]) begin
      if (pc[index]) info[index] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // EXPECTED CONTEXTS
  // ---------------------------------------------------------------------------
  bit slot_ready[DEC_CTX];
  code_t slot_code[DEC_CTX];
  bit slot_info[DEC_CTX][N_MAX];
  bit slot_pc[DEC_CTX][N_MAX];

  function automatic int row_count(input code_t code);
    return (code.log2n > 6) ? (1 << (code.log2n - 6)) : 1;
  endfunction

  // Pattern of the node of 2^level bits at first, when it forms a leaf
  function automatic bit node_leaf(input int slot, input int first, input int level,
                                   output leaf_type_e kind);
    bit all_frozen;
    bit all_info;
    bit repetition;
    bit spc;
    int size;
    if (level == 0) begin
      kind = slot_pc[slot][first] ? LEAF_PC : (slot_info[slot][first] ? LEAF_INFO : LEAF_RATE0);
      return 1'b1;
    end
    size = 1 << level;
    all_frozen = 1'b1;
    all_info = 1'b1;
    repetition = 1'b1;
    spc = 1'b1;
    for (int offset = 0; offset < size; offset++) begin
      bit info_bit;
      bit frozen_bit;
      info_bit   = slot_info[slot][first+offset];
      frozen_bit = !info_bit && !slot_pc[slot][first+offset];
      all_frozen &= frozen_bit;
      all_info &= info_bit;
      repetition &= (offset == size - 1) ? info_bit : frozen_bit;
      spc &= (offset == 0) ? frozen_bit : info_bit;
    end
    kind = LEAF_RATE0;
    if (all_frozen) kind = LEAF_RATE0;
    else if (all_info) kind = LEAF_RATE1;
    else if (repetition) kind = LEAF_REP;
    else if (spc) kind = LEAF_SPC;
    return all_frozen || all_info || repetition || spc;
  endfunction

  // Largest aligned node at the index that forms a leaf, at most 64 bits
  function automatic leaf_t leaf_at(input int slot, input int index);
    leaf_t value;
    leaf_type_e kind;
    int level;
    level = (slot_code[slot].log2n < MAX_FAST_LOG2) ? int'(slot_code[slot].log2n) : MAX_FAST_LOG2;
    while ((level > 0) && ((index % (1 << level)) != 0)) level--;
    while (!node_leaf(slot, index, level, kind)) level--;
    value = '0;
    value.kind = kind;
    value.log2size = LOG2_W'(level);
    value.first = IDX_W'(index);
    return value;
  endfunction

  // Depth-first leaf list from the root, splitting every node that forms no leaf
  leaf_t walk_list[$];

  function automatic void walk(input int slot, input int level, input int first);
    leaf_type_e kind;
    if ((level <= MAX_FAST_LOG2) && node_leaf(slot, first, level, kind)) begin
      walk_list.push_back('{kind: kind, log2size: LOG2_W'(level), first: IDX_W'(first),
                          tail: 1'b0, capped: 1'b0, forks: '0});
      return;
    end
    walk(slot, level - 1, first);
    walk(slot, level - 1, first + (1 << (level - 1)));
  endfunction

  function automatic logic [DM_ROW_W-1:0] expected_row(input int slot, input int row,
                                                       input bit want_pc);
    logic [DM_ROW_W-1:0] bits;
    for (int column = 0; column < DM_ROW_W; column++) begin
      bits[column] = want_pc ? slot_pc[slot][row*DM_ROW_W+column] :
          slot_info[slot][row*DM_ROW_W+column];
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // TIMING FIGURES
  // ---------------------------------------------------------------------------
  int first_leaf_min[LOG2_N_MAX+1];
  int first_leaf_max[LOG2_N_MAX+1];
  int last_leaf_min[LOG2_N_MAX+1];
  int last_leaf_max[LOG2_N_MAX+1];
  int done_max[LOG2_N_MAX+1];
  int builds_per_length[LOG2_N_MAX+1];

  // ---------------------------------------------------------------------------
  // COVERAGE COUNTS
  // ---------------------------------------------------------------------------
  int count_downlink = 0;
  int count_uplink = 0;
  int count_puncture = 0;
  int count_shorten = 0;
  int count_repeat = 0;
  int count_pc = 0;
  int count_pc_weight = 0;
  int count_segmented = 0;
  int count_model = 0;
  int count_file_set = 0;
  int count_overlap_reads = 0;
  int count_model_schedule = 0;
  int count_tail_builds = 0;
  int count_tail_leaves = 0;
  int count_capped_leaves = 0;
  int count_tail_slots[TAIL_S_MAX+1];
  int count_kind[6] = '{default: 0};
  int count_size[MAX_FAST_LOG2+1] = '{default: 0};
  int count_whole_leaf = 0;
  bit after_reset = 1'b0;

  // ---------------------------------------------------------------------------
  // BUILD AND CHECK
  // ---------------------------------------------------------------------------
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // One build into one slot, checking leaves as they appear and the other
  // ready slots through the map port meanwhile.
  // The leaf without its tail-mode marks
  function automatic leaf_t unmarked(input leaf_t value);
    leaf_t result;
    result = value;
    result.tail = 1'b0;
    result.capped = 1'b0;
    result.forks = '0;
    return result;
  endfunction

  task automatic run_build(input int slot, input code_t code, input string name,
                           input bit has_model, input bit model_info[N_MAX],
                           input bit model_pc[N_MAX], input bit has_set, input bit file_set[N_MAX],
                           input bit has_schedule, input leaf_t model_schedule[$],
                           input bit tail_en = 1'b0, input tail_entry_t tail = '0);
    bit info[N_MAX];
    bit pc[N_MAX];
    int length;
    int errors_before;
    int accept_cycle;
    int first_leaf_cycle;
    int last_leaf_cycle;
    int done_cycle;
    int next_leaf;
    bit pending_leaf;
    leaf_t pending_expect;
    bit pending_marked;  // marks are checked on schedule reads only
    int pending_index;
    leaf_t schedule[$];
    int other;
    int pending_map_slot;
    int pending_map_row;
    bit ready_seen;
    logic [IDX_W:0] count_seen;
    logic [IDX_W:0] count_read;

    errors_before = errors;
    length = 1 << code.log2n;
    reference(code, info, pc);

    // Own reference against the model and py3gpp
    if (has_model) begin
      for (int index = 0; index < N_MAX; index++) begin
        check((info[index] == model_info[index]) && (pc[index] == model_pc[index]), $sformatf(
              "%s: reference differs from the model at %0d", name, index));
      end
      count_model++;
    end
    if (has_set) begin
      for (int index = 0; index < N_MAX; index++) begin
        check((info[index] || pc[index]) == file_set[index], $sformatf(
              "%s: reference set differs from py3gpp at %0d", name, index));
      end
      count_file_set++;
    end

    slot_ready[slot] = 1'b0;
    slot_code[slot] = code;
    slot_info[slot] = info;
    slot_pc[slot] = pc;

    // Leaf schedule, the model's when given
    walk_list.delete();
    walk(slot, int'(code.log2n), 0);
    schedule = walk_list;
    if (has_schedule) begin
      check(model_schedule.size() == walk_list.size(), $sformatf(
            "%s: %0d leaves, model %0d", name, walk_list.size(), model_schedule.size()));
      foreach (model_schedule[entry]) begin
        if (entry < walk_list.size()) begin
          check(unmarked(model_schedule[entry]) == walk_list[entry], $sformatf(
                "%s: leaf %0d is %p, model %p", name, entry, walk_list[entry], model_schedule[entry]
                ));
        end
      end
      schedule = model_schedule;
      count_model_schedule++;
    end
    foreach (schedule[entry]) begin
      check(unmarked(schedule[entry]) == leaf_at(slot, int'(schedule[entry].first)), $sformatf(
            "%s: leaf %0d is not the largest leaf at its index", name, entry));
      count_kind[schedule[entry].kind]++;
      count_size[schedule[entry].log2size]++;
    end
    if (schedule.size() == 1) count_whole_leaf++;

    // Command
    if (!after_reset) begin
      repeat ($urandom_range(0, 2)) tick();
    end
    after_reset = 1'b0;
    build_valid = 1'b1;
    build = '0;
    build.slot = CTX_W'(slot);
    build.code = code;
    build.tail_en = tail_en;
    build.tail = tail;
    do begin
      @(posedge clk);
      ready_seen = build_ready;
      #1;
    end while (!ready_seen);
    accept_cycle = cycle;
    build_valid = 1'b0;
    build = '0;

    first_leaf_cycle = -1;
    last_leaf_cycle = -1;
    done_cycle = -1;
    next_leaf = 0;
    pending_leaf = 1'b0;
    pending_map_slot = -1;
    count_seen = '0;
    count_read = '0;

    while ((done_cycle < 0) || (next_leaf < schedule.size()) || pending_leaf) begin
      // Results of the previous cycle's reads
      if (pending_leaf) begin
        check((pending_marked ? leaf : unmarked(leaf)) == pending_expect, $sformatf(
              "%s: leaf at %0d read %p, expected %p", name, pending_index, leaf, pending_expect));
      end
      if (pending_map_slot >= 0) begin
        check(info_row == expected_row(pending_map_slot, pending_map_row, 1'b0), $sformatf(
              "%s: slot %0d info row %0d changed", name, pending_map_slot, pending_map_row));
        check(pc_row == expected_row(pending_map_slot, pending_map_row, 1'b1), $sformatf(
              "%s: slot %0d pc row %0d changed", name, pending_map_slot, pending_map_row));
        count_overlap_reads++;
      end

      // Progress of the slot being built
      check(leaf_count[slot] >= count_seen, $sformatf("%s: leaf count fell", name));
      count_seen = leaf_count[slot];
      if ((first_leaf_cycle < 0) && (leaf_count[slot] != '0)) begin
        first_leaf_cycle = cycle - accept_cycle;
      end
      if ((last_leaf_cycle < 0) && sched_done[slot]) begin
        last_leaf_cycle = cycle - accept_cycle;
        check(int'(leaf_count[slot]) == length, $sformatf("%s: final leaf count", name));
      end
      if (build_done_valid) begin
        check(done_cycle < 0, $sformatf("%s: second done pulse", name));
        check(int'(build_done_slot) == slot, $sformatf("%s: done slot", name));
        check(sched_done[slot], $sformatf("%s: done before the schedule", name));
        done_cycle = cycle - accept_cycle;
      end
      if ((cycle - accept_cycle) > BUILD_TIMEOUT + N_MAX) begin
        $fatal(1, "%s: build did not finish", name);
      end

      // Next reads, an index of the newest row whenever the count moves, else the next leaf
      pending_leaf = 1'b0;
      if (leaf_count[slot] != count_read) begin
        count_read = leaf_count[slot];
        pending_index = $urandom_range((int'(count_read) > DM_ROW_W) ? int'(count_read) - DM_ROW_W :
                                       0, int'(count_read) - 1);
        leaf_slot = CTX_W'(slot);
        leaf_addr = LEAF_ADDR_W'(pending_index);
        pending_expect = leaf_at(slot, pending_index);
        pending_marked = 1'b0;
        pending_leaf = 1'b1;
      end else if ((next_leaf < schedule.size()) &&
                   (int'(leaf_count[slot]) > int'(schedule[next_leaf].first))) begin
        pending_index = int'(schedule[next_leaf].first);
        leaf_slot = CTX_W'(slot);
        leaf_addr = LEAF_ADDR_W'(pending_index);
        pending_expect = schedule[next_leaf];
        pending_marked = 1'b1;
        pending_leaf = 1'b1;
        if (schedule[next_leaf].tail) count_tail_leaves++;
        if (schedule[next_leaf].capped) count_capped_leaves++;
        next_leaf++;
      end else begin
        leaf_slot = CTX_W'($urandom_range(0, 3));
        leaf_addr = LEAF_ADDR_W'($urandom);
      end

      pending_map_slot = -1;
      other = $urandom_range(0, DEC_CTX - 1);
      if ((other != slot) && slot_ready[other]) begin
        pending_map_slot = other;
        pending_map_row = $urandom_range(0, row_count(slot_code[other]) - 1);
        map_slot = CTX_W'(other);
        map_row = ROW_ADDR_W'(pending_map_row);
      end
      tick();
    end

    check(first_leaf_cycle > 0, $sformatf("%s: no leaf seen", name));
    check(ctx_code[slot] == code, $sformatf("%s: context code", name));

    // Full maps after the build
    for (int row = 0; row < row_count(code); row++) begin
      map_slot = CTX_W'(slot);
      map_row  = ROW_ADDR_W'(row);
      tick();
      check(info_row == expected_row(slot, row, 1'b0), $sformatf(
            "%s: info row %0d %h, expected %h", name, row, info_row, expected_row(slot, row, 1'b0)
            ));
      check(pc_row == expected_row(slot, row, 1'b1), $sformatf(
            "%s: pc row %0d %h, expected %h", name, row, pc_row, expected_row(slot, row, 1'b1)));
      for (int column = 0; column < DM_ROW_W; column++) begin
        if (has_model) begin
          check(
              (info_row[column] == model_info[row*DM_ROW_W+column]) &&
                (pc_row[column] == model_pc[row*DM_ROW_W+column]),
              $sformatf("%s: map differs from the model at %0d", name, row * DM_ROW_W + column));
        end
        if (has_set) begin
          check((info_row[column] || pc_row[column]) == file_set[row*DM_ROW_W+column], $sformatf(
                "%s: set differs from py3gpp at %0d", name, row * DM_ROW_W + column));
        end
      end
    end

    slot_ready[slot] = 1'b1;

    // Records
    if (builds_per_length[code.log2n] == 0) begin
      first_leaf_min[code.log2n] = first_leaf_cycle;
      first_leaf_max[code.log2n] = first_leaf_cycle;
      last_leaf_min[code.log2n] = last_leaf_cycle;
      last_leaf_max[code.log2n] = last_leaf_cycle;
      done_max[code.log2n] = done_cycle;
    end
    first_leaf_min[code.log2n] = (first_leaf_cycle < first_leaf_min[code.log2n]) ?
        first_leaf_cycle : first_leaf_min[code.log2n];
    first_leaf_max[code.log2n] = (first_leaf_cycle > first_leaf_max[code.log2n]) ?
        first_leaf_cycle : first_leaf_max[code.log2n];
    last_leaf_min[code.log2n] = (last_leaf_cycle < last_leaf_min[code.log2n]) ?
        last_leaf_cycle : last_leaf_min[code.log2n];
    last_leaf_max[code.log2n] = (last_leaf_cycle > last_leaf_max[code.log2n]) ?
        last_leaf_cycle : last_leaf_max[code.log2n];
    done_max[code.log2n] = (done_cycle > done_max[code.log2n]) ? done_cycle : done_max[code.log2n];
    builds_per_length[code.log2n]++;

    if (code.link == LINK_DL) count_downlink++;
    else count_uplink++;
    if (code.mode == RM_PUNCTURE) count_puncture++;
    if (code.mode == RM_SHORTEN) count_shorten++;
    if (code.mode == RM_REPEAT) count_repeat++;
    if (code.n_pc != 0) count_pc++;
    if (code.n_wm) count_pc_weight++;
    if (code.segmented) count_segmented++;

    if (errors == errors_before) begin
      cases_passed++;
    end else begin
      cases_failed++;
      $display("FAIL %s (link %0d A %0d E %0d N %0d K %0d)", name, code.link, code.a, code.e,
               length, code.k);
    end
    if (name.substr(0, 4) == "fixed") begin
      $display("%s: link %0d A %0d E %0d N %0d K %0d first leaf %0d last leaf %0d done %0d", name,
               code.link, code.a, code.e, length, code.k, first_leaf_cycle, last_leaf_cycle,
               done_cycle);
    end
  endtask

  task automatic build_code(input int slot, input link_e link, input int a, input int e,
                            input string name);
    code_t code;
    bit no_set[N_MAX];
    leaf_t no_schedule[$];
    code = code_params(link, A_W'(a), E_W'(e));
    check(code.valid, $sformatf("%s: code A %0d E %0d not valid", name, a, e));
    foreach (no_set[index]) no_set[index] = 1'b0;
    run_build(slot, code, name, 1'b0, no_set, no_set, 1'b0, no_set, 1'b0, no_schedule);
  endtask

  // ---------------------------------------------------------------------------
  // CASES FROM PY3GPP
  // ---------------------------------------------------------------------------
  // One list line: name, count (-1 when absent), then the values.
  task automatic read_list(input int file, input string name, output int count,
                           output int values[$]);
    string word;
    int value;
    values.delete();
    if (($fscanf(file, "%s %d", word, count) != 2) || (word != name)) begin
      $fatal(1, "malformed %s line", name);
    end
    for (int entry = 0; entry < count; entry++) begin
      if ($fscanf(file, "%d", value) != 1) begin
        $fatal(1, "truncated %s line", name);
      end
      values.push_back(value);
    end
  endtask

  task automatic run_file_cases();
    int file;
    int link;
    int a;
    int e;
    int log2n;
    int k;
    int n_pc;
    int n_wm;
    int count;
    int values[$];
    int number;
    string word;
    code_t code;
    bit model_info[N_MAX];
    bit model_pc[N_MAX];
    bit file_set[N_MAX];
    bit has_set;
    leaf_t model_schedule[$];
    bit tail_en;
    tail_entry_t tail;

    file = $fopen({expected_dir, "/cases.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/cases.txt", expected_dir);
    end
    number = 0;
    forever begin
      if (($fscanf(file, "%s", word) != 1) || (word == "end")) break;
      if ($fscanf(file, "%d %d %d %d %d %d %d", link, a, e, log2n, k, n_pc, n_wm) != 7) begin
        $fatal(1, "malformed case line");
      end

      // Package code parameters against the model
      code = code_params(link_e'(link), A_W'(a), E_W'(e));
      check(
          code.valid && (int'(code.log2n) == log2n) && (int'(code.k) == k) &&
            (int'(code.n_pc) == n_pc) && (int'(code.n_wm) == n_wm),
          $sformatf(
          "case %0d: package N %0d K %0d, model N %0d K %0d",
          number,
          1 << code.log2n,
          code.k,
          1 << log2n,
          k
          ));

      foreach (model_info[index]) begin
        model_info[index] = 1'b0;
        model_pc[index]   = 1'b0;
        file_set[index]   = 1'b0;
      end

      read_list(file, "info", count, values);
      check(count == k, $sformatf("case %0d: model information count", number));
      foreach (values[entry]) model_info[values[entry]] = 1'b1;
      read_list(file, "pc", count, values);
      check(count == n_pc, $sformatf("case %0d: model parity-check count", number));
      foreach (values[entry]) model_pc[values[entry]] = 1'b1;
      read_list(file, "sel", count, values);
      has_set = (count >= 0);
      foreach (values[entry]) file_set[values[entry]] = 1'b1;
      read_list(file, "leaves", count, values);
      model_schedule.delete();
      for (int entry = 0; entry + 2 < count; entry += 3) begin
        model_schedule.push_back('{kind: leaf_type_e'(values[entry+2]),
                                 log2size: LOG2_W'(values[entry+1]), first: IDX_W'(values[entry]),
                                 tail: 1'b0, capped: 1'b0, forks: '0});
      end

      // Tail entry and the marks it gives each leaf
      read_list(file, "tail", count, values);
      tail_en = (count >= 0);
      tail = '0;
      if (tail_en) begin
        int valid_slots;
        valid_slots = 0;
        tail.t = (IDX_W + 1)'(values[0]);
        tail.forks = TAIL_FORKS_W'(values[1]);
        for (int slot = 0; slot < TAIL_S_MAX; slot++) begin
          tail.s[slot] = IDX_W'(values[2+2*slot]);
          tail.s_valid[slot] = values[3+2*slot][0];
          valid_slots += values[3+2*slot];
        end
        count_tail_slots[valid_slots]++;
        count_tail_builds++;
      end
      read_list(file, "marks", count, values);
      check(tail_en == (count >= 0), $sformatf("case %0d: marks without a tail entry", number));
      if (tail_en) begin
        check(count == 3 * model_schedule.size(), $sformatf("case %0d: marks per leaf", number));
        foreach (model_schedule[entry]) begin
          model_schedule[entry].tail = values[3*entry][0];
          model_schedule[entry].capped = values[3*entry+1][0];
          model_schedule[entry].forks = SLOT_W'(values[3*entry+2]);
        end
      end

      if (code.valid) begin
        run_build($urandom_range(0, DEC_CTX - 1), code, $sformatf("file %0d", number), 1'b1,
                  model_info, model_pc, has_set, file_set, 1'b1, model_schedule, tail_en, tail);
      end
      number++;
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM CODES
  // ---------------------------------------------------------------------------
  task automatic random_code(output link_e link, output int a, output int e);
    code_t code;
    int k;
    do begin
      unique case ($urandom_range(
          0, 5
      ))
        0: begin
          link = LINK_DL;
          a = $urandom_range(12, A_MAX_DL);
          e = $urandom_range(a + 24, 2 * (a + 24) + 64);
        end
        1: begin
          link = LINK_DL;
          a = $urandom_range(12, A_MAX_DL);
          e = $urandom_range(a + 24, 1200);
        end
        2: begin
          link = LINK_UL;
          a = $urandom_range(12, 19);
          k = a + 6;
          e = $urandom_range(k + 3, k + 189);
        end
        3: begin
          link = LINK_UL;
          a = $urandom_range(12, 19);
          k = a + 6;
          e = $urandom_range(k + 190, 2500);
        end
        4: begin
          link = LINK_UL;
          a = $urandom_range(20, 400);
          e = $urandom_range(a + 11, 3000);
        end
        default: begin
          link = LINK_UL;
          a = $urandom_range(20, A_MAX_UL);
          e = $urandom_range(a + 11, E_MAX);
        end
      endcase
      code = code_params(link, A_W'(a), E_W'(e));
    end while (!code.valid);
  endtask

  // ---------------------------------------------------------------------------
  // ENCODER CLIENT
  // ---------------------------------------------------------------------------
  int pattern[K_MAX_DL+1][$];
  bit enc_info[N_MAX];
  bit enc_pc[N_MAX];
  code_t enc_code;
  int enc_builds = 0;
  int enc_row_reads = 0;
  int enc_group_reads = 0;
  int count_contended = 0;
  int count_enc_overlap = 0;
  int enc_build_cycles[LOG2_N_MAX+1];
  int last_winner = 1;  // the decoder goes first after reset
  int dec_accepts = 0;
  int dec_dones = 0;
  int enc_accepts = 0;
  int enc_dones = 0;

  task automatic load_patterns();
    int file;
    int count;
    int values[$];
    file = $fopen({expected_dir, "/patterns.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/patterns.txt", expected_dir);
    end
    for (int k = 1; k <= K_MAX_DL; k++) begin
      read_list(file, $sformatf("pattern%0d", k), count, values);
      pattern[k] = values;
    end
    $fclose(file);
  endtask

  // Grants, done pulses and the turn order of contended builds
  always @(posedge clk) begin
    if (!rst_n) begin
      last_winner = 1;
      dec_accepts = 0;
      dec_dones = 0;
      enc_accepts = 0;
      enc_dones = 0;
    end else begin
      if (build_valid && build_ready) dec_accepts++;
      if (enc_build_valid && enc_build_ready) enc_accepts++;
      if (build_done_valid) dec_dones++;
      if (enc_build_done) enc_dones++;
      check(!(build_ready && enc_build_ready), "both build clients granted");
      check(ENCODER || (!enc_build_ready && !enc_build_done && !enc_rsp_valid),
            "encoder port active without the encoder");
      if ((build_valid && build_ready) || (enc_build_valid && enc_build_ready)) begin
        if (build_valid && enc_build_valid) begin
          count_contended++;
          check(int'(enc_build_ready) != last_winner, $sformatf(
                "contended build went to %s twice", enc_build_ready ? "the encoder" : "the decoder"));
        end
        last_winner = int'(enc_build_valid && enc_build_ready);
      end
    end
  end

  // Context reads answer one cycle after the request
  typedef struct {
    bit il;
    int addr;
  } enc_read_t;

  enc_read_t enc_reads[$];

  function automatic logic [DM_ROW_W-1:0] enc_row(input int row, input bit want_pc);
    logic [DM_ROW_W-1:0] bits;
    for (int column = 0; column < DM_ROW_W; column++) begin
      bits[column] = want_pc ? enc_pc[row*DM_ROW_W+column] : enc_info[row*DM_ROW_W+column];
    end
    return bits;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_reads.delete();
    end else begin
      if (enc_rsp_valid) begin
        enc_read_t read;
        check(enc_reads.size() == 1, "encoder context response without one request");
        if (enc_reads.size() != 0) begin
          read = enc_reads.pop_front();
          if (read.il) begin
            int k;
            k = int'(enc_code.k);
            enc_group_reads++;
            for (int lane = 0; lane < ENC_IL_LANES; lane++) begin
              int position;
              position = read.addr * ENC_IL_LANES + lane;
              if (position < k) begin
                check(int'(enc_il[lane]) == pattern[k][position], $sformatf(
                      "K %0d: Pi(%0d) read %0d, model %0d", k, position, enc_il[lane],
                      pattern[k][position]));
              end
            end
          end else begin
            enc_row_reads++;
            check(enc_info_row == enc_row(read.addr, 1'b0), $sformatf(
                  "encoder info row %0d %h, expected %h", read.addr, enc_info_row,
                  enc_row(read.addr, 1'b0)));
            check(enc_pc_row == enc_row(read.addr, 1'b1), $sformatf(
                  "encoder pc row %0d %h, expected %h", read.addr, enc_pc_row,
                  enc_row(read.addr, 1'b1)));
          end
        end
      end
      if (enc_req_valid && enc_req_ready) begin
        enc_reads.push_back('{il: enc_req_il, addr: int'(enc_req_addr)});
      end
    end
  end

  // Every row, and the interleaver groups on the downlink, in a random order with gaps
  task automatic enc_read_all();
    enc_read_t order[$];
    bit fired;
    if (enc_code.link == LINK_DL) begin
      for (int group = 0; group < (int'(enc_code.k) + ENC_IL_LANES - 1) / ENC_IL_LANES; group++) begin
        order.push_back('{il: 1'b1, addr: group});
      end
    end
    for (int row = 0; row < row_count(enc_code); row++) order.push_back('{il: 1'b0, addr: row});
    order.shuffle();
    foreach (order[entry]) begin
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) tick();
      enc_req_valid = 1'b1;
      enc_req_il = order[entry].il;
      enc_req_addr = ENC_CTX_ADDR_W'(order[entry].addr);
      do begin
        fired = enc_req_ready;
        tick();
      end while (!fired);
      enc_req_valid = 1'b0;
    end
    tick();
    check(enc_reads.size() == 0, "encoder context request without a response");
  endtask

  // A decoder build driven beside the encoder's, its maps checked at the end
  task automatic side_build(input int slot, input code_t code, input int delay);
    bit info[N_MAX];
    bit pc[N_MAX];
    bit ready_seen;
    int start;
    reference(code, info, pc);
    slot_ready[slot] = 1'b0;
    slot_code[slot] = code;
    slot_info[slot] = info;
    slot_pc[slot] = pc;
    repeat (delay) tick();
    build_valid = 1'b1;
    build = '0;
    build.slot = CTX_W'(slot);
    build.code = code;
    do begin
      @(posedge clk);
      ready_seen = build_ready;
      #1;
    end while (!ready_seen);
    build_valid = 1'b0;
    build = '0;
    start = cycle;
    while (!build_done_valid) begin
      if (cycle - start > 4 * (BUILD_TIMEOUT + N_MAX)) $fatal(1, "decoder build beside the encoder hung");
      tick();
    end
    check(int'(build_done_slot) == slot, "done slot of the decoder build beside the encoder");
    for (int row = 0; row < row_count(code); row++) begin
      map_slot = CTX_W'(slot);
      map_row  = ROW_ADDR_W'(row);
      tick();
      check(info_row == expected_row(slot, row, 1'b0) && pc_row == expected_row(slot, row, 1'b1),
            $sformatf("slot %0d row %0d after a build beside the encoder", slot, row));
    end
    slot_ready[slot] = 1'b1;
  endtask

  // One encoder build, with a decoder build beside it and another one under its reads
  task automatic enc_case(input code_t code, input bit has_model, input bit model_info[N_MAX],
                          input bit model_pc[N_MAX], input string name);
    bit ready_seen;
    int accept_cycle;
    int errors_before;
    int side_slot;
    bit side;
    code_t side_code;
    link_e link;
    int a;
    int e;

    errors_before = errors;
    reference(code, enc_info, enc_pc);
    if (has_model) begin
      foreach (enc_info[index]) begin
        check((enc_info[index] == model_info[index]) && (enc_pc[index] == model_pc[index]),
              $sformatf("%s: reference differs from the model at %0d", name, index));
      end
    end
    enc_code = code;
    side = ENCODER && ($urandom_range(0, 2) != 0);
    side_slot = $urandom_range(0, DEC_CTX - 1);
    random_code(link, a, e);
    side_code = code_params(link, A_W'(a), E_W'(e));

    fork
      begin
        repeat ($urandom_range(0, 2)) tick();
        enc_build_valid = 1'b1;
        enc_build_code = code;
        do begin
          @(posedge clk);
          ready_seen = enc_build_ready;
          #1;
        end while (!ready_seen && ENCODER);
        enc_build_valid = 1'b0;
        enc_build_code = '0;
        accept_cycle = cycle;
        while (ENCODER && !enc_build_done) begin
          if (cycle - accept_cycle > 4 * (BUILD_TIMEOUT + N_MAX)) $fatal(1, "%s: encoder build hung", name);
          tick();
        end
        if (ENCODER) begin
          if (cycle - accept_cycle > enc_build_cycles[code.log2n]) begin
            enc_build_cycles[code.log2n] = cycle - accept_cycle;
          end
          if (name.substr(0, 4) == "fixed") begin
            $display("%s: encoder build %0d cycles", name, cycle - accept_cycle);
          end
        end
      end
      begin
        if (side) side_build(side_slot, side_code, $urandom_range(0, 2));
      end
    join

    if (ENCODER) begin
      enc_builds++;
      // Reads under a checked decoder build into another slot
      if ($urandom_range(0, 3) == 0) begin
        random_code(link, a, e);
        fork
          build_code($urandom_range(0, DEC_CTX - 1), link, a, e, {name, " under reads"});
          enc_read_all();
        join
        count_enc_overlap++;
      end else begin
        enc_read_all();
      end
    end else begin
      enc_req_valid = 1'b1;
      tick();
      enc_req_valid = 1'b0;
      repeat (3) tick();
      check(enc_reads.size() == 0, "encoder read answered without the encoder");
    end
    if (errors != errors_before) begin
      $display("FAIL %s (encoder, link %0d A %0d E %0d K %0d)", name, code.link, code.a, code.e,
               code.k);
    end
  endtask

  task automatic enc_file_cases(input int limit);
    int file;
    int link;
    int a;
    int e;
    int log2n;
    int k;
    int n_pc;
    int n_wm;
    int count;
    int values[$];
    int number;
    string word;
    code_t code;
    bit model_info[N_MAX];
    bit model_pc[N_MAX];

    file = $fopen({expected_dir, "/cases.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/cases.txt", expected_dir);
    end
    number = 0;
    forever begin
      if (($fscanf(file, "%s", word) != 1) || (word == "end")) break;
      if ($fscanf(file, "%d %d %d %d %d %d %d", link, a, e, log2n, k, n_pc, n_wm) != 7) begin
        $fatal(1, "malformed case line");
      end
      foreach (model_info[index]) begin
        model_info[index] = 1'b0;
        model_pc[index]   = 1'b0;
      end
      read_list(file, "info", count, values);
      foreach (values[entry]) model_info[values[entry]] = 1'b1;
      read_list(file, "pc", count, values);
      foreach (values[entry]) model_pc[values[entry]] = 1'b1;
      read_list(file, "sel", count, values);
      read_list(file, "leaves", count, values);
      read_list(file, "tail", count, values);
      read_list(file, "marks", count, values);
      code = code_params(link_e'(link), A_W'(a), E_W'(e));
      if (code.valid && (number < limit)) begin
        enc_case(code, 1'b1, model_info, model_pc, $sformatf("%s %0d", (number < 2) ?
                 "fixed encoder" : "encoder file", number));
      end
      number++;
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------------------
  // RESET IN MID-BUILD
  // ---------------------------------------------------------------------------
  task automatic reset_during_build();
    code_t code;
    bit ready_seen;
    code = code_params(LINK_UL, A_W'(200), E_W'(1024));
    build_valid = 1'b1;
    build = '0;
    build.slot = CTX_W'(1);
    build.code = code;
    do begin
      @(posedge clk);
      ready_seen = build_ready;
      #1;
    end while (!ready_seen);
    build_valid = 1'b0;
    repeat ($urandom_range(1, 90)) tick();

    // A command is offered through reset and withdrawn as reset ends.
    rst_n = 1'b0;
    build_valid = 1'b1;
    repeat (3) tick();
    rst_n = 1'b1;
    build_valid = 1'b0;
    build = '0;
    #1;
    check(!build_ready, "build ready in the first cycle after reset");
    for (int slot = 0; slot < DEC_CTX; slot++) begin
      check(leaf_count[slot] == '0 && !sched_done[slot], "context state survived reset");
      slot_ready[slot] = 1'b0;
    end
    after_reset = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    link_e link;
    int a;
    int e;
    int seed;

    if ($value$plusargs("expected=%s", expected_dir)) begin
      $display("expected files from %s", expected_dir);
    end
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    foreach (builds_per_length[index]) builds_per_length[index] = 0;
    foreach (slot_ready[slot]) slot_ready[slot] = 1'b0;
    foreach (enc_build_cycles[index]) enc_build_cycles[index] = 0;
    load_tables();
    load_patterns();

    repeat (4) tick();
    rst_n = 1'b1;
    tick();

    // Fixed codes
    build_code(0, LINK_DL, 40, 432, "fixed DCI");
    build_code(1, LINK_UL, 200, 1024, "fixed UCI");
    build_code(2, LINK_UL, 38, 112, "fixed puncture edge");
    build_code(0, LINK_UL, 38, 111, "fixed shorten edge");
    build_code(1, LINK_DL, 40, 513, "fixed repeat edge");
    build_code(2, LINK_UL, 12, 21, "fixed smallest");
    build_code(0, LINK_UL, 16, 216, "fixed weight-matched");
    build_code(1, LINK_UL, 361, 1089, "fixed segmented");
    build_code(2, LINK_UL, 21, 32, "fixed whole-code Rate-1");
    build_code(0, LINK_UL, 52, 64, "fixed whole-code SPC");

    run_file_cases();

    for (int number = 0; number < RANDOM_CASES; number++) begin
      random_code(link, a, e);
      build_code($urandom_range(0, DEC_CTX - 1), link, a, e, $sformatf("random %0d", number));
      if (number == RANDOM_CASES / 2) begin
        reset_during_build();
      end
    end

    // Encoder builds beside decoder builds, then once more after a reset in mid-build
    enc_file_cases(ENCODER ? 1000 : 4);
    reset_during_build();
    enc_file_cases(8);
    check(dec_accepts == dec_dones && enc_accepts == enc_dones, $sformatf(
          "builds %0d/%0d decoder, %0d/%0d encoder accepted and done", dec_accepts, dec_dones,
          enc_accepts, enc_dones));
    if (ENCODER) begin
      check(enc_builds > 0 && enc_row_reads > 0 && enc_group_reads > 0, "encoder reads");
      check(count_contended > 10, "contended builds");
      check(count_enc_overlap > 0, "encoder reads under a decoder build");
      for (int log2n = LOG2_N_MIN; log2n <= LOG2_N_MAX; log2n++) begin
        if (enc_build_cycles[log2n] > 0) begin
          $display("N %4d: encoder build <= %0d cycles", 1 << log2n, enc_build_cycles[log2n]);
        end
      end
      $display("encoder: %0d builds, %0d row reads, %0d pattern reads, %0d contended grants",
               enc_builds, enc_row_reads, enc_group_reads, count_contended);
    end

    // Every class of code was built.
    check(count_downlink > 0 && count_uplink > 0, "both links built");
    check(count_puncture > 0 && count_shorten > 0 && count_repeat > 0, "every rate-matching mode");
    check(count_pc > 0 && count_pc_weight > 0 && count_pc > count_pc_weight,
          "parity-check codes with and without the weight-matched bit");
    check(count_segmented > 0, "segmented code");
    check(count_model > 0 && count_file_set > 0, "model and py3gpp comparisons");
    check(count_overlap_reads > 0, "reads of other slots during builds");
    check(count_model_schedule > 0, "model leaf schedules");
    check(count_tail_builds > 0 && count_tail_leaves > 0 && count_capped_leaves > 0,
          "tail-mode builds with tail and capped leaves");
    foreach (count_tail_slots[slots]) begin
      check(count_tail_slots[slots] > 0, $sformatf("no tail entry with %0d valid S slots", slots));
    end
    $display("tail mode: %0d builds, %0d tail leaves and %0d capped leaves read", count_tail_builds,
             count_tail_leaves, count_capped_leaves);
    foreach (count_kind[kind]) begin
      check(count_kind[kind] > 0, $sformatf("no leaf of kind %0d", kind));
    end
    foreach (count_size[level]) begin
      check(count_size[level] > 0, $sformatf("no leaf of %0d bits", 1 << level));
    end
    check(count_whole_leaf > 0, "whole-code leaf");
    for (int log2n = LOG2_N_MIN; log2n <= LOG2_N_MAX; log2n++) begin
      check(builds_per_length[log2n] > 0, $sformatf("no code with N = %0d", 1 << log2n));
    end

    for (int log2n = LOG2_N_MIN; log2n <= LOG2_N_MAX; log2n++) begin
      if (builds_per_length[log2n] > 0) begin
        $display("N %4d: %3d builds, first leaf %0d..%0d, last leaf %0d..%0d, done <= %0d",
                 1 << log2n, builds_per_length[log2n], first_leaf_min[log2n], first_leaf_max[log2n],
                 last_leaf_min[log2n], last_leaf_max[log2n], done_max[log2n]);
      end
    end
    $display("checks %0d, model cases %0d, py3gpp sets %0d, overlapped reads %0d", checks,
             count_model, count_file_set, count_overlap_reads);
    $display(
        "leaves by kind: %0d Rate-0, %0d Rate-1, %0d repetition, %0d SPC, %0d information, %0d parity-check",
        count_kind[LEAF_RATE0], count_kind[LEAF_RATE1], count_kind[LEAF_REP], count_kind[LEAF_SPC],
        count_kind[LEAF_INFO], count_kind[LEAF_PC]);
    $display("codecon: %0d passed, %0d failed", cases_passed, cases_failed);
    if (errors != 0 || cases_failed != 0 || cases_passed == 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
