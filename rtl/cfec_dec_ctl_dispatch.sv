// Dispatch register of the decoder job pipeline and the code parameters of its job.
module cfec_dec_ctl_dispatch
  import cfec_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_job_valid,
    output logic  o_job_ready,
    input  job_t  i_job,
    input  logic  i_fire,        // a code block of the job enters the table
    output logic  o_valid,
    output logic  o_code_valid,
    output job_t  o_job,
    output code_t o_code,
    output logic  o_empty,       // carries an error status, no decode
    output logic  o_drain,       // a stream frame to consume all the same
    output logic  o_split,       // segmented job, dispatched once per code block
    output logic  o_second       // the second code block is next
);

  // ---------------------------------------------------------------------------
  // JOB REGISTER
  // ---------------------------------------------------------------------------
  logic  ds_valid_r;
  job_t  ds_job_r;
  code_t ds_code_r;
  logic  ds_empty;
  logic  ds_drain;
  logic  ds_split;
  logic  ds_second_r;

  assign o_job_ready = !ds_valid_r || (i_fire && (!ds_split || ds_second_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_valid_r <= 1'b0;
    end else if (o_job_ready) begin
      ds_valid_r <= i_job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      ds_job_r <= i_job;
    end
  end

  // ---------------------------------------------------------------------------
  // CODE PARAMETERS
  // ---------------------------------------------------------------------------
  // The code parameters take two cycles of their own, the block sizes and then the mother-code
  // length, because the whole rule does not fit in one cycle.
  code_part_t ds_part_r;
  logic       ds_part_valid_r;
  logic       ds_code_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_part_valid_r <= 1'b0;
      ds_code_valid_r <= 1'b0;
    end else if (o_job_ready) begin
      ds_part_valid_r <= 1'b0;
      ds_code_valid_r <= 1'b0;
    end else begin
      ds_part_valid_r <= ds_valid_r;
      ds_code_valid_r <= ds_part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_valid_r && !ds_part_valid_r) begin
      ds_part_r <= code_params_part(ds_job_r.link, ds_job_r.a, ds_job_r.e);
    end
    if (ds_part_valid_r && !ds_code_valid_r) begin
      ds_code_r <= code_params_finish(ds_part_r);
    end
  end

  // Stream jobs that fail early still take their frame off the stream.
  always_comb begin
    ds_empty = (ds_job_r.status != ST_OK);
    ds_drain = ds_empty && ds_job_r.src_stream &&
        ((ds_job_r.status == ST_PARAM_ERR) || (ds_job_r.status == ST_UNSUPPORTED));
    ds_split = !ds_empty && ds_code_r.segmented;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_second_r <= 1'b0;
    end else if (i_fire) begin
      ds_second_r <= ds_split && !ds_second_r;
    end
  end

  assign o_valid = ds_valid_r;
  assign o_code_valid = ds_code_valid_r;
  assign o_job = ds_job_r;
  assign o_code = ds_code_r;
  assign o_empty = ds_empty;
  assign o_drain = ds_drain;
  assign o_split = ds_split;
  assign o_second = ds_second_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));

  a_fire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_fire |-> ds_valid_r && ds_code_valid_r);
`endif

endmodule
