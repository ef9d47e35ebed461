// Code construction into the decoder and encoder code contexts.
module cfec_codecon
  import cfec_pkg::*;
  import cfec_codecon_pkg::*;
#(
    parameter int unsigned L       = L_MAX,
    parameter bit          ENCODER = 1'b1,
    parameter bit          TAIL    = 1'b1
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_build_valid,
    output logic                                      o_build_ready,
    // Tail fields are unused when TAIL is 0.
    // verilator lint_off UNUSEDSIGNAL
    input  build_cmd_t                                i_build,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      o_build_done_valid,
    output logic       [         CTX_W-1:0]           o_build_done_slot,
    output code_t                                     o_ctx_code         [DEC_CTX],
    output logic       [  LEAF_COUNT_W-1:0]           o_leaf_count       [DEC_CTX],
    output logic                                      o_sched_done       [DEC_CTX],
    input  logic       [         CTX_W-1:0]           i_leaf_slot,
    input  logic       [   LEAF_ADDR_W-1:0]           i_leaf_addr,
    output leaf_t                                     o_leaf,
    input  logic       [         CTX_W-1:0]           i_map_slot,
    input  logic       [    ROW_ADDR_W-1:0]           i_map_row,
    output logic       [         ROW_W-1:0]           o_info_row,
    output logic       [         ROW_W-1:0]           o_pc_row,
    // Encoder build and context reads
    input  logic                                      i_enc_build_valid,
    output logic                                      o_enc_build_ready,
    input  code_t                                     i_enc_build_code,
    output logic                                      o_enc_build_done,
    // The read request is left unread in a build without the encoder.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                      i_enc_ctx_req_valid,
    output logic                                      o_enc_ctx_req_ready,
    input  logic                                      i_enc_ctx_req_il,
    input  logic       [ENC_CTX_ADDR_W-1:0]           i_enc_ctx_req_addr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      o_enc_ctx_rsp_valid,
    output logic       [         ROW_W-1:0]           o_enc_ctx_info_row,
    output logic       [         ROW_W-1:0]           o_enc_ctx_pc_row,
    output logic       [  ENC_IL_LANES-1:0][IL_W-1:0] o_enc_ctx_il
);

  localparam logic [CTX_W-1:0] ENC_SLOT = CTX_W'(DEC_CTX);

  // ---------------------------------------------------------------------------
  // BUILD CONTROL
  // ---------------------------------------------------------------------------
  build_state_e state_r;
  build_state_e state_nxt;
  logic ready_r;
  logic done_r;
  logic [CTX_W-1:0] slot_r;
  logic enc_build_r;  // the build in progress is the encoder's
  logic walk_done_r;
  logic accept;
  logic finish;
  logic pattern_busy;

  logic frozen_done;
  exclusion_t exclusion;
  logic [RANK_W-1:0] threshold;
  pc_set_t pc_set;

  logic row_valid;
  logic [ROW_ADDR_W-1:0] row;
  logic [ROW_W-1:0] info_row;
  logic [LEAF_COUNT_W-1:0] row_leaf_count;
  logic row_last;

  // ---------------------------------------------------------------------------
  // BUILD ARBITER
  // ---------------------------------------------------------------------------
  // The decoder and the encoder take the construction steps in turn when both wait.
  logic enc_turn_r;
  logic grant_enc;
  // Tail fields are unused when TAIL is 0.
  // verilator lint_off UNUSEDSIGNAL
  build_cmd_t start;
  // verilator lint_on UNUSEDSIGNAL

  assign grant_enc = ENCODER && i_enc_build_valid && (!i_build_valid || enc_turn_r);

  always_comb begin
    start = i_build;
    if (grant_enc) begin
      start = '0;
      start.slot = ENC_SLOT;
      start.code = i_enc_build_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_turn_r <= 1'b0;
    end else if (accept) begin
      enc_turn_r <= !grant_enc;
    end
  end

  assign accept = ready_r && i_rst_n && (i_build_valid || grant_enc);
  assign finish = (state_r == CC_BUILD) && walk_done_r && !pattern_busy;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      CC_IDLE: begin
        if (accept) begin
          state_nxt = CC_BUILD;
        end
      end

      CC_BUILD: begin
        if (finish) begin
          state_nxt = CC_IDLE;
        end
      end

      default: begin
        state_nxt = CC_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CC_IDLE;
      ready_r <= 1'b0;
      done_r <= 1'b0;
      walk_done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      ready_r <= (state_nxt == CC_IDLE);
      done_r <= finish;
      walk_done_r <= !accept && !finish && (walk_done_r || (row_valid && row_last));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      enc_build_r <= 1'b0;
    end else if (accept) begin
      slot_r <= start.slot;
      enc_build_r <= grant_enc;
    end
  end

  // Handshakes stay low through reset, the first cycle included.
  assign o_build_ready = ready_r && i_rst_n && !grant_enc;
  assign o_build_done_valid = done_r && i_rst_n && !enc_build_r;
  assign o_build_done_slot = slot_r;
  assign o_enc_build_ready = ready_r && i_rst_n && grant_enc;
  assign o_enc_build_done = done_r && i_rst_n && enc_build_r;

  // ---------------------------------------------------------------------------
  // CONSTRUCTION STEPS
  // ---------------------------------------------------------------------------
  cfec_codecon_frozen u_frozen (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (accept),
      .i_code     (start.code),
      .o_done     (frozen_done),
      .o_exclusion(exclusion),
      .o_threshold(threshold),
      .o_pc       (pc_set)
  );

  cfec_codecon_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (frozen_done),
      .i_exclusion (exclusion),
      .i_threshold (threshold),
      .i_pc        (pc_set),
      .o_row_valid (row_valid),
      .o_row       (row),
      .o_info_row  (info_row),
      .o_leaf_count(row_leaf_count),
      .o_last      (row_last)
  );

  // ---------------------------------------------------------------------------
  // CONTEXT STATE
  // ---------------------------------------------------------------------------
  code_t [DEC_CTX-1:0] code_r;
  logic [DEC_CTX-1:0][LEAF_COUNT_W-1:0] leaf_count_r;
  logic [DEC_CTX-1:0] sched_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < DEC_CTX; slot++) begin
        code_r[slot] <= '0;
        leaf_count_r[slot] <= '0;
        sched_done_r[slot] <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < DEC_CTX; slot++) begin
        if (accept && (start.slot == CTX_W'(slot))) begin
          code_r[slot] <= start.code;
          leaf_count_r[slot] <= '0;
          sched_done_r[slot] <= 1'b0;
        end else if (row_valid && (slot_r == CTX_W'(slot))) begin
          leaf_count_r[slot] <= row_leaf_count;
          sched_done_r[slot] <= row_last;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEC_CTX; slot++) begin
      o_ctx_code[slot]   = code_r[slot];
      o_leaf_count[slot] = leaf_count_r[slot];
      o_sched_done[slot] = sched_done_r[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // CONTEXT STORAGE
  // ---------------------------------------------------------------------------
  // Each array stays under the macro threshold, so it is kept in flops.
  logic [ROW_W-1:0] info_r[DEC_CTX][ROWS];
  pc_set_t pc_r[DEC_CTX];

  always_ff @(posedge i_clk) begin
    if (row_valid && !enc_build_r) begin
      info_r[slot_r][row] <= info_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frozen_done && !enc_build_r) begin
      pc_r[slot_r] <= pc_set;
    end
  end

  // ---------------------------------------------------------------------------
  // ENCODER CONTEXT
  // ---------------------------------------------------------------------------
  if (ENCODER) begin : g_encoder
    cfec_codecon_enc u_enc (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (accept && grant_enc),
        .i_link        (i_enc_build_code.link),
        .i_k           (i_enc_build_code.k),
        .i_row_valid   (row_valid && enc_build_r),
        .i_row         (row),
        .i_info_row    (info_row),
        .i_pc_valid    (frozen_done && enc_build_r),
        .i_pc          (pc_set),
        .o_pattern_busy(pattern_busy),
        .i_req_valid   (i_enc_ctx_req_valid),
        .o_req_ready   (o_enc_ctx_req_ready),
        .i_req_il      (i_enc_ctx_req_il),
        .i_req_addr    (i_enc_ctx_req_addr),
        .o_rsp_valid   (o_enc_ctx_rsp_valid),
        .o_info_row    (o_enc_ctx_info_row),
        .o_pc_row      (o_enc_ctx_pc_row),
        .o_il          (o_enc_ctx_il)
    );
  end else begin : g_no_encoder
    assign pattern_busy = 1'b0;
    assign o_enc_ctx_req_ready = 1'b0;
    assign o_enc_ctx_rsp_valid = 1'b0;
    assign o_enc_ctx_info_row = '0;
    assign o_enc_ctx_pc_row = '0;
    assign o_enc_ctx_il = '0;
  end

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  // The leaf that starts at an index is the largest aligned node of the row that holds it whose
  // bits form a pattern, found from per-node pattern flags built up the row as a tree.
  function automatic leaf_t decode_leaf(
      input logic [ROW_W-1:0] info_bits, input logic [ROW_W-1:0] pc_bits,
      input logic [IDX_W-1:0] first, input logic [LOG2_W-1:0] log2n);
    logic [MAX_FAST_LOG2:0][ROW_W-1:0] rate0;
    logic [MAX_FAST_LOG2:0][ROW_W-1:0] rate1;
    logic [MAX_FAST_LOG2:0][ROW_W-1:0] repetition;
    logic [MAX_FAST_LOG2:0][ROW_W-1:0] spc;
    logic [BIT_ADDR_W-1:0] offset;
    logic [ROW_W-1:0] frozen_bits;
    leaf_t result;

    frozen_bits = ~info_bits & ~pc_bits;
    rate0 = '0;
    rate1 = '0;
    repetition = '0;
    spc = '0;
    rate0[0] = frozen_bits;
    rate1[0] = info_bits;
    repetition[0] = info_bits;
    spc[0] = frozen_bits;
    for (int level = 1; level <= MAX_FAST_LOG2; level++) begin
      for (int node = 0; node < (ROW_W >> level); node++) begin
        rate0[level][node] = rate0[level-1][2*node] && rate0[level-1][2*node+1];
        rate1[level][node] = rate1[level-1][2*node] && rate1[level-1][2*node+1];
        repetition[level][node] = rate0[level-1][2*node] && repetition[level-1][2*node+1];
        spc[level][node] = spc[level-1][2*node] && rate1[level-1][2*node+1];
      end
    end

    // Single bit unless a larger node matches
    offset = first[BIT_ADDR_W-1:0];
    result = '0;
    result.first = first;
    if (pc_bits[offset]) begin
      result.kind = LEAF_PC;
    end else if (info_bits[offset]) begin
      result.kind = LEAF_INFO;
    end else begin
      result.kind = LEAF_RATE0;
    end

    // Larger sizes override smaller ones, tested in pattern order within a size.
    for (int level = 1; level <= MAX_FAST_LOG2; level++) begin
      logic [BIT_ADDR_W-1:0] node;
      logic aligned;
      node = offset >> level;
      aligned = ((offset & BIT_ADDR_W'((1 << level) - 1)) == '0) && (LOG2_W'(level) <= log2n);
      if (aligned) begin
        if (rate0[level][node]) begin
          result.kind = LEAF_RATE0;
          result.log2size = LOG2_W'(level);
        end else if (rate1[level][node]) begin
          result.kind = LEAF_RATE1;
          result.log2size = LOG2_W'(level);
        end else if (repetition[level][node]) begin
          result.kind = LEAF_REP;
          result.log2size = LOG2_W'(level);
        end else if (spc[level][node]) begin
          result.kind = LEAF_SPC;
          result.log2size = LOG2_W'(level);
        end
      end
    end
    return result;
  endfunction

  logic [ROW_W-1:0] leaf_row;
  pc_set_t leaf_pc;
  logic [LOG2_W-1:0] leaf_log2n;

  // Slots are picked by compare so that slot 3 reads slot 0, never an undefined entry.
  always_comb begin
    leaf_row   = info_r[0][i_leaf_addr[IDX_W-1:BIT_ADDR_W]];
    leaf_pc    = pc_r[0];
    leaf_log2n = code_r[0].log2n;
    for (int slot = 1; slot < DEC_CTX; slot++) begin
      if (i_leaf_slot == CTX_W'(slot)) begin
        leaf_row   = info_r[slot][i_leaf_addr[IDX_W-1:BIT_ADDR_W]];
        leaf_pc    = pc_r[slot];
        leaf_log2n = code_r[slot].log2n;
      end
    end
  end

  leaf_t             leaf_pattern;
  logic              leaf_tail;
  logic              leaf_capped;
  logic [SLOT_W-1:0] leaf_forks;

  assign leaf_pattern = decode_leaf(leaf_row,
                                    pc_row_bits(leaf_pc, i_leaf_addr[IDX_W-1:BIT_ADDR_W]),
                                    i_leaf_addr, leaf_log2n);

  always_ff @(posedge i_clk) begin
    o_leaf        <= leaf_pattern;
    o_leaf.tail   <= leaf_tail;
    o_leaf.capped <= leaf_capped;
    o_leaf.forks  <= leaf_forks;
  end

  // ---------------------------------------------------------------------------
  // TAIL MARKING
  // ---------------------------------------------------------------------------
  // A leaf is in tail mode when it starts at N - T or later and holds no index of S, and a leaf
  // there that holds one is capped when FORKS can cut its fork steps. The entry is kept from
  // construction start, with N - T and the cap already formed, so a later table write has no
  // effect.
  if (TAIL) begin : g_tail
    logic [DEC_CTX-1:0]                              tail_en_r;
    logic [DEC_CTX-1:0][IDX_W:0]                     boundary_r;
    logic [DEC_CTX-1:0][SLOT_W-1:0]                  cap_r;  // FORKS, or 0 when it cuts nothing
    logic [DEC_CTX-1:0][TAIL_S_MAX-1:0]              s_valid_r;
    logic [DEC_CTX-1:0][TAIL_S_MAX-1:0][IDX_W-1:0]   s_r;
    logic [IDX_W:0]                                  code_length;
    logic                                            cap_cuts;
    logic                                            read_en;
    logic [IDX_W:0]                                  read_boundary;
    logic [SLOT_W-1:0]                               read_cap;
    logic [TAIL_S_MAX-1:0]                           read_s_valid;
    logic [TAIL_S_MAX-1:0][IDX_W-1:0]                read_s;
    logic [TAIL_S_MAX-1:0][MAX_FAST_LOG2:0]          s_same;  // S entry in the node of 2^level bits
    logic                                            holds_s;
    logic                                            in_region;

    assign code_length = (IDX_W + 1)'(1) << start.code.log2n;

    // No leaf takes more than L - 1 fork steps.
    assign cap_cuts = start.tail_en && (start.tail.forks != '0) &&
        (32'(start.tail.forks) < L - 1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tail_en_r  <= '0;
        boundary_r <= '0;
        cap_r      <= '0;
        s_valid_r  <= '0;
        s_r        <= '0;
      end else begin
        for (int slot = 0; slot < DEC_CTX; slot++) begin
          if (accept && (start.slot == CTX_W'(slot))) begin
            tail_en_r[slot]  <= start.tail_en;
            boundary_r[slot] <= (start.tail.t >= code_length) ? '0 : code_length - start.tail.t;
            cap_r[slot]      <= cap_cuts ? SLOT_W'(start.tail.forks) : '0;
            s_valid_r[slot]  <= start.tail.s_valid;
            s_r[slot]        <= start.tail.s;
          end
        end
      end
    end

    always_comb begin
      read_en       = tail_en_r[0];
      read_boundary = boundary_r[0];
      read_cap      = cap_r[0];
      read_s_valid  = s_valid_r[0];
      read_s        = s_r[0];
      for (int slot = 1; slot < DEC_CTX; slot++) begin
        if (i_leaf_slot == CTX_W'(slot)) begin
          read_en       = tail_en_r[slot];
          read_boundary = boundary_r[slot];
          read_cap      = cap_r[slot];
          read_s_valid  = s_valid_r[slot];
          read_s        = s_r[slot];
        end
      end
    end

    // The S compares run beside the pattern tree, and the leaf size only picks one at the end.
    always_comb begin
      for (int entry = 0; entry < TAIL_S_MAX; entry++) begin
        for (int level = 0; level <= MAX_FAST_LOG2; level++) begin
          s_same[entry][level] = read_s_valid[entry] &&
              ((read_s[entry] >> level) == (i_leaf_addr >> level));
        end
      end
      holds_s = 1'b0;
      for (int entry = 0; entry < TAIL_S_MAX; entry++) begin
        for (int level = 0; level <= MAX_FAST_LOG2; level++) begin
          if (leaf_pattern.log2size == LOG2_W'(level)) begin
            holds_s = holds_s || s_same[entry][level];
          end
        end
      end
    end

    assign in_region   = read_en && ({1'b0, i_leaf_addr} >= read_boundary);
    assign leaf_tail   = in_region && !holds_s;
    assign leaf_capped = in_region && holds_s && (read_cap != '0);
    assign leaf_forks  = leaf_capped ? read_cap : '0;
  end else begin : g_no_tail
    assign leaf_tail   = 1'b0;
    assign leaf_capped = 1'b0;
    assign leaf_forks  = '0;
  end

  // Maps
  logic [ROW_W-1:0] map_info;
  pc_set_t map_pc;

  always_comb begin
    map_info = info_r[0][i_map_row];
    map_pc   = pc_r[0];
    for (int slot = 1; slot < DEC_CTX; slot++) begin
      if (i_map_slot == CTX_W'(slot)) begin
        map_info = info_r[slot][i_map_row];
        map_pc   = pc_r[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_info_row <= map_info;
    o_pc_row   <= pc_row_bits(map_pc, i_map_row);
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  function automatic int info_ones(input logic [CTX_W-1:0] slot, input logic [LOG2_W-1:0] log2n);
    int ones;
    ones = 0;
    for (int row_index = 0; row_index < ROWS; row_index++) begin
      if ((row_index << BIT_ADDR_W) < (1 << log2n)) begin
        ones += $countones(info_r[slot][row_index]);
      end
    end
    return ones;
  endfunction

  function automatic logic pc_distinct(input pc_set_t pc_set_in);
    logic distinct;
    distinct = 1'b1;
    for (int first = 0; first < N_PC; first++) begin
      for (int second = first + 1; second < N_PC; second++) begin
        if (pc_set_in.valid[first] && pc_set_in.valid[second] &&
            (pc_set_in.index[first] == pc_set_in.index[second])) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  a_build_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_build_valid && !o_build_ready |=> i_build_valid && $stable(
      i_build
  ));

  a_build_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_build_valid |-> (i_build.slot < CTX_W'(DEC_CTX)) && i_build.code.valid);

  // A build without the encoder ignores the encoder port.
  a_enc_build_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n || !ENCODER)
      i_enc_build_valid && !o_enc_build_ready |=> i_enc_build_valid && $stable(
      i_enc_build_code
  ));

  a_enc_build_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n || !ENCODER)
      i_enc_build_valid |-> i_enc_build_code.valid);

  a_builds_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      accept && i_build_valid && i_enc_build_valid |-> (grant_enc == enc_turn_r));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) !(o_build_ready && o_enc_build_ready));

  a_build_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_build_done_valid |=> !o_build_done_valid);

  a_no_accept_while_building :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) (state_r == CC_BUILD) |-> !o_build_ready);

  a_info_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_build_done_valid |-> info_ones(
      slot_r, code_r[slot_r].log2n
  ) == int'(code_r[slot_r].k));

  a_pc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_build_done_valid |-> ($countones(
      pc_r[slot_r].valid
  ) == int'(code_r[slot_r].n_pc)) && pc_distinct(
      pc_r[slot_r]
  ));

  a_sched_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_build_done_valid |-> sched_done_r[slot_r] &&
      (leaf_count_r[slot_r] == (LEAF_COUNT_W'(1) << code_r[slot_r].log2n)));

  for (genvar slot = 0; slot < DEC_CTX; slot++) begin : g_slot_checks
    a_leaf_count_rises :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        !(accept && (start.slot == CTX_W'(slot))) |=>
        leaf_count_r[slot] >= $past(
        leaf_count_r[slot]
    ));

    a_done_means_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        sched_done_r[slot] |-> (leaf_count_r[slot] == (LEAF_COUNT_W'(1) << code_r[slot].log2n)));
  end
`endif

endmodule
