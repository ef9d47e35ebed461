// Loss-free completion of the job rings at four entries per ring for the prover.
module cfec_jobq_formal
  import cfec_pkg::*;
#(
    parameter bit                LIVENESS   = 1'b0,
    parameter int unsigned       WAIT       = 2,       // cycles a fair environment may stall
    parameter int unsigned       LIVE_BOUND = 400,
    parameter int unsigned       AGE_W      = 10,
    parameter bit                RESETS     = 1'b1,    // resets in mid-traffic
    parameter bit                TOGGLE     = 1'b1,    // software clears and sets the ring enables
    parameter bit          [2:0] POST_RINGS = 3'b111,  // request rings that software posts to
    parameter bit                STALLS     = 1'b1     // channels may hold off their answers
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    // software
    input logic [REQ_RINGS-1:0][1:0] i_post_count,
    input logic [REQ_RINGS-1:0]      i_ring_en,
    input logic                      i_cpl_en,
    input logic                      i_cpl_free,
    input logic                      i_err_ack,
    // descriptor memory
    input logic                      i_rd_req_ready,
    input logic                      i_rd_beat,
    input logic                      i_rd_err,
    input logic [          1:0]      i_desc_kind,
    // candidate table memory
    input logic                      i_tbl_req_ready,
    input logic                      i_tbl_beat,
    input logic [          1:0]      i_tbl_kind,
    // decoder
    input logic                      i_dec_job_ready,
    input logic                      i_res_go,
    input logic [          1:0]      i_res_kind,
    input logic                      i_pay_go,
    // write memory
    input logic                      i_wr_req_ready,
    input logic                      i_wr_data_ready,
    input logic                      i_wr_done,
    input logic                      i_wr_done_err,
    // tracked descriptor
    input logic                      i_track,
    input logic [          1:0]      i_track_ring
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned LOG2 = 2;
  localparam int unsigned SLOTS = 1 << LOG2;
  localparam int unsigned ORD_W = 4;  // ordinals kept per ring, above the jobs a ring can hold
  localparam int unsigned ORDS = 1 << ORD_W;
  localparam int unsigned TOTAL_W = ORD_W + 1;
  localparam int unsigned BEATS_W = 5;
  localparam int unsigned DEC_RINGS = 2;  // rings whose jobs pass the decoder
  localparam logic [AXI_ADDR_W-1:0] DEC_BASE = 40'h00_0000_1000;
  localparam logic [AXI_ADDR_W-1:0] BLIND_BASE = 40'h00_0000_2000;
  localparam logic [AXI_ADDR_W-1:0] ENC_BASE = 40'h00_0000_3000;
  localparam logic [AXI_ADDR_W-1:0] CPL_BASE = 40'h00_0000_4000;
  localparam logic [7:0] LLR_REGION = 8'h50;
  localparam logic [7:0] TABLE_REGION = 8'h70;
  localparam logic [7:0] PAYLOAD_REGION = 8'h80;
  localparam logic [9:0] TAG_HIGH = 10'h2B5;
  localparam logic [A_W-1:0] A_DL = A_W'(40);
  localparam logic [A_W-1:0] A_UL = A_W'(200);
  localparam logic [A_W-1:0] A_SHORT = A_W'(4);  // below A_MIN

  // Descriptor kinds, the same four on the decode and blind rings
  localparam logic [1:0] KIND_ONE = 2'd0;  // downlink decode or one candidate
  localparam logic [1:0] KIND_TWO = 2'd1;  // uplink decode or two candidates
  localparam logic [1:0] KIND_PARAM = 2'd2;  // A too small or no candidates
  localparam logic [1:0] KIND_TAIL = 2'd3;  // TAIL_EN set

  // Table entry kinds
  localparam logic [1:0] ENTRY_SHORT = 2'd2;  // A too small
  localparam logic [1:0] ENTRY_READ_ERR = 2'd3;

  // Fair-environment channels
  localparam int unsigned CH_RD_REQ = 0;
  localparam int unsigned CH_RD_BEAT = 1;
  localparam int unsigned CH_DEC_JOB = 2;
  localparam int unsigned CH_RESULT = 3;
  localparam int unsigned CH_PAYLOAD = 4;
  localparam int unsigned CH_WR_REQ = 5;
  localparam int unsigned CH_WR_DATA = 6;
  localparam int unsigned CH_WR_DONE = 7;
  localparam int unsigned CH_CPL_FREE = 8;
  localparam int unsigned CH_ERR_ACK = 9;
  localparam int unsigned CH_TBL_REQ = 10;
  localparam int unsigned CH_TBL_BEAT = 11;
  localparam int unsigned CHANNELS = 12;
  localparam int unsigned STALL_W = 4;

  typedef logic [LOG2-1:0] slot_t;
  typedef logic [ORD_W-1:0] ord_t;
  typedef logic [TOTAL_W-1:0] total_t;

  typedef struct packed {
    logic [1:0] ring;
    slot_t      slot;
  } read_t;

  typedef struct packed {
    ord_t ord;
    logic two;  // two candidates
  } table_t;

  // Job as the decoder returns it, and where it stands in the model
  typedef struct packed {
    ring_e                 ring;
    logic [RING_IDX_W-1:0] index;
    logic [15:0]           tag;
    logic [A_W-1:0]        a;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [CAND_IDX_W-1:0] cand_index;
    logic                  cand_last;
    logic                  cand_entry;
    status_e               status;
    logic                  blind;
    ord_t                  ord;
    logic                  first;
    logic                  last;
    logic                  entry;
  } answer_t;

  typedef struct packed {
    logic kind_record;
    logic blind;
    ord_t ord;  // payload: job ordinal, record: slot
    logic cand;
  } write_t;

  function automatic logic [15:0] tag_of(input logic [1:0] ring, input ord_t ord);
    return {TAG_HIGH, ring, ord};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] payload_addr(input logic blind, input ord_t ord,
                                                         input logic cand);
    return {PAYLOAD_REGION, 19'h0, blind, ord, 2'b00, cand, 5'h00};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] table_addr(input ord_t ord);
    return {TABLE_REGION, 20'h0, ord, 8'h00};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] llr_addr(input ord_t ord, input logic cand);
    return {LLR_REGION, 19'h0, ord, cand, 8'h00};
  endfunction

  function automatic status_e fetch_status(input logic read_err, input logic [1:0] kind);
    if (read_err) return ST_DESC_READ_ERR;
    if (kind == KIND_PARAM) return ST_PARAM_ERR;
    if (kind == KIND_TAIL) return ST_UNSUPPORTED;
    return ST_OK;
  endfunction

  // ---------------------------------------------------------------------------
  // RESET AT START
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  reset_later_m :
  assume property (@(posedge i_clk) RESETS || !started_r || i_rst_n);

  logic checking;
  assign checking = started_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // DEVICE UNDER PROOF
  // ---------------------------------------------------------------------------
  regs_cfg_t                                    cfg;
  logic        [ REQ_RINGS-1:0][RING_IDX_W-1:0] req_cons;
  logic        [RING_IDX_W-1:0]                 cpl_prod;
  logic                                         cpl_halted;
  cpl_t                                         err_rec;
  logic        [RING_IDX_W-1:0]                 err_slot;
  logic                                         rd_req_valid;
  logic                                         rd_req_ready;
  logic        [AXI_ADDR_W-1:0]                 rd_req_addr;
  logic        [ DMA_LEN_W-1:0]                 rd_req_bytes;
  logic                                         rd_data_valid;
  logic                                         rd_data_ready;
  logic        [AXI_DATA_W-1:0]                 rd_data;
  logic                                         rd_data_last;
  logic                                         rd_data_err;
  logic                                         tbl_req_valid;
  logic                                         tbl_req_ready;
  logic        [AXI_ADDR_W-1:0]                 tbl_req_addr;
  logic        [ DMA_LEN_W-1:0]                 tbl_req_bytes;
  logic                                         tbl_data_valid;
  logic                                         tbl_data_ready;
  logic        [AXI_DATA_W-1:0]                 tbl_data;
  logic                                         tbl_data_last;
  logic                                         tbl_data_err;
  logic                                         wr_req_valid;
  logic                                         wr_req_ready;
  logic        [AXI_ADDR_W-1:0]                 wr_req_addr;
  logic        [ DMA_LEN_W-1:0]                 wr_req_bytes;
  logic                                         wr_data_valid;
  logic                                         wr_data_ready;
  logic        [AXI_DATA_W-1:0]                 wr_data;
  logic                                         wr_done_valid;
  logic                                         wr_done_err;
  logic                                         dec_job_valid;
  logic                                         dec_job_ready;
  job_t                                         dec_job;
  logic                                         dec_res_valid;
  logic                                         dec_res_ready;
  dec_result_t                                  dec_res;
  logic                                         pay_valid;
  logic                                         pay_ready;
  logic        [AXI_DATA_W-1:0]                 pay_data;

  // The build without the encoder and tail mode: encode and TAIL_EN descriptors take the
  // same ring path as any descriptor that fails its checks.
  cfec_jobq #(
      .ENCODER(1'b0),
      .TAIL   (1'b0)
  ) u_jobq (
      .o_enc_job_valid      (),
      .i_enc_job_ready      (1'b0),
      .o_enc_job            (),
      .i_enc_done_valid     (1'b0),
      .o_enc_done_ready     (),
      .i_enc_done           ('0),
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_cfg                (cfg),
      .o_req_cons           (req_cons),
      .o_cpl_prod           (cpl_prod),
      .o_cpl_halted         (cpl_halted),
      .o_err_rec            (err_rec),
      .o_err_slot           (err_slot),
      .o_stat_job           (),
      .o_stat_crc_fail      (),
      .o_stat_error         (),
      .o_cpl_written        (),
      .o_job_err_event      (),
      .o_cpl_write_err_event(),
      .o_idle               (),
      .o_rd_req_valid       (rd_req_valid),
      .i_rd_req_ready       (rd_req_ready),
      .o_rd_req_addr        (rd_req_addr),
      .o_rd_req_bytes       (rd_req_bytes),
      .i_rd_data_valid      (rd_data_valid),
      .o_rd_data_ready      (rd_data_ready),
      .i_rd_data            (rd_data),
      .i_rd_data_last       (rd_data_last),
      .i_rd_data_err        (rd_data_err),
      .o_tbl_req_valid      (tbl_req_valid),
      .i_tbl_req_ready      (tbl_req_ready),
      .o_tbl_req_addr       (tbl_req_addr),
      .o_tbl_req_bytes      (tbl_req_bytes),
      .i_tbl_data_valid     (tbl_data_valid),
      .o_tbl_data_ready     (tbl_data_ready),
      .i_tbl_data           (tbl_data),
      .i_tbl_data_last      (tbl_data_last),
      .i_tbl_data_err       (tbl_data_err),
      .o_wr_req_valid       (wr_req_valid),
      .i_wr_req_ready       (wr_req_ready),
      .o_wr_req_addr        (wr_req_addr),
      .o_wr_req_bytes       (wr_req_bytes),
      .o_wr_data_valid      (wr_data_valid),
      .i_wr_data_ready      (wr_data_ready),
      .o_wr_data            (wr_data),
      .i_wr_done_valid      (wr_done_valid),
      .i_wr_done_err        (wr_done_err),
      .o_dec_job_valid      (dec_job_valid),
      .i_dec_job_ready      (dec_job_ready),
      .o_dec_job            (dec_job),
      .i_dec_res_valid      (dec_res_valid),
      .o_dec_res_ready      (dec_res_ready),
      .i_dec_res            (dec_res),
      .i_pay_valid          (pay_valid),
      .o_pay_ready          (pay_ready),
      .i_pay_data           (pay_data)
  );

  // ---------------------------------------------------------------------------
  // FAIRNESS
  // ---------------------------------------------------------------------------
  // A fair environment answers every offer within WAIT cycles; otherwise it may stall forever.
  logic [CHANNELS-1:0]              wish;
  logic [CHANNELS-1:0]              offer;
  logic [CHANNELS-1:0]              grant;
  logic [CHANNELS-1:0][STALL_W-1:0] stall_r;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_fair
    assign grant[channel] = wish[channel] || !STALLS ||
        (LIVENESS && (stall_r[channel] == STALL_W'(WAIT - 1)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !offer[channel] || grant[channel]) begin
        stall_r[channel] <= '0;
      end else begin
        stall_r[channel] <= stall_r[channel] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE
  // ---------------------------------------------------------------------------
  logic   [          1:0]            track_ring_r;
  total_t [REQ_RINGS-1:0]            post_total_r;
  logic   [REQ_RINGS-1:0][      1:0] post_amount;
  ord_t   [REQ_RINGS-1:0][SLOTS-1:0] slot_ord_r;
  slot_t                             sw_cons_r;
  slot_t                             commit_slot_r;
  logic                              phase_r;
  logic   [REQ_RINGS-1:0]            ring_en;
  logic                              cpl_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_ring_r <= (i_track_ring == 2'd3) ? 2'd0 : i_track_ring;
    end
  end

  // Software posts only into free slots, as it sees them through CONS.
  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      logic [LOG2-1:0] used;
      logic [1:0] room;
      used = slot_t'(post_total_r[ring]) - slot_t'(req_cons[ring]);
      room = 2'(SLOTS - 1) - 2'(used);
      post_amount[ring] = (i_post_count[ring] < room) ? i_post_count[ring] : room;
      if (!POST_RINGS[ring]) post_amount[ring] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_total_r <= '0;
    end else begin
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        post_total_r[ring] <= post_total_r[ring] + TOTAL_W'(post_amount[ring]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      for (int step = 0; step < SLOTS - 1; step++) begin
        if (2'(step) < post_amount[ring]) begin
          slot_ord_r[ring][slot_t'(post_total_r[ring])+slot_t'(step)] <=
              ord_t'(post_total_r[ring]) + ord_t'(step);
        end
      end
    end
  end

  assign ring_en = (LIVENESS || !TOGGLE) ? '1 : i_ring_en;
  assign cpl_en  = (LIVENESS || !TOGGLE) ? 1'b1 : i_cpl_en;

  always_comb begin
    cfg = '0;
    cfg.ring_en = {cpl_en, ring_en};
    cfg.ring_base[RING_DEC] = DEC_BASE;
    cfg.ring_base[RING_BLIND] = BLIND_BASE;
    cfg.ring_base[RING_ENC] = ENC_BASE;
    cfg.ring_base[RING_CPL] = CPL_BASE;
    for (int ring = 0; ring < RINGS; ring++) begin
      cfg.ring_log2[ring] = 4'(LOG2);
    end
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      cfg.req_prod[ring] = RING_IDX_W'(slot_t'(post_total_r[ring]));
    end
    cfg.cpl_cons = RING_IDX_W'(sw_cons_r);
    cfg.scale_factor = 8'd1;
    cfg.err_ack = grant[CH_ERR_ACK];
  end

  assign wish[CH_ERR_ACK]   = i_err_ack;
  assign offer[CH_ERR_ACK]  = cpl_halted;

  // Completion ring consumer
  assign wish[CH_CPL_FREE]  = i_cpl_free;
  assign offer[CH_CPL_FREE] = (sw_cons_r != commit_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_cons_r <= '0;
    end else if (offer[CH_CPL_FREE] && grant[CH_CPL_FREE]) begin
      sw_cons_r <= sw_cons_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR MEMORY
  // ---------------------------------------------------------------------------
  logic                                  rd_accept;
  logic                                  rd_addr_ok;
  read_t                                 rd_target;
  logic                                  readq_full;
  logic                                  readq_empty;
  read_t                                 readq_head;
  logic                                  rd_second_r;
  logic                                  rd_err_r;
  ord_t                                  rd_ord_r;
  logic   [          1:0]                rd_kind_r;
  ord_t                                  head_ord;
  logic   [          1:0]                head_kind;
  logic                                  rd_fire;
  logic                                  rd_done;
  logic                                  rd_err_total;
  total_t [REQ_RINGS-1:0]                read_total_r;
  total_t [REQ_RINGS-1:0]                fetched_total_r;
  logic   [REQ_RINGS-1:0][ORDS-1:0]      read_err_r;
  logic   [REQ_RINGS-1:0][ORDS-1:0][1:0] desc_kind_r;

  assign wish[CH_RD_REQ] = i_rd_req_ready;
  assign offer[CH_RD_REQ] = rd_req_valid && !readq_full;
  assign rd_req_ready = grant[CH_RD_REQ] && !readq_full;
  assign rd_accept = rd_req_valid && rd_req_ready;

  assign rd_addr_ok = (rd_req_addr[AXI_ADDR_W-1:14] == '0) && (rd_req_addr[13:12] != 2'd0) &&
      (rd_req_addr[11:7] == '0) && (rd_req_addr[4:0] == '0) &&
      (rd_req_bytes == DMA_LEN_W'(DESC_BYTES));
  assign rd_target.ring = rd_req_addr[13:12] - 2'd1;
  assign rd_target.slot = rd_req_addr[6:5];

  cfec_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(8)
  ) u_readq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rd_accept),
      .i_push_data(rd_target),
      .o_full     (readq_full),
      .i_pop      (rd_done),
      .o_pop_data (readq_head),
      .o_empty    (readq_empty),
      .o_count    ()
  );

  assign wish[CH_RD_BEAT]  = i_rd_beat;
  assign offer[CH_RD_BEAT] = !readq_empty;
  assign rd_data_valid     = !readq_empty && grant[CH_RD_BEAT];
  assign rd_fire           = rd_data_valid && rd_data_ready;
  assign rd_done           = rd_fire && rd_second_r;
  assign rd_data_last      = rd_second_r;
  assign head_ord          = slot_ord_r[readq_head.ring][readq_head.slot];
  assign head_kind         = rd_second_r ? rd_kind_r : i_desc_kind;
  assign rd_err_total      = i_rd_err || rd_err_r;
  assign rd_data_err       = rd_err_total;

  // Four descriptor kinds stand for the rest, as their fields only steer the status. Each
  // ordinal has its own table, LLR and result addresses, so a job that strays is caught.
  desc_t desc_image;

  always_comb begin
    desc_image = '0;
    desc_image.w0.tag = tag_of(readq_head.ring, head_ord);
    desc_image.w0.link = LINK_DL;
    desc_image.w0.tail_en = (head_kind == KIND_TAIL);
    if (readq_head.ring == 2'(RING_BLIND)) begin
      case (head_kind)
        KIND_ONE, KIND_TAIL: desc_image.w1.a = A_W'(1);
        KIND_TWO: desc_image.w1.a = A_W'(2);
        default: desc_image.w1.a = '0;
      endcase
      desc_image.in_addr  = 64'(table_addr(head_ord));
      desc_image.out_addr = 64'(payload_addr(1'b1, head_ord, 1'b0));
    end else begin
      desc_image.w1.a = A_DL;
      desc_image.w1.e = E_W'(432);
      if (head_kind == KIND_TWO) begin
        desc_image.w0.link = LINK_UL;
        desc_image.w1.a = A_UL;
        desc_image.w1.e = E_W'(1024);
      end else if (head_kind == KIND_PARAM) begin
        desc_image.w1.a = A_SHORT;
      end
      desc_image.in_addr  = 64'h0000_0050_0000_0000;
      desc_image.out_addr = 64'(payload_addr(1'b0, head_ord, 1'b0));
    end
  end

  // The first beat carries words 0 to 3, whose tag names the lap of the slot.
  assign rd_data = rd_second_r ? desc_image[DESC_W-1:AXI_DATA_W] : desc_image[AXI_DATA_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_second_r <= 1'b0;
      rd_err_r <= 1'b0;
      rd_ord_r <= '0;
      rd_kind_r <= '0;
      read_total_r <= '0;
      fetched_total_r <= '0;
    end else begin
      if (rd_fire) begin
        rd_second_r <= !rd_second_r;
        rd_err_r <= rd_second_r ? 1'b0 : i_rd_err;
        if (!rd_second_r) begin
          rd_ord_r  <= head_ord;
          rd_kind_r <= i_desc_kind;
        end
      end
      if (rd_accept) begin
        read_total_r[rd_target.ring] <= read_total_r[rd_target.ring] + 1'b1;
      end
      if (rd_done) begin
        fetched_total_r[readq_head.ring] <= fetched_total_r[readq_head.ring] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_done) begin
      read_err_r[readq_head.ring][rd_ord_r] <= rd_err_total;
      desc_kind_r[readq_head.ring][rd_ord_r] <= rd_kind_r;
    end
  end

  // ---------------------------------------------------------------------------
  // CANDIDATE TABLE MEMORY
  // ---------------------------------------------------------------------------
  logic         tbl_accept;
  table_t       tbl_target;
  logic         tblq_full;
  logic         tblq_empty;
  table_t       tblq_head;
  logic         tbl_hold_r;
  logic   [1:0] tbl_kind_r;
  logic   [1:0] tbl_kind;
  logic         tbl_cand_r;
  logic         tbl_fire;
  logic   [1:0] served_kind_r;
  cand_t        entry_image;

  assign wish[CH_TBL_REQ] = i_tbl_req_ready;
  assign offer[CH_TBL_REQ] = tbl_req_valid && !tblq_full;
  assign tbl_req_ready = grant[CH_TBL_REQ] && !tblq_full;
  assign tbl_accept = tbl_req_valid && tbl_req_ready;
  assign tbl_target.ord = tbl_req_addr[8+:ORD_W];
  assign tbl_target.two = (tbl_req_bytes == DMA_LEN_W'(2 * CAND_BYTES));

  cfec_fifo #(
      .WIDTH($bits(table_t)),
      .DEPTH(2)
  ) u_tableq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (tbl_accept),
      .i_push_data(tbl_target),
      .o_full     (tblq_full),
      .i_pop      (tbl_fire && tbl_data_last),
      .o_pop_data (tblq_head),
      .o_empty    (tblq_empty),
      .o_count    ()
  );

  // A beat once offered stays until taken, with the same entry.
  assign wish[CH_TBL_BEAT]  = i_tbl_beat;
  assign offer[CH_TBL_BEAT] = !tblq_empty && !tbl_hold_r;
  assign tbl_data_valid     = !tblq_empty && (tbl_hold_r || grant[CH_TBL_BEAT]);
  assign tbl_fire           = tbl_data_valid && tbl_data_ready;
  assign tbl_kind           = tbl_hold_r ? tbl_kind_r : i_tbl_kind;
  assign tbl_data_last      = (tbl_cand_r == tblq_head.two);
  assign tbl_data_err       = (tbl_kind == ENTRY_READ_ERR);

  always_comb begin
    entry_image = '0;
    entry_image.llr_addr = 64'(llr_addr(tblq_head.ord, tbl_cand_r));
    entry_image.w2.a = (tbl_kind == ENTRY_SHORT) ? A_SHORT : A_DL;
    entry_image.w2.e = E_W'(432);
  end

  assign tbl_data = AXI_DATA_W'(entry_image);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_hold_r <= 1'b0;
      tbl_cand_r <= 1'b0;
    end else begin
      tbl_hold_r <= tbl_data_valid && !tbl_data_ready;
      if (tbl_fire) begin
        tbl_cand_r <= !tbl_data_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tbl_kind_r <= tbl_kind;
    if (tbl_fire) begin
      served_kind_r <= tbl_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // DISPATCH ORDER
  // ---------------------------------------------------------------------------
  logic                    dec_job_fire;
  logic                    disp_blind;
  ord_t                    disp_ord;
  logic                    disp_read_err;
  logic    [          1:0] disp_kind;
  status_e                 disp_status;
  logic                    disp_whole;
  logic                    disp_last;
  logic    [DEC_RINGS-1:0] disp_ring_hit;
  total_t  [DEC_RINGS-1:0] disp_total_r;
  logic                    disp_cand_r;
  logic                    dispatch_ok;
  logic                    table_ok;

  // Next job of each ring
  always_comb begin
    disp_blind = (dec_job.ring == RING_BLIND);
    disp_ord = ord_t'(disp_total_r[disp_blind]);
    disp_read_err = read_err_r[disp_blind][disp_ord];
    disp_kind = desc_kind_r[disp_blind][disp_ord];
    disp_status = fetch_status(disp_read_err, disp_kind);
    disp_whole = (disp_status != ST_OK);
    disp_last = !disp_blind || disp_whole || (disp_kind != KIND_TWO) || disp_cand_r;

    dispatch_ok = ((dec_job.ring == RING_DEC) || disp_blind) &&
        (disp_total_r[disp_blind] != fetched_total_r[disp_blind]) &&
        (dec_job.index == RING_IDX_W'(slot_t'(disp_ord))) &&
        (dec_job.tag == (disp_read_err ? 16'h0 : tag_of(dec_job.ring, disp_ord))) &&
        (dec_job.cand_last == disp_last) && (dec_job.cand_entry == (disp_blind && !disp_whole)) &&
        (dec_job.cand_index == CAND_IDX_W'(disp_blind && disp_cand_r));
    if (!disp_blind) begin
      dispatch_ok = dispatch_ok && (dec_job.status == disp_status);
      if (!disp_read_err) begin
        dispatch_ok = dispatch_ok && (dec_job.out_addr == payload_addr(1'b0, disp_ord, 1'b0)) &&
            (dec_job.a ==
             ((disp_kind == KIND_TWO) ? A_UL : (disp_kind == KIND_PARAM) ? A_SHORT : A_DL));
      end
    end else if (disp_whole) begin
      dispatch_ok = dispatch_ok && (dec_job.status == disp_status);
    end else begin
      dispatch_ok = dispatch_ok &&
          (dec_job.status == ((served_kind_r == ENTRY_READ_ERR) ? ST_TABLE_ERR :
                              (served_kind_r == ENTRY_SHORT) ? ST_PARAM_ERR : ST_OK)) &&
          (dec_job.a == ((served_kind_r == ENTRY_SHORT) ? A_SHORT : A_DL)) &&
          (dec_job.in_addr == llr_addr(disp_ord, disp_cand_r)) &&
          (dec_job.out_addr == payload_addr(1'b1, disp_ord, disp_cand_r));
    end

    for (int ring = 0; ring < DEC_RINGS; ring++) begin
      disp_ring_hit[ring] = dec_job_fire && (dec_job.ring == ring_e'(ring));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_total_r <= '0;
      disp_cand_r  <= 1'b0;
    end else begin
      for (int ring = 0; ring < DEC_RINGS; ring++) begin
        if (disp_ring_hit[ring] && disp_last) begin
          disp_total_r[ring] <= disp_total_r[ring] + 1'b1;
        end
      end
      if (dec_job_fire && disp_blind) begin
        disp_cand_r <= !disp_last;
      end
    end
  end

  // Table reads of descriptors in flight
  always_comb begin
    ord_t table_ord;
    ord_t table_age;
    ord_t table_fetched;
    table_ord = tbl_target.ord;
    table_age = table_ord - ord_t'(disp_total_r[RING_BLIND]);
    table_fetched = ord_t'(fetched_total_r[RING_BLIND]) - ord_t'(disp_total_r[RING_BLIND]);
    table_ok = (tbl_req_addr == table_addr(table_ord)) && (table_age < table_fetched) &&
        (fetch_status(read_err_r[RING_BLIND][table_ord], desc_kind_r[RING_BLIND][table_ord]) ==
         ST_OK) && (tbl_req_bytes == DMA_LEN_W'((desc_kind_r[RING_BLIND][table_ord] == KIND_TWO) ?
                                                2 * CAND_BYTES : CAND_BYTES));
  end

  // ---------------------------------------------------------------------------
  // DECODER
  // ---------------------------------------------------------------------------
  logic                  answerq_full;
  logic                  answerq_empty;
  answer_t               answer_push;
  answer_t               answer_head;
  logic                  dec_res_fire;
  logic                  res_offer_r;
  logic                  pay_offer_r;
  logic    [BEATS_W-1:0] pay_left_r;

  // The decoder hands back the job as dispatched, with a status of its own choosing.
  always_comb begin
    answer_push.ring = dec_job.ring;
    answer_push.index = dec_job.index;
    answer_push.tag = dec_job.tag;
    answer_push.a = dec_job.a;
    answer_push.out_addr = dec_job.out_addr;
    answer_push.cand_index = dec_job.cand_index;
    answer_push.cand_last = dec_job.cand_last;
    answer_push.cand_entry = dec_job.cand_entry;
    if (dec_job.status != ST_OK) begin
      answer_push.status = dec_job.status;
    end else begin
      case (i_res_kind)
        2'd0: answer_push.status = ST_OK;
        2'd1: answer_push.status = ST_CRC_FAIL;
        2'd2: answer_push.status = ST_LLR_READ_ERR;
        default: answer_push.status = ST_LENGTH_ERR;
      endcase
    end
    answer_push.blind = disp_blind;
    answer_push.ord   = disp_ord;
    answer_push.first = !disp_blind || !disp_cand_r;
    answer_push.last  = disp_last;
    answer_push.entry = disp_blind && !disp_whole;
  end

  assign wish[CH_DEC_JOB]  = i_dec_job_ready;
  assign offer[CH_DEC_JOB] = dec_job_valid && !answerq_full;
  assign dec_job_ready     = grant[CH_DEC_JOB] && !answerq_full;
  assign dec_job_fire      = dec_job_valid && dec_job_ready;

  cfec_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(2)
  ) u_answerq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (dec_job_fire),
      .i_push_data(answer_push),
      .o_full     (answerq_full),
      .i_pop      (dec_res_fire),
      .o_pop_data (answer_head),
      .o_empty    (answerq_empty),
      .o_count    ()
  );

  assign wish[CH_RESULT]  = i_res_go;
  assign offer[CH_RESULT] = !answerq_empty && !res_offer_r;
  assign dec_res_valid    = !answerq_empty && (res_offer_r || grant[CH_RESULT]);
  assign dec_res_fire     = dec_res_valid && dec_res_ready;

  always_comb begin
    dec_res = '0;
    dec_res.job.ring = answer_head.ring;
    dec_res.job.index = answer_head.index;
    dec_res.job.tag = answer_head.tag;
    dec_res.job.a = answer_head.a;
    dec_res.job.out_addr = answer_head.out_addr;
    dec_res.job.cand_index = answer_head.cand_index;
    dec_res.job.cand_last = answer_head.cand_last;
    dec_res.job.cand_entry = answer_head.cand_entry;
    dec_res.status = answer_head.status;
    dec_res.cycles = answer_head.tag;
  end

  assign wish[CH_PAYLOAD]  = i_pay_go;
  assign offer[CH_PAYLOAD] = (pay_left_r != '0) && !pay_offer_r;
  assign pay_valid         = (pay_left_r != '0) && (pay_offer_r || grant[CH_PAYLOAD]);
  assign pay_data          = AXI_DATA_W'(pay_left_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_offer_r <= 1'b0;
      pay_offer_r <= 1'b0;
      pay_left_r  <= '0;
    end else begin
      res_offer_r <= dec_res_valid && !dec_res_ready;
      pay_offer_r <= pay_valid && !pay_ready;
      if (dec_res_fire && (answer_head.status == ST_OK)) begin
        pay_left_r <= BEATS_W'(((A_W + 1)'(answer_head.a) + (A_W + 1)'(AXI_DATA_W - 1)) >> 7);
      end else if (pay_valid && pay_ready) begin
        pay_left_r <= pay_left_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  logic                                  res_ok;
  logic                                  res_bad;
  logic   [          1:0]                res_pass;
  logic                                  res_cand_err;
  logic   [          3:0]                res_final;
  logic   [          1:0]                res_pass_r;
  logic                                  res_cand_err_r;
  total_t [DEC_RINGS-1:0]                res_total_r;
  logic   [DEC_RINGS-1:0][ORDS-1:0][3:0] result_status_r;
  logic   [     ORDS-1:0][     1:0]      result_pass_r;

  // Blind totals restart with the first candidate, and the last one sets the descriptor's status.
  always_comb begin
    res_ok = (answer_head.status == ST_OK);
    res_bad = !res_ok && (answer_head.status != ST_CRC_FAIL);
    res_pass = (answer_head.first ? 2'd0 : res_pass_r) + 2'(answer_head.entry && res_ok);
    res_cand_err = (!answer_head.first && res_cand_err_r) || (answer_head.entry && res_bad);
    if (answer_head.entry) begin
      res_final = res_cand_err ? 4'(ST_CAND_ERR) : 4'(ST_OK);
    end else begin
      res_final = 4'(answer_head.status);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_total_r <= '0;
    end else if (dec_res_fire && answer_head.last) begin
      res_total_r[answer_head.blind] <= res_total_r[answer_head.blind] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_res_fire) begin
      res_pass_r <= res_pass;
      res_cand_err_r <= res_cand_err;
      if (answer_head.last) begin
        result_status_r[answer_head.blind][answer_head.ord] <= res_final;
        if (answer_head.blind) begin
          result_pass_r[answer_head.ord] <= res_pass;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE MEMORY
  // ---------------------------------------------------------------------------
  logic                 wr_accept;
  logic                 wr_is_record;
  logic                 wr_is_payload;
  slot_t                wr_slot;
  logic   [BEATS_W-1:0] wr_left_r;
  write_t               wr_current_r;
  logic                 wr_fire;
  logic                 wr_last;
  logic                 doneq_full;
  logic                 doneq_empty;
  write_t               doneq_head;
  logic                 done_fire;
  logic                 done_err;
  logic                 record_busy_r;
  cpl_t                 record_r;
  cpl_t                 record_beat;
  logic                 fail_pending_r;
  cpl_t                 fail_record_r;
  slot_t                fail_slot_r;
  logic                 fail_used_r;
  logic                 commit;

  assign wr_is_record = (wr_req_addr[AXI_ADDR_W-1:6] == CPL_BASE[AXI_ADDR_W-1:6]) &&
      (wr_req_addr[3:0] == '0) && (wr_req_bytes == DMA_LEN_W'(CPL_BYTES));
  assign wr_is_payload = (wr_req_addr[AXI_ADDR_W-1:32] == PAYLOAD_REGION) &&
      (wr_req_addr[31:13] == '0) && (wr_req_addr[7:6] == '0) && (wr_req_addr[4:0] == '0) &&
      (wr_req_addr[12] || !wr_req_addr[5]) && (wr_req_bytes != '0) &&
      (wr_req_bytes <= DMA_LEN_W'(AXI_MAX_BURST * BYTES_PER_BEAT));
  assign wr_slot = wr_req_addr[5:4];

  assign wish[CH_WR_REQ] = i_wr_req_ready;
  assign offer[CH_WR_REQ] = wr_req_valid && (wr_left_r == '0) && !doneq_full;
  assign wr_req_ready = grant[CH_WR_REQ] && (wr_left_r == '0) && !doneq_full;
  assign wr_accept = wr_req_valid && wr_req_ready;

  // Data is taken with its request or after it, never before, as a slave may choose.
  logic                 wr_new;
  write_t               wr_request;
  logic   [BEATS_W-1:0] wr_request_beats;
  write_t               wr_beat_owner;
  logic   [BEATS_W-1:0] wr_beat_left;

  assign wr_new = (wr_left_r == '0);
  assign wr_request.kind_record = !wr_is_payload;
  assign wr_request.blind = wr_is_payload && wr_req_addr[12];
  assign wr_request.ord = wr_is_payload ? wr_req_addr[8+:ORD_W] : ord_t'(wr_slot);
  assign wr_request.cand = wr_is_payload && wr_req_addr[5];
  assign wr_request_beats = BEATS_W'((wr_req_bytes + DMA_LEN_W'(BYTES_PER_BEAT - 1)) >> 4);
  assign wr_beat_owner = wr_new ? wr_request : wr_current_r;
  assign wr_beat_left = wr_new ? wr_request_beats : wr_left_r;

  assign wish[CH_WR_DATA] = i_wr_data_ready;
  assign offer[CH_WR_DATA] = wr_data_valid && (!wr_new || wr_accept);
  assign wr_data_ready = grant[CH_WR_DATA] && (!wr_new || wr_accept);
  assign wr_fire = wr_data_valid && wr_data_ready;
  assign wr_last = wr_fire && (wr_beat_left == BEATS_W'(1));
  assign record_beat = cpl_t'(wr_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_left_r <= '0;
      wr_current_r <= '0;
    end else begin
      if (wr_accept) begin
        wr_current_r <= wr_request;
      end
      if (wr_accept || wr_fire) begin
        wr_left_r <= wr_beat_left - BEATS_W'(wr_fire);
      end
    end
  end

  cfec_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(4)
  ) u_doneq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (wr_last),
      .i_push_data(wr_beat_owner),
      .o_full     (doneq_full),
      .i_pop      (done_fire),
      .o_pop_data (doneq_head),
      .o_empty    (doneq_empty),
      .o_count    ()
  );

  // A fair environment fails at most one record write, so that a retry always ends.
  assign wish[CH_WR_DONE]  = i_wr_done;
  assign offer[CH_WR_DONE] = !doneq_empty;
  assign wr_done_valid     = !doneq_empty && grant[CH_WR_DONE];
  assign done_fire         = wr_done_valid;
  assign done_err          = i_wr_done_err && !(LIVENESS && doneq_head.kind_record && fail_used_r);
  assign wr_done_err       = done_err;
  assign commit            = done_fire && doneq_head.kind_record && !done_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_busy_r <= 1'b0;
      fail_pending_r <= 1'b0;
      fail_used_r <= 1'b0;
      commit_slot_r <= '0;
      phase_r <= 1'b1;
    end else begin
      if (wr_accept && !wr_is_payload) begin
        record_busy_r <= 1'b1;
      end else if (done_fire && doneq_head.kind_record) begin
        record_busy_r <= 1'b0;
      end
      if (done_fire && doneq_head.kind_record && done_err) begin
        fail_pending_r <= 1'b1;
        fail_used_r <= 1'b1;
      end else if (commit) begin
        fail_pending_r <= 1'b0;
      end
      if (commit) begin
        commit_slot_r <= commit_slot_r + 1'b1;
        if (commit_slot_r == slot_t'(SLOTS - 1)) begin
          phase_r <= !phase_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_fire && wr_beat_owner.kind_record) begin
      record_r <= record_beat;
    end
    if (done_fire && doneq_head.kind_record && done_err) begin
      fail_record_r <= record_r;
      fail_slot_r   <= slot_t'(doneq_head.ord);
    end
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD AND ENTRY WRITES
  // ---------------------------------------------------------------------------
  // Writes each job owes, counted from its result to the write responses
  logic                                pay_done;
  logic [DEC_RINGS-1:0][ORDS-1:0][1:0] writes_open_r;
  logic [DEC_RINGS-1:0][ORDS-1:0][1:0] writes_open_nxt;
  logic [DEC_RINGS-1:0][ORDS-1:0]      pay_err_r;
  logic                                last_entry_valid_r;
  ord_t                                last_entry_ord_r;
  logic                                last_entry_cand_r;
  logic                                payload_ok;
  logic                                pay_done_ok;

  assign pay_done = done_fire && !doneq_head.kind_record;

  always_comb begin
    writes_open_nxt = writes_open_r;
    if (dec_res_fire) begin
      writes_open_nxt[answer_head.blind][answer_head.ord] =
          (answer_head.first ? 2'd0 : writes_open_r[answer_head.blind][answer_head.ord]) +
          2'(answer_head.blind ? answer_head.entry : res_ok);
    end
    if (pay_done) begin
      writes_open_nxt[doneq_head.blind][doneq_head.ord] =
          writes_open_nxt[doneq_head.blind][doneq_head.ord] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open_r <= '0;
      last_entry_valid_r <= 1'b0;
      last_entry_ord_r <= '0;
      last_entry_cand_r <= 1'b0;
    end else begin
      writes_open_r <= writes_open_nxt;
      if (wr_accept && wr_is_payload && wr_request.blind) begin
        last_entry_valid_r <= 1'b1;
        last_entry_ord_r   <= wr_request.ord;
        last_entry_cand_r  <= wr_request.cand;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_res_fire && answer_head.first) begin
      pay_err_r[answer_head.blind][answer_head.ord] <= 1'b0;
    end
    if (pay_done && done_err) begin
      pay_err_r[doneq_head.blind][doneq_head.ord] <= 1'b1;
    end
  end

  // Owed writes, their sizes and entry order
  always_comb begin
    payload_ok = (writes_open_r[wr_request.blind][wr_request.ord] != '0);
    if (wr_request.blind) begin
      payload_ok = payload_ok && (wr_req_bytes == DMA_LEN_W'(RESULT_BYTES)) &&
          (wr_request.cand == (last_entry_valid_r && (last_entry_ord_r == wr_request.ord) &&
                               !last_entry_cand_r));
    end else begin
      payload_ok = payload_ok && (wr_req_bytes == DMA_LEN_W'(
          (desc_kind_r[RING_DEC][wr_request.ord] == KIND_TWO) ? 25 : 5));
    end
    pay_done_ok = (writes_open_r[doneq_head.blind][doneq_head.ord] != '0);
  end

  // ---------------------------------------------------------------------------
  // COMPLETION SCOREBOARD
  // ---------------------------------------------------------------------------
  total_t  [REQ_RINGS-1:0] cpl_total_r;
  total_t  [REQ_RINGS-1:0] outstanding;
  logic    [          1:0] commit_ring;
  logic                    commit_blind;
  ord_t                    commit_ord;
  logic                    commit_read_err;
  logic                    commit_ready;
  status_e                 expected_status;
  logic    [          1:0] expected_pass;
  logic    [         15:0] expected_tag;
  logic    [DEC_RINGS-1:0] open_now;
  logic    [DEC_RINGS-1:0] open_at_record_r;

  always_comb begin
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      outstanding[ring] = post_total_r[ring] - cpl_total_r[ring];
    end
    commit_ring = (record_r.ring == RING_CPL) ? 2'd0 : record_r.ring;
    commit_blind = (commit_ring == 2'(RING_BLIND));
    commit_ord = ord_t'(cpl_total_r[commit_ring]);
    commit_read_err = read_err_r[commit_ring][commit_ord];
    expected_tag = commit_read_err ? 16'h0 : tag_of(commit_ring, commit_ord);
    expected_pass = '0;
    if (commit_ring == 2'(RING_ENC)) begin
      commit_ready = (fetched_total_r[RING_ENC] != cpl_total_r[RING_ENC]);
      // Word 0 holds only TAG and LINK in an encode descriptor, so TAIL_EN is a reserved bit there
      if (commit_read_err) begin
        expected_status = ST_DESC_READ_ERR;
      end else if ((desc_kind_r[RING_ENC][commit_ord] == KIND_PARAM) ||
                   (desc_kind_r[RING_ENC][commit_ord] == KIND_TAIL)) begin
        expected_status = ST_PARAM_ERR;
      end else begin
        expected_status = ST_UNSUPPORTED;
      end
    end else begin
      commit_ready = (res_total_r[commit_blind] != cpl_total_r[commit_ring]);
      if (pay_err_r[commit_blind][commit_ord]) begin
        expected_status = ST_WRITE_ERR;
      end else begin
        expected_status = status_e'({4'h0, result_status_r[commit_blind][commit_ord]});
      end
      if (commit_blind) begin
        expected_pass = result_pass_r[commit_ord];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_total_r <= '0;
    end else if (commit) begin
      cpl_total_r[commit_ring] <= cpl_total_r[commit_ring] + 1'b1;
    end
  end

  // Snapshot of the jobs next in line when a record write is requested
  always_comb begin
    for (int ring = 0; ring < DEC_RINGS; ring++) begin
      open_now[ring] = (writes_open_r[ring][ord_t'(cpl_total_r[ring])] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_accept && wr_is_record) begin
      open_at_record_r <= open_now;
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKED DESCRIPTOR
  // ---------------------------------------------------------------------------
  logic             track_active_r;
  ord_t             track_ord_r;
  logic [AGE_W-1:0] track_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_active_r <= 1'b0;
      track_ord_r <= '0;
      track_age_r <= '0;
    end else if (!track_active_r) begin
      if (i_track && (post_amount[track_ring_r] != '0)) begin
        track_active_r <= 1'b1;
        track_ord_r <= ord_t'(post_total_r[track_ring_r]);
        track_age_r <= '0;
      end
    end else begin
      if (commit && (commit_ring == track_ring_r) && (commit_ord == track_ord_r)) begin
        track_active_r <= 1'b0;
      end
      if (track_age_r != '1) begin
        track_age_r <= track_age_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY TERMS
  // ---------------------------------------------------------------------------
  logic  rd_posted;
  slot_t rd_expected_slot;
  logic  cons_ok;
  logic  outstanding_ok;
  logic  record_beat_fire;
  logic  record_fail;
  logic  record_writes_ok;
  slot_t commit_index;
  logic  payload_open;

  always_comb begin
    rd_posted = (read_total_r[rd_target.ring] != post_total_r[rd_target.ring]);
    rd_expected_slot = slot_t'(read_total_r[rd_target.ring]);
    cons_ok = 1'b1;
    outstanding_ok = 1'b1;
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      if (req_cons[ring] != RING_IDX_W'(slot_t'(fetched_total_r[ring]))) cons_ok = 1'b0;
      if (outstanding[ring] >= TOTAL_W'(ORDS)) outstanding_ok = 1'b0;
    end
    record_beat_fire = wr_fire && wr_beat_owner.kind_record;
    record_fail = done_fire && doneq_head.kind_record && done_err;
    record_writes_ok = 1'b1;
    if ((record_beat.ring == RING_DEC) || (record_beat.ring == RING_BLIND)) begin
      record_writes_ok = !open_now[record_beat.ring[0]] &&
          (wr_new || !open_at_record_r[record_beat.ring[0]]);
    end
    commit_index = slot_t'(cpl_total_r[commit_ring]);
    payload_open = (pay_left_r != '0);
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Descriptor fetch in ring order and never beyond PROD
  read_in_order_a :
  assert property (@(posedge i_clk) !checking || !rd_accept ||
      (rd_addr_ok && (rd_target.slot == rd_expected_slot) && rd_posted));

  cons_after_read_a :
  assert property (@(posedge i_clk) !checking || cons_ok);

  outstanding_range_a :
  assert property (@(posedge i_clk) !checking || outstanding_ok);

  // Decoder jobs in ring order, candidates in table order
  table_read_a :
  assert property (@(posedge i_clk) !checking || !tbl_accept || table_ok);

  dispatch_job_a :
  assert property (@(posedge i_clk) !checking || !dec_job_fire || dispatch_ok);

  // Every write lands on a payload buffer, a result entry or the completion ring
  write_target_a :
  assert property (@(posedge i_clk) !checking || !wr_accept || wr_is_record || wr_is_payload);

  payload_owed_a :
  assert property (@(posedge i_clk) !checking || !wr_accept || !wr_is_payload || payload_ok);

  payload_done_owed_a :
  assert property (@(posedge i_clk) !checking || !pay_done || pay_done_ok);

  record_after_writes_a :
  assert property (@(posedge i_clk) !checking || !record_beat_fire || record_writes_ok);

  record_slot_a :
  assert property (@(posedge i_clk) !checking || !wr_accept || !wr_is_record ||
      ((wr_slot == commit_slot_r) && !record_busy_r));

  record_room_a :
  assert property (@(posedge i_clk) !checking || !wr_accept || !wr_is_record ||
      ((wr_slot + 1'b1) != sw_cons_r));

  record_phase_a :
  assert property (@(posedge i_clk) !checking || !record_beat_fire ||
      (record_beat.phase == phase_r));

  prod_after_record_a :
  assert property (@(posedge i_clk) !checking || (cpl_prod == RING_IDX_W'(commit_slot_r)));

  halt_latch_a :
  assert property (@(posedge i_clk) !checking || !cpl_halted ||
      (fail_pending_r && (err_slot == RING_IDX_W'(fail_slot_r)) && (err_rec == fail_record_r)));

  retry_slot_a :
  assert property (@(posedge i_clk) !checking || !wr_accept || !wr_is_record ||
      !fail_pending_r || (wr_slot == fail_slot_r));

  retry_record_a :
  assert property (@(posedge i_clk) !checking || !record_beat_fire || !fail_pending_r ||
      (record_beat == fail_record_r));

  payload_before_result_a :
  assert property (@(posedge i_clk) !checking || !dec_res_fire || !payload_open);

  // Each completion is the next finished descriptor of its ring
  commit_ring_a :
  assert property (@(posedge i_clk) !checking || !commit ||
      ((record_r.ring != RING_CPL) && commit_ready));

  commit_index_a :
  assert property (@(posedge i_clk) !checking || !commit ||
      (record_r.index == RING_IDX_W'(commit_index)));

  commit_tag_a :
  assert property (@(posedge i_clk) !checking || !commit || (record_r.tag == expected_tag));

  commit_status_a :
  assert property (@(posedge i_clk) !checking || !commit || (record_r.status == expected_status));

  commit_pass_a :
  assert property (@(posedge i_clk) !checking || !commit ||
      (record_r.cand_pass == 7'(expected_pass)));

  // Progress within a bound under a fair environment
  if (LIVENESS) begin : g_liveness
    progress_a :
    assert property (@(posedge i_clk) !checking || !track_active_r ||
        (track_age_r < AGE_W'(LIVE_BOUND)));
  end

endmodule
