module cfec_tb_stream_source
  import cfec_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    output logic                             o_tvalid,
    input  logic                             i_tready,
    output logic [STREAM_LANES*IN_LLR_W-1:0] o_tdata,
    output logic [         STREAM_LANES-1:0] o_tkeep,
    output logic                             o_tlast,
    output logic [         STREAM_TAG_W-1:0] o_tid
);

  typedef struct packed {
    logic [STREAM_LANES*IN_LLR_W-1:0] data;
    logic [STREAM_LANES-1:0]          keep;
    logic                             last;
    logic [STREAM_TAG_W-1:0]          tid;
    int                               job;       // job number, -1 for an extra frame
    logic                             job_end;   // last beat carrying the job's own LLRs
  } beat_t;

  // ---------------------------------------------------------------------------
  // KNOBS AND STATE
  // ---------------------------------------------------------------------------
  int     valid_percent = 80;
  beat_t  beats[$];
  bit     driving;
  longint job_end_cycle[int];  // handshake cycle of each job's last LLR beat
  int     beats_sent;
  int     frames_sent;

  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tkeep = '0;
    o_tlast = 1'b0;
    o_tid = '0;
  end

  // Queue a frame. A frame without TLAST ends on its last beat with TLAST low.
  function automatic void push_frame(input int tid, input byte unsigned llr[$], input int count,
                                     input bit with_tlast, input int job);
    int beat_count = (count + STREAM_LANES - 1) / STREAM_LANES;
    if (count == 0) return;
    for (int b = 0; b < beat_count; b++) begin
      beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int lane = 0; lane < STREAM_LANES; lane++) begin
        int index = b * STREAM_LANES + lane;
        if (index < count) begin
          beat.data[IN_LLR_W*lane+:IN_LLR_W] = (index < llr.size()) ? llr[index] : 8'($urandom);
          beat.keep[lane] = 1'b1;
        end
      end
      beat.last = with_tlast && (b == beat_count - 1);
      beat.tid = STREAM_TAG_W'(tid);
      beat.job = job;
      beat.job_end = (job >= 0) && (b == beat_count - 1);
      beats.push_back(beat);
    end
  endfunction

  bit flush_request;

  function automatic void flush();
    beats.delete();
    flush_request = 1;
  endfunction

  function automatic bit idle();
    return beats.size() == 0 && !driving;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  // A beat once presented is held until it is taken. flush() during a reset
  // drops the beat on the port as well.
  always @(posedge i_clk) begin
    if (flush_request) begin
      driving = 0;
      flush_request = 0;
    end else if (driving && o_tvalid && i_tready === 1'b1) begin
      automatic beat_t taken = beats.pop_front();
      beats_sent++;
      if (taken.last) frames_sent++;
      if (taken.job_end) job_end_cycle[taken.job] = i_cycle;
      driving = 0;
    end else if (driving && beats.size() == 0) begin
      driving = 0;
    end

    if (!driving && beats.size() > 0 && $urandom_range(99, 0) < valid_percent) begin
      driving = 1;
      o_tvalid <= 1'b1;
      o_tdata <= beats[0].data;
      o_tkeep <= beats[0].keep;
      o_tlast <= beats[0].last;
      o_tid <= beats[0].tid;
    end else if (!driving) begin
      o_tvalid <= 1'b0;
      o_tlast <= 1'b0;
    end
  end

endmodule
