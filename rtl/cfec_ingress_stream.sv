// Stream frame checks and tag matching for the ingress.
module cfec_ingress_stream
  import cfec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Waiting job
    input logic                    i_start,       // pulse, first cycle of the job
    input logic                    i_active,
    input logic                    i_active_nxt,
    input logic [STREAM_TAG_W-1:0] i_tag,
    input logic [         E_W-1:0] i_e,
    input logic                    i_pause,       // the code block ends before the frame
    input logic [         E_W-1:0] i_pause_at,    // LLRs of the frame up to the block end
    input logic                    i_drain_only,
    input logic [            31:0] i_timeout,
    input logic                    i_advance,     // pipeline takes an entry
    input logic                    i_group_valid, // indices of the next beat ready

    // Stream port
    input  logic                    i_llr_tvalid,
    output logic                    o_llr_tready,
    input  logic [  AXI_DATA_W-1:0] i_llr_tdata,
    input  logic [STREAM_LANES-1:0] i_llr_tkeep,
    input  logic                    i_llr_tlast,
    input  logic [STREAM_TAG_W-1:0] i_llr_tid,

    // Beats and job end
    output logic                       o_beat_valid,
    output logic    [STREAM_LANES-1:0] o_beat_mask,
    output logic    [  AXI_DATA_W-1:0] o_beat_data,
    output logic    [         E_W:0]   o_position,     // frame LLRs before the head beat
    output logic                       o_finish,
    output status_e                    o_finish_status,
    output logic                       o_stream_drop
);

  localparam int unsigned LANES = STREAM_LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DEPTH = 2;
  localparam int unsigned HALF_RANGE = 1 << (STREAM_TAG_W - 1);

  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [LANES-1:0]        keep;
    logic                    last;
    logic [STREAM_TAG_W-1:0] tid;
  } beat_t;

  // ---------------------------------------------------------------------------
  // INPUT BUFFER
  // ---------------------------------------------------------------------------
  beat_t       buffer_r    [DEPTH];
  logic        write_ptr_r;
  logic        read_ptr_r;
  logic  [1:0] count_r;
  logic  [1:0] count_nxt;
  logic        tready_r;
  logic        push;
  logic        pop;
  beat_t       head;
  logic        head_valid;

  assign push = i_llr_tvalid && tready_r;
  assign head = buffer_r[read_ptr_r];
  assign head_valid = (count_r != '0);
  assign count_nxt = count_r + 2'(push) - 2'(pop);
  assign o_llr_tready = tready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= 1'b0;
      read_ptr_r <= 1'b0;
      count_r <= '0;
      tready_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      if (push) write_ptr_r <= !write_ptr_r;
      if (pop) read_ptr_r <= !read_ptr_r;
      tready_r <= i_active_nxt && (count_nxt < 2'(DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      buffer_r[write_ptr_r] <= '{
          data: i_llr_tdata,
          keep: i_llr_tkeep,
          last: i_llr_tlast,
          tid: i_llr_tid
      };
    end
  end

  // ---------------------------------------------------------------------------
  // FRAME DECISION
  // ---------------------------------------------------------------------------
  logic                    drain_r;  // dropping the rest of a frame
  logic [STREAM_TAG_W-1:0] drain_tid_r;
  logic                    frame_r;  // inside the job's own frame
  logic [           E_W:0] loaded_r;
  logic [            31:0] wait_count_r;
  logic                    drop_r;

  logic                    drain_nxt;
  logic                    frame_nxt;
  logic                    drop_nxt;
  logic [           E_W:0] loaded_nxt;
  logic [STREAM_TAG_W-1:0] tag_diff;
  logic [        LANE_W:0] lanes;
  logic [         E_W+1:0] total;
  logic                    timed_out;
  logic                    act;
  logic                    own_beat;

  always_comb begin
    tag_diff = head.tid - i_tag;
    lanes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes = lanes + (LANE_W + 1)'(head.keep[lane]);
    end
    total = (E_W + 2)'(loaded_r) + (E_W + 2)'(lanes);
    timed_out = (i_timeout != '0) && (wait_count_r >= i_timeout) && !frame_r;
    act = i_active && i_advance;
  end

  always_comb begin
    pop = 1'b0;
    drain_nxt = drain_r;
    frame_nxt = frame_r;
    drop_nxt = 1'b0;
    loaded_nxt = loaded_r;
    own_beat = 1'b0;
    o_beat_valid = 1'b0;
    o_finish = 1'b0;
    o_finish_status = ST_OK;

    if (act && head_valid) begin
      if (drain_r) begin
        // A changed tag ends the dropped frame as it ends the job's own
        if (head.tid != drain_tid_r) begin
          drain_nxt = 1'b0;
        end else begin
          pop = 1'b1;
          if (head.last) drain_nxt = 1'b0;
        end
      end else if (!frame_r) begin
        if (tag_diff == '0) begin
          own_beat = 1'b1;
        end else if (tag_diff < STREAM_TAG_W'(HALF_RANGE)) begin
          o_finish = 1'b1;
          o_finish_status = ST_MISSING_FRAME;
        end else begin
          pop = 1'b1;
          drop_nxt = 1'b1;
          if (!head.last) drain_nxt = 1'b1;
        end
      end else if (head.tid != i_tag) begin
        o_finish = 1'b1;
        o_finish_status = ST_LENGTH_ERR;
        frame_nxt = 1'b0;
      end else begin
        own_beat = 1'b1;
      end
    end

    if (own_beat) begin
      if (i_drain_only) begin
        pop = 1'b1;
        frame_nxt = !head.last;
        o_finish = head.last;
      end else if (total > (E_W + 2)'(i_e)) begin
        pop = 1'b1;
        frame_nxt = 1'b0;
        drain_nxt = !head.last;
        o_finish = 1'b1;
        o_finish_status = ST_LENGTH_ERR;
      end else if (total == (E_W + 2)'(i_e)) begin
        if (i_group_valid) begin
          pop = 1'b1;
          o_beat_valid = 1'b1;
          frame_nxt = 1'b0;
          drain_nxt = !head.last;
          o_finish = 1'b1;
          o_finish_status = head.last ? ST_OK : ST_LENGTH_ERR;
        end else begin
          frame_nxt = 1'b1;
        end
      end else if (head.last || (lanes != (LANE_W + 1)'(LANES))) begin
        // Short frame, or a partial beat inside a frame
        pop = 1'b1;
        frame_nxt = 1'b0;
        drain_nxt = !head.last;
        o_finish = 1'b1;
        o_finish_status = ST_LENGTH_ERR;
      end else if (i_pause && (total >= (E_W + 2)'(i_pause_at))) begin
        // A beat that straddles the block end stays at the head for the next block
        if (i_group_valid) begin
          pop = (total == (E_W + 2)'(i_pause_at));
          o_beat_valid = 1'b1;
          o_finish = 1'b1;
          if (pop) loaded_nxt = (E_W + 1)'(total);
        end
        frame_nxt = 1'b1;
      end else if (i_group_valid) begin
        pop = 1'b1;
        o_beat_valid = 1'b1;
        frame_nxt = 1'b1;
        loaded_nxt = (E_W + 1)'(total);
      end else begin
        frame_nxt = 1'b1;
      end
    end

    if (act && !o_finish && timed_out && !own_beat) begin
      o_finish = 1'b1;
      o_finish_status = ST_TIMEOUT;
    end
  end

  assign o_beat_mask   = head.keep;
  assign o_beat_data   = head.data;
  assign o_position    = loaded_r;
  assign o_stream_drop = drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
      drain_tid_r <= '0;
      frame_r <= 1'b0;
      loaded_r <= '0;
      wait_count_r <= '0;
      drop_r <= 1'b0;
    end else begin
      drain_r <= drain_nxt;
      if (drain_nxt && !drain_r) drain_tid_r <= head.tid;
      drop_r <= drop_nxt;
      if (i_start) begin
        frame_r <= 1'b0;
        loaded_r <= '0;
        wait_count_r <= '0;
      end else begin
        frame_r  <= frame_nxt;
        loaded_r <= loaded_nxt;
        if (i_active && !frame_r && (wait_count_r != '1)) wait_count_r <= wait_count_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_llr_tvalid && !o_llr_tready |=> i_llr_tvalid);
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_llr_tvalid && !o_llr_tready |=>
        $stable(
      i_llr_tdata
  ) && $stable(
      i_llr_tkeep
  ) && $stable(
      i_llr_tlast
  ) && $stable(
      i_llr_tid
  ));
  a_tkeep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_llr_tvalid |-> (i_llr_tkeep != '0) && ((i_llr_tkeep & (i_llr_tkeep + 1'b1)) == '0));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) push |-> (count_r < 2'(DEPTH)) || pop);
  a_ready_only_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_llr_tready |-> i_active);
  a_beat_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    o_beat_valid |-> i_advance && i_group_valid && (pop || i_pause));
  a_pause_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
    i_active && i_pause |-> (E_W + 1)'(i_pause_at) + (E_W + 1)'(LANES) < (E_W + 1)'(i_e));

endmodule
