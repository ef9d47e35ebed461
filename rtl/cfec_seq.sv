// Decoder sequencer walking the leaf schedule and issuing array, combine and leaf operations.
module cfec_seq
  import cfec_pkg::*;
#(
    parameter bit TAIL = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // START AND DONE
    input  logic              i_start_valid,
    output logic              o_start_ready,
    input  dec_start_t        i_start,
    output logic              o_done_valid,
    output logic       [15:0] o_done_cycles,

    // STOP
    input  logic i_stop,         // held until o_stop_ack and lowered in the cycle after it
    output logic o_stop_ack,
    output logic o_stop_aborted,

    // CODE CONTEXT
    output logic  [      CTX_W-1:0] o_leaf_slot,
    output logic  [LEAF_ADDR_W-1:0] o_leaf_addr,
    input  leaf_t                   i_leaf,
    input  logic  [        IDX_W:0] i_leaf_count[DEC_CTX],
    input  logic                    i_sched_done[DEC_CTX],

    // CHANNEL BUFFER
    output logic [HALF_W-1:0] o_ch_rd_half,
    output logic [       4:0] o_ch_rd_grp [2],

    // DECODE SETTINGS
    output logic                 o_init,
    output logic [   LOG2_W-1:0] o_log2n,
    output logic [DM_SLOT_W-1:0] o_dm_slot,

    // ISSUE
    output logic              o_issue_valid,
    output logic [LOG2_W-1:0] o_issue_stage,
    output logic [       3:0] o_issue_row,
    output logic              o_issue_src_macro,

    // EXECUTE
    output logic                    o_exec_step,
    output logic                    o_exec_g,
    output logic                    o_exec_combine,
    output logic                    o_exec_leaf,
    output logic                    o_exec_load,
    output logic       [LOG2_W-1:0] o_exec_stage,
    output logic       [       3:0] o_exec_row,
    output logic                    o_exec_src_ch,
    output logic                    o_exec_narrow,
    output logic                    o_exec_dst_macro,
    output logic                    o_exec_final,
    output leaf_type_e              o_exec_leaf_kind,
    output logic       [ IDX_W-1:0] o_exec_leaf_first,
    output logic       [LOG2_W-1:0] o_exec_leaf_log2size,
    output logic                    o_exec_leaf_to_slot,
    output logic                    o_exec_leaf_last,
    output logic                    o_exec_leaf_tail,
    output logic                    o_exec_leaf_capped,
    output logic       [SLOT_W-1:0] o_exec_leaf_forks,

    // SURVIVOR UPDATE
    input logic i_upd_valid,
    input logic i_upd_last,

    // END CAPTURE
    output logic                 o_end_valid,
    output logic [DM_SLOT_W-1:0] o_end_dm_slot,
    output logic [         15:0] o_end_cycles
);

  localparam int unsigned STAGE_W = LOG2_W;
  localparam int unsigned ROW_W = 4;
  localparam logic [STAGE_W-1:0] MACRO_STAGE = STAGE_W'(7);  // first stage held in macros
  localparam logic [STAGE_W-1:0] WIDE_STAGE = STAGE_W'(6);  // 32 f/g results per row

  typedef enum logic [3:0] {
    ST_IDLE    = 4'd0,
    ST_FETCH   = 4'd1,
    ST_COMBINE = 4'd2,
    ST_STEP    = 4'd3,
    ST_LOAD    = 4'd4,
    ST_LEAF    = 4'd5,
    ST_DRAIN   = 4'd6,
    ST_SETTLE  = 4'd7,
    ST_END     = 4'd8,
    ST_DONE    = 4'd9,
    ST_ABORT   = 4'd10
  } state_e;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  state_e                     state_r;
  state_e                     state_nxt;
  logic       [    CTX_W-1:0] ctx_r;
  logic       [   HALF_W-1:0] half_r;
  logic       [DM_SLOT_W-1:0] dm_slot_r;
  logic       [  STAGE_W-1:0] log2n_r;

  logic       [      IDX_W:0] fetch_addr_r;
  logic                       fetch_pending_r;
  logic                       fetch_done_r;
  logic                       buf_valid_r;
  leaf_t                      buf_leaf_r;
  logic       [  STAGE_W-1:0] buf_ctz_r;
  logic                       buf_last_r;

  leaf_type_e                 cur_kind_r;
  logic       [    IDX_W-1:0] cur_first_r;
  logic       [  STAGE_W-1:0] cur_size_r;
  logic                       cur_last_r;
  logic                       cur_to_slot_r;
  logic                       cur_tail_r;
  logic                       cur_capped_r;
  logic       [   SLOT_W-1:0] cur_forks_r;

  logic       [  STAGE_W-1:0] stage_r;
  logic       [  STAGE_W-1:0] stage_nxt;
  logic                       g_r;
  logic                       g_nxt;
  logic       [    ROW_W-1:0] row_r;
  logic       [    ROW_W-1:0] row_nxt;
  logic       [  STAGE_W-1:0] comb_top_r;
  logic       [  STAGE_W-1:0] comb_top_nxt;
  logic       [          2:0] gap_r;
  logic       [          2:0] gap_nxt;
  logic       [          1:0] wr_pipe_r;
  logic                       upd_wait_r;
  logic                       counting_r;
  logic       [         15:0] cycles_r;
  logic                       stop_r;
  logic                       aborted_r;
  logic                       take_stop;
  logic                       abort_end;
  logic                       idle_r;  // state_r is ST_IDLE

  // ---------------------------------------------------------------------------
  // STEP GEOMETRY
  // ---------------------------------------------------------------------------
  logic                       src_ch;
  logic                       src_macro;
  logic                       dst_macro;
  logic       [    ROW_W-1:0] row_last;
  logic       [          4:0] row_count;

  always_comb begin
    src_ch    = (stage_r == log2n_r);
    src_macro = (stage_r >= MACRO_STAGE) && !src_ch;
    dst_macro = (stage_r > MACRO_STAGE);
    row_count = (stage_r > WIDE_STAGE) ? 5'(5'd1 << (stage_r - WIDE_STAGE)) : 5'd1;
    row_last  = ROW_W'(row_count - 5'd1);
  end

  // ---------------------------------------------------------------------------
  // LEAF FETCH
  // ---------------------------------------------------------------------------
  logic               accept;
  logic               fetch;
  logic               load_leaf;
  logic [STAGE_W-1:0] fetched_ctz;
  logic [    IDX_W:0] fetched_end;
  logic [    IDX_W:0] code_length;

  assign accept = o_start_ready && i_start_valid;
  assign code_length = (IDX_W + 1)'(1) << log2n_r;
  logic [IDX_W:0] leaf_count;
  logic           buf_left_child;

  always_comb begin
    leaf_count = '0;
    for (int ctx = 0; ctx < DEC_CTX; ctx++) begin
      if (ctx_r == CTX_W'(ctx)) begin
        leaf_count = i_leaf_count[ctx];
      end
    end

    buf_left_child = 1'b0;
    for (int bit_index = 0; bit_index < IDX_W; bit_index++) begin
      if (buf_leaf_r.log2size == STAGE_W'(bit_index)) begin
        buf_left_child = !buf_leaf_r.first[bit_index];
      end
    end
  end

  assign fetch = (state_r != ST_IDLE) && (state_r < ST_DRAIN) && !buf_valid_r &&
      !fetch_pending_r && !fetch_done_r && (leaf_count > fetch_addr_r);
  assign fetched_end = (IDX_W + 1)'(i_leaf.first) + ((IDX_W + 1)'(1) << i_leaf.log2size);

  always_comb begin
    fetched_ctz = STAGE_W'(IDX_W);
    for (int bit_index = IDX_W - 1; bit_index >= 0; bit_index--) begin
      if (i_leaf.first[bit_index]) begin
        fetched_ctz = STAGE_W'(bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_addr_r    <= '0;
      fetch_pending_r <= 1'b0;
      fetch_done_r    <= 1'b0;
      buf_valid_r     <= 1'b0;
      buf_leaf_r      <= '0;
      buf_ctz_r       <= '0;
      buf_last_r      <= 1'b0;
    end else if (accept || abort_end) begin
      fetch_addr_r    <= '0;
      fetch_pending_r <= 1'b0;
      fetch_done_r    <= 1'b0;
      buf_valid_r     <= 1'b0;
    end else begin
      fetch_pending_r <= fetch;

      if (fetch_pending_r) begin
        fetch_addr_r <= fetched_end;
        buf_valid_r  <= 1'b1;
        buf_leaf_r   <= i_leaf;
        buf_ctz_r    <= fetched_ctz;
        buf_last_r   <= (fetched_end == code_length);
        fetch_done_r <= (fetched_end == code_length);
      end else if (load_leaf) begin
        buf_valid_r <= 1'b0;
      end
    end
  end

  assign o_leaf_slot = ctx_r;
  assign o_leaf_addr = fetch_addr_r[LEAF_ADDR_W-1:0];

  // ---------------------------------------------------------------------------
  // ISSUE CONTROL
  // ---------------------------------------------------------------------------
  logic                 issue_step;
  logic                 issue_combine;
  logic                 issue_leaf;
  state_e               load_state;
  logic   [STAGE_W-1:0] load_stage;
  logic                 load_g;

  logic                 issue_load;
  logic                 hold_step;
  logic                 hold_combine;

  // Entry into the next leaf: F from the root, a combine chain, or G at the common ancestor.
  // A leaf that is the whole code takes the channel LLRs as they are.
  always_comb begin
    load_g = 1'b0;
    if ((buf_leaf_r.first == '0) && (buf_leaf_r.log2size == log2n_r)) begin
      load_state = ST_LOAD;
      load_stage = log2n_r;
    end else if (buf_leaf_r.first == '0) begin
      load_state = ST_STEP;
      load_stage = log2n_r;
    end else if (buf_ctz_r > cur_size_r) begin
      load_state = ST_COMBINE;
      load_stage = cur_size_r + 1'b1;
    end else begin
      load_state = ST_STEP;
      load_stage = buf_ctz_r + 1'b1;
      load_g     = 1'b1;
    end
  end

  always_comb begin
    state_nxt     = state_r;
    stage_nxt     = stage_r;
    g_nxt         = g_r;
    row_nxt       = row_r;
    comb_top_nxt  = comb_top_r;
    gap_nxt       = (gap_r != '0) ? gap_r - 1'b1 : '0;
    issue_step    = 1'b0;
    issue_combine = 1'b0;
    issue_leaf    = 1'b0;
    issue_load    = 1'b0;
    load_leaf     = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (accept) begin
          state_nxt = ST_FETCH;
          gap_nxt   = '0;
        end
      end

      ST_FETCH: begin
        load_leaf = buf_valid_r;
      end

      ST_COMBINE: begin
        if ((gap_r == '0) && !hold_combine) begin
          issue_combine = 1'b1;
          if (stage_r == comb_top_r) begin
            state_nxt = ST_STEP;
            stage_nxt = comb_top_r + 1'b1;
            g_nxt     = 1'b1;
            row_nxt   = '0;
          end else begin
            stage_nxt = stage_r + 1'b1;
          end
        end
      end

      ST_STEP: begin
        // A macro read waits while the row issued two cycles ago writes the macros.
        if ((gap_r == '0) && !hold_step && !(src_macro && wr_pipe_r[1])) begin
          issue_step = 1'b1;
          if (row_r == row_last) begin
            row_nxt = '0;
            if (stage_r - 1'b1 == cur_size_r) begin
              state_nxt = ST_LEAF;
            end else begin
              stage_nxt = stage_r - 1'b1;
              g_nxt     = 1'b0;
              gap_nxt   = dst_macro ? 3'd2 : 3'd1;
            end
          end else begin
            row_nxt = row_r + 1'b1;
          end
        end
      end

      ST_LOAD: begin
        issue_load = 1'b1;
        state_nxt  = ST_LEAF;
      end

      ST_LEAF: begin
        if (gap_r == '0) begin
          issue_leaf = 1'b1;
          if (cur_last_r) begin
            state_nxt = ST_DRAIN;
          end else if (buf_valid_r) begin
            load_leaf = 1'b1;
          end else begin
            state_nxt = ST_FETCH;
          end
        end
      end

      ST_DRAIN: begin
        if (i_upd_valid) begin
          state_nxt = ST_SETTLE;
        end
      end

      // last decision row written and metrics settled before the capture
      ST_SETTLE: begin
        state_nxt = ST_END;
      end

      ST_END: begin
        state_nxt = ST_DONE;
      end

      ST_DONE: begin
        state_nxt = ST_IDLE;
      end

      // the leaf in flight updates, the last step writes its row, then the core is idle
      ST_ABORT: begin
        if (!upd_wait_r) begin
          state_nxt = ST_IDLE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (load_leaf) begin
      state_nxt    = load_state;
      stage_nxt    = load_stage;
      g_nxt        = load_g;
      row_nxt      = '0;
      comb_top_nxt = buf_ctz_r;
    end

    if (take_stop) begin
      state_nxt     = ST_ABORT;
      issue_step    = 1'b0;
      issue_combine = 1'b0;
      issue_leaf    = 1'b0;
      issue_load    = 1'b0;
      load_leaf     = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // STOP
  // ---------------------------------------------------------------------------
  // A running decode stops before its next issue and waits for the leaf in flight, so every
  // stop lands between two leaves or two steps. A channel leaf follows its load at once, and
  // the last leaf runs to the end capture. The next start initializes every path state.
  assign take_stop = stop_r && !o_exec_load &&
      ((state_r == ST_FETCH) || (state_r == ST_COMBINE) || (state_r == ST_STEP) ||
       (state_r == ST_LOAD) || (state_r == ST_LEAF));
  assign abort_end = (state_r == ST_ABORT) && !upd_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r    <= 1'b0;
      aborted_r <= 1'b0;
    end else begin
      stop_r <= i_stop && !o_stop_ack;
      if (take_stop) begin
        aborted_r <= 1'b1;
      end else if (o_stop_ack) begin
        aborted_r <= 1'b0;
      end
    end
  end

  assign o_stop_ack     = stop_r && (state_r == ST_IDLE);
  assign o_stop_aborted = aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      idle_r     <= 1'b1;
      stage_r    <= '0;
      g_r        <= 1'b0;
      row_r      <= '0;
      comb_top_r <= '0;
      gap_r      <= '0;
      wr_pipe_r  <= '0;
      upd_wait_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      idle_r     <= (state_nxt == ST_IDLE);
      stage_r    <= stage_nxt;
      g_r        <= g_nxt;
      row_r      <= row_nxt;
      comb_top_r <= comb_top_nxt;
      gap_r      <= gap_nxt;
      wr_pipe_r  <= {wr_pipe_r[0], issue_step && dst_macro};
      if (issue_leaf) begin
        upd_wait_r <= 1'b1;
      end else if (i_upd_valid) begin
        upd_wait_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEAF UPDATE WAIT
  // ---------------------------------------------------------------------------
  // The step after a leaf goes out in the cycle of its update, except a macro read, which waits
  // one more cycle because the LLR memory moves its reference counts in the update cycle.
  assign hold_combine = upd_wait_r && !i_upd_valid;
  assign hold_step    = upd_wait_r && !(i_upd_valid && !src_macro);

  // ---------------------------------------------------------------------------
  // DECODE SETTINGS AND CURRENT LEAF
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r         <= '0;
      half_r        <= '0;
      dm_slot_r     <= '0;
      log2n_r       <= STAGE_W'(LOG2_N_MIN);
      cur_kind_r    <= LEAF_RATE0;
      cur_first_r   <= '0;
      cur_size_r    <= '0;
      cur_last_r    <= 1'b0;
      cur_to_slot_r <= 1'b0;
      cur_tail_r    <= 1'b0;
      cur_capped_r  <= 1'b0;
      cur_forks_r   <= '0;
    end else begin
      if (accept) begin
        ctx_r     <= i_start.ctx;
        half_r    <= i_start.half;
        dm_slot_r <= i_start.dm_slot;
        log2n_r   <= i_start.log2n;
      end

      if (load_leaf) begin
        cur_kind_r    <= buf_leaf_r.kind;
        cur_first_r   <= buf_leaf_r.first;
        cur_size_r    <= buf_leaf_r.log2size;
        cur_last_r    <= buf_last_r;
        cur_to_slot_r <= buf_left_child && !buf_last_r;
        cur_tail_r    <= TAIL && buf_leaf_r.tail;
        cur_capped_r  <= TAIL && buf_leaf_r.capped;
        cur_forks_r   <= buf_leaf_r.forks;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DECODE CYCLES
  // ---------------------------------------------------------------------------
  logic first_issue;

  assign first_issue = (issue_step || issue_load) && !counting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r <= 1'b0;
      cycles_r   <= '0;
    end else if (accept || abort_end) begin
      counting_r <= 1'b0;
      cycles_r   <= '0;
    end else begin
      if (first_issue) begin
        counting_r <= 1'b1;
      end else if (i_upd_valid && i_upd_last) begin
        counting_r <= 1'b0;
      end

      if ((first_issue || counting_r) && (cycles_r != 16'hFFFF)) begin
        cycles_r <= cycles_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // The start and stop ports meet in one gate, because the start fans out to every path state.
  assign o_start_ready     = i_rst_n && idle_r && !i_stop;
  assign o_init            = accept;
  assign o_log2n           = log2n_r;
  assign o_dm_slot         = dm_slot_r;
  assign o_ch_rd_half      = half_r;
  assign o_ch_rd_grp[0]    = 5'(row_r);
  assign o_ch_rd_grp[1]    = 5'(row_r) + 5'(row_count);
  assign o_issue_valid     = issue_step;
  assign o_issue_stage     = stage_r;
  assign o_issue_row       = row_r;
  assign o_issue_src_macro = src_macro;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_exec_step    <= 1'b0;
      o_exec_combine <= 1'b0;
      o_exec_leaf    <= 1'b0;
      o_exec_load    <= 1'b0;
    end else begin
      o_exec_step    <= issue_step;
      o_exec_combine <= issue_combine;
      o_exec_leaf    <= issue_leaf;
      o_exec_load    <= issue_load;
    end
  end

  always_ff @(posedge i_clk) begin
    o_exec_g             <= g_r;
    o_exec_stage         <= stage_r;
    o_exec_row           <= row_r;
    o_exec_src_ch        <= src_ch;
    o_exec_narrow        <= src_ch && (log2n_r == STAGE_W'(LOG2_N_MIN));
    o_exec_dst_macro     <= dst_macro;
    o_exec_final         <= (stage_r == comb_top_r);
    o_exec_leaf_kind     <= cur_kind_r;
    o_exec_leaf_first    <= cur_first_r;
    o_exec_leaf_log2size <= cur_size_r;
    o_exec_leaf_to_slot  <= cur_to_slot_r;
    o_exec_leaf_last     <= cur_last_r;
    o_exec_leaf_tail     <= cur_tail_r;
    o_exec_leaf_capped   <= cur_capped_r;
    o_exec_leaf_forks    <= cur_forks_r;
  end

  assign o_end_valid   = (state_r == ST_END);
  assign o_end_dm_slot = dm_slot_r;
  assign o_end_cycles  = cycles_r;
  assign o_done_valid  = (state_r == ST_DONE);
  assign o_done_cycles = cycles_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // a start held back by a stop may be replaced after the acknowledge
  start_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_start_valid && !o_start_ready && !o_stop_ack) |=> i_start_valid && $stable(
      i_start
  ));

  start_size_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      accept |-> (i_start.log2n >= STAGE_W'(LOG2_N_MIN)) && (i_start.log2n <= STAGE_W'(LOG2_N_MAX)));

  idle_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (state_r == ST_IDLE) |-> !buf_valid_r && !fetch_pending_r);

  tail_built_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      buf_valid_r && !TAIL |-> !buf_leaf_r.tail && !buf_leaf_r.capped);

  // a capped leaf is a list leaf with a cap that cuts
  capped_list_leaf_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      buf_valid_r && buf_leaf_r.capped |-> !buf_leaf_r.tail && (buf_leaf_r.forks != '0));

  leaf_kind_size_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      buf_valid_r |-> ((buf_leaf_r.log2size == '0) ?
      (buf_leaf_r.kind inside {LEAF_RATE0, LEAF_INFO, LEAF_PC}) :
      (buf_leaf_r.kind inside {LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC})));

  // aligned and at most 64 bits, so inside one bitmap row
  leaf_in_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      buf_valid_r |-> (buf_leaf_r.log2size <= STAGE_W'(MAX_FAST_LOG2)) &&
      ((buf_leaf_r.first & ((IDX_W'(1) << buf_leaf_r.log2size) - 1'b1)) == '0));

  leaf_in_code_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      fetch_pending_r |-> (fetched_end <= code_length));

  // only codes of at most 64 bits are a single leaf
  whole_code_leaf_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      buf_valid_r && (buf_leaf_r.log2size == log2n_r) |->
      (buf_leaf_r.first == '0) && (log2n_r <= STAGE_W'(MAX_FAST_LOG2)));

  load_then_leaf_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) issue_load |=> issue_leaf);

  // one update per leaf, and nothing reaches the array before it
  update_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_upd_valid |-> upd_wait_r);

  no_issue_before_update_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      upd_wait_r && !i_upd_valid |-> !issue_step && !issue_combine && !issue_leaf && !issue_load);

  last_update_last_leaf_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_upd_valid |-> (i_upd_last == (state_r == ST_DRAIN)));

  // the schedule never ends before the leaf that closes the codeword
  schedule_complete_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (state_r == ST_FETCH) && !buf_valid_r && !fetch_pending_r && !fetch_done_r &&
      i_sched_done[ctx_r] |-> (i_leaf_count[ctx_r] > fetch_addr_r));

  leaf_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      load_leaf && (buf_leaf_r.first != '0) |->
      (buf_leaf_r.first == cur_first_r + (IDX_W'(1) << cur_size_r)));

  macro_port_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (issue_step && src_macro) |-> !wr_pipe_r[1]);

  one_issue_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) $onehot0(
      {issue_step, issue_combine, issue_leaf, issue_load}
  ));

  end_then_done_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_end_valid |=> o_done_valid);

  done_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_done_valid |=> !o_done_valid);

  // Stop bound
  // From the cycle that raises i_stop to o_stop_ack are at most STOP_BOUND cycles.
  localparam int unsigned STOP_BOUND = 64;

  logic [7:0] stop_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_stop || o_stop_ack) begin
      stop_age_r <= '0;
    end else if (stop_age_r != '1) begin
      stop_age_r <= stop_age_r + 1'b1;
    end
  end

  stop_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_stop |-> (stop_age_r <= 8'(STOP_BOUND)));

  stop_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) $rose(
      i_stop
  ) && (state_r == ST_IDLE) |=> o_stop_ack);

  idle_flag_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) idle_r == (state_r == ST_IDLE));

  stop_ack_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_stop_ack |=> !o_stop_ack);

  // an abandoned decode gives no end capture
  abort_no_end_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (state_r == ST_ABORT) |-> !o_end_valid && !o_done_valid && !accept);

  abort_quiet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (state_r == ST_ABORT) |-> !issue_step && !issue_combine && !issue_leaf && !issue_load && !fetch);

  aborted_with_ack_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_stop_aborted |-> stop_r);
`endif

endmodule
