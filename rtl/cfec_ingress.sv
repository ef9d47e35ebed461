// LLR ingress and rate recovery into the channel buffer.
module cfec_ingress
  import cfec_pkg::*;
#(
    localparam int unsigned GRP_W = IDX_W - $clog2(CH_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load commands
    input  logic                    i_load_valid,
    output logic                    o_load_ready,
    input  load_cmd_t               i_load,
    output logic                    o_load_done_valid,
    output load_done_t              o_load_done,
    input  logic                    i_half_release_valid,
    input  logic       [HALF_W-1:0] i_half_release,

    // DMA read client
    output logic                  o_rd_req_valid,
    input  logic                  i_rd_req_ready,
    output logic [AXI_ADDR_W-1:0] o_rd_req_addr,
    output logic [ DMA_LEN_W-1:0] o_rd_req_bytes,
    input  logic                  i_rd_data_valid,
    output logic                  o_rd_data_ready,
    input  logic [AXI_DATA_W-1:0] i_rd_data,
    input  logic                  i_rd_data_last,
    input  logic                  i_rd_data_err,

    // LLR stream
    input  logic                    i_llr_tvalid,
    output logic                    o_llr_tready,
    input  logic [  AXI_DATA_W-1:0] i_llr_tdata,
    input  logic [STREAM_LANES-1:0] i_llr_tkeep,
    input  logic                    i_llr_tlast,
    input  logic [STREAM_TAG_W-1:0] i_llr_tid,
    input  logic [            31:0] i_stream_timeout,
    output logic                    o_stream_drop,

    // Channel buffer read port
    input  logic    [HALF_W-1:0] i_ch_rd_half,
    input  logic    [ GRP_W-1:0] i_ch_rd_grp [2],
    output ch_llr_t              o_ch_rd_llr [2][CH_BANKS]
);

  localparam int unsigned LANES = STREAM_LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BANK_W = $clog2(CH_BANKS);

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_WAIT,
    JOB_RUN
  } job_state_e;

  // ---------------------------------------------------------------------------
  // COMMAND
  // ---------------------------------------------------------------------------
  // Ready and valid outputs are also gated by the reset, so they drop in its first cycle
  job_state_e                 state_r;
  job_state_e                 state_nxt;
  load_cmd_t                  cmd_r;
  logic                       load_ready_r;
  logic                       accept;
  logic                       claim;
  logic                       finish;
  status_e                    finish_status;
  logic       [CH_HALVES-1:0] half_busy_r;
  logic       [CH_HALVES-1:0] half_loaded_r;
  logic                       request_r;
  logic                       read_error_r;
  logic                       from_stream;
  logic                       advance;
  logic                       split;  // the job's LLRs are shared by two code blocks
  logic                       first_block;
  logic                       last_block;
  logic                       abort_r;  // a stream job's first block failed
  status_e                    abort_status_r;
  logic                       cmd_abort_r;
  logic                       hollow;  // loads nothing into a half

  assign accept = i_load_valid && load_ready_r;
  assign o_load_ready = load_ready_r && i_rst_n;
  assign from_stream = cmd_r.job.src_stream;
  assign split = cmd_r.code.segmented && !cmd_r.drain_only;
  assign first_block = !cmd_r.block;
  assign last_block = !split || cmd_r.block;
  assign hollow = cmd_r.drain_only || cmd_abort_r;
  assign claim = (state_r == JOB_WAIT) && (hollow || !half_busy_r[cmd_r.half]);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      JOB_IDLE: if (accept) state_nxt = JOB_WAIT;
      JOB_WAIT: if (claim) state_nxt = JOB_RUN;
      JOB_RUN:  if (finish) state_nxt = JOB_IDLE;
      default:  state_nxt = JOB_IDLE;
    endcase
  end

  // The second block of a job reads on from the same request or frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= JOB_IDLE;
      cmd_r <= '0;
      load_ready_r <= 1'b0;
      request_r <= 1'b0;
      cmd_abort_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      load_ready_r <= (state_nxt == JOB_IDLE);
      if (accept) begin
        cmd_r <= i_load;
        request_r <= !i_load.job.src_stream && !i_load.drain_only && !i_load.block;
        cmd_abort_r <= i_load.block && abort_r;
      end else if (request_r && i_rd_req_ready) begin
        request_r <= 1'b0;
      end
    end
  end

  assign o_rd_req_valid = request_r && i_rst_n;
  assign o_rd_req_addr  = cmd_r.job.in_addr;
  assign o_rd_req_bytes = DMA_LEN_W'(cmd_r.job.e);

  // ---------------------------------------------------------------------------
  // BLOCK RANGE
  // ---------------------------------------------------------------------------
  // A block takes the LLRs from lo to hi of the job's stream. The second block starts where the
  // first ends, possibly inside a beat, and a trailing odd LLR falls outside both.
  logic    [     E_W-1:0] block_lo_r;
  logic    [     E_W-1:0] block_hi_r;
  logic    [       E_W:0] position;  // job LLRs before the head beat
  logic    [       E_W:0] memory_position_r;
  logic    [       E_W:0] stream_position;
  logic    [     E_W+1:0] lo_distance;
  logic    [     E_W+1:0] hi_distance;
  logic    [   LANES-1:0] range_mask;
  logic                   block_ends;  // the head beat holds the block's last LLR
  logic                   straddle;  // and also LLRs of the next block

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_lo_r <= '0;
      block_hi_r <= '0;
    end else if (accept) begin
      block_lo_r <= i_load.block ? i_load.code.e : '0;
      block_hi_r <= i_load.block ? (i_load.code.e << 1) : i_load.code.e;
    end
  end

  always_comb begin
    position = from_stream ? stream_position : memory_position_r;
    lo_distance = (E_W + 2)'(block_lo_r) - (E_W + 2)'(position);
    hi_distance = (E_W + 2)'(block_hi_r) - (E_W + 2)'(position);
    for (int lane = 0; lane < LANES; lane++) begin
      range_mask[lane] = ($signed(lo_distance) <= $signed((E_W + 2)'(lane))) &&
          ($signed(hi_distance) > $signed((E_W + 2)'(lane)));
    end
    block_ends = !last_block && ($signed(hi_distance) <= $signed((E_W + 2)'(LANES)));
    straddle = !last_block && ($signed(hi_distance) < $signed((E_W + 2)'(LANES)));
  end

  // A stream job whose first block fails ends its second block at once with the same status.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
      abort_status_r <= ST_OK;
    end else if (accept) begin
      abort_r <= 1'b0;
    end else if ((state_r == JOB_RUN) && finish && !last_block) begin
      abort_r <= from_stream && (finish_status != ST_OK);
      abort_status_r <= finish_status;
    end
  end

  // ---------------------------------------------------------------------------
  // HALVES
  // ---------------------------------------------------------------------------
  logic                 done_valid;
  logic    [HALF_W-1:0] done_half;
  status_e              done_status;
  logic                 done_has_half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_busy_r   <= '0;
      half_loaded_r <= '0;
    end else begin
      if (claim && !hollow) half_busy_r[cmd_r.half] <= 1'b1;

      // A failed load gives its half back at once, as no decode will release it
      if (done_valid && done_has_half) begin
        if (done_status == ST_OK) begin
          half_loaded_r[done_half] <= 1'b1;
        end else begin
          half_busy_r[done_half] <= 1'b0;
        end
      end

      if (i_half_release_valid) begin
        half_busy_r[i_half_release]   <= 1'b0;
        half_loaded_r[i_half_release] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INDEX WALK
  // ---------------------------------------------------------------------------
  logic                      group_valid;
  logic [LANES-1:0][E_W-1:0] group_index;
  logic                      group_pop;

  cfec_ingress_map u_map (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (accept && !i_load.drain_only && !(i_load.block && abort_r)),
      .i_interleave (i_load.code.link == LINK_UL),
      .i_e          (i_load.code.e),
      .i_offset     (i_load.block ? LANE_W'(i_load.code.e) : '0),
      .i_flush      ((state_r == JOB_RUN) && finish),
      .o_group_valid(group_valid),
      .o_group_index(group_index),
      .i_group_pop  (group_pop)
  );

  // ---------------------------------------------------------------------------
  // STREAM SOURCE
  // ---------------------------------------------------------------------------
  logic                     stream_active;
  logic                     stream_ready;
  logic                     stream_drop;
  logic                     stream_beat;
  logic    [     LANES-1:0] stream_mask;
  logic    [AXI_DATA_W-1:0] stream_data;
  logic                     stream_finish;
  status_e                  stream_status;

  assign stream_active = (state_r == JOB_RUN) && from_stream && !cmd_abort_r;
  assign o_llr_tready  = stream_ready && i_rst_n;
  assign o_stream_drop = stream_drop && i_rst_n;

  cfec_ingress_stream u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (claim && from_stream && first_block),
      .i_active       (stream_active),
      .i_active_nxt   ((state_nxt == JOB_RUN) && from_stream && !cmd_abort_r),
      .i_tag          (cmd_r.job.stream_tag),
      .i_e            (cmd_r.job.e),
      .i_pause        (!last_block),
      .i_pause_at     (block_hi_r),
      .i_drain_only   (cmd_r.drain_only),
      .i_timeout      (i_stream_timeout),
      .i_advance      (advance),
      .i_group_valid  (group_valid),
      .i_llr_tvalid   (i_llr_tvalid),
      .o_llr_tready   (stream_ready),
      .i_llr_tdata    (i_llr_tdata),
      .i_llr_tkeep    (i_llr_tkeep),
      .i_llr_tlast    (i_llr_tlast),
      .i_llr_tid      (i_llr_tid),
      .o_beat_valid   (stream_beat),
      .o_beat_mask    (stream_mask),
      .o_beat_data    (stream_data),
      .o_position     (stream_position),
      .o_finish       (stream_finish),
      .o_finish_status(stream_status),
      .o_stream_drop  (stream_drop)
  );

  // ---------------------------------------------------------------------------
  // MEMORY SOURCE
  // ---------------------------------------------------------------------------
  logic memory_run;
  logic memory_enter;
  logic memory_take;
  logic memory_error;

  // Every beat of the request takes its group of indices, even a failed one. A beat that
  // straddles the block end is written without the handshake and taken by the next block.
  assign memory_run = (state_r == JOB_RUN) && !from_stream && !hollow;
  assign o_rd_data_ready = memory_run && advance && group_valid && !straddle && i_rst_n;
  assign memory_enter = memory_run && advance && group_valid && i_rd_data_valid;
  assign memory_take = i_rd_data_valid && o_rd_data_ready;
  assign memory_error = read_error_r || i_rd_data_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_error_r <= 1'b0;
      memory_position_r <= '0;
    end else if (claim && first_block) begin
      read_error_r <= 1'b0;
      memory_position_r <= '0;
    end else if (memory_take) begin
      read_error_r <= memory_error;
      memory_position_r <= memory_position_r + (E_W + 1)'(LANES);
    end
  end

  // ---------------------------------------------------------------------------
  // JOB END
  // ---------------------------------------------------------------------------
  always_comb begin
    finish = 1'b0;
    finish_status = ST_OK;
    if (state_r == JOB_RUN) begin
      if (cmd_abort_r) begin
        finish = advance;
        finish_status = abort_status_r;
      end else if (from_stream) begin
        finish = stream_finish;
        finish_status = stream_status;
      end else if (cmd_r.drain_only) begin
        finish = advance;
      end else if (memory_enter && (block_ends || (last_block && i_rd_data_last))) begin
        finish = 1'b1;
        finish_status = memory_error ? ST_LLR_READ_ERR : ST_OK;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DATAPATH
  // ---------------------------------------------------------------------------
  logic                               entry_valid;
  logic    [ LANES-1:0]               entry_mask;
  logic    [ LANES-1:0][IN_LLR_W-1:0] entry_llr;
  logic    [ IDX_W-1:0]               punctured;
  logic                               wr_valid;
  logic    [HALF_W-1:0]               wr_half;
  logic    [ LANES-1:0]               wr_lane;
  logic    [ LANES-1:0][  BANK_W-1:0] wr_bank;
  logic    [ LANES-1:0][   GRP_W-1:0] wr_entry;
  ch_llr_t [ LANES-1:0]               wr_llr;

  assign group_pop   = stream_beat || memory_enter;
  assign entry_valid = group_pop || finish;
  assign punctured   = IDX_W'((1 << cmd_r.code.log2n) - int'(cmd_r.code.e));

  always_comb begin
    entry_mask = '0;
    entry_llr  = i_rd_data;
    if (from_stream) begin
      entry_llr = stream_data;
      if (stream_beat) entry_mask = stream_mask & range_mask;
    end else if (memory_enter && !memory_error) begin
      entry_mask = range_mask;
    end
  end

  cfec_ingress_pipe u_pipe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (entry_valid),
      .o_advance      (advance),
      .i_mask         (entry_mask),
      .i_llr          (entry_llr),
      .i_index        (group_index),
      .i_factor       (cmd_r.job.factor),
      .i_shift        (cmd_r.job.shift),
      .i_puncture     (cmd_r.code.mode == RM_PUNCTURE),
      .i_log2n        (cmd_r.code.log2n),
      .i_offset       (punctured),
      .i_half         (cmd_r.half),
      .i_done         (finish),
      .i_status       (finish_status),
      .i_has_half     (!hollow),
      .o_wr_valid     (wr_valid),
      .o_wr_half      (wr_half),
      .o_wr_lane      (wr_lane),
      .o_wr_bank      (wr_bank),
      .o_wr_entry     (wr_entry),
      .o_wr_llr       (wr_llr),
      .o_done_valid   (done_valid),
      .o_done_half    (done_half),
      .o_done_status  (done_status),
      .o_done_has_half(done_has_half)
  );

  cfec_chbuf u_chbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear_valid(claim && !hollow),
      .i_clear_half (cmd_r.half),
      .i_clear_fill ((cmd_r.code.mode == RM_SHORTEN) ? ch_llr_t'(CH_LLR_MAX) : ch_llr_t'(0)),
      .i_wr_valid   (wr_valid),
      .i_wr_half    (wr_half),
      .i_wr_lane    (wr_lane),
      .i_wr_bank    (wr_bank),
      .i_wr_entry   (wr_entry),
      .i_wr_llr     (wr_llr),
      .i_rd_half    (i_ch_rd_half),
      .i_rd_grp     (i_ch_rd_grp),
      .o_rd_llr     (o_ch_rd_llr)
  );

  // ---------------------------------------------------------------------------
  // LOAD DONE
  // ---------------------------------------------------------------------------
  logic       load_done_valid_r;
  load_done_t load_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_done_valid_r <= 1'b0;
      load_done_r <= '0;
    end else begin
      load_done_valid_r <= done_valid;
      if (done_valid) load_done_r <= '{half: done_half, status: done_status};
    end
  end

  assign o_load_done_valid = load_done_valid_r && i_rst_n;
  assign o_load_done = load_done_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic [2:0] loads_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loads_open_r <= '0;
    end else begin
      loads_open_r <= loads_open_r + 3'(accept) - 3'(o_load_done_valid);
    end
  end

  a_load_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_load_valid && !o_load_ready |=> i_load_valid && $stable(
      i_load
  ));
  a_request_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    o_rd_req_valid && !i_rd_req_ready |=>
        o_rd_req_valid && $stable(
      o_rd_req_addr
  ) && $stable(
      o_rd_req_bytes
  ));
  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_rd_data_valid && !o_rd_data_ready |=>
        i_rd_data_valid && $stable(
      i_rd_data
  ) && $stable(
      i_rd_data_last
  ) && $stable(
      i_rd_data_err
  ));
  a_data_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    memory_take |-> (i_rd_data_last == (memory_position_r + (E_W + 1)'(LANES) >= (E_W + 1)'(cmd_r.job.e))));
  a_straddle_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    (state_r == JOB_RUN) && finish && straddle && !from_stream && (finish_status == ST_OK) |=>
        i_rd_data_valid);
  a_second_follows_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    (state_r == JOB_RUN) && finish && !last_block |=> !accept until (accept && i_load.block));
  a_data_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) memory_take |-> !request_r);
  a_done_after_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    o_load_done_valid |-> (loads_open_r != '0));
  a_write_owned_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    wr_valid |-> half_busy_r[wr_half] && !half_loaded_r[wr_half]);
  a_release_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_half_release_valid |-> half_loaded_r[i_half_release]);
  a_load_valid_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    accept && !i_load.drain_only |-> i_load.code.valid && (i_load.block -> i_load.code.segmented));

endmodule
