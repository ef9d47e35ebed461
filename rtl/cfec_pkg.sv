// Shared types, limits and formats of the polar codec subsystem.
package cfec_pkg;

  // ---------------------------------------------------------------------------
  // BUS WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BURST = 16;  // beats
  localparam int unsigned AXI_MAX_READS = 16;  // reads in flight
  localparam int unsigned BYTES_PER_BEAT = AXI_DATA_W / 8;
  localparam int unsigned STREAM_LANES = 16;
  localparam int unsigned STREAM_TAG_W = 8;

  // AXI IDs, one per client
  localparam logic [AXI_ID_W-1:0] ID_RD_DESC = 4'd0;
  localparam logic [AXI_ID_W-1:0] ID_RD_LLR = 4'd1;
  localparam logic [AXI_ID_W-1:0] ID_RD_TABLE = 4'd2;
  localparam logic [AXI_ID_W-1:0] ID_RD_PAYLOAD = 4'd3;
  localparam logic [AXI_ID_W-1:0] ID_WR_JOB = 4'd0;
  localparam logic [AXI_ID_W-1:0] ID_WR_ENC = 4'd1;

  // DMA client numbering
  localparam int unsigned DMA_RD_CLIENTS = 4;
  localparam int unsigned DMA_WR_CLIENTS = 2;
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_LLR = 1;
  localparam int unsigned RD_TABLE = 2;
  localparam int unsigned RD_PAYLOAD = 3;
  localparam int unsigned WR_JOB = 0;
  localparam int unsigned WR_ENC = 1;
  localparam int unsigned DMA_LEN_W = 16;  // request length in bytes

  // ---------------------------------------------------------------------------
  // CODE LIMITS
  // ---------------------------------------------------------------------------
  localparam int unsigned LOG2_N_MAX = 10;
  localparam int unsigned N_MAX = 1 << LOG2_N_MAX;
  localparam int unsigned LOG2_N_MAX_DL = 9;
  localparam int unsigned LOG2_N_MIN = 5;
  localparam int unsigned A_W = 11;
  localparam int unsigned A_MIN = 12;
  localparam int unsigned A_MAX_DL = 140;
  localparam int unsigned A_MAX_UL = 1706;
  localparam int unsigned K_W = 11;
  localparam int unsigned K_MAX_DL = 164;
  localparam int unsigned E_W = 14;
  localparam int unsigned E_MAX = 8192;
  localparam int unsigned IDX_W = LOG2_N_MAX;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned N_PC = 3;
  localparam int unsigned PC_REG_W = 5;
  localparam int unsigned IL_W = 8;  // input-interleaver entry, K <= 164

  // ---------------------------------------------------------------------------
  // NUMBER FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned IN_LLR_W = 8;
  localparam int unsigned CH_LLR_W = 6;
  localparam int signed CH_LLR_MAX = 31;
  localparam int unsigned LLR_W = 8;
  localparam int signed LLR_MAX = 127;
  localparam int unsigned METRIC_W = 10;
  localparam int unsigned METRIC_MAX = 1023;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned SHIFT_W = 4;

  typedef logic signed [IN_LLR_W-1:0] in_llr_t;
  typedef logic signed [CH_LLR_W-1:0] ch_llr_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [METRIC_W-1:0] metric_t;

  // ---------------------------------------------------------------------------
  // DECODER GEOMETRY
  // ---------------------------------------------------------------------------
  localparam int unsigned PE_PER_PATH = 32;
  localparam int unsigned CH_BANKS = 32;  // channel buffer banks, position mod 32
  localparam int unsigned CH_HALVES = 2;
  localparam int unsigned DEC_CTX = 3;  // decoder code contexts
  localparam int unsigned CTX_W = 2;
  localparam int unsigned DM_JOBS = 4;  // decision-memory code-block slots, two segmented jobs
  localparam int unsigned DM_ROW_W = 64;

  // Retries after a failed decision
  localparam int unsigned RETRIES_MAX = 8;  // largest RETRIES of a decode descriptor
  localparam int unsigned RETRY_W = 4;  // RETRIES field and attempt number
  localparam int unsigned FLIP_LIST = 8;  // entries of a code block's flip list
  localparam int unsigned FLIP_CNT_W = $clog2(FLIP_LIST + 1);
  localparam int unsigned FORK_STEP_W = LOG2_N_MAX + 1;  // fork steps of one decode, counted from 0
  localparam int unsigned DM_ROWS_PER_CB = N_MAX / DM_ROW_W;
  localparam int unsigned DM_RD_LAT = 2;  // decision-memory read latency
  localparam int unsigned CC_RD_LAT = 1;  // code-context read latency
  localparam int unsigned CH_RD_LAT = 1;  // channel-buffer read latency
  localparam int unsigned LEAF_ADDR_W = LOG2_N_MAX;
  localparam int unsigned MAX_FAST_LOG2 = 6;  // fast leaves up to 64 bits

  // ---------------------------------------------------------------------------
  // RINGS
  // ---------------------------------------------------------------------------
  localparam int unsigned RING_LOG2_MAX = 12;
  localparam int unsigned RING_IDX_W = RING_LOG2_MAX;
  localparam int unsigned DESC_BYTES = 32;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned CPL_W = CPL_BYTES * 8;
  localparam int unsigned CAND_BYTES = 16;
  localparam int unsigned RESULT_BYTES = 32;
  localparam int unsigned BLIND_CAND_MAX = 64;
  localparam int unsigned CAND_IDX_W = $clog2(BLIND_CAND_MAX);
  localparam int unsigned CAND_COUNT_W = CAND_IDX_W + 1;
  localparam int unsigned RNTI_ENTRIES = 8;
  localparam int unsigned TAIL_ENTRIES = 16;
  localparam int unsigned TAIL_S_MAX = 8;
  localparam int unsigned TAIL_FORKS_W = 4;
  localparam int unsigned PREFETCH_DEPTH = 2;

  // Index mask of a ring of 2^log2_size entries, SIZE above the largest ring
  // taken as the largest
  function automatic logic [RING_IDX_W-1:0] ring_mask(input logic [3:0] log2_size);
    logic [3:0] log2_clamped;
    log2_clamped = (log2_size > 4'(RING_LOG2_MAX)) ? 4'(RING_LOG2_MAX) : log2_size;
    return RING_IDX_W'(({1'b0, {RING_IDX_W{1'b1}}} >> (RING_IDX_W - 32'(log2_clamped))));
  endfunction

  typedef enum logic [1:0] {
    RING_DEC   = 2'd0,
    RING_BLIND = 2'd1,
    RING_ENC   = 2'd2,
    RING_CPL   = 2'd3
  } ring_e;

  // ---------------------------------------------------------------------------
  // COMPLETION STATUS
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    ST_OK            = 8'h00,
    ST_CRC_FAIL      = 8'h01,
    ST_DESC_READ_ERR = 8'h02,
    ST_LLR_READ_ERR  = 8'h03,
    ST_WRITE_ERR     = 8'h04,
    ST_PARAM_ERR     = 8'h05,
    ST_LENGTH_ERR    = 8'h06,
    ST_TIMEOUT       = 8'h07,
    ST_UNSUPPORTED   = 8'h08,
    ST_MISSING_FRAME = 8'h09,
    ST_TABLE_ERR     = 8'h0A,
    ST_CAND_ERR      = 8'h0B
  } status_e;

  // ---------------------------------------------------------------------------
  // DESCRIPTORS (little-endian, word i at byte 4i)
  // ---------------------------------------------------------------------------
  typedef enum logic {
    LINK_DL = 1'b0,
    LINK_UL = 1'b1
  } link_e;

  // Word 0 of every request descriptor
  typedef struct packed {
    logic [3:0]              tail_idx;    // [31:28]
    logic                    scale_ovr;   // [27]
    logic                    tail_en;     // [26]
    link_e                   link;        // [25]
    logic                    src_stream;  // [24]
    logic [STREAM_TAG_W-1:0] stream_tag;  // [23:16]
    logic [15:0]             tag;         // [15:0]
  } desc_w0_t;

  // Word 1: sizes
  typedef struct packed {
    logic [1:0]     rsvd1;  // [31:30]
    logic [E_W-1:0] e;      // [29:16]
    logic [RETRY_W-1:0] retries;  // [15:12], decode jobs; reserved in blind search
    logic               rsvd0;    // [11]
    logic [A_W-1:0]     a;        // [10:0]; number of candidates for blind search
  } desc_w1_t;

  // Word 2: RNTI mask and scaling; encode descriptors carry the RNTI in [15:0]
  typedef struct packed {
    logic [11:0]        rsvd;       // [31:20]
    logic [SHIFT_W-1:0] shift;      // [19:16]
    logic [SCALE_W-1:0] factor;     // [15:8]
    logic [7:0]         rnti_mask;  // [7:0]
  } desc_w2_t;

  typedef struct packed {
    logic [63:0] out_addr;  // words 7:6
    logic [63:0] in_addr;   // words 5:4
    logic [31:0] w3;        // reserved
    desc_w2_t    w2;
    desc_w1_t    w1;
    desc_w0_t    w0;
  } desc_t;

  // Blind-search candidate table entry, 16 bytes
  typedef struct packed {
    logic [31:0] w3;        // reserved
    desc_w1_t    w2;        // A and E, same layout as descriptor word 1
    logic [63:0] llr_addr;  // words 1:0
  } cand_t;

  // ---------------------------------------------------------------------------
  // COMPLETION RECORD, 16 bytes
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [19:0]           rsvd3;      // w3 [31:12]
    logic [RETRY_W-1:0]    attempt;    // w3 [11:8], attempt of the reported decision
    logic                  rsvd3b;     // w3 [7]
    logic [6:0]            cand_pass;  // w3 [6:0], blind search
    logic [15:0]           cycles;     // w2 [31:16], decode cycles, saturating
    logic [15:0]           rnti;       // w2 [15:0], matched RNTI
    logic [5:0]            rsvd1;      // w1 [31:26]
    metric_t               metric;     // w1 [25:16]
    logic                  rsvd1b;     // w1 [15]
    logic [2:0]            path;       // w1 [14:12], selected path slot
    logic                  rnti_hit;   // w1 [11]
    logic [2:0]            rnti_idx;   // w1 [10:8]
    status_e               status;     // w1 [7:0]
    logic                  phase;      // w0 [31]
    logic                  rsvd0;      // w0 [30]
    ring_e                 ring;       // w0 [29:28]
    logic [RING_IDX_W-1:0] index;      // w0 [27:16]
    logic [15:0]           tag;        // w0 [15:0]
  } cpl_t;

  // ---------------------------------------------------------------------------
  // JOB PASSED FROM THE QUEUES TO AN ENGINE
  // ---------------------------------------------------------------------------
  // Tail-table entry as copied at descriptor fetch
  typedef struct packed {
    logic [TAIL_S_MAX-1:0]            s_valid;
    logic [TAIL_S_MAX-1:0][IDX_W-1:0] s;
    logic [TAIL_FORKS_W-1:0]          forks;    // fork-step cap of S leaves in the tail, 0 off
    logic [IDX_W:0]                   t;
  } tail_entry_t;

  typedef struct packed {
    ring_e                   ring;
    logic [RING_IDX_W-1:0]   index;
    logic [15:0]             tag;
    status_e                 status;      // not ST_OK: empty job carrying its error
    link_e                   link;
    logic                    src_stream;
    logic [STREAM_TAG_W-1:0] stream_tag;
    logic                    tail_en;
    tail_entry_t             tail;        // 0 without tail_en
    logic [7:0]              rnti_mask;
    logic [RETRY_W-1:0]      retries;     // decode jobs, 0 to RETRIES_MAX
    logic [15:0]             rnti;        // encode jobs
    logic [SCALE_W-1:0]      factor;      // resolved: descriptor or default
    logic [SHIFT_W-1:0]      shift;
    logic [A_W-1:0]          a;
    logic [E_W-1:0]          e;
    logic [AXI_ADDR_W-1:0]   in_addr;
    logic [AXI_ADDR_W-1:0]   out_addr;    // result entry of a blind candidate
    logic                    scale_ovr;   // factor and shift from the descriptor
    logic [CAND_IDX_W-1:0]   cand_index;  // position in the candidate table
    logic                    cand_last;   // last candidate of its descriptor
    logic                    cand_entry;  // writes a result entry
  } job_t;

  // Checked blind-search descriptor. Until the table is read, job.in_addr holds
  // the table address and job.out_addr the result buffer.
  typedef struct packed {
    job_t                    job;
    logic [CAND_COUNT_W-1:0] count;
  } blind_desc_t;

  // ---------------------------------------------------------------------------
  // CODE PARAMETERS (TS 38.212 clauses 5.3.1, 5.4.1, 6.3.1, 7.3)
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RM_PUNCTURE = 2'd0,
    RM_SHORTEN  = 2'd1,
    RM_REPEAT   = 2'd2
  } rm_mode_e;

  typedef enum logic [1:0] {
    CRC_24C = 2'd0,
    CRC_11  = 2'd1,
    CRC_6   = 2'd2
  } crc_e;

  typedef struct packed {
    logic              valid;      // descriptor fields in range
    logic              segmented;  // two code blocks
    link_e             link;
    crc_e              crc;
    logic [1:0]        n_pc;       // parity-check bits, 0 or 3
    logic              n_wm;       // one of them weight-matched
    rm_mode_e          mode;
    logic [LOG2_W-1:0] log2n;
    logic [A_W-1:0]    a;          // payload bits of the job
    logic [K_W-1:0]    k;          // per block, payload + CRC (+ filler)
    logic [E_W-1:0]    e;          // per block
  } code_t;

  function automatic logic [LOG2_W:0] ceil_log2(input logic [E_W:0] value);
    logic [LOG2_W:0] result;
    result = '0;
    for (int bit_index = 0; bit_index <= E_W; bit_index++) begin
      if ((E_W + 1)'(1 << bit_index) < value) begin
        result = (LOG2_W + 1)'(bit_index + 1);
      end
    end
    return result;
  endfunction

  // N selection and rate-matching mode for one code block
  // Block sizes and the lengths of the mother-code rule, the first half of code_params
  typedef struct packed {
    code_t             code;     // link, A, CRC, PC, segmentation, K, E, ranges
    logic [LOG2_W:0]   e_log;    // ceil(log2(E))
    logic [LOG2_W:0]   k_log;    // ceil(log2(K))
    logic              e_short;  // 8 E <= 9 2^(e_log - 1)
    logic              k_low;    // 16 K < 9 E
    logic              k_punct;  // 16 K <= 7 E
  } code_part_t;

  function automatic code_part_t code_params_part(input link_e link, input logic [A_W-1:0] a,
                                                  input logic [E_W-1:0] e);
    code_part_t       part;
    code_t            code;
    logic  [ A_W-1:0] a_block;
    logic  [     4:0] crc_len;
    logic  [ K_W+4:0] k16;
    logic  [ E_W+4:0] e9;
    logic  [ E_W+4:0] e7;
    logic  [ E_W+4:0] e8;
    logic  [ E_W+4:0] half_pow9;
    logic  [ E_W-1:0] e_block;
    logic  [ K_W+1:0] k_pc;

    code = '0;
    code.link = link;
    code.a = a;

    // CRC and parity-check bits
    if (link == LINK_DL) begin
      code.crc = CRC_24C;
      crc_len  = 5'd24;
    end else if (a < A_W'(20)) begin
      code.crc  = CRC_6;
      crc_len   = 5'd6;
      code.n_pc = 2'd3;
    end else begin
      code.crc = CRC_11;
      crc_len  = 5'd11;
    end

    // Segmentation, TS 38.212 clause 6.3.1.2.1
    code.segmented = (link == LINK_UL) &&
        ((a >= A_W'(1013)) || ((a >= A_W'(360)) && (e >= E_W'(1088))));
    a_block = code.segmented ? A_W'((a + A_W'(1)) >> 1) : a;
    e_block = code.segmented ? (e >> 1) : e;
    code.k = K_W'(a_block) + K_W'(crc_len);
    code.e = e_block;
    code.n_wm = (code.n_pc != 2'd0) &&
        ((E_W + 2)'(e_block) + (E_W + 2)'(3) > (E_W + 2)'(code.k) + (E_W + 2)'(192));

    // Field ranges
    k_pc = (K_W + 2)'(code.k) + (K_W + 2)'(code.n_pc);
    code.valid = (a >= A_W'(A_MIN)) && (e != '0) && (e <= E_W'(E_MAX)) &&
        ((E_W + 2)'(e_block) >= (E_W + 2)'(k_pc)) &&
        ((link == LINK_DL) ? (a <= A_W'(A_MAX_DL)) : (a <= A_W'(A_MAX_UL)));

    // Terms of the mother-code and rate-matching rules
    part.e_log = ceil_log2((E_W + 1)'(e_block));
    part.k_log = ceil_log2((E_W + 1)'(code.k));
    e8 = (E_W + 5)'(e_block) << 3;
    half_pow9 = (E_W + 5)'(9) << (part.e_log - 1);
    k16 = (K_W + 5)'(code.k) << 4;
    e9 = (E_W + 5)'(e_block) * (E_W + 5)'(9);
    e7 = (E_W + 5)'(e_block) * (E_W + 5)'(7);
    part.e_short = (e8 <= half_pow9);
    part.k_low = ((E_W + 5)'(k16) < e9);
    part.k_punct = ((E_W + 5)'(k16) <= e7);
    part.code = code;
    return part;
  endfunction

  // Mother code length and rate-matching mode, the second half of code_params
  function automatic code_t code_params_finish(input code_part_t part);
    code_t           code;
    logic [LOG2_W:0] n1;
    logic [LOG2_W:0] n2;
    logic [LOG2_W:0] n_max;
    logic [LOG2_W:0] n;

    code = part.code;

    // Mother code length, TS 38.212 clause 5.3.1
    n1 = (part.e_short && part.k_low) ? part.e_log - 1'b1 : part.e_log;
    n2 = part.k_log + (LOG2_W + 1)'(3);
    n_max = (code.link == LINK_DL) ? (LOG2_W + 1)'(LOG2_N_MAX_DL) : (LOG2_W + 1)'(LOG2_N_MAX);
    n = n1;
    if (n2 < n) n = n2;
    if (n_max < n) n = n_max;
    if (n < (LOG2_W + 1)'(LOG2_N_MIN)) n = (LOG2_W + 1)'(LOG2_N_MIN);
    code.log2n = LOG2_W'(n);

    // Rate matching, TS 38.212 clause 5.4.1.2
    if ((E_W + 1)'(code.e) >= ((E_W + 1)'(1) << n)) begin
      code.mode = RM_REPEAT;
    end else if (part.k_punct) begin
      code.mode = RM_PUNCTURE;
    end else begin
      code.mode = RM_SHORTEN;
    end
    return code;
  endfunction

  function automatic code_t code_params(input link_e link, input logic [A_W-1:0] a,
                                        input logic [E_W-1:0] e);
    return code_params_finish(code_params_part(link, a, e));
  endfunction

  // ---------------------------------------------------------------------------
  // SORTER AND SURVIVOR MAP
  // ---------------------------------------------------------------------------
  localparam int unsigned L_MAX = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned SORT_LAT = 2;  // sorter pipeline stages

  // ---------------------------------------------------------------------------
  // LEAF SCHEDULE
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LEAF_RATE0 = 3'd0,  // every bit frozen, any size including 1
    LEAF_RATE1 = 3'd1,
    LEAF_REP   = 3'd2,
    LEAF_SPC   = 3'd3,
    LEAF_INFO  = 3'd4,  // one information bit
    LEAF_PC    = 3'd5   // one parity-check bit
  } leaf_type_e;

  typedef struct packed {
    leaf_type_e        kind;
    logic [LOG2_W-1:0] log2size;
    logic [IDX_W-1:0]  first;     // index of the first bit of the leaf
    logic              tail;      // decided in tail mode
    logic              capped;    // list leaf in the tail, fork steps capped at forks
    logic [SLOT_W-1:0] forks;     // 1 to L - 2 when capped
  } leaf_t;

  // ---------------------------------------------------------------------------
  // FAST LEAVES
  // ---------------------------------------------------------------------------
  localparam int unsigned LEAF_MAX = 1 << MAX_FAST_LOG2;  // bits of the largest leaf
  localparam int unsigned LEAF_OFFSET_W = MAX_FAST_LOG2;
  localparam int unsigned LEAF_MAG_W = LLR_W - 1;
  localparam int unsigned ORDER_LAT = 5;  // least-reliable search pipeline stages

  typedef logic [LEAF_MAX-1:0] leaf_bits_t;  // bit i is leaf offset i

  // ---------------------------------------------------------------------------
  // REGISTER FILE TO UNITS
  // ---------------------------------------------------------------------------
  localparam int unsigned RINGS = 4;  // decode, blind, encode, completion
  localparam int unsigned REQ_RINGS = 3;
  localparam int unsigned IRQ_BITS = 4;
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_CPL_WRITE_ERR = 1;
  localparam int unsigned IRQ_STREAM_DROP = 2;
  localparam int unsigned IRQ_JOB_ERR = 3;

  typedef struct packed {
    logic [RINGS-1:0]                                 ring_en;
    logic [RINGS-1:0][AXI_ADDR_W-1:0]                 ring_base;
    logic [RINGS-1:0][3:0]                            ring_log2;
    logic [RINGS-1:0]                                 ring_clear;      // pulse: indices to 0
    logic [REQ_RINGS-1:0][RING_IDX_W-1:0]             req_prod;
    logic [RING_IDX_W-1:0]                            cpl_cons;
    logic [SCALE_W-1:0]                               scale_factor;
    logic [SHIFT_W-1:0]                               scale_shift;
    logic [31:0]                                      stream_timeout;
    logic [RNTI_ENTRIES-1:0][15:0]                    rnti;
    logic [RNTI_ENTRIES-1:0]                          rnti_en;
    logic [TAIL_ENTRIES-1:0][$bits(tail_entry_t)-1:0] tail;
    logic                                             err_ack;         // pulse
  } regs_cfg_t;

  typedef struct packed {
    logic [REQ_RINGS-1:0][RING_IDX_W-1:0] req_cons;
    logic [RING_IDX_W-1:0]                cpl_prod;
    logic                                 dec_busy;
    logic                                 enc_busy;
    logic                                 cpl_halted;
    logic                                 idle;
    cpl_t                                 err_rec;
    logic [RING_IDX_W-1:0]                err_slot;
    logic                                 stat_job;          // pulses
    logic                                 stat_crc_fail;
    logic                                 stat_stream_drop;
    logic                                 stat_error;
    logic                                 stat_retry;        // a retry decode ended
    logic                                 stat_retry_ok;     // a job completed OK on a retry
  } regs_hw_t;

  // ---------------------------------------------------------------------------
  // DECODER JOB PIPELINE
  // ---------------------------------------------------------------------------
  localparam int unsigned HALF_W = 1;
  localparam int unsigned DM_SLOT_W = $clog2(DM_JOBS);

  // Ingress load of one code block into a channel-buffer half
  typedef struct packed {
    job_t              job;
    code_t             code;
    logic [HALF_W-1:0] half;
    logic              drain_only;  // consume the stream frame, load nothing
    logic              block;       // second code block of a segmented job
  } load_cmd_t;

  typedef struct packed {
    logic [HALF_W-1:0] half;
    status_e           status;
  } load_done_t;

  // Code construction of one code block into a context
  typedef struct packed {
    logic [CTX_W-1:0] slot;
    code_t            code;
    logic             tail_en;
    tail_entry_t      tail;
  } build_cmd_t;

  // Decode of one code block
  typedef struct packed {
    logic [CTX_W-1:0]     ctx;
    logic [HALF_W-1:0]    half;
    logic [DM_SLOT_W-1:0] dm_slot;
    logic [LOG2_W-1:0]    log2n;
    logic [RETRY_W-1:0]   attempt;    // 0 first attempt, r retry r
    logic [FORK_STEP_W-1:0] flip_step;  // fork step decided by shifted pruning, retries only
  } dec_start_t;

  // Flip list of a first attempt, sorted by gap with ties to the earlier step
  typedef struct packed {
    logic [FLIP_CNT_W-1:0]                  count;
    logic [FLIP_LIST-1:0][FORK_STEP_W-1:0] step;
  } flip_list_t;

  // Decision of one job; status other than ST_OK means an empty job
  typedef struct packed {
    job_t                 job;
    code_t                code;
    logic [CTX_W-1:0]     ctx;
    logic [DM_SLOT_W-1:0] dm_slot;
    status_e              status;
    logic                 split;       // segmented job decoded as two code blocks
    logic [1:0]           decoded;     // code blocks that hold a decode capture
    logic [CTX_W-1:0]     ctx_second;  // second code block
    logic [DM_SLOT_W-1:0] dm_second;
    logic [1:0]           retry_due;   // per code block: a failure sends the block back for a retry
  } dcs_start_t;

  // Result of one job, handed to write-back; the payload follows as beats
  typedef struct packed {
    job_t        job;
    status_e     status;
    logic        rnti_hit;
    logic [2:0]  rnti_idx;
    logic [15:0] rnti;
    logic [2:0]  path;
    metric_t     metric;
    logic [15:0] cycles;
    logic [RETRY_W-1:0] attempt;
  } dec_result_t;

  // ---------------------------------------------------------------------------
  // WRITE-BACK
  // ---------------------------------------------------------------------------
  localparam int unsigned WB_BEATS_W = 5;  // up to 16 payload beats

  // Payload or result-entry write of one job
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [DMA_LEN_W-1:0]  bytes;
    logic [WB_BEATS_W-1:0] beats;
    logic                  last;   // last write of its descriptor, whose record follows
  } pay_write_t;

  // Completion record waiting for its turn on the ring
  typedef struct packed {
    cpl_t rec;
    logic pay;  // written only after the done of its payload write
  } pend_record_t;

  // ---------------------------------------------------------------------------
  // ENCODER
  // ---------------------------------------------------------------------------
  localparam int unsigned ENC_LANES = 32;  // rate-matched bits per cycle
  localparam int unsigned ENC_IL_LANES = 16;  // interleaver entries per context read
  localparam int unsigned ENC_CTX_ADDR_W = 5;  // bitmap row or interleaver group
  localparam int unsigned ENC_PAY_BEATS = (A_MAX_UL + AXI_DATA_W - 1) / AXI_DATA_W;
  localparam int unsigned ENC_PAY_W = ENC_PAY_BEATS * AXI_DATA_W;

  // Encode descriptor fields of one job
  typedef struct packed {
    logic [15:0]           tag;
    link_e                 link;
    logic [A_W-1:0]        a;
    logic [E_W-1:0]        e;
    logic [15:0]           rnti;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
  } enc_job_t;

  typedef struct packed {
    logic [15:0] tag;
    status_e     status;  // ST_OK, ST_LLR_READ_ERR or ST_WRITE_ERR
  } enc_done_t;

endpackage
