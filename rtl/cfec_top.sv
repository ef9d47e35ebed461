// Polar codec subsystem top level.
module cfec_top
  import cfec_pkg::*;
#(
    parameter int unsigned L       = 8,
    parameter bit          ENCODER = 1'b1,
    parameter bit          TAIL    = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // AXI4 master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // AXI4-Stream LLR input
    input  logic                             i_llr_tvalid,
    output logic                             o_llr_tready,
    input  logic [STREAM_LANES*IN_LLR_W-1:0] i_llr_tdata,
    input  logic [         STREAM_LANES-1:0] i_llr_tkeep,
    input  logic                             i_llr_tlast,
    input  logic [         STREAM_TAG_W-1:0] i_llr_tid,

    // Interrupts
    output logic o_irq_cpl,
    output logic o_irq_err
);

  // ---------------------------------------------------------------------------
  // CAPABILITIES
  // ---------------------------------------------------------------------------
  // The encoder and tail-mode bits follow the build parameters.
  localparam logic [31:0] CAPABILITY = {
    12'd0,
    4'(RING_LOG2_MAX),
    4'(LOG2_N_MAX),
    4'(L),
    1'b0,
    1'b1,  // retries
    1'b1,  // fast nodes
    1'b1,  // segmentation
    TAIL,  // tail mode
    ENCODER,  // encoder
    1'b1,  // blind search
    1'b1  // decoder
  };

  // ---------------------------------------------------------------------------
  // REGISTER FILE AND INTERRUPTS
  // ---------------------------------------------------------------------------
  regs_cfg_t cfg;
  regs_hw_t hw;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_en;
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_event;
  logic [7:0] coal_count;
  logic [15:0] coal_timer;

  cfec_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_cfg         (cfg),
      .i_hw          (hw),
      .i_cap         (CAPABILITY),
      .o_irq_clear   (irq_clear),
      .o_irq_en      (irq_en),
      .o_coal_count  (coal_count),
      .o_coal_timer  (coal_timer),
      .i_irq_status  (irq_status)
  );

  logic cpl_written;
  logic job_err_event;
  logic cpl_write_err_event;
  logic stream_drop;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_CPL_WRITE_ERR] = cpl_write_err_event;
    irq_event[IRQ_STREAM_DROP] = stream_drop;
    irq_event[IRQ_JOB_ERR] = job_err_event;
  end

  cfec_irq u_irq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cpl_written(cpl_written),
      .i_err_event  (irq_event),
      .i_irq_clear  (irq_clear),
      .i_irq_en     (irq_en),
      .i_coal_count (coal_count),
      .i_coal_timer (coal_timer),
      .o_irq_status (irq_status),
      .o_irq_cpl    (o_irq_cpl),
      .o_irq_err    (o_irq_err)
  );

  // ---------------------------------------------------------------------------
  // DMA CLIENTS
  // ---------------------------------------------------------------------------
  logic                  rd_req_valid [DMA_RD_CLIENTS];
  logic                  rd_req_ready [DMA_RD_CLIENTS];
  logic [AXI_ADDR_W-1:0] rd_req_addr  [DMA_RD_CLIENTS];
  logic [ DMA_LEN_W-1:0] rd_req_bytes [DMA_RD_CLIENTS];
  logic                  rd_data_valid[DMA_RD_CLIENTS];
  logic                  rd_data_ready[DMA_RD_CLIENTS];
  logic [AXI_DATA_W-1:0] rd_data      [DMA_RD_CLIENTS];
  logic                  rd_data_last [DMA_RD_CLIENTS];
  logic                  rd_data_err  [DMA_RD_CLIENTS];
  logic                  wr_req_valid [DMA_WR_CLIENTS];
  logic                  wr_req_ready [DMA_WR_CLIENTS];
  logic [AXI_ADDR_W-1:0] wr_req_addr  [DMA_WR_CLIENTS];
  logic [ DMA_LEN_W-1:0] wr_req_bytes [DMA_WR_CLIENTS];
  logic                  wr_data_valid[DMA_WR_CLIENTS];
  logic                  wr_data_ready[DMA_WR_CLIENTS];
  logic [AXI_DATA_W-1:0] wr_data      [DMA_WR_CLIENTS];
  logic                  wr_done_valid[DMA_WR_CLIENTS];
  logic                  wr_done_err  [DMA_WR_CLIENTS];

  cfec_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req_addr  (rd_req_addr),
      .i_rd_req_bytes (rd_req_bytes),
      .o_rd_data_valid(rd_data_valid),
      .i_rd_data_ready(rd_data_ready),
      .o_rd_data      (rd_data),
      .o_rd_data_last (rd_data_last),
      .o_rd_data_err  (rd_data_err),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req_addr  (wr_req_addr),
      .i_wr_req_bytes (wr_req_bytes),
      .i_wr_data_valid(wr_data_valid),
      .o_wr_data_ready(wr_data_ready),
      .i_wr_data      (wr_data),
      .o_wr_done_valid(wr_done_valid),
      .o_wr_done_err  (wr_done_err)
  );

  // ---------------------------------------------------------------------------
  // JOB QUEUES AND WRITE-BACK
  // ---------------------------------------------------------------------------
  logic dec_job_valid;
  logic dec_job_ready;
  job_t dec_job;
  logic dec_res_valid;
  logic dec_res_ready;
  dec_result_t dec_res;
  logic pay_valid;
  logic pay_ready;
  logic [AXI_DATA_W-1:0] pay_data;
  logic jobq_idle;
  logic dec_busy;
  logic enc_job_ready;
  logic enc_done_valid;
  enc_done_t enc_done;
  logic enc_busy;
  logic enc_build_valid;
  code_t enc_build_code;
  logic enc_ctx_req_valid;
  logic enc_ctx_req_il;
  logic [ENC_CTX_ADDR_W-1:0] enc_ctx_req_addr;
  // The encoder side is left unread in a build without the encoder.
  /* verilator lint_off UNUSEDSIGNAL */
  logic enc_job_valid;
  enc_job_t enc_job;
  logic enc_done_ready;
  logic enc_build_ready;
  logic enc_build_done;
  logic enc_ctx_req_ready;
  logic enc_ctx_rsp_valid;
  logic [DM_ROW_W-1:0] enc_ctx_info_row;
  logic [DM_ROW_W-1:0] enc_ctx_pc_row;
  logic [ENC_IL_LANES-1:0][IL_W-1:0] enc_ctx_il;
  /* verilator lint_on UNUSEDSIGNAL */

  cfec_jobq #(
      .ENCODER(ENCODER),
      .TAIL   (TAIL)
  ) u_jobq (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (cfg),
      .o_req_cons           (hw.req_cons),
      .o_cpl_prod           (hw.cpl_prod),
      .o_cpl_halted         (hw.cpl_halted),
      .o_err_rec            (hw.err_rec),
      .o_err_slot           (hw.err_slot),
      .o_stat_job           (hw.stat_job),
      .o_stat_crc_fail      (hw.stat_crc_fail),
      .o_stat_error         (hw.stat_error),
      .o_stat_retry_ok      (hw.stat_retry_ok),
      .o_cpl_written        (cpl_written),
      .o_job_err_event      (job_err_event),
      .o_cpl_write_err_event(cpl_write_err_event),
      .o_idle               (jobq_idle),
      .o_rd_req_valid       (rd_req_valid[RD_DESC]),
      .i_rd_req_ready       (rd_req_ready[RD_DESC]),
      .o_rd_req_addr        (rd_req_addr[RD_DESC]),
      .o_rd_req_bytes       (rd_req_bytes[RD_DESC]),
      .i_rd_data_valid      (rd_data_valid[RD_DESC]),
      .o_rd_data_ready      (rd_data_ready[RD_DESC]),
      .i_rd_data            (rd_data[RD_DESC]),
      .i_rd_data_last       (rd_data_last[RD_DESC]),
      .i_rd_data_err        (rd_data_err[RD_DESC]),
      .o_tbl_req_valid      (rd_req_valid[RD_TABLE]),
      .i_tbl_req_ready      (rd_req_ready[RD_TABLE]),
      .o_tbl_req_addr       (rd_req_addr[RD_TABLE]),
      .o_tbl_req_bytes      (rd_req_bytes[RD_TABLE]),
      .i_tbl_data_valid     (rd_data_valid[RD_TABLE]),
      .o_tbl_data_ready     (rd_data_ready[RD_TABLE]),
      .i_tbl_data           (rd_data[RD_TABLE]),
      .i_tbl_data_last      (rd_data_last[RD_TABLE]),
      .i_tbl_data_err       (rd_data_err[RD_TABLE]),
      .o_wr_req_valid       (wr_req_valid[WR_JOB]),
      .i_wr_req_ready       (wr_req_ready[WR_JOB]),
      .o_wr_req_addr        (wr_req_addr[WR_JOB]),
      .o_wr_req_bytes       (wr_req_bytes[WR_JOB]),
      .o_wr_data_valid      (wr_data_valid[WR_JOB]),
      .i_wr_data_ready      (wr_data_ready[WR_JOB]),
      .o_wr_data            (wr_data[WR_JOB]),
      .i_wr_done_valid      (wr_done_valid[WR_JOB]),
      .i_wr_done_err        (wr_done_err[WR_JOB]),
      .o_dec_job_valid      (dec_job_valid),
      .i_dec_job_ready      (dec_job_ready),
      .o_dec_job            (dec_job),
      .i_dec_res_valid      (dec_res_valid),
      .o_dec_res_ready      (dec_res_ready),
      .i_dec_res            (dec_res),
      .i_pay_valid          (pay_valid),
      .o_pay_ready          (pay_ready),
      .i_pay_data           (pay_data),
      .o_enc_job_valid      (enc_job_valid),
      .i_enc_job_ready      (enc_job_ready),
      .o_enc_job            (enc_job),
      .i_enc_done_valid     (enc_done_valid),
      .o_enc_done_ready     (enc_done_ready),
      .i_enc_done           (enc_done)
  );

  always_comb begin
    hw.dec_busy = dec_busy;
    hw.enc_busy = enc_busy;
    hw.idle = jobq_idle && !dec_busy && !enc_busy;
    hw.stat_stream_drop = stream_drop;
  end

  // ---------------------------------------------------------------------------
  // ENCODER
  // ---------------------------------------------------------------------------
  if (ENCODER) begin : g_encoder
    cfec_encoder u_encoder (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_job_valid    (enc_job_valid),
        .o_job_ready    (enc_job_ready),
        .i_job          (enc_job),
        .o_done_valid   (enc_done_valid),
        .i_done_ready   (enc_done_ready),
        .o_done         (enc_done),
        .o_busy         (enc_busy),
        .o_build_valid  (enc_build_valid),
        .i_build_ready  (enc_build_ready),
        .o_build_code   (enc_build_code),
        .i_build_done   (enc_build_done),
        .o_ctx_req_valid(enc_ctx_req_valid),
        .i_ctx_req_ready(enc_ctx_req_ready),
        .o_ctx_req_il   (enc_ctx_req_il),
        .o_ctx_req_addr (enc_ctx_req_addr),
        .i_ctx_rsp_valid(enc_ctx_rsp_valid),
        .i_ctx_info_row (enc_ctx_info_row),
        .i_ctx_pc_row   (enc_ctx_pc_row),
        .i_ctx_il       (enc_ctx_il),
        .o_rd_req_valid (rd_req_valid[RD_PAYLOAD]),
        .i_rd_req_ready (rd_req_ready[RD_PAYLOAD]),
        .o_rd_req_addr  (rd_req_addr[RD_PAYLOAD]),
        .o_rd_req_bytes (rd_req_bytes[RD_PAYLOAD]),
        .i_rd_data_valid(rd_data_valid[RD_PAYLOAD]),
        .o_rd_data_ready(rd_data_ready[RD_PAYLOAD]),
        .i_rd_data      (rd_data[RD_PAYLOAD]),
        .i_rd_data_last (rd_data_last[RD_PAYLOAD]),
        .i_rd_data_err  (rd_data_err[RD_PAYLOAD]),
        .o_wr_req_valid (wr_req_valid[WR_ENC]),
        .i_wr_req_ready (wr_req_ready[WR_ENC]),
        .o_wr_req_addr  (wr_req_addr[WR_ENC]),
        .o_wr_req_bytes (wr_req_bytes[WR_ENC]),
        .o_wr_data_valid(wr_data_valid[WR_ENC]),
        .i_wr_data_ready(wr_data_ready[WR_ENC]),
        .o_wr_data      (wr_data[WR_ENC]),
        .i_wr_done_valid(wr_done_valid[WR_ENC]),
        .i_wr_done_err  (wr_done_err[WR_ENC])
    );
  end else begin : g_no_encoder
    assign enc_job_ready = 1'b0;
    assign enc_done_valid = 1'b0;
    assign enc_done = '0;
    assign enc_busy = 1'b0;
    assign enc_build_valid = 1'b0;
    assign enc_build_code = '0;
    assign enc_ctx_req_valid = 1'b0;
    assign enc_ctx_req_il = 1'b0;
    assign enc_ctx_req_addr = '0;
    assign rd_req_valid[RD_PAYLOAD] = 1'b0;
    assign rd_req_addr[RD_PAYLOAD] = '0;
    assign rd_req_bytes[RD_PAYLOAD] = '0;
    assign rd_data_ready[RD_PAYLOAD] = 1'b1;
    assign wr_req_valid[WR_ENC] = 1'b0;
    assign wr_req_addr[WR_ENC] = '0;
    assign wr_req_bytes[WR_ENC] = '0;
    assign wr_data_valid[WR_ENC] = 1'b0;
    assign wr_data[WR_ENC] = '0;
  end

  // ---------------------------------------------------------------------------
  // DECODER JOB PIPELINE
  // ---------------------------------------------------------------------------
  logic load_valid;
  logic load_ready;
  load_cmd_t load;
  logic load_done_valid;
  load_done_t load_done;
  logic half_release_valid;
  logic [HALF_W-1:0] half_release;
  logic build_valid;
  logic build_ready;
  build_cmd_t build;
  logic dec_start_valid;
  logic dec_start_ready;
  dec_start_t dec_start;
  logic dec_done_valid;
  logic [15:0] dec_done_cycles;
  logic dcs_start_valid;
  logic dcs_start_ready;
  dcs_start_t dcs_start;
  logic ctx_release_valid;
  logic [CTX_W-1:0] ctx_release;
  logic dm_release_valid;
  logic [DM_SLOT_W-1:0] dm_release;
  logic dec_stop;
  logic dec_stop_ack;
  logic dec_stop_aborted;
  logic end_valid;
  logic [DM_SLOT_W-1:0] end_dm_slot;
  logic [RETRY_W-1:0] end_attempt;
  flip_list_t end_flip;
  logic retry_valid;
  logic retry_block;

  cfec_dec_ctl u_dec_ctl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_valid         (dec_job_valid),
      .o_job_ready         (dec_job_ready),
      .i_job               (dec_job),
      .o_load_valid        (load_valid),
      .i_load_ready        (load_ready),
      .o_load              (load),
      .i_load_done_valid   (load_done_valid),
      .i_load_done         (load_done),
      .o_half_release_valid(half_release_valid),
      .o_half_release      (half_release),
      .o_build_valid       (build_valid),
      .i_build_ready       (build_ready),
      .o_build             (build),
      .o_dec_start_valid   (dec_start_valid),
      .i_dec_start_ready   (dec_start_ready),
      .o_dec_start         (dec_start),
      .i_dec_done_valid    (dec_done_valid),
      .i_dec_done_cycles   (dec_done_cycles),
      .o_dec_stop          (dec_stop),
      .i_dec_stop_ack      (dec_stop_ack),
      .i_dec_stop_aborted  (dec_stop_aborted),
      .i_end_valid         (end_valid),
      .i_end_dm_slot       (end_dm_slot),
      .i_end_attempt       (end_attempt),
      .i_end_flip          (end_flip),
      .o_dcs_start_valid   (dcs_start_valid),
      .i_dcs_start_ready   (dcs_start_ready),
      .o_dcs_start         (dcs_start),
      .i_ctx_release_valid (ctx_release_valid),
      .i_ctx_release       (ctx_release),
      .i_dm_release_valid  (dm_release_valid),
      .i_dm_release        (dm_release),
      .i_retry_valid       (retry_valid),
      .i_retry_block       (retry_block),
      .o_busy              (dec_busy)
  );

  // ---------------------------------------------------------------------------
  // LLR INGRESS AND RATE RECOVERY
  // ---------------------------------------------------------------------------
  logic [HALF_W-1:0] ch_rd_half;
  logic [4:0] ch_rd_grp[2];
  ch_llr_t ch_rd_llr[2][PE_PER_PATH];

  cfec_ingress u_ingress (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_load_valid        (load_valid),
      .o_load_ready        (load_ready),
      .i_load              (load),
      .o_load_done_valid   (load_done_valid),
      .o_load_done         (load_done),
      .i_half_release_valid(half_release_valid),
      .i_half_release      (half_release),
      .o_rd_req_valid      (rd_req_valid[RD_LLR]),
      .i_rd_req_ready      (rd_req_ready[RD_LLR]),
      .o_rd_req_addr       (rd_req_addr[RD_LLR]),
      .o_rd_req_bytes      (rd_req_bytes[RD_LLR]),
      .i_rd_data_valid     (rd_data_valid[RD_LLR]),
      .o_rd_data_ready     (rd_data_ready[RD_LLR]),
      .i_rd_data           (rd_data[RD_LLR]),
      .i_rd_data_last      (rd_data_last[RD_LLR]),
      .i_rd_data_err       (rd_data_err[RD_LLR]),
      .i_llr_tvalid        (i_llr_tvalid),
      .o_llr_tready        (o_llr_tready),
      .i_llr_tdata         (i_llr_tdata),
      .i_llr_tkeep         (i_llr_tkeep),
      .i_llr_tlast         (i_llr_tlast),
      .i_llr_tid           (i_llr_tid),
      .i_stream_timeout    (cfg.stream_timeout),
      .o_stream_drop       (stream_drop),
      .i_ch_rd_half        (ch_rd_half),
      .i_ch_rd_grp         (ch_rd_grp),
      .o_ch_rd_llr         (ch_rd_llr)
  );

  // ---------------------------------------------------------------------------
  // CODE CONSTRUCTION
  // ---------------------------------------------------------------------------
  logic [IDX_W:0] leaf_count[DEC_CTX];
  logic sched_done[DEC_CTX];
  logic [CTX_W-1:0] leaf_slot;
  logic [LEAF_ADDR_W-1:0] leaf_addr;
  leaf_t leaf;
  logic [CTX_W-1:0] map_slot;
  logic [3:0] map_row;
  logic [DM_ROW_W-1:0] info_row;
  logic [DM_ROW_W-1:0] pc_row;

  cfec_codecon #(
      .L      (L),
      .ENCODER(ENCODER),
      .TAIL   (TAIL)
  ) u_codecon (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_build_valid      (build_valid),
      .o_build_ready      (build_ready),
      .i_build            (build),
      .o_build_done_valid (),
      .o_build_done_slot  (),
      .o_ctx_code         (),
      .o_leaf_count       (leaf_count),
      .o_sched_done       (sched_done),
      .i_leaf_slot        (leaf_slot),
      .i_leaf_addr        (leaf_addr),
      .o_leaf             (leaf),
      .i_map_slot         (map_slot),
      .i_map_row          (map_row),
      .o_info_row         (info_row),
      .o_pc_row           (pc_row),
      .i_enc_build_valid  (enc_build_valid),
      .o_enc_build_ready  (enc_build_ready),
      .i_enc_build_code   (enc_build_code),
      .o_enc_build_done   (enc_build_done),
      .i_enc_ctx_req_valid(enc_ctx_req_valid),
      .o_enc_ctx_req_ready(enc_ctx_req_ready),
      .i_enc_ctx_req_il   (enc_ctx_req_il),
      .i_enc_ctx_req_addr (enc_ctx_req_addr),
      .o_enc_ctx_rsp_valid(enc_ctx_rsp_valid),
      .o_enc_ctx_info_row (enc_ctx_info_row),
      .o_enc_ctx_pc_row   (enc_ctx_pc_row),
      .o_enc_ctx_il       (enc_ctx_il)
  );

  // ---------------------------------------------------------------------------
  // DECODER CORE
  // ---------------------------------------------------------------------------
  metric_t end_metric[L];
  logic end_live[L];
  logic [15:0] end_cycles;
  logic [DM_SLOT_W-1:0] dm_rd_slot;
  logic [SLOT_W-1:0] dm_rd_path;
  logic [3:0] dm_rd_row;
  logic [DM_ROW_W-1:0] dm_rd_data;

  cfec_dec_core #(
      .L   (L),
      .TAIL(TAIL)
  ) u_dec_core (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_valid (dec_start_valid),
      .o_start_ready (dec_start_ready),
      .i_start       (dec_start),
      .o_done_valid  (dec_done_valid),
      .o_done_cycles (dec_done_cycles),
      .i_stop        (dec_stop),
      .o_stop_ack    (dec_stop_ack),
      .o_stop_aborted(dec_stop_aborted),
      .o_leaf_slot   (leaf_slot),
      .o_leaf_addr   (leaf_addr),
      .i_leaf        (leaf),
      .i_leaf_count  (leaf_count),
      .i_sched_done  (sched_done),
      .o_ch_rd_half  (ch_rd_half),
      .o_ch_rd_grp   (ch_rd_grp),
      .i_ch_rd_llr   (ch_rd_llr),
      .o_end_valid   (end_valid),
      .o_end_dm_slot (end_dm_slot),
      .o_end_metric  (end_metric),
      .o_end_live    (end_live),
      .o_end_cycles  (end_cycles),
      .o_end_attempt (end_attempt),
      .o_end_flip    (end_flip),
      .i_dm_rd_slot  (dm_rd_slot),
      .i_dm_rd_path  (dm_rd_path),
      .i_dm_rd_row   (dm_rd_row),
      .o_dm_rd_data  (dm_rd_data)
  );

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  logic [15:0] rnti_table[RNTI_ENTRIES];
  logic rnti_enable[RNTI_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < RNTI_ENTRIES; entry++) begin
      rnti_table[entry]  = cfg.rnti[entry];
      rnti_enable[entry] = cfg.rnti_en[entry];
    end
  end

  cfec_decision #(
      .L(L)
  ) u_decision (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start_valid      (dcs_start_valid),
      .o_start_ready      (dcs_start_ready),
      .i_start            (dcs_start),
      .i_end_valid        (end_valid),
      .i_end_dm_slot      (end_dm_slot),
      .i_end_metric       (end_metric),
      .i_end_live         (end_live),
      .i_end_cycles       (end_cycles),
      .i_end_attempt      (end_attempt),
      .o_dm_rd_slot       (dm_rd_slot),
      .o_dm_rd_path       (dm_rd_path),
      .o_dm_rd_row        (dm_rd_row),
      .i_dm_rd_data       (dm_rd_data),
      .o_map_slot         (map_slot),
      .o_map_row          (map_row),
      .i_info_row         (info_row),
      .i_pc_row           (pc_row),
      .i_rnti             (rnti_table),
      .i_rnti_en          (rnti_enable),
      .o_ctx_release_valid(ctx_release_valid),
      .o_ctx_release      (ctx_release),
      .o_dm_release_valid (dm_release_valid),
      .o_dm_release       (dm_release),
      .o_res_valid        (dec_res_valid),
      .i_res_ready        (dec_res_ready),
      .o_res              (dec_res),
      .o_pay_valid        (pay_valid),
      .i_pay_ready        (pay_ready),
      .o_pay_data         (pay_data),
      .o_retry_valid      (retry_valid),
      .o_retry_block      (retry_block),
      .o_stat_retry       (hw.stat_retry)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  initial begin
    assert (L == 2 || L == 4 || L == 8)
    else $error("list size %0d is not supported", L);
  end

  irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) !$isunknown({o_irq_cpl, o_irq_err}));
`endif

endmodule
