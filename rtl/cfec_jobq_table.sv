// Blind-search candidate table reader that splits each descriptor into decoder jobs.
module cfec_jobq_table
  import cfec_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // checked blind-search descriptors
    input  logic                         i_desc_valid,
    output logic                         o_desc_ready,
    input  blind_desc_t                  i_desc,
    // table read client
    output logic                         o_rd_req_valid,
    input  logic                         i_rd_req_ready,
    output logic        [AXI_ADDR_W-1:0] o_rd_req_addr,
    output logic        [ DMA_LEN_W-1:0] o_rd_req_bytes,
    input  logic                         i_rd_data_valid,
    output logic                         o_rd_data_ready,
    input  logic        [AXI_DATA_W-1:0] i_rd_data,
    input  logic                         i_rd_data_last,
    input  logic                         i_rd_data_err,
    // candidate jobs
    output logic                         o_job_valid,
    input  logic                         i_job_ready,
    output job_t                         o_job,
    output logic                         o_idle
);

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam int unsigned ACTIVE_DEPTH = 2;  // descriptors between table request and last job
  localparam int unsigned CAND_SHIFT = $clog2(CAND_BYTES);
  localparam int unsigned RESULT_SHIFT = $clog2(RESULT_BYTES);
  localparam int unsigned DL_CRC_BITS = 24;

  // ---------------------------------------------------------------------------
  // TABLE REQUEST
  // ---------------------------------------------------------------------------
  logic                         req_valid_r;
  logic        [AXI_ADDR_W-1:0] req_addr_r;
  logic        [ DMA_LEN_W-1:0] req_bytes_r;
  logic                         req_free;
  logic                         desc_fire;
  logic                         active_full;
  logic                         active_empty;
  logic                         active_pop;
  blind_desc_t                  active_head;

  assign req_free = !req_valid_r || i_rd_req_ready;
  assign o_desc_ready = !active_full && req_free;
  assign desc_fire = i_desc_valid && o_desc_ready;

  // A descriptor that already failed reads no table and leaves as one job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (desc_fire) begin
      req_valid_r <= (i_desc.job.status == ST_OK);
    end else if (i_rd_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_fire) begin
      req_addr_r  <= i_desc.job.in_addr;
      req_bytes_r <= DMA_LEN_W'(i_desc.count) << CAND_SHIFT;
    end
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req_addr  = req_addr_r;
  assign o_rd_req_bytes = req_bytes_r;

  // Table data returns in request order
  cfec_fifo #(
      .WIDTH($bits(blind_desc_t)),
      .DEPTH(ACTIVE_DEPTH)
  ) u_active_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (desc_fire),
      .i_push_data(i_desc),
      .o_full     (active_full),
      .i_pop      (active_pop),
      .o_pop_data (active_head),
      .o_empty    (active_empty),
      .o_count    ()
  );

  // ---------------------------------------------------------------------------
  // CANDIDATE CHECKS
  // ---------------------------------------------------------------------------
  cand_t                     entry;
  logic                      entry_bad;
  logic  [CAND_IDX_W-1:0]    cand_r;
  logic                      cand_last;
  logic  [AXI_ADDR_W-1:0]    result_addr;
  logic                      head_whole;
  job_t                      cand_job;

  // Downlink ranges only, because every candidate is a DCI. Entry word 2 has the layout of
  // descriptor word 1, and its RETRIES bits are reserved here.
  always_comb begin
    entry = cand_t'(i_rd_data);
    entry_bad = (entry.w2.a < A_W'(A_MIN)) || (entry.w2.a > A_W'(A_MAX_DL)) ||
        (entry.w2.e == '0) || (entry.w2.e > E_W'(E_MAX)) ||
        ((E_W + 1)'(entry.w2.e) < (E_W + 1)'(entry.w2.a) + (E_W + 1)'(DL_CRC_BITS)) ||
        (entry.w2.retries != '0) || (entry.w2.rsvd0 != '0) || (entry.w2.rsvd1 != '0) ||
        (entry.w3 != '0) ||
        (entry.llr_addr[63:AXI_ADDR_W] != '0) || (entry.llr_addr[3:0] != '0);
  end

  assign head_whole = (active_head.job.status != ST_OK);
  assign cand_last = (CAND_COUNT_W'(cand_r) + 1'b1 == active_head.count);
  assign result_addr = active_head.job.out_addr + (AXI_ADDR_W'(cand_r) << RESULT_SHIFT);

  always_comb begin
    cand_job = active_head.job;
    cand_job.link = LINK_DL;
    cand_job.src_stream = 1'b0;
    cand_job.cand_index = cand_r;
    cand_job.cand_last = head_whole || cand_last;
    cand_job.cand_entry = !head_whole;
    cand_job.retries = '0;
    if (!head_whole) begin
      cand_job.a = entry.w2.a;
      cand_job.e = entry.w2.e;
      cand_job.in_addr = entry.llr_addr[AXI_ADDR_W-1:0];
      cand_job.out_addr = result_addr;
      if (i_rd_data_err) begin
        cand_job.status = ST_TABLE_ERR;
      end else if (entry_bad) begin
        cand_job.status = ST_PARAM_ERR;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CANDIDATE JOBS
  // ---------------------------------------------------------------------------
  logic job_valid_r;
  job_t job_r;
  logic job_free;
  logic job_load;

  assign job_free = !job_valid_r || i_job_ready;
  assign o_rd_data_ready = job_free && !active_empty && !head_whole;
  assign job_load = job_free && !active_empty && (head_whole || i_rd_data_valid);
  assign active_pop = job_load && cand_job.cand_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      cand_r <= '0;
    end else begin
      if (job_load) begin
        job_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        job_valid_r <= 1'b0;
      end
      if (job_load) begin
        cand_r <= cand_job.cand_last ? '0 : cand_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_load) begin
      job_r <= cand_job;
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  assign o_idle = !req_valid_r && active_empty && !job_valid_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req_addr
  ) && $stable(
      o_rd_req_bytes
  ));

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));

  a_desc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      desc_fire && (i_desc.job.status == ST_OK) |->
      (i_desc.count != '0) && (i_desc.count <= CAND_COUNT_W'(BLIND_CAND_MAX)));

  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rd_data_valid |-> !active_empty);

  a_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rd_data_valid && o_rd_data_ready |-> (i_rd_data_last == cand_last));
`endif

endmodule
