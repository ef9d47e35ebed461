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
    parameter bit                STALLS     = 1'b1,    // channels may hold off their answers
    parameter bit                ENCODER    = 1'b1,
    parameter bit                TAIL       = 1'b1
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
    // encoder
    input logic                      i_enc_job_ready,
    input logic                      i_enc_done,
    input logic [          1:0]      i_enc_kind,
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
  localparam logic [7:0] ENC_IN_REGION = 8'h60;
  localparam logic [7:0] ENC_OUT_REGION = 8'h90;
  localparam logic [7:0] TABLE_REGION = 8'h70;
  localparam logic [7:0] PAYLOAD_REGION = 8'h80;
  localparam logic [9:0] TAG_HIGH = 10'h2B5;
  localparam logic [A_W-1:0] A_DL = A_W'(40);
  localparam logic [A_W-1:0] A_UL = A_W'(200);
  localparam logic [A_W-1:0] A_SHORT = A_W'(4);  // below A_MIN
  localparam logic [SCALE_W-1:0] SCALE_FACTOR = 8'd3;  // LLR_SCALE, held still
  localparam logic [SHIFT_W-1:0] SCALE_SHIFT = 4'd1;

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
  localparam int unsigned CH_ENC_JOB = 12;
  localparam int unsigned CH_ENC_DONE = 13;
  localparam int unsigned CHANNELS = 14;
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

  // Entries of the unit's descriptor read and write order queues
  typedef struct packed {
    ring_e                 ring;
    logic [RING_IDX_W-1:0] index;
  } fetch_tag_t;

  typedef struct packed {
    logic kind;  // record
    logic last;
  } order_t;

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

  function automatic logic is_payload(input logic [AXI_ADDR_W-1:0] addr,
                                      input logic [DMA_LEN_W-1:0] bytes);
    return (addr[AXI_ADDR_W-1:32] == PAYLOAD_REGION) && (addr[31:13] == '0) &&
        (addr[7:6] == '0) && (addr[4:0] == '0) && (addr[12] || !addr[5]) && (bytes != '0) &&
        (bytes <= DMA_LEN_W'(AXI_MAX_BURST * BYTES_PER_BEAT));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] table_addr(input ord_t ord);
    return {TABLE_REGION, 20'h0, ord, 8'h00};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] llr_addr(input ord_t ord, input logic cand);
    return {LLR_REGION, 19'h0, ord, cand, 8'h00};
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] enc_addr(input logic [7:0] region, input ord_t ord);
    return {region, 20'h0, ord, 8'h00};
  endfunction

  // Decode and blind rings
  function automatic status_e fetch_status(input logic read_err, input logic [1:0] kind);
    if (read_err) return ST_DESC_READ_ERR;
    if (kind == KIND_PARAM) return ST_PARAM_ERR;
    if ((kind == KIND_TAIL) && !TAIL) return ST_UNSUPPORTED;
    return ST_OK;
  endfunction

  // Word 0 holds only TAG and LINK in an encode descriptor, so TAIL_EN is a reserved bit there.
  function automatic logic enc_checked(input logic read_err, input logic [1:0] kind);
    return !read_err && (kind != KIND_PARAM) && (kind != KIND_TAIL);
  endfunction

  function automatic logic [$clog2(TAIL_ENTRIES)-1:0] tail_index(input ord_t ord);
    return $clog2(TAIL_ENTRIES)'(ord);
  endfunction

  // Four descriptor kinds stand for the rest, as their fields only steer the status. Each
  // ordinal has its own table, LLR and result addresses, so a job that strays is caught.
  function automatic desc_t desc_of(input logic [1:0] ring, input ord_t ord,
                                    input logic [1:0] kind);
    desc_t desc;
    desc = '0;
    desc.w0.tag = tag_of(ring, ord);
    desc.w0.link = LINK_DL;
    desc.w0.tail_en = (kind == KIND_TAIL);
    if (ring != 2'(RING_ENC)) begin
      desc.w0.tail_idx = tail_index(ord);
    end
    if (ring == 2'(RING_BLIND)) begin
      case (kind)
        KIND_ONE, KIND_TAIL: desc.w1.a = A_W'(1);
        KIND_TWO: desc.w1.a = A_W'(2);
        default: desc.w1.a = '0;
      endcase
      desc.in_addr  = 64'(table_addr(ord));
      desc.out_addr = 64'(payload_addr(1'b1, ord, 1'b0));
    end else begin
      desc.w1.a = A_DL;
      desc.w1.e = E_W'(432);
      if (kind == KIND_TWO) begin
        desc.w0.link = LINK_UL;
        desc.w1.a = A_UL;
        desc.w1.e = E_W'(1024);
      end else if (kind == KIND_PARAM) begin
        desc.w1.a = A_SHORT;
      end
      if (ring == 2'(RING_ENC)) begin
        desc.in_addr  = 64'(enc_addr(ENC_IN_REGION, ord));
        desc.out_addr = 64'(enc_addr(ENC_OUT_REGION, ord));
      end else begin
        desc.in_addr  = 64'h0000_0050_0000_0000;
        desc.out_addr = 64'(payload_addr(1'b0, ord, 1'b0));
      end
    end
    return desc;
  endfunction

  // Job as descriptor fetch hands it on, with the entry the tail copy takes
  function automatic job_t job_of(input logic [1:0] ring, input ord_t ord, input logic [1:0] kind,
                                  input logic read_err, input tail_entry_t tail);
    desc_t desc;
    job_t  job;
    desc = desc_of(ring, ord, kind);
    job = '0;
    job.ring = ring_e'(ring);
    job.index = RING_IDX_W'(slot_t'(ord));
    job.cand_last = 1'b1;
    if (!read_err) begin
      job.tag = desc.w0.tag;
      job.tail_en = desc.w0.tail_en;
      job.tail = (TAIL && desc.w0.tail_en) ? tail : '0;
      job.rnti_mask = desc.w2.rnti_mask;
      job.factor = desc.w0.scale_ovr ? desc.w2.factor : SCALE_FACTOR;
      job.shift = desc.w0.scale_ovr ? desc.w2.shift : SCALE_SHIFT;
      job.in_addr = desc.in_addr[AXI_ADDR_W-1:0];
      job.out_addr = desc.out_addr[AXI_ADDR_W-1:0];
      job.scale_ovr = desc.w0.scale_ovr;
      if (ring != 2'(RING_BLIND)) begin
        job.link = desc.w0.link;
        job.src_stream = desc.w0.src_stream;
        job.stream_tag = desc.w0.stream_tag;
        job.a = desc.w1.a;
        job.e = desc.w1.e;
      end
      if (ring == 2'(RING_ENC)) begin
        job.rnti = {desc.w2.factor, desc.w2.rnti_mask};
      end
    end
    if (ring == 2'(RING_ENC)) begin
      job.status = read_err ? ST_DESC_READ_ERR : enc_checked(1'b0, kind) ? ST_OK : ST_PARAM_ERR;
    end else begin
      job.status = fetch_status(read_err, kind);
    end
    return job;
  endfunction

  function automatic logic [CAND_COUNT_W-1:0] count_of(input logic [1:0] kind);
    return (kind == KIND_TWO) ? CAND_COUNT_W'(2) : (kind == KIND_PARAM) ? '0 : CAND_COUNT_W'(1);
  endfunction

  // Candidate job the table reader builds from a served entry
  function automatic job_t cand_of(input job_t desc_job, input ord_t ord, input logic cand,
                                   input logic last, input logic [1:0] entry_kind);
    job_t job;
    job = desc_job;
    job.link = LINK_DL;
    job.src_stream = 1'b0;
    job.cand_index = CAND_IDX_W'(cand);
    job.cand_last = (desc_job.status != ST_OK) || last;
    job.cand_entry = (desc_job.status == ST_OK);
    if (desc_job.status == ST_OK) begin
      job.a = (entry_kind == ENTRY_SHORT) ? A_SHORT : A_DL;
      job.e = E_W'(432);
      job.in_addr = llr_addr(ord, cand);
      job.out_addr = payload_addr(1'b1, ord, cand);
      if (entry_kind == ENTRY_READ_ERR) begin
        job.status = ST_TABLE_ERR;
      end else if (entry_kind == ENTRY_SHORT) begin
        job.status = ST_PARAM_ERR;
      end
    end
    return job;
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
  logic                                         enc_job_valid;
  logic                                         enc_job_ready;
  enc_job_t                                     enc_job;
  logic                                         enc_done_valid;
  logic                                         enc_done_ready;
  enc_done_t                                    enc_done;

  cfec_jobq #(
      .ENCODER(ENCODER),
      .TAIL   (TAIL)
  ) u_jobq (
      .o_enc_job_valid      (enc_job_valid),
      .i_enc_job_ready      (enc_job_ready),
      .o_enc_job            (enc_job),
      .i_enc_done_valid     (enc_done_valid),
      .o_enc_done_ready     (enc_done_ready),
      .i_enc_done           (enc_done),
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

  logic [CHANNELS-1:0]              stalled_r;  // channel has held off an offer

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_fair
    assign grant[channel] = wish[channel] || !STALLS ||
        (LIVENESS && (stall_r[channel] == STALL_W'(WAIT - 1)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stalled_r[channel] <= 1'b0;
      end else if (offer[channel] && !grant[channel]) begin
        stalled_r[channel] <= 1'b1;
      end
    end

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
    cfg.scale_factor = SCALE_FACTOR;
    cfg.scale_shift = SCALE_SHIFT;
    cfg.err_ack = grant[CH_ERR_ACK];
    // a tail table whose entries all differ, held still
    for (int entry = 0; entry < TAIL_ENTRIES; entry++) begin
      cfg.tail[entry] = $bits(cfg.tail[entry])'({4{64'h9E37_79B9_7F4A_7C15 * 64'(entry + 1)}});
    end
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

  desc_t desc_image;

  assign desc_image = desc_of(readq_head.ring, head_ord, head_kind);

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
      read_err_r[readq_head.ring][rd_ord_r]  <= rd_err_total;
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
  logic                        dec_job_fire;
  logic                        disp_blind;
  ord_t                        disp_ord;
  logic                        disp_read_err;
  logic        [          1:0] disp_kind;
  status_e                     disp_status;
  logic                        disp_whole;
  logic                        disp_last;
  logic        [DEC_RINGS-1:0] disp_ring_hit;
  total_t      [DEC_RINGS-1:0] disp_total_r;
  logic                        disp_cand_r;
  logic                        dispatch_ok;
  ord_t                        disp_ord_blind;
  logic                        disp_tail_en;
  tail_entry_t                 disp_tail;
  logic                        table_ok;

  // Next job of each ring
  always_comb begin
    disp_blind = (dec_job.ring == RING_BLIND);
    disp_ord = ord_t'(disp_total_r[disp_blind]);
    disp_read_err = read_err_r[disp_blind][disp_ord];
    disp_kind = desc_kind_r[disp_blind][disp_ord];
    disp_status = fetch_status(disp_read_err, disp_kind);
    disp_whole = (disp_status != ST_OK);
    disp_last = !disp_blind || disp_whole || (disp_kind != KIND_TWO) || disp_cand_r;
    disp_tail_en = !disp_read_err && (disp_kind == KIND_TAIL);
    disp_tail = (TAIL && disp_tail_en) ? tail_entry_t'(cfg.tail[tail_index(disp_ord)]) : '0;

    dispatch_ok = ((dec_job.ring == RING_DEC) || disp_blind) &&
        (disp_total_r[disp_blind] != fetched_total_r[disp_blind]) &&
        (dec_job.index == RING_IDX_W'(slot_t'(disp_ord))) &&
        (dec_job.tag == (disp_read_err ? 16'h0 : tag_of(dec_job.ring, disp_ord))) &&
        (dec_job.cand_last == disp_last) && (dec_job.cand_entry == (disp_blind && !disp_whole)) &&
        (dec_job.cand_index == CAND_IDX_W'(disp_blind && disp_cand_r)) &&
        (dec_job.tail_en == disp_tail_en) && (dec_job.tail == disp_tail);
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
    disp_ord_blind = ord_t'(disp_total_r[RING_BLIND]);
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
  // ENCODER
  // ---------------------------------------------------------------------------
  logic                    enc_job_fire;
  logic                    enc_done_fire;
  logic                    enc_busy_r;
  logic                    enc_offer_r;
  ord_t                    enc_ord_r;
  logic    [         15:0] enc_tag_r;
  status_e                 enc_result_r;
  total_t                  enc_cursor_r;  // encode descriptors dispatched or skipped
  logic                    enc_skip;
  total_t                  enc_next;
  total_t  [REQ_RINGS-1:0] cpl_total_r;
  logic                    enc_next_found;
  ord_t                    enc_next_ord;
  logic                    enc_dispatch_ok;
  logic    [     ORDS-1:0] enc_finished_r;
  status_e [     ORDS-1:0] enc_status_r;

  // The cursor steps over a failed descriptor each cycle, faster than descriptors arrive, so the
  // next job is at the cursor or one past it.
  always_comb begin
    enc_skip = (enc_cursor_r != fetched_total_r[RING_ENC]) && !enc_checked(
        read_err_r[RING_ENC][ord_t'(enc_cursor_r)], desc_kind_r[RING_ENC][ord_t'(enc_cursor_r)]);
    enc_next = enc_cursor_r + TOTAL_W'(enc_skip);
    enc_next_ord = ord_t'(enc_next);
    enc_next_found = (enc_next != fetched_total_r[RING_ENC]) &&
        enc_checked(read_err_r[RING_ENC][enc_next_ord], desc_kind_r[RING_ENC][enc_next_ord]);

    enc_dispatch_ok = enc_next_found && (enc_job.tag == tag_of(2'(RING_ENC), enc_next_ord)) &&
        (enc_job.in_addr == enc_addr(ENC_IN_REGION, enc_next_ord)) &&
        (enc_job.out_addr == enc_addr(ENC_OUT_REGION, enc_next_ord));
    if (desc_kind_r[RING_ENC][enc_next_ord] == KIND_TWO) begin
      enc_dispatch_ok = enc_dispatch_ok && (enc_job.link == LINK_UL) && (enc_job.a == A_UL) &&
          (enc_job.e == E_W'(1024));
    end else begin
      enc_dispatch_ok = enc_dispatch_ok && (enc_job.link == LINK_DL) && (enc_job.a == A_DL) &&
          (enc_job.e == E_W'(432));
    end
  end

  // One job at a time, returned with its own tag and a status of the encoder's choosing
  assign wish[CH_ENC_JOB]   = i_enc_job_ready;
  assign offer[CH_ENC_JOB]  = enc_job_valid && !enc_busy_r;
  assign enc_job_ready      = grant[CH_ENC_JOB] && !enc_busy_r;
  assign enc_job_fire       = enc_job_valid && enc_job_ready;

  assign wish[CH_ENC_DONE]  = i_enc_done;
  assign offer[CH_ENC_DONE] = enc_busy_r && !enc_offer_r;
  assign enc_done_valid     = enc_busy_r && (enc_offer_r || grant[CH_ENC_DONE]);
  assign enc_done_fire      = enc_done_valid && enc_done_ready;
  assign enc_done.tag       = enc_tag_r;
  assign enc_done.status    = enc_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_busy_r   <= 1'b0;
      enc_offer_r  <= 1'b0;
      enc_cursor_r <= '0;
    end else begin
      enc_offer_r <= enc_done_valid && !enc_done_ready;
      if (enc_job_fire) begin
        enc_busy_r   <= 1'b1;
        enc_cursor_r <= enc_next + 1'b1;
      end else begin
        enc_cursor_r <= enc_next;
      end
      if (enc_done_fire) begin
        enc_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enc_job_fire) begin
      enc_ord_r <= enc_next_ord;
      enc_tag_r <= enc_job.tag;
      case (i_enc_kind)
        2'd1: enc_result_r <= ST_LLR_READ_ERR;
        2'd2: enc_result_r <= ST_WRITE_ERR;
        default: enc_result_r <= ST_OK;
      endcase
    end
    if (enc_done_fire) begin
      enc_status_r[enc_ord_r] <= enc_result_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_finished_r <= '0;
    end else begin
      if (rd_done && (readq_head.ring == 2'(RING_ENC))) begin
        enc_finished_r[rd_ord_r] <= 1'b0;
      end
      if (enc_done_fire) begin
        enc_finished_r[enc_ord_r] <= 1'b1;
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
  assign wr_is_payload = is_payload(wr_req_addr, wr_req_bytes);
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
  logic [     ORDS-1:0][     1:0]      entries_taken_r;  // result entries accepted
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
    end else begin
      writes_open_r <= writes_open_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_res_fire && answer_head.first && answer_head.blind) begin
      entries_taken_r[answer_head.ord] <= '0;
    end
    if (wr_accept && wr_is_payload && wr_request.blind) begin
      entries_taken_r[wr_request.ord] <= entries_taken_r[wr_request.ord] + 1'b1;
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
          (2'(wr_request.cand) == entries_taken_r[wr_request.ord]);
    end else begin
      payload_ok = payload_ok && (wr_req_bytes == DMA_LEN_W'(
          (desc_kind_r[RING_DEC][wr_request.ord] == KIND_TWO) ? 25 : 5));
    end
    pay_done_ok = (writes_open_r[doneq_head.blind][doneq_head.ord] != '0);
  end

  // ---------------------------------------------------------------------------
  // COMPLETION SCOREBOARD
  // ---------------------------------------------------------------------------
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
      if (commit_read_err) begin
        expected_status = ST_DESC_READ_ERR;
      end else if (!enc_checked(1'b0, desc_kind_r[RING_ENC][commit_ord])) begin
        expected_status = ST_PARAM_ERR;
      end else if (!ENCODER) begin
        expected_status = ST_UNSUPPORTED;
      end else begin
        commit_ready = commit_ready && enc_finished_r[commit_ord];
        expected_status = enc_status_r[commit_ord];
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
  // INVARIANTS
  // ---------------------------------------------------------------------------
  // The induction starts from any state that meets the properties, so these tie the unit's
  // queues to the model. Queue entries are counted from the read pointer.

  // Unit state the invariants name. Internal names of the queues appear only in these assigns,
  // so a change inside a unit needs them updated here.
  logic                                                   fetch_req_valid;
  logic        [          AXI_ADDR_W-1:0]                 fetch_req_addr;
  logic        [           REQ_RINGS-1:0][RING_IDX_W-1:0] fetch_index;
  logic        [           REQ_RINGS-1:0][RING_IDX_W-1:0] fetch_mask;
  logic        [           REQ_RINGS-1:0][AXI_ADDR_W-1:0] fetch_addr;
  logic        [           REQ_RINGS-1:0][           1:0] fetch_held;
  logic        [           REQ_RINGS-1:0][           1:0] fetch_reads;
  logic        [           REQ_RINGS-1:0][           1:0] fetch_stale;
  logic        [             SCALE_W-1:0]                 fetch_scale_factor;
  logic        [             SHIFT_W-1:0]                 fetch_scale_shift;
  logic                                                   fetch_beat;
  logic        [          AXI_DATA_W-1:0]                 fetch_low;
  logic                                                   fetch_low_err;
  logic                                                   fetch_desc_valid;
  ring_e                                                  fetch_desc_ring;
  logic        [          RING_IDX_W-1:0]                 fetch_desc_index;
  logic                                                   fetch_desc_err;
  tail_entry_t                                            fetch_desc_tail;
  desc_t                                                  fetch_desc;
  logic                                                   fetch_chk_valid;
  ring_e                                                  fetch_chk_ring;
  job_t                                                   fetch_chk_job;
  logic        [        CAND_COUNT_W-1:0]                 fetch_chk_count;
  logic                                                   fetch_chk_read_err;
  logic                                                   fetch_chk_param_err;
  logic                                                   fetch_chk_unsupported;
  logic        [                     3:0]                 tag_count;
  logic        [                     2:0]                 tag_read_ptr;
  logic        [  $bits(fetch_tag_t)-1:0]                 tag_entry_r           [8];
  logic        [                     1:0]                 dec_queue_count;
  logic                                                   dec_queue_read_ptr;
  logic        [        $bits(job_t)-1:0]                 dec_queue_entry       [2];
  logic        [                     1:0]                 blind_queue_count;
  logic                                                   blind_queue_read_ptr;
  logic        [ $bits(blind_desc_t)-1:0]                 blind_queue_entry     [2];
  logic        [                     1:0]                 enc_queue_count;
  logic                                                   enc_queue_read_ptr;
  logic        [        $bits(job_t)-1:0]                 enc_queue_entry       [2];
  logic        [                     1:0]                 active_count;
  logic                                                   active_read_ptr;
  logic        [ $bits(blind_desc_t)-1:0]                 active_entry          [2];
  logic                                                   active_pop;
  logic                                                   table_req_valid;
  logic        [          AXI_ADDR_W-1:0]                 table_req_addr;
  logic        [           DMA_LEN_W-1:0]                 table_req_bytes;
  logic        [          CAND_IDX_W-1:0]                 table_cand;
  logic                                                   cand_job_valid;
  job_t                                                   cand_job;
  logic                                                   blind_take;
  logic                                                   blind_hold;
  logic                                                   enc_out;
  logic        [          RING_IDX_W-1:0]                 enc_index;
  logic                                                   enc_take;
  logic                                                   enc_cpl_take;
  logic                                                   result_p_valid;
  logic                                                   result_p_req;
  logic                                                   result_p_push;
  logic                                                   result_p_pay;
  logic                                                   result_p_entry;
  cpl_t                                                   result_p_rec;
  logic        [          AXI_ADDR_W-1:0]                 result_p_addr;
  logic        [           DMA_LEN_W-1:0]                 result_p_bytes;
  logic        [             BEATS_W-1:0]                 result_p_beats;
  logic        [             BEATS_W-1:0]                 result_p_in_left;
  logic        [             BEATS_W-1:0]                 result_p_fill_left;
  logic        [        CAND_COUNT_W-1:0]                 result_pass;
  logic                                                   result_cand_err;
  logic                                                   cpl_pay_err;
  logic        [                     1:0]                 cpl_rec_state;
  cpl_t                                                   cpl_rec;
  logic        [          RING_IDX_W-1:0]                 cpl_prod_index;
  logic                                                   cpl_phase;
  logic                                                   cpl_halted_r;
  cpl_t                                                   cpl_err_rec;
  logic        [          RING_IDX_W-1:0]                 cpl_err_slot;
  logic                                                   cpl_rec_stale;
  logic                                                   cpl_wr_req_valid;
  logic        [          AXI_ADDR_W-1:0]                 cpl_wr_req_addr;
  logic        [           DMA_LEN_W-1:0]                 cpl_wr_req_bytes;
  logic        [             BEATS_W-1:0]                 cpl_owed;
  logic                                                   cpl_owed_rec;
  logic        [                     1:0]                 pend_count;
  logic                                                   pend_read_ptr;
  logic        [$bits(pend_record_t)-1:0]                 pend_entry            [2];
  logic        [                     2:0]                 payres_count;
  logic        [                     1:0]                 payres_read_ptr;
  logic                                                   payres_entry          [4];
  logic        [                     2:0]                 order_count;
  logic        [                     1:0]                 order_read_ptr;
  logic        [      $bits(order_t)-1:0]                 order_entry           [4];

  assign fetch_req_valid = u_jobq.u_fetch.req_valid_r;
  assign fetch_req_addr = u_jobq.u_fetch.req_addr_r;
  assign fetch_index = u_jobq.u_fetch.fetch_r;
  assign fetch_mask = u_jobq.u_fetch.mask;
  assign fetch_addr = u_jobq.u_fetch.fetch_addr;
  assign fetch_held = u_jobq.u_fetch.held_r;
  assign fetch_reads = u_jobq.u_fetch.reads_r;
  assign fetch_stale = u_jobq.u_fetch.stale_r;
  assign fetch_scale_factor = u_jobq.u_fetch.scale_factor_r;
  assign fetch_scale_shift = u_jobq.u_fetch.scale_shift_r;
  assign fetch_beat = u_jobq.u_fetch.beat_r;
  assign fetch_low = u_jobq.u_fetch.low_r;
  assign fetch_low_err = u_jobq.u_fetch.low_err_r;
  assign fetch_desc_valid = u_jobq.u_fetch.desc_valid_r;
  assign fetch_desc_ring = u_jobq.u_fetch.desc_ring_r;
  assign fetch_desc_index = u_jobq.u_fetch.desc_index_r;
  assign fetch_desc_err = u_jobq.u_fetch.desc_err_r;
  assign fetch_desc_tail = u_jobq.u_fetch.desc_tail;
  assign fetch_desc = u_jobq.u_fetch.desc_r;
  assign fetch_chk_valid = u_jobq.u_fetch.chk_valid_r;
  assign fetch_chk_ring = u_jobq.u_fetch.chk_ring_r;
  assign fetch_chk_job = u_jobq.u_fetch.chk_job_r;
  assign fetch_chk_count = u_jobq.u_fetch.chk_count_r;
  assign fetch_chk_read_err = u_jobq.u_fetch.chk_read_err_r;
  assign fetch_chk_param_err = u_jobq.u_fetch.chk_param_err_r;
  assign fetch_chk_unsupported = u_jobq.u_fetch.chk_unsupported_r;
  assign tag_count = u_jobq.u_fetch.u_tag_fifo.count_r;
  assign tag_read_ptr = u_jobq.u_fetch.u_tag_fifo.read_ptr_r;
  assign tag_entry_r = u_jobq.u_fetch.u_tag_fifo.entry_r;
  assign dec_queue_count = u_jobq.u_fetch.u_dec_fifo.count_r;
  assign dec_queue_read_ptr = u_jobq.u_fetch.u_dec_fifo.read_ptr_r;
  assign dec_queue_entry = u_jobq.u_fetch.u_dec_fifo.entry_r;
  assign blind_queue_count = u_jobq.u_fetch.u_blind_fifo.count_r;
  assign blind_queue_read_ptr = u_jobq.u_fetch.u_blind_fifo.read_ptr_r;
  assign blind_queue_entry = u_jobq.u_fetch.u_blind_fifo.entry_r;
  assign enc_queue_count = u_jobq.u_fetch.u_enc_fifo.count_r;
  assign enc_queue_read_ptr = u_jobq.u_fetch.u_enc_fifo.read_ptr_r;
  assign enc_queue_entry = u_jobq.u_fetch.u_enc_fifo.entry_r;
  assign active_count = u_jobq.u_table.u_active_fifo.count_r;
  assign active_read_ptr = u_jobq.u_table.u_active_fifo.read_ptr_r;
  assign active_entry = u_jobq.u_table.u_active_fifo.entry_r;
  assign active_pop = u_jobq.u_table.active_pop;
  assign table_req_valid = u_jobq.u_table.req_valid_r;
  assign table_req_addr = u_jobq.u_table.req_addr_r;
  assign table_req_bytes = u_jobq.u_table.req_bytes_r;
  assign table_cand = u_jobq.u_table.cand_r;
  assign cand_job_valid = u_jobq.u_table.job_valid_r;
  assign cand_job = u_jobq.u_table.job_r;
  assign blind_take = u_jobq.blind_valid && u_jobq.blind_ready;
  assign blind_hold = u_jobq.blind_hold_r;
  assign enc_out = u_jobq.enc_out_r;
  assign enc_index = u_jobq.enc_index_r;
  assign enc_take = u_jobq.enc_fetch_valid && u_jobq.enc_fetch_ready;
  assign enc_cpl_take = u_jobq.enc_cpl_valid && u_jobq.enc_cpl_ready;
  assign result_p_valid = u_jobq.u_result.p_valid_r;
  assign result_p_req = u_jobq.u_result.p_req_r;
  assign result_p_push = u_jobq.u_result.p_push_r;
  assign result_p_pay = u_jobq.u_result.p_pay_r;
  assign result_p_entry = u_jobq.u_result.p_entry_r;
  assign result_p_rec = u_jobq.u_result.p_rec_r;
  assign result_p_addr = u_jobq.u_result.p_addr_r;
  assign result_p_bytes = u_jobq.u_result.p_bytes_r;
  assign result_p_beats = u_jobq.u_result.p_beats_r;
  assign result_p_in_left = u_jobq.u_result.p_in_left_r;
  assign result_p_fill_left = u_jobq.u_result.p_fill_left_r;
  assign result_pass = u_jobq.u_result.pass_r;
  assign result_cand_err = u_jobq.u_result.cand_err_r;
  assign cpl_pay_err = u_jobq.u_cpl.pay_err_r;
  assign cpl_rec_state = u_jobq.u_cpl.rec_state_r;
  assign cpl_rec = u_jobq.u_cpl.rec_r;
  assign cpl_prod_index = u_jobq.u_cpl.prod_r;
  assign cpl_phase = u_jobq.u_cpl.phase_r;
  assign cpl_halted_r = u_jobq.u_cpl.halted_r;
  assign cpl_err_rec = u_jobq.u_cpl.err_rec_r;
  assign cpl_err_slot = u_jobq.u_cpl.err_slot_r;
  assign cpl_rec_stale = u_jobq.u_cpl.rec_stale_r;
  assign cpl_wr_req_valid = u_jobq.u_cpl.wr_req_valid_r;
  assign cpl_wr_req_addr = u_jobq.u_cpl.wr_req_addr_r;
  assign cpl_wr_req_bytes = u_jobq.u_cpl.wr_req_bytes_r;
  assign cpl_owed = u_jobq.u_cpl.owed_r;
  assign cpl_owed_rec = u_jobq.u_cpl.owed_rec_r;
  assign pend_count = u_jobq.u_result.u_pend_fifo.count_r;
  assign pend_read_ptr = u_jobq.u_result.u_pend_fifo.read_ptr_r;
  assign pend_entry = u_jobq.u_result.u_pend_fifo.entry_r;
  assign payres_count = u_jobq.u_cpl.u_payres_fifo.count_r;
  assign payres_read_ptr = u_jobq.u_cpl.u_payres_fifo.read_ptr_r;
  assign payres_entry = u_jobq.u_cpl.u_payres_fifo.entry_r;
  assign order_count = u_jobq.u_cpl.u_order_fifo.count_r;
  assign order_read_ptr = u_jobq.u_cpl.u_order_fifo.read_ptr_r;
  assign order_entry = u_jobq.u_cpl.u_order_fifo.entry_r;

  localparam int unsigned TAGS = 8;
  localparam int unsigned TAG_PTR_W = $clog2(TAGS);

  logic       [          1:0]      req_ring;
  slot_t                           req_slot;
  logic       [REQ_RINGS-1:0]      req_held;
  logic       [REQ_RINGS-1:0][1:0] queued;  // jobs in the unit's prefetch queues
  logic                            fetch_ok;
  logic                            tags_ok;
  logic                            beat_ok;
  fetch_tag_t                      tag_entry;
  read_t                           read_entry;

  always_comb begin
    req_ring = fetch_req_addr[13:12] - 2'd1;
    req_slot = fetch_req_addr[6:5];
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      req_held[ring] = fetch_req_valid && (req_ring == 2'(ring));
    end

    // Request held for the memory, indices and posted ordinals
    fetch_ok = !fetch_req_valid ||
        ((fetch_req_addr[AXI_ADDR_W-1:14] == '0) &&
         (fetch_req_addr[13:12] != 2'd0) &&
         (fetch_req_addr[11:7] == '0) && (fetch_req_addr[4:0] == '0) &&
         (req_slot == slot_t'(read_total_r[req_ring])));
    queued[RING_DEC] = dec_queue_count;
    queued[RING_BLIND] = blind_queue_count;
    queued[RING_ENC] = enc_queue_count;
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      total_t requested;
      total_t posted;
      total_t held;
      requested = read_total_r[ring] + TOTAL_W'(req_held[ring]);
      posted = post_total_r[ring] - fetched_total_r[ring];
      if ((fetch_index[ring] != RING_IDX_W'(slot_t'(requested))) ||
          (fetch_mask[ring] != RING_IDX_W'(SLOTS - 1)) ||
          (fetch_addr[ring] !=
           cfg.ring_base[ring] + (AXI_ADDR_W'(fetch_index[ring]) << $clog2(
              DESC_BYTES
          ))) || (posted > TOTAL_W'(SLOTS - 1)) ||
              (TOTAL_W'(requested - fetched_total_r[ring]) > posted)) begin
        fetch_ok = 1'b0;
      end
      // reads in flight, none of them from before a clear
      if ((TOTAL_W'(fetch_reads[ring]) != TOTAL_W'(requested - fetched_total_r[ring])) ||
          (fetch_stale[ring] != '0)) begin
        fetch_ok = 1'b0;
      end
      held = TOTAL_W'(requested - fetched_total_r[ring]) + TOTAL_W'(queued[ring]) +
          TOTAL_W'(fetch_desc_valid && (fetch_desc_ring == ring_e'(ring))) +
          TOTAL_W'(fetch_chk_valid && (fetch_chk_ring == ring_e'(ring)));
      if ((TOTAL_W'(fetch_held[ring]) != held) || (held > TOTAL_W'(PREFETCH_DEPTH))) begin
        fetch_ok = 1'b0;
      end
      for (int step = 0; step < SLOTS - 1; step++) begin
        total_t total;
        total = fetched_total_r[ring] + TOTAL_W'(step);
        if ((TOTAL_W'(step) < posted) && (slot_ord_r[ring][slot_t'(total)] != ord_t'(total))) begin
          fetch_ok = 1'b0;
        end
      end
    end

    // Each read in flight holds a tag, in the order of the model's reads, and the held request
    // holds the last one.
    tags_ok = (tag_count == 4'(u_readq.count_r) + 4'(fetch_req_valid));
    begin
      total_t rank[REQ_RINGS];
      for (int ring = 0; ring < REQ_RINGS; ring++) rank[ring] = '0;
      tag_entry  = '0;
      read_entry = '0;
      for (int step = 0; step < TAGS; step++) begin
        tag_entry  = fetch_tag_t'(tag_entry_r[TAG_PTR_W'(tag_read_ptr+TAG_PTR_W'(step))]);
        read_entry = read_t'(u_readq.entry_r[TAG_PTR_W'(u_readq.read_ptr_r+TAG_PTR_W'(step))]);
        if (4'(step) < 4'(u_readq.count_r)) begin
          if ((read_entry.ring == 2'd3) || (tag_entry.ring != ring_e'(read_entry.ring)) ||
              (tag_entry.index != RING_IDX_W'(read_entry.slot)) ||
              (read_entry.slot != slot_t'(fetched_total_r[read_entry.ring] + rank[read_entry.ring]))) begin
            tags_ok = 1'b0;
          end
          if (read_entry.ring != 2'd3) rank[read_entry.ring] = rank[read_entry.ring] + 1'b1;
        end else if ((4'(step) == 4'(u_readq.count_r)) && fetch_req_valid) begin
          if ((tag_entry.ring != ring_e'(req_ring)) ||
              (tag_entry.index != RING_IDX_W'(req_slot))) begin
            tags_ok = 1'b0;
          end
        end
      end
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        if (rank[ring] != TOTAL_W'(read_total_r[ring] - fetched_total_r[ring])) tags_ok = 1'b0;
      end
    end

    // The first beat of the head read waits in the unit.
    beat_ok = (fetch_beat == rd_second_r) && (rd_second_r || !rd_err_r);
    if (rd_second_r) begin
      beat_ok = beat_ok && !readq_empty && (rd_ord_r == head_ord) &&
          (fetch_low == desc_of(readq_head.ring, head_ord, rd_kind_r) [AXI_DATA_W-1:0]) &&
          (fetch_low_err == rd_err_r);
    end
  end

  // Jobs taken from the unit's prefetch queues and descriptors finished by the table reader
  total_t blind_taken_r;
  total_t blind_done_r;
  total_t enc_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blind_taken_r <= '0;
      blind_done_r  <= '0;
      enc_taken_r   <= '0;
    end else begin
      blind_taken_r <= blind_taken_r + TOTAL_W'(blind_take);
      blind_done_r  <= blind_done_r + TOTAL_W'(active_pop);
      enc_taken_r   <= enc_taken_r + TOTAL_W'(enc_take);
    end
  end

  tail_entry_t tail_table       [TAIL_ENTRIES];
  logic        queues_ok;
  logic        table_entries_ok;
  logic        table_reads_ok;
  logic        table_cand_ok;
  logic        cand_job_ok;
  logic        arbiter_ok;
  logic        enc_cursor_ok;

  function automatic job_t fetched_job(input logic [1:0] ring, input total_t total);
    ord_t ord;
    ord = ord_t'(total);
    return job_of(
        ring,
        ord,
        desc_kind_r[ring][ord],
        read_err_r[ring][ord],
        tail_table[(ring==2'(RING_ENC))?0 : tail_index(
            ord)]
    );
  endfunction

  always_comb begin
    total_t taken[REQ_RINGS];
    total_t pipe [REQ_RINGS];
    for (int entry = 0; entry < TAIL_ENTRIES; entry++) begin
      tail_table[entry] = tail_entry_t'(cfg.tail[entry]);
    end
    taken[RING_DEC] = disp_total_r[RING_DEC];
    taken[RING_BLIND] = blind_taken_r;
    taken[RING_ENC] = enc_taken_r;

    // Prefetch queues hold the next jobs of each ring after the last one taken.
    queues_ok = 1'b1;
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      pipe[ring] = TOTAL_W'(fetch_desc_valid && (fetch_desc_ring == ring_e'(ring))) +
          TOTAL_W'(fetch_chk_valid && (fetch_chk_ring == ring_e'(ring)));
      if (TOTAL_W'(queued[ring]) != TOTAL_W'(fetched_total_r[ring] - taken[ring] - pipe[ring])) begin
        queues_ok = 1'b0;
      end
    end
    for (int step = 0; step < PREFETCH_DEPTH; step++) begin
      total_t total;
      total = taken[RING_DEC] + TOTAL_W'(step);
      if ((2'(step) < queued[RING_DEC]) &&
          (job_t'(dec_queue_entry[1'(dec_queue_read_ptr + 1'(step))]) !=
           fetched_job(
              2'(RING_DEC), total
          ))) begin
        queues_ok = 1'b0;
      end
      total = taken[RING_ENC] + TOTAL_W'(step);
      if ((2'(step) < queued[RING_ENC]) &&
          (job_t'(enc_queue_entry[1'(enc_queue_read_ptr + 1'(step))]) !=
           fetched_job(
              2'(RING_ENC), total
          ))) begin
        queues_ok = 1'b0;
      end
      total = taken[RING_BLIND] + TOTAL_W'(step);
      if ((2'(step) < queued[RING_BLIND]) &&
          (blind_desc_t'(blind_queue_entry[1'(blind_queue_read_ptr + 1'(step))]) !=
           {fetched_job(
              2'(RING_BLIND), total
          ), count_of(
              desc_kind_r[RING_BLIND][ord_t'(total)]
          )})) begin
        queues_ok = 1'b0;
      end
    end

    // Table reader: accepted descriptors, their table reads and the candidate job held
    begin
      int   ok_count;
      int   ok_seen;
      logic head_ok;
      table_entries_ok = (TOTAL_W'(active_count) == TOTAL_W'(blind_taken_r - blind_done_r));
      table_reads_ok = 1'b1;
      table_cand_ok = 1'b1;
      ok_count = 0;
      ok_seen = 0;
      head_ok = 1'b0;
      for (int step = 0; step < 2; step++) begin
        total_t total;
        job_t   job;
        total = blind_done_r + TOTAL_W'(step);
        job   = fetched_job(2'(RING_BLIND), total);
        if (2'(step) < 2'(active_count)) begin
          if (blind_desc_t'(active_entry[1'(active_read_ptr+1'(step))]) != {job, count_of(
                  desc_kind_r[RING_BLIND][ord_t'(total)]
              )}) begin
            table_entries_ok = 1'b0;
          end
          if (job.status == ST_OK) begin
            // the first OK descriptors wait in the table memory's queue, the newest one may
            // still wait in the request register
            if (ok_seen < int'(u_tableq.count_r)) begin
              table_t queued_read;
              queued_read = table_t'(u_tableq.entry_r[1'(u_tableq.read_ptr_r+1'(ok_seen))]);
              if ((queued_read.ord != ord_t'(total)) ||
                  (queued_read.two != (desc_kind_r[RING_BLIND][ord_t'(total)] == KIND_TWO))) begin
                table_reads_ok = 1'b0;
              end
            end else if (!table_req_valid || (2'(step) + 1'b1 != 2'(active_count)) ||
                         (table_req_addr != table_addr(
                    ord_t'(total)
                )) || (table_req_bytes != DMA_LEN_W'(count_of(
                    desc_kind_r[RING_BLIND][ord_t'(total)]
                )) * DMA_LEN_W'(CAND_BYTES))) begin
              table_reads_ok = 1'b0;
            end
            ok_seen = ok_seen + 1;
            if (step == 0) head_ok = 1'b1;
          end
        end
      end
      if (int'(u_tableq.count_r) + int'(table_req_valid) != ok_seen) table_reads_ok = 1'b0;
      if ((table_cand != CAND_IDX_W'(head_ok && tbl_cand_r)) ||
          (tbl_cand_r && (tblq_empty || !tblq_head.two || !head_ok)) || (tbl_hold_r && tblq_empty)) begin
        table_cand_ok = 1'b0;
      end
    end

    // Candidate job held for the decoder, the arbiter inside a descriptor, the encoder
    arbiter_ok = (blind_hold == disp_cand_r) && (enc_out == enc_busy_r) &&
        (!enc_busy_r || (enc_index == RING_IDX_W'(slot_t'(enc_ord_r))));
    cand_job_ok = 1'b1;
    if (cand_job_valid) begin
      job_t desc_job;
      desc_job = fetched_job(2'(RING_BLIND), disp_total_r[RING_BLIND]);
      if ((cand_job != cand_of(
              desc_job,
              disp_ord_blind,
              disp_cand_r,
              disp_cand_r || (count_of(
                  desc_kind_r[RING_BLIND][disp_ord_blind]
              ) == CAND_COUNT_W'(1)),
              served_kind_r
          )) || (blind_done_r != disp_total_r[RING_BLIND] + TOTAL_W'(cand_job.cand_last)) ||
              (disp_total_r[RING_BLIND] == fetched_total_r[RING_BLIND])) begin
        cand_job_ok = 1'b0;
      end
    end else if (blind_done_r != disp_total_r[RING_BLIND]) begin
      cand_job_ok = 1'b0;
    end
    if (table_cand != (cand_job_valid ?
                                  CAND_IDX_W'(!cand_job.cand_last && !disp_cand_r) :
                                  CAND_IDX_W'(disp_cand_r))) begin
      cand_job_ok = 1'b0;
    end

    // Descriptors the encode cursor passed and the unit still holds all failed their checks.
    enc_cursor_ok = (TOTAL_W'(enc_cursor_r - enc_taken_r) <= TOTAL_W'(SLOTS - 1)) &&
        (TOTAL_W'(fetched_total_r[RING_ENC] - enc_cursor_r) <= TOTAL_W'(SLOTS - 1));
    for (int step = 0; step < SLOTS; step++) begin
      total_t total;
      total = enc_taken_r + TOTAL_W'(step);
      if ((TOTAL_W'(step) < TOTAL_W'(enc_cursor_r - enc_taken_r)) && enc_checked(
              read_err_r[RING_ENC][ord_t'(total)], desc_kind_r[RING_ENC][ord_t'(total)]
          )) begin
        enc_cursor_ok = 1'b0;
      end
    end
  end

  queues_a :
  assert property (@(posedge i_clk) !checking || queues_ok);

  table_entries_a :
  assert property (@(posedge i_clk) !checking || table_entries_ok);

  table_reads_a :
  assert property (@(posedge i_clk) !checking || table_reads_ok);

  table_cand_a :
  assert property (@(posedge i_clk) !checking || table_cand_ok);

  cand_job_a :
  assert property (@(posedge i_clk) !checking || cand_job_ok);

  arbiter_a :
  assert property (@(posedge i_clk) !checking || arbiter_ok);

  enc_cursor_a :
  assert property (@(posedge i_clk) !checking || enc_cursor_ok);

  // Blind descriptor between its candidates' results, and encode completions taken for write-back
  logic   blind_mid_r;
  total_t enc_rec_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blind_mid_r <= 1'b0;
      enc_rec_taken_r <= '0;
    end else begin
      if (dec_res_fire && answer_head.blind) begin
        blind_mid_r <= !answer_head.last;
      end
      enc_rec_taken_r <= enc_rec_taken_r + TOTAL_W'(enc_cpl_take);
    end
  end

  localparam logic [1:0] REC_IDLE = 2'd0;  // record write states of the unit
  localparam logic [1:0] REC_WAIT = 2'd1;
  localparam logic [1:0] REC_HALT = 2'd2;
  localparam logic [1:0] REC_RETRY = 2'd3;

  logic answers_ok;
  logic answers_end_ok;
  logic blind_mid_ok;
  logic pay_stage_ok;
  logic records_ok;
  logic [DEC_RINGS-1:0][ORDS-1:0][1:0] job_pos;  // place of a job's record among those waiting
  logic record_write_ok;
  logic write_order_ok;
  logic [2:0] records_in_flight;  // record writes accepted by the memory, not yet answered
  logic totals_ok;

  // A payload write ends its job unless it is the first entry of two
  function automatic logic last_write(input logic blind, input ord_t ord, input logic cand);
    return !blind || cand || (count_of(desc_kind_r[RING_BLIND][ord]) != CAND_COUNT_W'(2));
  endfunction

  // Status an encode completion carries
  function automatic status_e enc_record_status(input ord_t ord);
    if (read_err_r[RING_ENC][ord]) return ST_DESC_READ_ERR;
    if (!enc_checked(1'b0, desc_kind_r[RING_ENC][ord])) return ST_PARAM_ERR;
    if (!ENCODER) return ST_UNSUPPORTED;
    return enc_status_r[ord];
  endfunction

  // Payload stage holding candidate or job ord of a ring
  function automatic logic payload_stage_is(input ring_e ring, input ord_t ord, input logic cand,
                                            input logic job_ok);
    logic blind;
    logic pay;
    blind = (ring == RING_BLIND);
    pay   = blind ? job_ok : (ring == RING_DEC) && (result_p_rec.status == ST_OK);
    return (result_p_pay == pay) && (result_p_entry == (blind && job_ok)) &&
        (!result_p_req || result_p_pay) &&
        (!pay || ((result_p_addr == payload_addr(
        blind, ord, cand
    )) && (result_p_bytes == payload_bytes(
        blind, ord
    ))));
  endfunction

  always_comb begin
    total_t next_ord                                                             [REQ_RINGS];
    logic   mid;
    job_t   job;
    int     pay_seen;  // records with payload writes, their results queued first

    // Decoder: jobs in dispatch order, the results of each ring in ring order
    answers_ok = 1'b1;
    next_ord[RING_DEC] = res_total_r[RING_DEC];
    next_ord[RING_BLIND] = res_total_r[RING_BLIND];
    next_ord[RING_ENC] = '0;
    mid = blind_mid_r;
    for (int step = 0; step < 2; step++) begin
      answer_t answer;
      logic    expect_last;
      answer = answer_t'(u_answerq.entry_r[1'(u_answerq.read_ptr_r+1'(step))]);
      if (2'(step) < 2'(u_answerq.count_r)) begin
        job = fetched_job(answer.blind ? 2'(RING_BLIND) : 2'(RING_DEC), next_ord[answer.blind]);
        expect_last = !answer.blind || (job.status != ST_OK) ||
            (count_of(desc_kind_r[RING_BLIND][ord_t'(next_ord[RING_BLIND])]) == CAND_COUNT_W'(1)) ||
            (answer.blind && mid);
        if ((answer.ring != (answer.blind ? RING_BLIND : RING_DEC)) ||
            (answer.ord != ord_t'(next_ord[answer.blind])) ||
            (answer.index != job.index) || (answer.tag != job.tag) ||
            (answer.first != (!answer.blind || !mid)) ||
            (answer.cand_index != CAND_IDX_W'(answer.blind && mid)) ||
            (answer.last != expect_last) || (answer.cand_last != expect_last) ||
            (answer.entry != (answer.blind && (job.status == ST_OK))) ||
            (answer.cand_entry != answer.entry)) begin
          answers_ok = 1'b0;
        end
        if (answer.entry ? ((answer.out_addr != payload_addr(
                1'b1, answer.ord, mid
            )) || (answer.a != ((answer.status == ST_PARAM_ERR) ? A_SHORT : A_DL))) :
                ((answer.out_addr != job.out_addr) || (answer.a != job.a))) begin
          answers_ok = 1'b0;
        end
        if ((job.status != ST_OK) ? (answer.status != job.status) :
            !((answer.status inside {ST_OK, ST_CRC_FAIL, ST_LLR_READ_ERR, ST_LENGTH_ERR}) ||
              (answer.entry && (answer.status inside {ST_TABLE_ERR, ST_PARAM_ERR})))) begin
          answers_ok = 1'b0;
        end
        // the candidates of a blind descriptor reach the decoder back to back
        if (mid && !answer.blind) answers_ok = 1'b0;
        if (answer.last) next_ord[answer.blind] = next_ord[answer.blind] + 1'b1;
        if (answer.blind) mid = !answer.last;
      end
    end
    answers_end_ok = (next_ord[RING_DEC] == disp_total_r[RING_DEC]) &&
        (next_ord[RING_BLIND] == disp_total_r[RING_BLIND]) && (mid == disp_cand_r) &&
        !(res_offer_r && answerq_empty);
    blind_mid_ok = !blind_mid_r ||
        ((result_pass == CAND_COUNT_W'(res_pass_r)) && (result_cand_err == res_cand_err_r) &&
         (res_pass_r <= 2'd1) &&
         (fetched_job(2'(RING_BLIND), res_total_r[RING_BLIND]).status == ST_OK) &&
        (desc_kind_r[RING_BLIND][ord_t'(res_total_r[RING_BLIND])] == KIND_TWO) &&
        (res_total_r[RING_BLIND] != disp_total_r[RING_BLIND] || disp_cand_r));

    // Payload stage: beats still to come from the decoder and beats still to queue
    pay_stage_ok = (pay_left_r == result_p_in_left) && !(pay_offer_r && (pay_left_r == '0)) &&
        (result_p_in_left <= result_p_fill_left) &&
        (result_p_fill_left <= BEATS_W'(2)) &&
        (result_p_valid || ((result_p_fill_left == '0) && !result_p_req));

    // Records waiting for the completion ring, then the one in the payload stage, each the
    // next descriptor of its ring
    records_ok = 1'b1;
    pay_seen = 0;
    job_pos = '0;
    for (int ring = 0; ring < REQ_RINGS; ring++) next_ord[ring] = cpl_total_r[ring];
    for (int step = 0; step < 3; step++) begin
      pend_record_t pend;
      logic present;
      if (step < 2) begin
        pend = pend_record_t'(pend_entry[1'(pend_read_ptr+1'(step))]);
        present = (2'(step) < 2'(pend_count));
      end else begin
        pend.rec = result_p_rec;
        pend.pay = result_p_pay;
        present  = result_p_valid && result_p_push;
      end
      if (present) begin
        if (pend.rec.ring == RING_CPL) begin
          records_ok = 1'b0;
        end else begin
          job = fetched_job(pend.rec.ring, next_ord[pend.rec.ring]);
          if ((pend.rec.index != job.index) || (pend.rec.tag != job.tag)) records_ok = 1'b0;
          if (pend.rec.ring == RING_ENC) begin
            if (pend.pay || (pend.rec.status != enc_record_status(
                    ord_t'(next_ord[RING_ENC])
                )) || (pend.rec.cand_pass != '0)) begin
              records_ok = 1'b0;
            end
          end else begin
            if ((pend.pay != ((pend.rec.ring == RING_BLIND) ? (job.status == ST_OK) :
                              (result_status_r[RING_DEC][ord_t'(next_ord[RING_DEC])] == 4'(ST_OK)))) ||
                (pend.rec.status != status_e'({4'h0, result_status_r[pend.rec.ring[0]][ord_t'(next_ord[pend.rec.ring])]})) ||
                (pend.rec.cand_pass != ((pend.rec.ring == RING_BLIND) ?
                                        7'(result_pass_r[ord_t'(next_ord[RING_BLIND])]) : 7'(0)))) begin
              records_ok = 1'b0;
            end
          end
          if ((pend.rec.ring == RING_ENC) && (job.status == ST_OK) && ENCODER &&
              !enc_finished_r[ord_t'(next_ord[RING_ENC])]) begin
            records_ok = 1'b0;
          end
          // the job in the payload stage writes its own payload or last entry
          if ((step == 2) && !payload_stage_is(
                  pend.rec.ring,
                  ord_t'(next_ord[pend.rec.ring]),
                  (pend.rec.ring == RING_BLIND) && (count_of(
                      desc_kind_r[RING_BLIND][ord_t'(next_ord[RING_BLIND])]
                  ) == CAND_COUNT_W'(2)),
                  job.status == ST_OK
              )) begin
            records_ok = 1'b0;
          end
          // its writes are all answered once its payload result is queued or its record went
          if ((pend.rec.ring != RING_ENC) && pend.pay) begin
            if ((step == 0) && (cpl_rec_state != REC_IDLE)) begin
              if (writes_open_r[pend.rec.ring[0]][ord_t'(next_ord[pend.rec.ring])] != '0)
                records_ok = 1'b0;
            end else begin
              if ((pay_seen < int'(payres_count)) !=
                  (writes_open_r[pend.rec.ring[0]][ord_t'(next_ord[pend.rec.ring])] == '0)) begin
                records_ok = 1'b0;
              end
              // its queued payload result carries the write errors of its job
              if ((pay_seen < int'(payres_count)) &&
                  (payres_entry[2'(payres_read_ptr + 2'(pay_seen))] !=
                   pay_err_r[pend.rec.ring[0]][ord_t'(next_ord[pend.rec.ring])])) begin
                records_ok = 1'b0;
              end
              pay_seen = pay_seen + 1;
            end
          end
          if (pend.rec.ring != RING_ENC)
            job_pos[pend.rec.ring[0]][ord_t'(next_ord[pend.rec.ring])] = 2'(step);
          next_ord[pend.rec.ring] = next_ord[pend.rec.ring] + 1'b1;
        end
      end
    end
    job_pos[RING_BLIND][ord_t'(res_total_r[RING_BLIND])] = 2'd3;
    if ((next_ord[RING_DEC] != res_total_r[RING_DEC]) ||
        (next_ord[RING_BLIND] != res_total_r[RING_BLIND]) ||
        (next_ord[RING_ENC] != enc_rec_taken_r)) begin
      records_ok = 1'b0;
    end
    // the blind candidate in the payload stage that queues no record belongs to the next one
    if (result_p_valid && !result_p_push &&
        (!blind_mid_r || (result_p_rec.ring != RING_BLIND) ||
         !payload_stage_is(
            RING_BLIND, ord_t'(res_total_r[RING_BLIND]), 1'b0, 1'b1
        ))) begin
      records_ok = 1'b0;
    end

    // Encode completions taken for write-back, the job in the encoder
    if ((TOTAL_W'(enc_taken_r - enc_rec_taken_r) != TOTAL_W'(enc_busy_r)) ||
        (enc_busy_r && ((enc_ord_r != ord_t'(enc_rec_taken_r)) || enc_finished_r[enc_ord_r] ||
                        !(enc_result_r inside {ST_OK, ST_LLR_READ_ERR, ST_WRITE_ERR}) ||
                        !enc_checked(
            read_err_r[RING_ENC][enc_ord_r], desc_kind_r[RING_ENC][enc_ord_r]
        ) || (enc_tag_r != fetched_job(
            2'(RING_ENC), enc_rec_taken_r
        ).tag)))) begin
      records_ok = 1'b0;
    end

    // encode descriptors not yet back from the encoder are not finished
    for (int step = 0; step < 8; step++) begin
      if ((TOTAL_W'(step) < TOTAL_W'(fetched_total_r[RING_ENC] - enc_rec_taken_r)) &&
          enc_finished_r[ord_t'(enc_rec_taken_r + TOTAL_W'(step))]) begin
        records_ok = 1'b0;
      end
    end

    // A payload result waits for each job whose writes are all answered until its record goes.
    begin
      int pay_jobs;
      int open_jobs;
      pay_jobs  = int'(result_p_valid && result_p_push && result_p_pay);
      open_jobs = int'(result_p_valid && result_p_req && result_p_push);
      for (int step = 0; step < 2; step++) begin
        pend_record_t pend;
        pend = pend_record_t'(pend_entry[1'(pend_read_ptr+1'(step))]);
        if ((2'(step) < 2'(pend_count)) && !((step == 0) && (cpl_rec_state != REC_IDLE))) begin
          pay_jobs = pay_jobs + int'(pend.pay);
        end
      end
      for (int step = 0; step < 4; step++) begin
        order_t order;
        order = order_t'(order_entry[2'(order_read_ptr+2'(step))]);
        if ((3'(step) < 3'(order_count)) && !order.kind && order.last) begin
          open_jobs = open_jobs + 1;
        end
      end
      if ((open_jobs > pay_jobs) || (int'(payres_count) != pay_jobs - open_jobs)) begin
        records_ok = 1'b0;
      end
    end

    // Record write in progress: the head of the pending records, at the producer slot
    record_write_ok = !cpl_rec_stale && (cpl_prod_index == RING_IDX_W'(commit_slot_r)) &&
        ((cpl_rec_state != REC_WAIT) || (slot_t'(commit_slot_r + 1'b1) != sw_cons_r)) &&
        (cpl_phase == phase_r) &&
        ((cpl_rec_state == REC_IDLE) || (pend_count != '0));
    if (cpl_rec_state != REC_IDLE) begin
      pend_record_t head;
      head = pend_record_t'(pend_entry[pend_read_ptr]);
      if ((cpl_rec.ring != head.rec.ring) || (cpl_rec.index != head.rec.index) ||
          (cpl_rec.tag != head.rec.tag) || (cpl_rec.phase != phase_r) ||
          (cpl_rec.cand_pass != head.rec.cand_pass) ||
          (cpl_rec.status != ((head.pay && pay_err_r[head.rec.ring[0]][ord_t'(cpl_total_r[head.rec.ring])]) ?
                                         ST_WRITE_ERR : head.rec.status))) begin
        record_write_ok = 1'b0;
      end
    end
    if (((cpl_rec_state == REC_WAIT) !=
         ((cpl_wr_req_valid && cpl_owed_rec) || record_busy_r)) ||
        (cpl_wr_req_valid && cpl_owed_rec && record_busy_r) ||
        (record_busy_r && !((wr_left_r != '0) && wr_current_r.kind_record) &&
         (record_r != cpl_rec))) begin
      record_write_ok = 1'b0;
    end

    // A failed record write halts the ring and is written again, the same, into the same slot.
    if (((cpl_rec_state == REC_HALT) || (cpl_rec_state == REC_RETRY)) && !fail_pending_r) begin
      record_write_ok = 1'b0;
    end
    if (fail_pending_r && ((cpl_rec_state == REC_IDLE) || (fail_record_r != cpl_rec) ||
                           (fail_slot_r != commit_slot_r))) begin
      record_write_ok = 1'b0;
    end
    if ((cpl_halted_r != (cpl_rec_state == REC_HALT)) ||
        (cpl_halted_r && ((cpl_err_rec != cpl_rec) ||
                                   (cpl_err_slot != cpl_prod_index)))) begin
      record_write_ok = 1'b0;
    end
    // a record in the data phase belongs to a job whose writes were all answered
    if ((wr_left_r != '0) && wr_current_r.kind_record && (cpl_rec.ring != RING_ENC) &&
        open_at_record_r[cpl_rec.ring[0]]) begin
      record_write_ok = 1'b0;
    end

    // Writes in flight in the order the unit issued them
    write_order_ok = (int'(order_count) ==
                      int'(u_doneq.count_r) + int'(wr_left_r != '0) + int'(cpl_wr_req_valid)) &&
        !((wr_left_r != '0) && cpl_wr_req_valid);
    records_in_flight = (wr_left_r != '0) && wr_current_r.kind_record;
    for (int step = 0; step < 4; step++) begin
      order_t order;
      write_t write;
      order = order_t'(order_entry[2'(order_read_ptr+2'(step))]);
      write = write_t'(u_doneq.entry_r[2'(u_doneq.read_ptr_r+2'(step))]);
      if (3'(step) < 3'(u_doneq.count_r)) begin
        if ((order.kind != write.kind_record) || (!write.kind_record && (order.last != last_write(
                write.blind, write.ord, write.cand
            ))) || (write.kind_record &&
                    ((write.ord != ord_t'(commit_slot_r)) || write.blind || write.cand))) begin
          write_order_ok = 1'b0;
        end
        records_in_flight = records_in_flight + 3'(write.kind_record);
      end else if (3'(step) == 3'(u_doneq.count_r)) begin
        if (((wr_left_r != '0) &&
             ((order.kind != wr_current_r.kind_record) ||
              (!wr_current_r.kind_record &&
               (order.last != last_write(
                wr_current_r.blind, wr_current_r.ord, wr_current_r.cand
            ))))) || (cpl_wr_req_valid &&
                      ((order.kind != cpl_owed_rec) || (!cpl_owed_rec && (order.last != last_write(
                cpl_wr_req_addr[12],
                cpl_wr_req_addr[8+:ORD_W],
                cpl_wr_req_addr[12] && cpl_wr_req_addr[5]
            )))))) begin
          write_order_ok = 1'b0;
        end
      end
    end
    if ((records_in_flight > 3'd1) || (record_busy_r != (records_in_flight != '0)) ||
        ((wr_left_r != '0) && wr_current_r.kind_record &&
         ((wr_current_r.ord != ord_t'(commit_slot_r)) || wr_current_r.blind || wr_current_r.cand))) begin
      write_order_ok = 1'b0;
    end
    // payload writes, issued or still in the payload stage, go to a payload buffer or entry
    if ((cpl_wr_req_valid && !cpl_owed_rec && !is_payload(
            cpl_wr_req_addr, cpl_wr_req_bytes
        )) || (result_p_valid && result_p_req && (!is_payload(
            result_p_addr, result_p_bytes
        ) || (result_p_beats != BEATS_W'((result_p_bytes + DMA_LEN_W'(BYTES_PER_BEAT - 1)) >> 4))))
            ) begin
      write_order_ok = 1'b0;
    end
    if (cpl_wr_req_valid) begin
      if ((cpl_owed != BEATS_W'((cpl_wr_req_bytes + DMA_LEN_W'(BYTES_PER_BEAT - 1)) >> 4)) ||
          (cpl_owed_rec && ((cpl_wr_req_addr != CPL_BASE + (AXI_ADDR_W'(cpl_prod_index) << 4)) ||
                                       (cpl_wr_req_bytes != DMA_LEN_W'(CPL_BYTES))))) begin
        write_order_ok = 1'b0;
      end
    end else if ((cpl_owed != wr_left_r) ||
                 ((wr_left_r != '0) && (cpl_owed_rec != wr_current_r.kind_record))) begin
      write_order_ok = 1'b0;
    end

    // Each ring's totals stay in stage order within the ordinals kept.
    totals_ok = 1'b1;
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      total_t done;
      total_t resulted;
      total_t dispatched;
      done = cpl_total_r[ring];
      resulted = (ring == RING_ENC) ? enc_rec_taken_r : res_total_r[ring];
      dispatched = (ring == RING_ENC) ? enc_taken_r : disp_total_r[ring];
      if ((TOTAL_W'(resulted - done) > TOTAL_W'(dispatched - done)) ||
          (TOTAL_W'(dispatched - done) > TOTAL_W'(fetched_total_r[ring] - done)) ||
          (TOTAL_W'(fetched_total_r[ring] - done) > TOTAL_W'(post_total_r[ring] - done)) ||
          (TOTAL_W'(post_total_r[ring] - done) >= TOTAL_W'(ORDS))) begin
        totals_ok = 1'b0;
      end
    end
  end

  // Payload writes in flight, oldest first: answered later, in the data phase, requested, and
  // still in the payload stage. Each job owes exactly its writes in flight, and result entries
  // follow the table.
  logic payloads_ok;

  function automatic logic [DMA_LEN_W-1:0] payload_bytes(input logic blind, input ord_t ord);
    if (blind) return DMA_LEN_W'(RESULT_BYTES);
    return DMA_LEN_W'((desc_kind_r[RING_DEC][ord] == KIND_TWO) ? 25 : 5);
  endfunction

  always_comb begin
    logic   [DEC_RINGS-1:0][ORDS-1:0][2:0] owed;
    logic   [     ORDS-1:0][     1:0]      waiting;  // entry writes not yet accepted
    logic   [          1:0]                last_pos;
    int                                    partial;  // descriptors with one entry answered
    write_t                                write;
    owed = '0;
    waiting = '0;
    payloads_ok = 1'b1;
    partial = 0;

    // A descriptor with one of two entries answered carries its error in the unit, and its other
    // entry is the oldest write still owed.
    last_pos = '0;
    for (int step = 0; step < SLOTS + 1; step++) begin
      total_t total;
      ord_t   ord;
      logic   two;
      total = cpl_total_r[RING_BLIND] + TOTAL_W'(step);
      ord = ord_t'(total);
      two = (fetched_job(2'(RING_BLIND), total).status == ST_OK) &&
          (desc_kind_r[RING_BLIND][ord] == KIND_TWO);
      if ((TOTAL_W'(step) < TOTAL_W'(res_total_r[RING_BLIND] - cpl_total_r[RING_BLIND]) + TOTAL_W'(blind_mid_r)) &&
          ((blind_mid_r && (total == res_total_r[RING_BLIND])) ? (writes_open_r[RING_BLIND][ord] == '0) :
                                                                 (two && (writes_open_r[RING_BLIND][ord] == 2'd1)))) begin
        partial  = partial + 1;
        last_pos = job_pos[RING_BLIND][ord];
        if (cpl_pay_err != pay_err_r[RING_BLIND][ord]) payloads_ok = 1'b0;
      end
    end
    if ((partial > 1) || ((partial == 0) && cpl_pay_err)) payloads_ok = 1'b0;
    // accepted entries of a descriptor not yet answered are its latest ones, in table order
    for (int pass = 0; pass < 2; pass++) begin
      logic [ORDS-1:0][1:0] seen;
      seen = '0;
      for (int step = 0; step < 5; step++) begin
        logic present;
        if (step < 4) begin
          write   = write_t'(u_doneq.entry_r[2'(u_doneq.read_ptr_r+2'(step))]);
          present = (3'(step) < 3'(u_doneq.count_r));
        end else begin
          write   = wr_current_r;
          present = (wr_left_r != '0);
        end
        if (present && !write.kind_record) begin
          if (pass == 0) begin
            owed[write.blind][write.ord] = owed[write.blind][write.ord] + 1'b1;
          end else begin
            if (write.blind &&
                (2'(write.cand) != entries_taken_r[write.ord] - 2'(owed[1][write.ord]) + seen[write.ord])) begin
              payloads_ok = 1'b0;
            end
            // writes go out in the order of their jobs
            if (job_pos[write.blind][write.ord] < last_pos) payloads_ok = 1'b0;
            last_pos = job_pos[write.blind][write.ord];
          end
          if (write.blind) seen[write.ord] = seen[write.ord] + 1'b1;
        end
      end
    end
    for (int step = 0; step < 2; step++) begin
      logic [AXI_ADDR_W-1:0] addr;
      logic [ DMA_LEN_W-1:0] bytes;
      logic                  present;
      if (step == 0) begin
        present = cpl_wr_req_valid && !cpl_owed_rec;
        addr = cpl_wr_req_addr;
        bytes = cpl_wr_req_bytes;
      end else begin
        present = result_p_valid && result_p_req;
        addr = result_p_addr;
        bytes = result_p_bytes;
      end
      write.kind_record = 1'b0;
      write.blind = addr[12];
      write.ord = addr[8+:ORD_W];
      write.cand = write.blind && addr[5];
      if (present) begin
        owed[write.blind][write.ord] = owed[write.blind][write.ord] + 1'b1;
        if (bytes != payload_bytes(write.blind, write.ord)) payloads_ok = 1'b0;
        if (job_pos[write.blind][write.ord] < last_pos) payloads_ok = 1'b0;
        last_pos = job_pos[write.blind][write.ord];
        if (write.blind) begin
          if (2'(write.cand) != entries_taken_r[write.ord] + waiting[write.ord]) payloads_ok = 1'b0;
          waiting[write.ord] = waiting[write.ord] + 1'b1;
        end
      end
    end
    // only jobs between their result and their completion owe writes
    for (int blind = 0; blind < DEC_RINGS; blind++) begin
      total_t window;
      window = res_total_r[blind] - cpl_total_r[blind] + TOTAL_W'(blind && blind_mid_r);
      for (int ord = 0; ord < ORDS; ord++) begin
        ord_t age;
        age = ord_t'(ord) - ord_t'(cpl_total_r[blind]);
        if ((owed[blind][ord] != 3'(writes_open_r[blind][ord])) ||
            (writes_open_r[blind][ord] > 2'(1 + blind)) ||
            ((TOTAL_W'(age) >= window) && (writes_open_r[blind][ord] != '0))) begin
          payloads_ok = 1'b0;
        end
      end
    end
    // Every entry of a resulted candidate is accepted or waits, and none is answered before it
    // is accepted. A decode job owes its payload only after a good result.
    for (int step = 0; step < SLOTS + 1; step++) begin
      total_t total;
      ord_t ord;
      logic [1:0] entries;
      total = cpl_total_r[RING_BLIND] + TOTAL_W'(step);
      ord = ord_t'(total);
      entries = (fetched_job(2'(RING_BLIND), total).status == ST_OK) ?
          2'(count_of(desc_kind_r[RING_BLIND][ord])) : '0;
      if (blind_mid_r && (total == res_total_r[RING_BLIND])) entries = 2'd1;
      if ((TOTAL_W'(step) < TOTAL_W'(res_total_r[RING_BLIND] - cpl_total_r[RING_BLIND]) + TOTAL_W'(blind_mid_r)) &&
          ((entries_taken_r[ord] + waiting[ord] != entries) || (waiting[ord] > writes_open_r[RING_BLIND][ord]) ||
           (writes_open_r[RING_BLIND][ord] > entries) ||
           (pay_err_r[RING_BLIND][ord] && (writes_open_r[RING_BLIND][ord] == entries)))) begin
        payloads_ok = 1'b0;
      end

      total = cpl_total_r[RING_DEC] + TOTAL_W'(step);
      ord   = ord_t'(total);
      if ((TOTAL_W'(step) < TOTAL_W'(res_total_r[RING_DEC] - cpl_total_r[RING_DEC])) &&
          (((writes_open_r[RING_DEC][ord] != '0) || pay_err_r[RING_DEC][ord]) &&
           ((result_status_r[RING_DEC][ord] != 4'(ST_OK)) || (writes_open_r[RING_DEC][ord] != '0) && pay_err_r[RING_DEC][ord]))) begin
        payloads_ok = 1'b0;
      end
    end

  end

  payloads_a :
  assert property (@(posedge i_clk) !checking || payloads_ok);

  answers_a :
  assert property (@(posedge i_clk) !checking || answers_ok);

  answers_end_a :
  assert property (@(posedge i_clk) !checking || answers_end_ok);

  blind_mid_a :
  assert property (@(posedge i_clk) !checking || blind_mid_ok);

  pay_stage_a :
  assert property (@(posedge i_clk) !checking || pay_stage_ok);

  records_a :
  assert property (@(posedge i_clk) !checking || records_ok);

  record_write_a :
  assert property (@(posedge i_clk) !checking || record_write_ok);

  write_order_a :
  assert property (@(posedge i_clk) !checking || write_order_ok);

  totals_a :
  assert property (@(posedge i_clk) !checking || totals_ok);

  bind cfec_fifo cfec_fifo_formal #(
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W),
      .PTR_W  (PTR_W)
  ) u_pointers (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_write_ptr(write_ptr_r),
      .i_read_ptr (read_ptr_r),
      .i_count    (count_r)
  );

  // Descriptor just read and checked: the last one fetched on its ring, one stage at a time
  logic checks_ok;

  always_comb begin
    ring_e        ring;
    total_t       last;
    ord_t         ord;
    logic   [1:0] kind;
    desc_t        desc;
    job_t         job;
    checks_ok = !(fetch_desc_valid && (fetch_chk_valid || fetch_beat));
    if (fetch_desc_valid) begin
      ring = fetch_desc_ring;
      last = fetched_total_r[ring] - 1'b1;
      ord  = ord_t'(last);
      kind = desc_kind_r[ring][ord];
      desc = desc_of(ring, ord, kind);
      if ((ring == RING_CPL) || (fetch_desc_index != RING_IDX_W'(slot_t'(ord))) ||
          (fetch_desc != desc) || (fetch_desc_err != read_err_r[ring][ord]) ||
          (fetch_desc_tail != ((TAIL && desc.w0.tail_en) ?
                                        tail_table[desc.w0.tail_idx] : '0)) ||
          (fetch_scale_factor != SCALE_FACTOR) || (fetch_scale_shift != SCALE_SHIFT)) begin
        checks_ok = 1'b0;
      end
    end
    if (fetch_chk_valid) begin
      ring = fetch_chk_ring;
      last = fetched_total_r[ring] - 1'b1;
      ord = ord_t'(last);
      kind = desc_kind_r[ring][ord];
      desc = desc_of(ring, ord, kind);
      job = fetched_job(ring, last);
      job.status = ST_OK;
      if ((ring == RING_CPL) || (fetch_chk_job != job) ||
          (fetch_chk_count != desc.w1.a[CAND_COUNT_W-1:0]) ||
          (fetch_chk_read_err != read_err_r[ring][ord]) ||
          (fetch_chk_param_err !=
           ((kind == KIND_PARAM) || ((ring == RING_ENC) && (kind == KIND_TAIL)))) ||
          (fetch_chk_unsupported != (!TAIL && (ring != RING_ENC) && (kind == KIND_TAIL)))) begin
        checks_ok = 1'b0;
      end
    end
  end

  checks_a :
  assert property (@(posedge i_clk) !checking || checks_ok);

  fetch_state_a :
  assert property (@(posedge i_clk) !checking || fetch_ok);

  read_tags_a :
  assert property (@(posedge i_clk) !checking || tags_ok);

  first_beat_a :
  assert property (@(posedge i_clk) !checking || beat_ok);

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

  enc_dispatch_a :
  assert property (@(posedge i_clk) !checking || !enc_job_fire || enc_dispatch_ok);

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

  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  logic lap_commit;
  logic commit_checked;  // completion of a descriptor that passed its checks

  assign lap_commit = checking && commit && (commit_slot_r == slot_t'(SLOTS - 1));
  assign commit_checked = checking && commit && !commit_read_err &&
      (desc_kind_r[commit_ring][commit_ord] != KIND_PARAM);

  lap_c :
  cover property (@(posedge i_clk) lap_commit);

  stalls_c :
  cover property (@(posedge i_clk) checking && (&stalled_r));

  retry_c :
  cover property (@(posedge i_clk) checking && commit && fail_pending_r);

  blind_c :
  cover property (@(posedge i_clk) commit_checked && commit_blind && (record_r.status == ST_OK) &&
      (expected_pass == 2'd1));

  second_cand_c :
  cover property (@(posedge i_clk) checking && dec_job_fire && disp_blind && disp_cand_r);

  encode_c :
  cover property (@(posedge i_clk) commit_checked && (commit_ring == 2'(RING_ENC)) &&
      (desc_kind_r[RING_ENC][commit_ord] != KIND_TAIL) && (record_r.status == ST_OK));

  tail_c :
  cover property (@(posedge i_clk) commit_checked && (commit_ring == 2'(RING_DEC)) &&
      (desc_kind_r[RING_DEC][commit_ord] == KIND_TAIL) && (record_r.status == ST_OK));

  // Progress within a bound under a fair environment
  if (LIVENESS) begin : g_liveness
    progress_a :
    assert property (@(posedge i_clk) !checking || !track_active_r ||
        (track_age_r < AGE_W'(LIVE_BOUND)));
  end

endmodule
