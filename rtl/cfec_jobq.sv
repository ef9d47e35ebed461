// Job queues: request ring fetch, dispatch and completion write-back.
module cfec_jobq
  import cfec_pkg::*;
#(
    parameter bit ENCODER = 1'b1,
    parameter bit TAIL    = 1'b1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  regs_cfg_t                                    i_cfg,
    // register file view
    output logic        [ REQ_RINGS-1:0][RING_IDX_W-1:0] o_req_cons,
    output logic        [RING_IDX_W-1:0]                 o_cpl_prod,
    output logic                                         o_cpl_halted,
    output cpl_t                                         o_err_rec,
    output logic        [RING_IDX_W-1:0]                 o_err_slot,
    output logic                                         o_stat_job,
    output logic                                         o_stat_crc_fail,
    output logic                                         o_stat_error,
    output logic                                         o_stat_retry_ok,
    output logic                                         o_cpl_written,
    output logic                                         o_job_err_event,
    output logic                                         o_cpl_write_err_event,
    output logic                                         o_idle,
    // descriptor read client
    output logic                                         o_rd_req_valid,
    input  logic                                         i_rd_req_ready,
    output logic        [AXI_ADDR_W-1:0]                 o_rd_req_addr,
    output logic        [ DMA_LEN_W-1:0]                 o_rd_req_bytes,
    input  logic                                         i_rd_data_valid,
    output logic                                         o_rd_data_ready,
    input  logic        [AXI_DATA_W-1:0]                 i_rd_data,
    input  logic                                         i_rd_data_last,
    input  logic                                         i_rd_data_err,
    // candidate table read client
    output logic                                         o_tbl_req_valid,
    input  logic                                         i_tbl_req_ready,
    output logic        [AXI_ADDR_W-1:0]                 o_tbl_req_addr,
    output logic        [ DMA_LEN_W-1:0]                 o_tbl_req_bytes,
    input  logic                                         i_tbl_data_valid,
    output logic                                         o_tbl_data_ready,
    input  logic        [AXI_DATA_W-1:0]                 i_tbl_data,
    input  logic                                         i_tbl_data_last,
    input  logic                                         i_tbl_data_err,
    // job write client
    output logic                                         o_wr_req_valid,
    input  logic                                         i_wr_req_ready,
    output logic        [AXI_ADDR_W-1:0]                 o_wr_req_addr,
    output logic        [ DMA_LEN_W-1:0]                 o_wr_req_bytes,
    output logic                                         o_wr_data_valid,
    input  logic                                         i_wr_data_ready,
    output logic        [AXI_DATA_W-1:0]                 o_wr_data,
    input  logic                                         i_wr_done_valid,
    input  logic                                         i_wr_done_err,
    // decoder
    output logic                                         o_dec_job_valid,
    input  logic                                         i_dec_job_ready,
    output job_t                                         o_dec_job,
    input  logic                                         i_dec_res_valid,
    output logic                                         o_dec_res_ready,
    input  dec_result_t                                  i_dec_res,
    input  logic                                         i_pay_valid,
    output logic                                         o_pay_ready,
    input  logic        [AXI_DATA_W-1:0]                 i_pay_data,
    // encoder
    output logic                                         o_enc_job_valid,
    input  logic                                         i_enc_job_ready,
    output enc_job_t                                     o_enc_job,
    input  logic                                         i_enc_done_valid,
    output logic                                         o_enc_done_ready,
    input  enc_done_t                                    i_enc_done
);

  // ---------------------------------------------------------------------------
  // FETCH
  // ---------------------------------------------------------------------------
  logic        fetch_job_valid;
  logic        fetch_job_ready;
  job_t        fetch_job;
  logic        blind_valid;
  logic        blind_ready;
  blind_desc_t blind;
  logic        enc_fetch_valid;
  logic        enc_fetch_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  job_t        enc_fetch;  // decoder fields unused
  /* verilator lint_on UNUSEDSIGNAL */
  logic        enc_cpl_valid;
  logic        enc_cpl_ready;
  cpl_t        enc_cpl;
  logic        fetch_idle;
  logic        table_idle;
  logic        cpl_idle;

  cfec_jobq_fetch #(
      .TAIL(TAIL)
  ) u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .o_rd_req_valid   (o_rd_req_valid),
      .i_rd_req_ready   (i_rd_req_ready),
      .o_rd_req_addr    (o_rd_req_addr),
      .o_rd_req_bytes   (o_rd_req_bytes),
      .i_rd_data_valid  (i_rd_data_valid),
      .o_rd_data_ready  (o_rd_data_ready),
      .i_rd_data        (i_rd_data),
      .i_rd_data_last   (i_rd_data_last),
      .i_rd_data_err    (i_rd_data_err),
      .o_req_cons       (o_req_cons),
      .o_dec_job_valid  (fetch_job_valid),
      .i_dec_job_ready  (fetch_job_ready),
      .o_dec_job        (fetch_job),
      .o_blind_valid    (blind_valid),
      .i_blind_ready    (blind_ready),
      .o_blind          (blind),
      .o_enc_job_valid  (enc_fetch_valid),
      .i_enc_job_ready  (enc_fetch_ready),
      .o_enc_job        (enc_fetch),
      .o_idle           (fetch_idle)
  );

  // ---------------------------------------------------------------------------
  // CANDIDATE TABLES
  // ---------------------------------------------------------------------------
  logic cand_valid;
  logic cand_ready;
  job_t cand_job;

  cfec_jobq_table u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_desc_valid   (blind_valid),
      .o_desc_ready   (blind_ready),
      .i_desc         (blind),
      .o_rd_req_valid (o_tbl_req_valid),
      .i_rd_req_ready (i_tbl_req_ready),
      .o_rd_req_addr  (o_tbl_req_addr),
      .o_rd_req_bytes (o_tbl_req_bytes),
      .i_rd_data_valid(i_tbl_data_valid),
      .o_rd_data_ready(o_tbl_data_ready),
      .i_rd_data      (i_tbl_data),
      .i_rd_data_last (i_tbl_data_last),
      .i_rd_data_err  (i_tbl_data_err),
      .o_job_valid    (cand_valid),
      .i_job_ready    (cand_ready),
      .o_job          (cand_job),
      .o_idle         (table_idle)
  );

  // ---------------------------------------------------------------------------
  // DECODER ARBITER
  // ---------------------------------------------------------------------------
  logic blind_hold_r;  // inside a blind descriptor
  logic blind_turn_r;  // blind ring first at the next boundary
  logic offer_hold_r;  // last cycle's offer was not taken
  logic offer_blind_r;
  logic pick_blind;
  logic dec_job_fire;

  // The two rings alternate at job boundaries, and a blind descriptor keeps the decoder until its
  // last candidate. An offer that was not taken stays, because the controller expects it stable.
  always_comb begin
    if (blind_hold_r) begin
      pick_blind = 1'b1;
    end else if (offer_hold_r) begin
      pick_blind = offer_blind_r;
    end else if (cand_valid && fetch_job_valid) begin
      pick_blind = blind_turn_r;
    end else begin
      pick_blind = cand_valid;
    end
  end

  assign o_dec_job_valid = pick_blind ? cand_valid : fetch_job_valid;
  assign fetch_job_ready = i_dec_job_ready && !pick_blind;
  assign cand_ready = i_dec_job_ready && pick_blind;
  assign dec_job_fire = o_dec_job_valid && i_dec_job_ready;

  assign o_dec_job = pick_blind ? cand_job : fetch_job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blind_hold_r  <= 1'b0;
      blind_turn_r  <= 1'b0;
      offer_hold_r  <= 1'b0;
      offer_blind_r <= 1'b0;
    end else begin
      offer_hold_r  <= o_dec_job_valid && !i_dec_job_ready;
      offer_blind_r <= pick_blind;
      if (dec_job_fire) begin
        blind_hold_r <= pick_blind && !cand_job.cand_last;
        blind_turn_r <= !pick_blind;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENCODE JOBS
  // ---------------------------------------------------------------------------
  // The encoder holds one job, and a failed descriptor waits until it is out, so encode
  // completions stay in ring order. Without the encoder every checked job is unsupported.
  logic                     enc_out_r;  // a job is in the encoder
  logic    [RING_IDX_W-1:0] enc_index_r;
  status_e                  enc_status;
  logic                     enc_run;
  logic                     enc_job_fire;
  logic                     enc_done_fire;
  logic                     enc_empty_fire;

  always_comb begin
    enc_status = enc_fetch.status;
    if (!ENCODER && (enc_fetch.status == ST_OK)) begin
      enc_status = ST_UNSUPPORTED;
    end
  end

  assign enc_run = enc_fetch_valid && (enc_status == ST_OK);
  assign o_enc_job_valid = enc_run && !enc_out_r;
  assign enc_job_fire = o_enc_job_valid && i_enc_job_ready;
  assign enc_fetch_ready = enc_job_fire || enc_empty_fire;

  always_comb begin
    o_enc_job.tag = enc_fetch.tag;
    o_enc_job.link = enc_fetch.link;
    o_enc_job.a = enc_fetch.a;
    o_enc_job.e = enc_fetch.e;
    o_enc_job.rnti = enc_fetch.rnti;
    o_enc_job.in_addr = enc_fetch.in_addr;
    o_enc_job.out_addr = enc_fetch.out_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_out_r <= 1'b0;
    end else if (enc_job_fire) begin
      enc_out_r <= 1'b1;
    end else if (enc_done_fire) begin
      enc_out_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enc_job_fire) begin
      enc_index_r <= enc_fetch.index;
    end
  end

  always_comb begin
    enc_cpl = '0;
    enc_cpl.ring = RING_ENC;
    if (enc_out_r) begin
      enc_cpl.tag = i_enc_done.tag;
      enc_cpl.index = enc_index_r;
      enc_cpl.status = i_enc_done.status;
    end else begin
      enc_cpl.tag = enc_fetch.tag;
      enc_cpl.index = enc_fetch.index;
      enc_cpl.status = enc_status;
    end
  end

  assign enc_cpl_valid = enc_out_r ? i_enc_done_valid : (enc_fetch_valid && !enc_run);
  assign o_enc_done_ready = enc_out_r && enc_cpl_ready;
  assign enc_done_fire = i_enc_done_valid && o_enc_done_ready;
  assign enc_empty_fire = !enc_out_r && enc_fetch_valid && !enc_run && enc_cpl_ready;

  // ---------------------------------------------------------------------------
  // WRITE-BACK
  // ---------------------------------------------------------------------------
  logic                          pay_write_valid;
  logic                          pay_write_issue;
  pay_write_t                    pay_write;
  logic                          beat_valid;
  logic                          beat_pop;
  logic         [AXI_DATA_W-1:0] beat;
  logic                          record_valid;
  logic                          record_pop;
  pend_record_t                  record;
  logic                          result_idle;
  logic                          cpl_ring_idle;

  cfec_jobq_result u_result (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_dec_res_valid  (i_dec_res_valid),
      .o_dec_res_ready  (o_dec_res_ready),
      .i_dec_res        (i_dec_res),
      .i_pay_valid      (i_pay_valid),
      .o_pay_ready      (o_pay_ready),
      .i_pay_data       (i_pay_data),
      .i_enc_cpl_valid  (enc_cpl_valid),
      .o_enc_cpl_ready  (enc_cpl_ready),
      .i_enc_cpl        (enc_cpl),
      .o_pay_write_valid(pay_write_valid),
      .i_pay_write_issue(pay_write_issue),
      .o_pay_write      (pay_write),
      .o_beat_valid     (beat_valid),
      .i_beat_pop       (beat_pop),
      .o_beat           (beat),
      .o_record_valid   (record_valid),
      .i_record_pop     (record_pop),
      .o_record         (record),
      .o_idle           (result_idle)
  );

  cfec_jobq_cpl u_cpl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (i_cfg),
      .i_pay_write_valid    (pay_write_valid),
      .o_pay_write_issue    (pay_write_issue),
      .i_pay_write          (pay_write),
      .i_beat_valid         (beat_valid),
      .o_beat_pop           (beat_pop),
      .i_beat               (beat),
      .i_record_valid       (record_valid),
      .o_record_pop         (record_pop),
      .i_record             (record),
      .o_wr_req_valid       (o_wr_req_valid),
      .i_wr_req_ready       (i_wr_req_ready),
      .o_wr_req_addr        (o_wr_req_addr),
      .o_wr_req_bytes       (o_wr_req_bytes),
      .o_wr_data_valid      (o_wr_data_valid),
      .i_wr_data_ready      (i_wr_data_ready),
      .o_wr_data            (o_wr_data),
      .i_wr_done_valid      (i_wr_done_valid),
      .i_wr_done_err        (i_wr_done_err),
      .o_cpl_prod           (o_cpl_prod),
      .o_cpl_halted         (o_cpl_halted),
      .o_err_rec            (o_err_rec),
      .o_err_slot           (o_err_slot),
      .o_stat_job           (o_stat_job),
      .o_stat_crc_fail      (o_stat_crc_fail),
      .o_stat_error         (o_stat_error),
      .o_stat_retry_ok      (o_stat_retry_ok),
      .o_cpl_written        (o_cpl_written),
      .o_job_err_event      (o_job_err_event),
      .o_cpl_write_err_event(o_cpl_write_err_event),
      .o_idle               (cpl_ring_idle)
  );

  assign cpl_idle = result_idle && cpl_ring_idle;

  // ---------------------------------------------------------------------------
  // DECODE JOBS OUT
  // ---------------------------------------------------------------------------
  localparam int unsigned OUT_W = 4;

  logic [OUT_W-1:0] dec_out_r;
  logic             dec_res_fire;

  assign dec_res_fire = i_dec_res_valid && o_dec_res_ready;

  // Jobs between dispatch and result, so that idle covers the decoder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_out_r <= '0;
    end else begin
      dec_out_r <= dec_out_r + OUT_W'(dec_job_fire) - OUT_W'(dec_res_fire);
    end
  end

  assign o_idle = fetch_idle && table_idle && cpl_idle && (dec_out_r == '0) && !enc_out_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_dec_job_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dec_job_valid |-> (o_dec_job.ring == (pick_blind ? RING_BLIND : RING_DEC)));

  a_dec_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_dec_job_valid && !i_dec_job_ready |=> o_dec_job_valid && $stable(
      o_dec_job
  ));

  a_blind_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      dec_job_fire && pick_blind && !o_dec_job.cand_last |=> pick_blind);

  a_turns_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      dec_job_fire && !pick_blind ##1 cand_valid && fetch_job_valid && !offer_hold_r |-> pick_blind);

  a_result_after_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      dec_res_fire |-> (dec_out_r != '0) || dec_job_fire);

  a_out_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      dec_job_fire && !dec_res_fire |-> (dec_out_r != '1));

  a_enc_done_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_enc_done_valid |-> enc_out_r);

  a_enc_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_enc_done_valid |-> i_enc_done.status inside {ST_OK, ST_LLR_READ_ERR, ST_WRITE_ERR});

  a_enc_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_enc_job_valid && !i_enc_job_ready |=> o_enc_job_valid && $stable(
      o_enc_job
  ));

  if (!ENCODER) begin : g_no_encoder_check
    a_no_encoder_no_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) !o_enc_job_valid);
  end

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rd_req_valid && !o_tbl_req_valid &&
      !o_wr_req_valid && !o_wr_data_valid && !o_dec_job_valid && !o_pay_ready &&
      !o_enc_job_valid && !o_enc_done_ready);
`endif

endmodule
