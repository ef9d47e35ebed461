// Unit testbench of the job queues and the decoder job pipeline.
module tb
  import cfec_pkg::*;
#(
    parameter bit ENCODER = 1'b1,
    parameter bit TAIL    = 1'b1
);

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int DEC_JOBS = 90;
  localparam int BLIND_JOBS = 0;  // blind search has its own bench
  localparam int ENC_JOBS = 48;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam logic [39:0] DEC_BASE = 40'h01_0000_1000;
  localparam logic [39:0] BLIND_BASE = 40'h01_0000_2000;
  localparam logic [39:0] ENC_BASE = 40'h01_0000_2FC0;  // ring spans a 4 KB boundary
  localparam logic [39:0] CPL_BASE = 40'h02_0000_0000;
  localparam logic [39:0] CPL_BASE_MOVED = 40'h02_0000_1000;
  localparam logic [39:0] OUT_BASE = 40'h03_0000_0000;
  localparam logic [39:0] LLR_BASE = 40'h04_0000_0000;
  localparam int OUT_STRIDE = 'h200;
  localparam int CPL_LOG2 = 3;
  localparam int CPL_SIZE = 1 << CPL_LOG2;
  localparam int TAG_ENC = 'h2000;
  localparam logic [39:0] PAYLOAD_BASE = 40'h05_0000_0000;
  localparam logic [39:0] CODEWORD_BASE = 40'h06_0000_0000;
  localparam logic [7:0] GUARD = 8'hA5;

  int unsigned ring_log2[REQ_RINGS] = '{3, 2, 2};
  logic [39:0] ring_base[REQ_RINGS] = '{DEC_BASE, BLIND_BASE, ENC_BASE};
  int unsigned ring_jobs[REQ_RINGS] = '{DEC_JOBS, BLIND_JOBS, ENC_JOBS};

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND ERRORS
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // JOB PLANS
  // ---------------------------------------------------------------------------
  class job_plan;
    int unsigned ring;
    int unsigned tag;
    int unsigned index;
    logic [31:0] word[8];
    bit desc_fault;
    int unsigned fault_beat;
    status_e load_status;
    bit crc_fail;
    bit pay_fault;
    bit full;  // reaches the decoder
    bit drain;
    bit decoded;
    bit segmented;
    int unsigned blocks;  // code blocks dispatched to the decoder
    status_e block_status[2];  // load status of each code block
    bit block_failed[2];  // its load error has been reported
    bit tail_en;
    int unsigned tail_idx;
    bit slow_decision;
    longint fetch_cycle = -1;  // edge at which CONS moved past the descriptor
    int window = -1;  // tail rewrite aimed at the fetch, a window_e
    status_e exp_status;
    int unsigned a;
    int unsigned e;
    bit link;
    bit src_stream;
    logic [7:0] factor;
    logic [3:0] shift;
    logic [39:0] out_addr;
    logic [39:0] in_addr;
    logic [7:0] payload[];
    logic [127:0] garbage;
    int unsigned path;
    int unsigned metric;
    int unsigned rnti;
    int unsigned rnti_idx;
    int unsigned cycles;
    int unsigned retries;  // RETRIES of a decode descriptor
    int unsigned attempt;  // attempt of the reported decision
    int unsigned rnti_field;  // word 2 of an encode descriptor
    status_e enc_status;  // answer of the encoder
    longint enc_done_cycle = -1;
  endclass

  job_plan plans[int];
  job_plan cpl_expect[REQ_RINGS][$];
  int unsigned load_expect[$];  // code block keys
  int unsigned build_expect[$];  // code block keys
  int unsigned enc_expect[$];
  int unsigned decode_expect[$];  // code block keys
  int unsigned dcs_expect[$];  // tags
  logic [7:0] cfg_factor;
  logic [3:0] cfg_shift;
  logic [TAIL_ENTRIES-1:0][$bits(tail_entry_t)-1:0] tail_table;
  int unsigned stream_tag_next = 0;
  int unsigned retries_next = 0;  // RETRIES values 1 to 8 in turn
  int unsigned retries_over_next = 0;  // RETRIES values 9 to 15 in turn
  // With +retries, decode descriptors carry RETRIES and the decision model answers on a retry.
  // Without it every RETRIES is 0 and the random draws are those of the bench before retries.
  bit retry_jobs = $test$plusargs("retries");

  function automatic int unsigned block_key(int unsigned tag, int unsigned block);
    return tag * 2 + block;
  endfunction

  // Code of one block, TS 38.212 clauses 5.3.1, 5.4.1.1 and 6.3.1
  typedef struct {
    bit segmented;
    int unsigned crc_len;
    int unsigned n_pc;
    bit n_wm;
    int unsigned k;
    int unsigned e;
    int unsigned log2n;
    rm_mode_e mode;
  } block_code_t;

  function automatic block_code_t model_code(bit link, int unsigned a, int unsigned e);
    block_code_t code;
    int unsigned e_log;
    int unsigned n1;
    int unsigned n2;
    int unsigned n_max;
    code.crc_len = (link == 0) ? 24 : ((a < 20) ? 6 : 11);
    code.n_pc = ((link == 1) && (a < 20)) ? 3 : 0;
    code.segmented = (link == 1) && ((a >= 1013) || ((a >= 360) && (e >= 1088)));
    code.e = code.segmented ? e / 2 : e;
    code.k = (code.segmented ? (a + 1) / 2 : a) + code.crc_len;
    code.n_wm = (code.n_pc != 0) && (code.e + 3 > code.k + 192);

    // Mother code length
    e_log = $clog2((code.e == 0) ? 1 : code.e);
    n1 = e_log;
    if ((e_log > 0) && (8 * code.e <= 9 * (1 << (e_log - 1))) && (16 * code.k < 9 * code.e)) begin
      n1 = e_log - 1;
    end
    n2 = $clog2(code.k) + 3;
    n_max = (link == 0) ? 9 : 10;
    code.log2n = (n1 < n2) ? n1 : n2;
    if (n_max < code.log2n) code.log2n = n_max;
    if (code.log2n < 5) code.log2n = 5;

    if (code.e >= (1 << code.log2n)) code.mode = RM_REPEAT;
    else if (16 * code.k <= 7 * code.e) code.mode = RM_PUNCTURE;
    else code.mode = RM_SHORTEN;
    return code;
  endfunction

  // Independent statement of the descriptor range rules
  function automatic status_e model_param(job_plan p, bit tail_en, bit reserved, bit addr_bad,
                                          bit encode = 1'b0);
    block_code_t code;
    code = model_code(p.link, p.a, p.e);
    if ((p.a < 12) || ((p.link == 0) && (p.a > 140)) || ((p.link == 1) && (p.a > 1706)) ||
        (p.e == 0) || (p.e > 8192) || (code.e < code.k + code.n_pc) || (p.retries > 8) ||
        reserved || addr_bad) begin
      return ST_PARAM_ERR;
    end
    if (encode) return ENCODER ? ST_OK : ST_UNSUPPORTED;
    if (tail_en && !TAIL) return ST_UNSUPPORTED;
    return ST_OK;
  endfunction

  task automatic check_code(string unit, job_plan p, int unsigned block, code_t code);
    block_code_t want;
    crc_e want_crc;
    want = model_code(p.link, p.a, p.e);
    want_crc = (want.crc_len == 24) ? CRC_24C : ((want.crc_len == 11) ? CRC_11 : CRC_6);
    if (!code.valid || (code.segmented != want.segmented) || (code.link != link_e'(p.link)) ||
        (code.crc != want_crc) || (32'(code.n_pc) != want.n_pc) || (code.n_wm != want.n_wm) ||
        (code.mode != want.mode) || (32'(code.log2n) != want.log2n) || (32'(code.a) != p.a) ||
        (32'(code.k) != want.k) || (32'(code.e) != want.e)) begin
      fail($sformatf("tag %0h block %0d %s code %p", p.tag, block, unit, code));
    end
  endtask

  function automatic job_plan make_decode(int unsigned number);
    job_plan p;
    int unsigned pick;
    int unsigned k;
    int unsigned n_pc;
    bit tail_en;
    bit scale_ovr;
    bit reserved;
    bit addr_bad;
    int unsigned segment_case;
    int unsigned choice;
    int unsigned k_block;
    bit second_only;
    bit fixed;
    int unsigned retries_pick;
    logic [3:0] tail_idx;
    logic [7:0] rnti_mask;
    logic [7:0] stream_tag;
    logic [63:0] in_word;
    logic [63:0] out_word;
    logic [31:0] w1_extra;
    logic [31:0] w2_extra;
    logic [31:0] w3;

    p = new();
    p.ring = RING_DEC;
    p.tag = number + 1;  // tag 0 stands for a failed descriptor read
    p.link = 1'($urandom_range(0, 1));
    p.src_stream = 1'($urandom_range(0, 1));
    if (p.link == 0) begin
      p.a = $urandom_range(12, 140);
      k = p.a + 24;
      n_pc = 0;
    end else begin
      p.a = $urandom_range(12, 350);
      k = p.a + ((p.a < 20) ? 6 : 11);
      n_pc = (p.a < 20) ? 3 : 0;
    end
    p.e = ($urandom_range(0, 9) == 0) ? k + n_pc : k + n_pc + $urandom_range(0, 700);
    tail_en = 1'b0;
    tail_idx = 4'($urandom_range(0, 15));
    scale_ovr = 1'($urandom_range(0, 1));
    rnti_mask = 8'($urandom);
    p.factor = 8'($urandom);
    p.shift = 4'($urandom);
    p.out_addr = OUT_BASE + 40'(p.tag * OUT_STRIDE);
    p.in_addr = LLR_BASE + 40'(p.tag * 'h800);
    in_word = 64'(p.in_addr);
    out_word = 64'(p.out_addr);
    w1_extra = '0;
    w2_extra = '0;
    w3 = '0;

    // Fixed cases on the first lap and after wraps, the rest at random
    pick = $urandom_range(0, 99);
    segment_case = $urandom_range(0, 3);
    if (number == 3 || number == 40) pick = 0;
    if (number == 4 || number == 50 || number == 10) pick = 99;

    // A failed and a passed decision on a retry
    if (retry_jobs && (number == 5 || number == 6)) pick = 99;
    if (number == 10) p.src_stream = 1'b1;

    // Segmented jobs whose second block fails to load, and a run of segmented jobs back to back
    if (number == 20 || number == 21 || (number >= 60 && number <= 63)) begin
      pick = 30;
      segment_case = 0;
    end
    if (number == 20 || (number >= 60 && number <= 63)) p.src_stream = 1'b0;
    if (number == 21) p.src_stream = 1'b1;

    // Tail-mode jobs from memory and from the stream, and segmented ones
    if (number == 30 || number == 31 || number == 32 || number == 70) begin
      pick = 23;
      p.src_stream = (number == 31);
    end
    if (pick < 6) begin
      p.desc_fault = 1'b1;
      p.fault_beat = $urandom_range(0, 1);
    end else if (pick < 8) begin
      p.a = $urandom_range(0, 11);
    end else if (pick < 10) begin
      p.link = 1'b0;
      p.a = $urandom_range(141, 400);
      p.e = p.a + 24 + $urandom_range(0, 300);
    end else if (pick < 11) begin
      p.e = 0;
    end else if (pick < 12) begin
      p.e = $urandom_range(8193, 16383);
    end else if (pick < 14) begin
      p.e = k + n_pc - 1 - $urandom_range(0, 3);
    end else if (pick < 15) begin
      w3 = 32'h1 << $urandom_range(0, 31);
    end else if (pick < 16) begin
      // Bit 11 is the last reserved bit below E, since RETRIES took bits 15:12. Without retries
      // the bit position is still drawn, as before RETRIES, to keep the random stream.
      if ($urandom_range(0, 1) == 0) begin
        if (!retry_jobs) void'($urandom_range(11, 15));
        w1_extra = 32'h0000_0800;
      end else begin
        w1_extra = 32'h1 << $urandom_range(30, 31);
      end
    end else if (pick < 17) begin
      w2_extra = 32'h1 << $urandom_range(20, 31);
    end else if (pick < 18) begin
      out_word[$urandom_range(40, 63)] = 1'b1;
    end else if (pick < 19) begin
      out_word[3:0] = 4'h8;
    end else if (pick < 20) begin
      p.src_stream = 1'b0;
      in_word[$urandom_range(0, 1)?2 : 45] = 1'b1;
    end else if (pick < 22) begin
      // Stream jobs ignore the LLR address
      p.src_stream = 1'b1;
      in_word[3]   = 1'b1;
      in_word[50]  = 1'b1;
    end else if (pick < 25) begin
      tail_en = 1'b1;
      if ((number == 32) || (number == 70) || ($urandom_range(0, 2) == 0)) begin
        p.link = 1'b1;
        p.a = $urandom_range(360, 600);
        p.e = $urandom_range(1088, 1600);
      end
    end else if (pick < 32) begin
      p.link = 1'b1;
      case (segment_case)
        0: begin
          p.a = $urandom_range(360, 600);
          p.e = $urandom_range(1088, 1600);
        end
        1: begin
          p.a = $urandom_range(1013, 1200);
          p.e = $urandom_range(2500, 3200);
        end
        2: begin
          // Per-block length at K and one below it
          p.a = $urandom_range(1013, 1706);
          k_block = (p.a + 1) / 2 + 11;
          p.e = 2 * k_block - $urandom_range(0, 1);
        end
        default: begin
          // Either side of the segmentation thresholds
          choice = $urandom_range(0, 3);
          p.a = (choice < 2) ? 359 + choice : 1010 + choice;
          choice = $urandom_range(0, 2);
          p.e = (choice < 2) ? 1087 + choice : $urandom_range(1089, 2400);
        end
      endcase
    end

    reserved = (w1_extra != 0) || (w2_extra != 0) || (w3 != 0);
    addr_bad = (out_word[63:40] != 0) || (out_word[3:0] != 0) ||
        (!p.src_stream && ((in_word[63:40] != 0) || (in_word[3:0] != 0)));
    stream_tag = 8'(stream_tag_next);
    if (p.src_stream) stream_tag_next++;

    // RETRIES on descriptors that are otherwise in range: 0, 1 to 8 in turn, or 9 to 15, which
    // is out of range. The fixed cases above keep RETRIES at 0, except the payload faults and
    // the two decisions on a retry.
    fixed = number inside {3, 10, 20, 21, 30, 31, 32, 40, 60, 61, 62, 63, 70};
    p.retries = 0;
    retries_pick = retry_jobs ? $urandom_range(0, 99) : 100;
    if (retry_jobs && !p.desc_fault &&
        (model_param(p, tail_en, reserved, addr_bad) != ST_PARAM_ERR)) begin
      if ((number == 4) || (number == 50) || (number == 5) || (number == 6)) begin
        p.retries = 1 + (retries_next++ % 8);
      end else if (fixed) begin
        p.retries = 0;
      end else if (retries_pick < 10) begin
        p.retries = 9 + (retries_over_next++ % 7);
      end else if (retries_pick < 50) begin
        p.retries = 1 + (retries_next++ % 8);
      end
    end

    p.word[0] = {tail_idx, scale_ovr, tail_en, p.link, p.src_stream, stream_tag, 16'(p.tag)};
    p.word[1] = {2'b00, 14'(p.e), 4'(p.retries), 1'b0, 11'(p.a)} | w1_extra;
    p.word[2] = {12'b0, p.shift, p.factor, rnti_mask} | w2_extra;
    p.word[3] = w3;
    p.word[4] = in_word[31:0];
    p.word[5] = in_word[63:32];
    p.word[6] = out_word[31:0];
    p.word[7] = out_word[63:32];
    if (!scale_ovr) begin
      p.factor = cfg_factor;
      p.shift  = cfg_shift;
    end

    // Outcome
    if (p.desc_fault) begin
      p.exp_status = ST_DESC_READ_ERR;
    end else begin
      p.exp_status = model_param(p, tail_en, reserved, addr_bad);
      p.drain = p.src_stream && (p.exp_status != ST_OK);
      p.full = (p.exp_status == ST_OK);
    end
    p.tail_en = tail_en;
    p.tail_idx = tail_idx;
    p.segmented = model_code(p.link, p.a, p.e).segmented;
    p.slow_decision = (number >= 60 && number <= 63) || ($urandom_range(0, 3) == 0);
    p.blocks = (p.full && p.segmented) ? 2 : 1;
    p.load_status = ST_OK;
    if (p.full && !(number >= 60 && number <= 63) &&
        !(retry_jobs && (number == 5 || number == 6)) && ($urandom_range(0, 99) < 10)) begin
      if (!p.src_stream) begin
        p.load_status = ST_LLR_READ_ERR;
      end else begin
        case ($urandom_range(
            0, 2
        ))
          0: p.load_status = ST_LENGTH_ERR;
          1: p.load_status = ST_TIMEOUT;
          default: p.load_status = ST_MISSING_FRAME;
        endcase
      end
      p.exp_status = p.load_status;
    end
    if (number == 10) begin
      p.load_status = ST_MISSING_FRAME;
      p.exp_status  = ST_MISSING_FRAME;
    end

    // A failed first block fails the second with the same status. The second block alone can
    // fail only inside its own share of the frame or the read.
    second_only = (number == 20) || (number == 21) || ($urandom_range(0, 1) == 0);
    p.block_status[0] = p.load_status;
    p.block_status[1] = p.load_status;
    if ((p.blocks == 2) && ((number == 20) || (number == 21) || (p.load_status != ST_OK)) &&
        second_only) begin
      p.block_status[0] = ST_OK;
      p.block_status[1] = p.src_stream ? ST_LENGTH_ERR : ST_LLR_READ_ERR;
      p.load_status = p.block_status[1];
      p.exp_status = p.load_status;
    end
    p.decoded = p.full && (p.load_status == ST_OK);
    if (p.decoded) begin
      p.crc_fail  = ($urandom_range(0, 99) < 15);
      p.pay_fault = !p.crc_fail && ($urandom_range(0, 99) < 8);
      if (number == 4 || number == 50) begin
        p.crc_fail  = 1'b0;
        p.pay_fault = 1'b1;
      end
      if (retry_jobs && (number == 5 || number == 6)) begin
        p.crc_fail  = (number == 5);
        p.pay_fault = 1'b0;
      end
      p.exp_status = p.crc_fail ? ST_CRC_FAIL : (p.pay_fault ? ST_WRITE_ERR : ST_OK);
      p.attempt = 0;
      if (retry_jobs) p.attempt = $urandom_range(0, p.retries);
      if (number inside {4, 5, 6, 50}) p.attempt = p.retries;
    end
    p.path = $urandom_range(0, 7);
    p.metric = $urandom_range(0, 1023);
    p.rnti = $urandom_range(0, 65535);
    p.rnti_idx = $urandom_range(0, 7);
    p.cycles = $urandom_range(1, 65535);
    p.payload = new[(p.a + 7) / 8];
    foreach (p.payload[i]) p.payload[i] = 8'($urandom);
    p.garbage = {$urandom, $urandom, $urandom, $urandom};
    return p;
  endfunction

  function automatic job_plan make_side(int unsigned ring, int unsigned number);
    job_plan p;
    p = new();
    p.ring = ring;
    p.tag = TAG_ENC + number;
    for (int i = 0; i < 8; i++) p.word[i] = $urandom;
    p.word[0][15:0] = 16'(p.tag);
    p.desc_fault = ($urandom_range(0, 99) < 8);
    p.fault_beat = $urandom_range(0, 1);
    p.exp_status = p.desc_fault ? ST_DESC_READ_ERR : ST_UNSUPPORTED;
    p.out_addr = '0;
    p.payload = new[0];
    return p;
  endfunction

  // Encode descriptors, valid on both links and segmented, or with one fault each
  function automatic job_plan make_encode(int unsigned number);
    job_plan p;
    int unsigned pick;
    int unsigned k;
    int unsigned n_pc;
    bit reserved;
    bit addr_bad;
    logic [63:0] in_word;
    logic [63:0] out_word;
    logic [31:0] w0_extra;
    logic [31:0] w1_extra;
    logic [31:0] w2_extra;
    logic [31:0] w3;

    p = new();
    p.ring = RING_ENC;
    p.tag = TAG_ENC + number;
    p.link = 1'($urandom_range(0, 1));
    if (p.link == 0) begin
      p.a = $urandom_range(12, 140);
      k = p.a + 24;
      n_pc = 0;
    end else begin
      p.a = $urandom_range(12, 359);
      k = p.a + ((p.a < 20) ? 6 : 11);
      n_pc = (p.a < 20) ? 3 : 0;
    end
    p.e = k + n_pc + $urandom_range(0, 900);
    p.rnti_field = $urandom_range(0, 65535);
    p.in_addr = PAYLOAD_BASE + 40'(number * 'h100);
    p.out_addr = CODEWORD_BASE + 40'(number * 'h800);
    in_word = 64'(p.in_addr);
    out_word = 64'(p.out_addr);
    w0_extra = '0;
    w1_extra = '0;
    w2_extra = '0;
    w3 = '0;

    pick = $urandom_range(0, 99);
    if (number == 2) pick = 99;
    if (number == 3) pick = 0;
    if (pick < 7) begin
      p.desc_fault = 1'b1;
      p.fault_beat = $urandom_range(0, 1);
    end else if (pick < 10) begin
      p.a = (p.link == 0) ? $urandom_range(141, 600) : $urandom_range(1707, 2047);
      if ($urandom_range(0, 1) == 0) p.a = $urandom_range(0, 11);
    end else if (pick < 12) begin
      p.e = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(8193, 16383);
    end else if (pick < 15) begin
      p.e = k + n_pc - 1 - $urandom_range(0, 3);
    end else if (pick < 18) begin
      // A segmented job whose blocks are one bit short
      p.link = 1'b1;
      p.a = $urandom_range(1013, 1200);
      p.e = 2 * ((p.a + 1) / 2 + 11) - 1;
    end else if (pick < 21) begin
      w0_extra = 32'h1 << (($urandom_range(0, 1) == 0) ? $urandom_range(16, 24) :
                           $urandom_range(26, 31));
    end else if (pick < 23) begin
      w2_extra = 32'h1 << $urandom_range(16, 31);
    end else if (pick < 24) begin
      w3 = 32'h1 << $urandom_range(0, 31);
    end else if (pick < 25) begin
      w1_extra = 32'h1 << (($urandom_range(0, 1) == 0) ? $urandom_range(11, 15) :
                           $urandom_range(30, 31));
    end else if (pick < 27) begin
      in_word[($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(40, 63)] = 1'b1;
    end else if (pick < 29) begin
      out_word[($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(40, 63)] = 1'b1;
    end else if (pick < 40) begin
      // Segmented uplink, run by the encoder as two blocks
      p.link = 1'b1;
      if ($urandom_range(0, 1) == 0) begin
        p.a = $urandom_range(360, 1012);
        p.e = $urandom_range(1088, 4000);
      end else begin
        p.a = $urandom_range(1013, 1706);
        p.e = $urandom_range(2 * ((1706 + 1) / 2 + 11), 8192);
      end
    end

    reserved = (w0_extra != 0) || (w1_extra != 0) || (w2_extra != 0) || (w3 != 0);
    addr_bad = (in_word[63:40] != 0) || (in_word[3:0] != 0) || (out_word[63:40] != 0) ||
        (out_word[3:0] != 0);
    p.word[0] = {6'b0, p.link, 9'b0, 16'(p.tag)} | w0_extra;
    p.word[1] = {2'b00, 14'(p.e), 5'b0, 11'(p.a)} | w1_extra;
    p.word[2] = {16'b0, 16'(p.rnti_field)} | w2_extra;
    p.word[3] = w3;
    p.word[4] = in_word[31:0];
    p.word[5] = in_word[63:32];
    p.word[6] = out_word[31:0];
    p.word[7] = out_word[63:32];

    if (p.desc_fault) begin
      p.exp_status = ST_DESC_READ_ERR;
    end else begin
      p.exp_status = model_param(p, 1'b0, reserved, addr_bad, 1'b1);
    end
    p.full = (p.exp_status == ST_OK);

    // Payload read and codeword write errors, each on a job of its own
    p.enc_status = ST_OK;
    if (p.full) begin
      pick = $urandom_range(0, 99);
      if (number == 2) pick = 0;
      if (pick < 10) p.enc_status = ST_WRITE_ERR;
      else if (pick < 20) p.enc_status = ST_LLR_READ_ERR;
      p.exp_status = p.enc_status;
    end
    p.payload = new[0];
    return p;
  endfunction

  function automatic cpl_t expected_record(job_plan p);
    cpl_t record;
    record = '0;
    record.tag = p.desc_fault ? 16'h0 : 16'(p.tag);
    record.index = RING_IDX_W'(p.index);
    record.ring = ring_e'(p.ring);
    record.status = p.exp_status;
    if ((p.exp_status == ST_OK) && (p.ring == RING_DEC)) begin
      record.rnti_idx = 3'(p.rnti_idx);
      record.rnti_hit = 1'b1;
      record.rnti = 16'(p.rnti);
      record.path = 3'(p.path);
      record.metric = 10'(p.metric);
    end
    if (p.decoded) begin
      record.cycles  = 16'(p.cycles);
      record.attempt = 4'(p.attempt);
    end
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // MEMORY MODEL
  // ---------------------------------------------------------------------------
  logic [7:0] mem[logic [39:0]];

  function automatic logic [7:0] mem_read(logic [39:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic logic [127:0] mem_read16(logic [39:0] addr);
    logic [127:0] value;
    for (int i = 0; i < 16; i++) value[8*i+:8] = mem_read(addr + 40'(i));
    return value;
  endfunction

  function automatic job_plan plan_at_descriptor(logic [39:0] addr);
    int tag;
    tag = {mem_read(addr + 1), mem_read(addr)};
    if (!plans.exists(tag)) return null;
    return plans[tag];
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  regs_cfg_t cfg;
  logic [REQ_RINGS-1:0] req_en;
  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] req_prod;
  logic cpl_en;
  logic [39:0] cpl_base;
  logic cpl_clear;
  logic [RING_IDX_W-1:0] cpl_cons;
  logic err_ack;

  logic [REQ_RINGS-1:0][RING_IDX_W-1:0] req_cons;
  logic [RING_IDX_W-1:0] cpl_prod;
  logic cpl_halted;
  cpl_t err_rec;
  logic [RING_IDX_W-1:0] err_slot;
  logic stat_job;
  logic stat_crc_fail;
  logic stat_error;
  logic stat_retry_ok;
  logic cpl_written;
  logic job_err_event;
  logic cpl_write_err_event;
  logic jobq_idle;

  logic rd_req_valid;
  logic rd_req_ready;
  logic [AXI_ADDR_W-1:0] rd_req_addr;
  logic [DMA_LEN_W-1:0] rd_req_bytes;
  logic rd_data_valid;
  logic rd_data_ready;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_data_last;
  logic rd_data_err;
  logic [39:0] rd_desc_addr;  // descriptor of the beat on rd_data
  logic tbl_req_valid;
  logic wr_req_valid;
  logic wr_req_ready;
  logic [AXI_ADDR_W-1:0] wr_req_addr;
  logic [DMA_LEN_W-1:0] wr_req_bytes;
  logic wr_data_valid;
  logic wr_data_ready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic wr_done_valid;
  logic wr_done_err;

  logic dec_job_valid;
  logic dec_job_ready;
  job_t dec_job;
  logic dec_res_valid;
  logic dec_res_ready;
  dec_result_t dec_res;
  logic pay_valid;
  logic pay_ready;
  logic [AXI_DATA_W-1:0] pay_data;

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
  logic end_valid;
  logic [DM_SLOT_W-1:0] end_dm_slot;
  logic dcs_start_valid;
  logic dcs_start_ready;
  dcs_start_t dcs_start;
  logic ctx_release_valid;
  logic [CTX_W-1:0] ctx_release;
  logic dm_release_valid;
  logic [DM_SLOT_W-1:0] dm_release;
  logic dec_busy;

  always_comb begin
    cfg = '0;
    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      cfg.ring_en[ring]   = req_en[ring];
      cfg.ring_base[ring] = ring_base[ring];
      cfg.ring_log2[ring] = 4'(ring_log2[ring]);
      cfg.req_prod[ring]  = req_prod[ring];
    end
    cfg.ring_en[RING_CPL] = cpl_en;
    cfg.ring_base[RING_CPL] = cpl_base;
    cfg.ring_clear[RING_CPL] = cpl_clear;
    cfg.ring_log2[RING_CPL] = 4'(CPL_LOG2);
    cfg.cpl_cons = cpl_cons;
    cfg.scale_factor = cfg_factor;
    cfg.scale_shift = cfg_shift;
    cfg.tail = tail_table;
    cfg.err_ack = err_ack;
  end

  logic enc_job_valid;
  logic enc_job_ready;
  enc_job_t enc_job;
  logic enc_done_valid;
  logic enc_done_ready;
  enc_done_t enc_done;

  cfec_jobq #(
      .ENCODER(ENCODER),
      .TAIL   (TAIL)
  ) u_jobq (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_cfg                (cfg),
      .o_req_cons           (req_cons),
      .o_cpl_prod           (cpl_prod),
      .o_cpl_halted         (cpl_halted),
      .o_err_rec            (err_rec),
      .o_err_slot           (err_slot),
      .o_stat_job           (stat_job),
      .o_stat_crc_fail      (stat_crc_fail),
      .o_stat_error         (stat_error),
      .o_stat_retry_ok      (stat_retry_ok),
      .o_cpl_written        (cpl_written),
      .o_job_err_event      (job_err_event),
      .o_cpl_write_err_event(cpl_write_err_event),
      .o_idle               (jobq_idle),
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
      .i_tbl_req_ready      (1'b1),
      .o_tbl_req_addr       (),
      .o_tbl_req_bytes      (),
      .i_tbl_data_valid     (1'b0),
      .o_tbl_data_ready     (),
      .i_tbl_data           ('0),
      .i_tbl_data_last      (1'b0),
      .i_tbl_data_err       (1'b0),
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
      .i_pay_data           (pay_data),
      .o_enc_job_valid      (enc_job_valid),
      .i_enc_job_ready      (enc_job_ready),
      .o_enc_job            (enc_job),
      .i_enc_done_valid     (enc_done_valid),
      .o_enc_done_ready     (enc_done_ready),
      .i_enc_done           (enc_done)
  );

  // The behavioural core ends every decode with a first-attempt capture and an empty flip list,
  // and the decision model asks for no retry. ATTEMPT comes from the decision model's result.
  cfec_dec_ctl u_dec_ctl (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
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
      .o_dec_stop          (),
      .i_dec_stop_ack      (1'b0),
      .i_dec_stop_aborted  (1'b0),
      .i_end_valid         (end_valid),
      .i_end_dm_slot       (end_dm_slot),
      .i_end_attempt       ('0),
      .i_end_flip          ('0),
      .o_dcs_start_valid   (dcs_start_valid),
      .i_dcs_start_ready   (dcs_start_ready),
      .o_dcs_start         (dcs_start),
      .i_ctx_release_valid (ctx_release_valid),
      .i_ctx_release       (ctx_release),
      .i_dm_release_valid  (dm_release_valid),
      .i_dm_release        (dm_release),
      .i_retry_valid       (1'b0),
      .i_retry_block       (1'b0),
      .o_busy              (dec_busy)
  );

  always @(posedge clk) begin
    if (rst_n && tbl_req_valid) fail("candidate table read without a blind descriptor");
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE: REQUEST RINGS
  // ---------------------------------------------------------------------------
  int unsigned posted [REQ_RINGS];
  int unsigned sw_prod[REQ_RINGS];

  task automatic post_job(int ring);
    job_plan p;
    logic [39:0] addr;
    if (ring == RING_DEC) begin
      p = make_decode(posted[ring]);
    end else if (ring == RING_ENC) begin
      p = make_encode(posted[ring]);
    end else begin
      p = make_side(ring, posted[ring]);
    end
    p.index = sw_prod[ring];
    plans[p.tag] = p;
    addr = ring_base[ring] + 40'(p.index * DESC_BYTES);
    for (int i = 0; i < DESC_BYTES; i++) mem[addr+40'(i)] = p.word[i/4][8*(i%4)+:8];
    cpl_expect[ring].push_back(p);
    if (ring == RING_DEC) begin
      for (int i = 0; i <= p.payload.size(); i++) mem[p.out_addr+40'(i)] = GUARD;
      dcs_expect.push_back(p.desc_fault ? 0 : p.tag);
      if (p.drain) load_expect.push_back(block_key(p.tag, 0));
      if (p.full) begin
        for (int block = 0; block < p.blocks; block++) begin
          load_expect.push_back(block_key(p.tag, block));
          build_expect.push_back(block_key(p.tag, block));
          if (p.block_status[block] == ST_OK) decode_expect.push_back(block_key(p.tag, block));
        end
      end
    end
    if ((ring == RING_ENC) && p.full) enc_expect.push_back(p.tag);
    posted[ring]++;
    sw_prod[ring] = (sw_prod[ring] + 1) % (1 << ring_log2[ring]);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req_prod <= '0;
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        posted[ring]  = 0;
        sw_prod[ring] = 0;
      end
    end else begin
      for (int ring = 0; ring < REQ_RINGS; ring++) begin
        int unsigned size;
        size = 1 << ring_log2[ring];
        if ((posted[ring] < ring_jobs[ring]) && (((sw_prod[ring] + 1) % size) != req_cons[ring]) &&
            ($urandom_range(
                0, 3
            ) == 0)) begin
          post_job(ring);
        end
        // Doorbells come late and in batches
        if ($urandom_range(0, 5) == 0) req_prod[ring] <= RING_IDX_W'(sw_prod[ring]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE: TAIL TABLE
  // ---------------------------------------------------------------------------
  typedef struct {
    longint from;  // first fetch edge that copies the value
    logic [$bits(tail_entry_t)-1:0] value;
  } tail_value_t;

  // Rewrites aimed at the fetch of a tail-mode descriptor, one per descriptor in turn
  typedef enum int {
    WINDOW_BEFORE,  // lands between the two beats, so the copy holds it
    WINDOW_SAME,  // lands at the fetch edge, too late for the copy
    WINDOW_AFTER,  // lands one edge after the fetch
    WINDOW_KINDS
  } window_e;

  tail_value_t tail_history[TAIL_ENTRIES][$];
  int unsigned tail_rewrites = 0;
  int unsigned tail_builds = 0;
  int unsigned tail_builds_stale = 0;  // the table had moved on by the build
  int unsigned window_next = 0;
  int unsigned window_checked[WINDOW_KINDS];
  job_plan aim_after;
  job_plan fetched;

  // Entry as copied by a fetch at the edge that ends the given cycle
  function automatic tail_entry_t tail_at(int unsigned entry, longint fetch_cycle);
    tail_entry_t value;
    value = '0;
    foreach (tail_history[entry][i]) begin
      if (tail_history[entry][i].from <= fetch_cycle) begin
        value = tail_entry_t'(tail_history[entry][i].value);
      end
    end
    return value;
  endfunction

  task automatic rewrite_tail(int unsigned entry);
    logic [$bits(tail_entry_t)-1:0] value;
    value = tail_table[entry];
    while (value == tail_table[entry]) value = $bits(tail_entry_t)'({$urandom, $urandom, $urandom, $urandom});
    tail_table[entry] <= value;
    tail_history[entry].push_back('{cycle + 1, value});
    tail_rewrites++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aim_after = null;
    end else begin
      job_plan p;
      p = null;
      if (rd_data_valid && rd_data_ready) p = plan_at_descriptor(rd_desc_addr);
      if (aim_after != null) begin
        rewrite_tail(aim_after.tail_idx);
        aim_after = null;
      end
      if ((p != null) && p.tail_en) begin
        if (!rd_data_last) begin
          p.window = window_next % WINDOW_KINDS;
          window_next++;
          if (p.window == WINDOW_BEFORE) rewrite_tail(p.tail_idx);
        end else if (p.window == WINDOW_SAME) begin
          rewrite_tail(p.tail_idx);
        end else if (p.window == WINDOW_AFTER) begin
          aim_after = p;
        end
      end
      if ($urandom_range(0, 299) == 0) rewrite_tail($urandom_range(0, TAIL_ENTRIES - 1));
    end
  end

  // The copy is taken at the edge that accepts the last beat, and CONS must pass the descriptor
  // at that edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      fetched = null;
    end else begin
      if ((fetched != null) && (32'(req_cons[fetched.ring]) !=
                                (fetched.index + 1) % (1 << ring_log2[fetched.ring]))) begin
        fail($sformatf("tag %0h fetched but CONS of ring %0d is %0d", fetched.tag, fetched.ring,
                       req_cons[fetched.ring]));
      end
      fetched = null;
      if (rd_data_valid && rd_data_ready && rd_data_last) begin
        fetched = plan_at_descriptor(rd_desc_addr);
        if (fetched == null) fail($sformatf("descriptor at %h fetched unposted", rd_desc_addr));
        else fetched.fetch_cycle = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE: COMPLETION RING
  // ---------------------------------------------------------------------------
  int unsigned sw_cons = 0;
  bit sw_phase = 1'b1;
  int unsigned consumed = 0;
  int unsigned consume_wait = 0;
  int unsigned count_crc_fail = 0;
  int unsigned count_error = 0;
  int unsigned status_seen[16];
  int unsigned tail_unsupported = 0;
  int unsigned count_retry_ok = 0;
  int unsigned retry_crc_fail = 0;  // CRC_FAIL records with ATTEMPT above 0
  int unsigned retry_write_err = 0;  // WRITE_ERR records with ATTEMPT above 0
  int unsigned retries_rejected = 0;

  task automatic check_record(cpl_t record);
    job_plan p;
    cpl_t expect_record;
    int unsigned nbytes;
    if (record.phase != sw_phase) begin
      fail($sformatf("slot %0d phase %0d, expected %0d", sw_cons, record.phase, sw_phase));
    end
    if (record.ring > RING_ENC || cpl_expect[record.ring].size() == 0) begin
      fail($sformatf("record for ring %0d with nothing expected: %h", record.ring, record));
      return;
    end
    p = cpl_expect[record.ring].pop_front();
    expect_record = expected_record(p);
    expect_record.phase = record.phase;
    if (record != expect_record) begin
      fail($sformatf("ring %0d record %h, expected %h", record.ring, record, expect_record));
    end
    status_seen[p.exp_status[3:0]]++;
    if (p.tail_en && (p.ring == RING_DEC) && (p.exp_status == ST_UNSUPPORTED)) tail_unsupported++;
    if (p.exp_status == ST_CRC_FAIL) count_crc_fail++;
    else if (p.exp_status != ST_OK) count_error++;
    if ((p.ring == RING_DEC) && (p.attempt != 0)) begin
      if (p.exp_status == ST_OK) count_retry_ok++;
      if (p.exp_status == ST_CRC_FAIL) retry_crc_fail++;
      if (p.exp_status == ST_WRITE_ERR) retry_write_err++;
    end
    if ((p.ring == RING_DEC) && (p.retries > 8) && (p.exp_status == ST_PARAM_ERR)) retries_rejected++;
    nbytes = p.payload.size();
    for (int i = 0; i < nbytes; i++) begin
      logic [7:0] want;
      want = (p.exp_status == ST_OK) ? p.payload[i] : GUARD;
      if ((p.exp_status == ST_OK) && (i == nbytes - 1) && (p.a % 8 != 0)) begin
        want = want & 8'((1 << (p.a % 8)) - 1);
      end
      if (mem_read(p.out_addr + 40'(i)) != want) begin
        fail($sformatf(
             "tag %0h payload byte %0d is %h, expected %h",
             p.tag,
             i,
             mem_read(
                 p.out_addr + 40'(i)
             ),
             want
             ));
      end
    end
    if (p.ring == RING_DEC && mem_read(p.out_addr + 40'(nbytes)) != GUARD) begin
      fail($sformatf("tag %0h wrote past its payload", p.tag));
    end
  endtask

  // ---------------------------------------------------------------------------
  // SOFTWARE: ENABLES, ERROR ACKNOWLEDGE AND RING CLEARS
  // ---------------------------------------------------------------------------
  // Each directed clear catches one record write. CLEAR_OKAY and CLEAR_ERROR clear the ring while
  // the caught write waits for its response, which then returns OKAY or an error, and
  // CLEAR_SAME returns OKAY in the cycle of the clear. CLEAR_HALT makes the caught write fail and
  // clears the halted ring, which is never acknowledged. In every case the record must be written
  // again at slot 0 of the moved ring with PHASE 1, and nothing is counted for the caught write.
  typedef enum int {
    CLEAR_OKAY,
    CLEAR_ERROR,
    CLEAR_SAME,
    CLEAR_HALT,
    CLEAR_KINDS
  } clear_kind_e;

  typedef enum int {
    CLEAR_IDLE,
    CLEAR_ARMED,
    CLEAR_CAUGHT,
    CLEAR_DRAIN,
    CLEAR_NOW,
    CLEAR_RESPOND,
    CLEAR_REWRITE
  } clear_state_e;

  localparam int CLEAR_AT[CLEAR_KINDS] = '{10, 30, 50, 80};  // records consumed before arming

  int unsigned halts_seen = 0;
  int unsigned ack_wait = 0;
  bit halted_seen = 1'b0;
  logic halted_before = 1'b0;
  clear_state_e clear_state = CLEAR_IDLE;
  clear_kind_e clear_kind = CLEAR_OKAY;
  int unsigned clears_done = 0;
  int unsigned clear_wait = 0;
  bit clear_enable_early;
  bit stray_ack_allowed;
  int unsigned stray_acks = 0;
  logic [39:0] clear_base;
  logic clear_watch;

  // Shared with the write model
  bit catch_armed = 1'b0;
  bit caught = 1'b0;
  bit caught_beat_seen = 1'b0;
  bit hold_response = 1'b0;
  logic response_release;
  bit response_sent = 1'b0;
  bit response_due = 1'b0;
  longint response_cycle = 0;
  longint clear_cycle = 0;
  bit rewrite_expected = 1'b0;
  bit rewrite_seen = 1'b0;
  bit record_phase_model = 1'b1;
  cpl_t caught_record;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_en <= '0;
      cpl_en <= 1'b0;
      err_ack <= 1'b0;
      cpl_cons <= '0;
      cpl_base <= CPL_BASE;
      cpl_clear <= 1'b0;
      clear_watch <= 1'b0;
      response_release <= 1'b0;
      consume_wait = 1500;
    end else begin
      req_en <= '1;
      err_ack <= 1'b0;
      cpl_clear <= 1'b0;

      // Consumer
      if (consume_wait != 0) begin
        consume_wait--;
      end else if (32'(cpl_prod) != sw_cons) begin
        check_record(cpl_t'(mem_read16(cpl_base + 40'(sw_cons * CPL_BYTES))));
        consumed++;
        sw_cons = (sw_cons + 1) % CPL_SIZE;
        if (sw_cons == 0) sw_phase = !sw_phase;
        cpl_cons <= RING_IDX_W'(sw_cons);
        // Long pauses let the completion ring fill up
        consume_wait = ($urandom_range(0, 15) == 0) ? $urandom_range(100, 600) :
            $urandom_range(0, 4);
        if (consumed == 60) consume_wait = 1500;
      end

      // Enables, left alone while a directed clear runs
      if (cycle < 20) begin
        cpl_en <= 1'b1;
      end else if (clear_state <= CLEAR_ARMED) begin
        if ($urandom_range(0, 2999) == 0) begin
          cpl_en <= 1'b0;
        end else if (!cpl_en && ($urandom_range(0, 99) == 0)) begin
          cpl_en <= 1'b1;
        end
      end

      // Acknowledge of write errors; the directed halt is acknowledged after its clear
      stray_ack_allowed = (clear_state == CLEAR_IDLE) ||
          ((clear_state == CLEAR_ARMED) && (clear_kind != CLEAR_HALT));
      halted_before <= cpl_halted;
      if (cpl_halted && !halted_before && !halted_seen) begin
        halted_seen = 1'b1;
        halts_seen++;
        ack_wait = $urandom_range(5, 80);
      end else if (halted_seen && (clear_kind == CLEAR_HALT) && (clear_state >= CLEAR_CAUGHT) &&
                   (clear_state <= CLEAR_RESPOND)) begin
        ack_wait = 0;
      end else if (halted_seen && ack_wait != 0) begin
        ack_wait--;
      end else if (halted_seen) begin
        err_ack <= 1'b1;
        halted_seen = 1'b0;
      end else if (!cpl_halted && !(wr_done_valid && wr_done_err) && stray_ack_allowed &&
                   ($urandom_range(0, 499) == 0)) begin
        // Stray acknowledge of a ring that is not halted, which must be ignored. It is held back
        // while a write error is answered, because the ring halts on that edge and would take it.
        err_ack <= 1'b1;
        stray_acks++;
      end

      // Directed clears
      case (clear_state)
        CLEAR_IDLE: begin
          if ((clears_done < CLEAR_KINDS) && (consumed >= CLEAR_AT[clears_done]) &&
              !cpl_halted && !halted_seen) begin
            clear_kind  = clear_kind_e'(clears_done);
            catch_armed = 1'b1;
            clear_state = CLEAR_ARMED;
          end
        end
        CLEAR_ARMED: begin
          if (caught) begin
            catch_armed = 1'b0;
            clear_state = CLEAR_CAUGHT;
          end
        end
        CLEAR_CAUGHT: begin
          // The halt case waits for the ring to halt on the caught write
          if (caught_beat_seen && ((clear_kind != CLEAR_HALT) || (cpl_halted && halted_seen))) begin
            cpl_en <= 1'b0;
            clear_wait  = 2;
            clear_state = CLEAR_DRAIN;
          end
        end
        CLEAR_DRAIN: begin
          if (clear_wait != 0) begin
            clear_wait--;
          end else if ((consume_wait == 0) && (32'(cpl_prod) == sw_cons) &&
                       ((clear_kind != CLEAR_SAME) || response_due)) begin
            // The released response reaches the queues in the cycle of the clear
            if (clear_kind == CLEAR_SAME) response_release <= 1'b1;
            clear_state = CLEAR_NOW;
          end
        end
        CLEAR_NOW: begin
          if (response_sent && (response_cycle != cycle)) begin
            fail("response of the caught record write came before the clear");
          end
          // Moving the ring base clears the ring, as a write to CPL_BASE_LO would
          clear_base = (cpl_base == CPL_BASE) ? CPL_BASE_MOVED : CPL_BASE;
          for (int i = 0; i < CPL_SIZE * CPL_BYTES; i++) mem[clear_base+40'(i)] = 8'h00;
          cpl_base <= clear_base;
          cpl_clear <= 1'b1;
          clear_watch <= 1'b1;
          cpl_cons <= '0;
          sw_cons = 0;
          sw_phase = 1'b1;
          consume_wait = 3;
          record_phase_model = 1'b1;
          rewrite_expected = 1'b1;
          rewrite_seen = 1'b0;
          clear_cycle = cycle;
          clear_enable_early = ($urandom_range(0, 1) == 0);
          clear_wait = $urandom_range(2, 30);
          clear_state = CLEAR_RESPOND;
        end
        CLEAR_RESPOND: begin
          if (clear_wait != 0) begin
            clear_wait--;
            if (clear_enable_early && (clear_wait == 1)) cpl_en <= 1'b1;
          end else if (clear_kind == CLEAR_HALT) begin
            cpl_en <= 1'b1;
            halted_seen = 1'b0;
            clear_state = CLEAR_REWRITE;
          end else if (!response_release) begin
            response_release <= 1'b1;
          end else if (response_sent) begin
            if ((clear_kind == CLEAR_SAME) && (response_cycle != clear_cycle)) begin
              fail($sformatf(
                   "response in cycle %0d, clear in cycle %0d", response_cycle, clear_cycle));
            end
            cpl_en <= 1'b1;
            clear_state = CLEAR_REWRITE;
          end
        end
        CLEAR_REWRITE: begin
          if (rewrite_seen) begin
            clear_watch <= 1'b0;
            response_release <= 1'b0;
            clears_done++;
            caught = 1'b0;
            caught_beat_seen = 1'b0;
            response_sent = 1'b0;
            clear_state = CLEAR_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // Nothing may count the caught write once the ring is cleared, and the first fault is reported
  // once for each clear.
  bit clear_fault_seen = 1'b0;

  always @(posedge clk) begin
    if (!clear_watch) begin
      clear_fault_seen = 1'b0;
    end else if (rst_n && !cpl_clear && !clear_fault_seen) begin
      string fault;
      fault = "";
      if (cpl_prod != '0) fault = $sformatf("CPL_PROD %0d after the ring clear", cpl_prod);
      else if (stat_job || cpl_written) fault = "record counted after the ring clear";
      else if (cpl_write_err_event) fault = "record write error raised after the ring clear";
      else if (cpl_halted) fault = "ring halted after the ring clear";
      else if ((clear_kind == CLEAR_HALT) &&
               ((err_rec != fault_record) || (32'(err_slot) != fault_slot)))
        fault = "ERR_REC or ERR_SLOT changed by the ring clear";
      if (fault != "") begin
        fail(fault);
        clear_fault_seen = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA: DESCRIPTOR READS
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    int unsigned fault_beat;  // beats past the request when no fault
  } read_t;

  read_t read_q[$];
  read_t read_cur;
  bit read_active = 0;
  int unsigned read_beat = 0;
  int unsigned read_wait = 0;
  bit read_err = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        read_t   request;
        job_plan p;
        request.addr = rd_req_addr;
        request.beats = (32'(rd_req_bytes) + 15) / 16;
        request.fault_beat = request.beats;
        if (rd_req_bytes != DESC_BYTES || rd_req_addr[3:0] != 0) begin
          fail($sformatf("descriptor read %h of %0d bytes", rd_req_addr, rd_req_bytes));
        end
        p = plan_at_descriptor(rd_req_addr);
        if (p == null) fail($sformatf("descriptor read %h of an unposted slot", rd_req_addr));
        else if (p.desc_fault) request.fault_beat = p.fault_beat;
        read_q.push_back(request);
      end
      rd_req_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid <= 1'b0;
      rd_data <= '0;
      rd_data_last <= 1'b0;
      rd_data_err <= 1'b0;
    end else begin
      if (rd_data_valid && rd_data_ready) begin
        read_beat++;
        if (read_beat == read_cur.beats) read_active = 0;
      end
      if (!read_active && read_q.size() != 0) begin
        read_cur = read_q.pop_front();
        read_active = 1;
        read_beat = 0;
        read_err = 0;
        read_wait = $urandom_range(0, 12);
      end
      if (!rd_data_valid || rd_data_ready) begin
        rd_data_valid <= 1'b0;
        if (read_active && read_wait != 0) begin
          read_wait--;
        end else if (read_active && ($urandom_range(0, 3) != 0)) begin
          if (read_beat == read_cur.fault_beat) read_err = 1;
          rd_data_valid <= 1'b1;
          rd_data <= mem_read16(read_cur.addr + 40'(16 * read_beat));
          rd_desc_addr <= read_cur.addr;
          rd_data_last <= (read_beat + 1 == read_cur.beats);
          rd_data_err <= read_err;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA: JOB WRITES
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [39:0] addr;
    int unsigned bytes;
    int unsigned beats;
    int unsigned beat;
    bit record;
    int unsigned slot;
    bit fault;
    bit caught;
    bit lost;  // error response that a ring clear makes void
    longint request_cycle;
  } write_t;

  typedef struct {
    longint due;
    bit err;
    bit held;
  } done_t;

  write_t write_q[$];
  cpl_t written_record;
  int unsigned enc_records_checked = 0;
  done_t done_q[$];
  longint last_due = 0;
  int unsigned slot_writes[CPL_SIZE];
  bit first_lap_fault = 0;
  int unsigned wrap_faults = 0;
  int unsigned record_faults = 0;
  int unsigned fault_slot = 0;
  cpl_t fault_record;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready  <= 1'b0;
      wr_data_ready <= 1'b0;
      foreach (slot_writes[i]) slot_writes[i] = 0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        write_t request;
        request.addr = wr_req_addr;
        request.bytes = wr_req_bytes;
        request.beats = (request.bytes + 15) / 16;
        request.beat = 0;
        request.record = (wr_req_addr >= cpl_base) && (wr_req_addr < cpl_base + CPL_SIZE * CPL_BYTES);
        request.slot = 0;
        request.fault = 0;
        request.caught = 0;
        request.lost = 0;
        request.request_cycle = cycle;
        if (wr_req_addr[3:0] != 0 || request.bytes == 0) begin
          fail($sformatf("write %h of %0d bytes", wr_req_addr, request.bytes));
        end
        if (request.record) begin
          int unsigned slot;
          slot = (wr_req_addr - cpl_base) / CPL_BYTES;
          request.slot = slot;
          if (request.bytes != CPL_BYTES) fail("record write is not 16 bytes");
          if (slot != 32'(cpl_prod))
            fail($sformatf("record write to slot %0d, CPL_PROD %0d", slot, cpl_prod));
          if (((slot + 1) % CPL_SIZE) == sw_cons)
            fail($sformatf("record write to full ring slot %0d", slot));
          // One fault on the first lap, two in a row after wraps
          if (slot == 2 && slot_writes[2] == 0 && !first_lap_fault) begin
            request.fault   = 1;
            first_lap_fault = 1;
          end else if (slot == 5 && slot_writes[5] == 2 && wrap_faults < 2) begin
            request.fault = 1;
            wrap_faults++;
          end
          // Most directed clears catch a write of an even lap, so that the rewrite must change its
          // PHASE.
          if (catch_armed && !caught && !request.fault &&
              ((clear_kind == CLEAR_ERROR) || !record_phase_model)) begin
            caught = 1'b1;
            request.caught = 1;
            if (clear_kind == CLEAR_HALT) begin
              request.fault = 1;
            end else begin
              hold_response = 1'b1;
              request.lost  = (clear_kind == CLEAR_ERROR);
            end
          end
          if (rewrite_expected) begin
            rewrite_expected = 1'b0;
            request.caught   = 1;
            if (slot != 0) fail($sformatf("record after the ring clear written to slot %0d", slot));
          end
          if (!request.fault && !hold_response) begin
            slot_writes[slot]++;
            if (slot == CPL_SIZE - 1) record_phase_model = !record_phase_model;
          end
        end else begin
          int tag;
          tag = (wr_req_addr - OUT_BASE) / OUT_STRIDE;
          if (!plans.exists(tag) || plans[tag].out_addr != wr_req_addr) begin
            fail($sformatf("payload write to unknown address %h", wr_req_addr));
          end else begin
            request.fault = plans[tag].pay_fault;
            if (plans[tag].exp_status != ST_OK && !plans[tag].pay_fault) begin
              fail($sformatf("payload write for tag %0h with status %0h", tag, plans[tag].exp_status
                   ));
            end
            if (request.bytes != (plans[tag].a + 7) / 8) fail("payload write length");
          end
        end
        write_q.push_back(request);
      end

      if (wr_data_valid && wr_data_ready) begin
        if (write_q.size() == 0) begin
          fail("write data without a request");
        end else begin
          for (int lane = 0; lane < 16; lane++) begin
            int unsigned offset;
            offset = write_q[0].beat * 16 + lane;
            if (offset < write_q[0].bytes && !write_q[0].fault && !write_q[0].lost) begin
              mem[write_q[0].addr+40'(offset)] = wr_data[8*lane+:8];
            end
          end
          // An encode record follows the encoder's done, which stands for its write response
          written_record = cpl_t'(wr_data);
          if (write_q[0].record && (written_record.ring == RING_ENC) &&
              plans.exists(int'(written_record.tag)) && plans[int'(written_record.tag)].full) begin
            longint done_cycle;
            done_cycle = plans[int'(written_record.tag)].enc_done_cycle;
            enc_records_checked++;
            if ((done_cycle < 0) || (done_cycle >= write_q[0].request_cycle)) begin
              fail($sformatf("encode record of tag %0h requested in cycle %0d, encoder done in %0d",
                             written_record.tag, write_q[0].request_cycle, done_cycle));
            end
          end
          if (write_q[0].record && write_q[0].fault) begin
            record_faults++;
            fault_slot   = write_q[0].slot;
            fault_record = cpl_t'(wr_data);
          end
          if (write_q[0].caught && caught_beat_seen) begin
            cpl_t rewrite_record;
            // The same record again, with the PHASE of the cleared ring's first lap
            rewrite_record = caught_record;
            rewrite_record.phase = 1'b1;
            if (cpl_t'(wr_data) != rewrite_record) begin
              fail($sformatf("rewritten record %h, expected %h", wr_data, rewrite_record));
            end
            rewrite_seen = 1'b1;
          end else if (write_q[0].caught) begin
            caught_record = cpl_t'(wr_data);
            caught_beat_seen = 1'b1;
          end
          write_q[0].beat++;
          if (write_q[0].beat == write_q[0].beats) begin
            done_t done;
            done.due  = ((cycle > last_due) ? cycle : last_due) + $urandom_range(1, 20);
            done.err  = write_q[0].fault || write_q[0].lost;
            done.held = write_q[0].caught && hold_response;
            last_due  = done.due;
            done_q.push_back(done);
            void'(write_q.pop_front());
          end
        end
      end

      wr_req_ready  <= ($urandom_range(0, 3) != 0);
      wr_data_ready <= (write_q.size() != 0) && ($urandom_range(0, 3) != 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
    end else begin
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      response_due = (done_q.size() != 0) && done_q[0].held && (done_q[0].due < cycle);
      if (done_q.size() != 0 && done_q[0].due <= cycle && !(done_q[0].held && !response_release)) begin
        wr_done_valid <= 1'b1;
        wr_done_err   <= done_q[0].err;
        if (done_q[0].held) begin
          response_sent  = 1'b1;
          response_cycle = cycle;
          hold_response  = 1'b0;
        end
        void'(done_q.pop_front());
      end
    end
  end

  // Halt registers against the failed write
  always @(posedge clk) begin
    if (rst_n && cpl_write_err_event) begin
      if (!cpl_halted) fail("record write error without CPL_HALTED");
    end
    if (rst_n && cpl_halted && !$past(cpl_halted)) begin
      if (32'(err_slot) != fault_slot)
        fail($sformatf("ERR_SLOT %0d, expected %0d", err_slot, fault_slot));
      if (err_rec != fault_record)
        fail($sformatf("ERR_REC %h, expected %h", err_rec, fault_record));
    end
  end

  // ---------------------------------------------------------------------------
  // ENCODER
  // ---------------------------------------------------------------------------
  // One job at a time, as the encoder takes them, answered after a random time
  job_plan enc_cur;
  bit enc_busy = 1'b0;
  int unsigned enc_wait = 0;
  int unsigned enc_jobs_seen = 0;
  int unsigned enc_done_held = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_job_ready <= 1'b0;
      enc_done_valid <= 1'b0;
      enc_done <= '0;
      enc_busy = 1'b0;
    end else begin
      if (enc_job_valid && enc_job_ready) begin
        enc_jobs_seen++;
        if (!ENCODER) fail("encode job handed out without the encoder");
        if (enc_busy) fail("encode job while the encoder holds one");
        if (enc_expect.size() == 0) begin
          fail($sformatf("encode job %0h not expected", enc_job.tag));
        end else if (enc_expect[0] != int'(enc_job.tag)) begin
          fail($sformatf("encode job %0h, expected %0h", enc_job.tag, enc_expect[0]));
        end else begin
          void'(enc_expect.pop_front());
          enc_cur = plans[int'(enc_job.tag)];
          if ((enc_job.link != link_e'(enc_cur.link)) || (32'(enc_job.a) != enc_cur.a) ||
              (32'(enc_job.e) != enc_cur.e) || (32'(enc_job.rnti) != enc_cur.rnti_field) ||
              (enc_job.in_addr != enc_cur.in_addr) || (enc_job.out_addr != enc_cur.out_addr)) begin
            fail($sformatf("encode job %0h fields %p", enc_job.tag, enc_job));
          end
          enc_busy = 1'b1;
          enc_wait = ($urandom_range(0, 3) == 0) ? $urandom_range(100, 900) : $urandom_range(0, 40);
        end
      end
      if (enc_done_valid && enc_done_ready) begin
        enc_done_valid <= 1'b0;
        enc_cur.enc_done_cycle = cycle;
        enc_busy = 1'b0;
      end else if (enc_done_valid) begin
        enc_done_held++;
      end else if (enc_busy && (enc_wait != 0)) begin
        enc_wait--;
      end else if (enc_busy) begin
        enc_done_valid <= 1'b1;
        enc_done.tag <= 16'(enc_cur.tag);
        enc_done.status <= enc_cur.enc_status;
      end
      enc_job_ready <= !enc_busy && ($urandom_range(0, 2) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // INGRESS
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned tag;
    int unsigned block;
    logic [HALF_W-1:0] half;
    bit drain;
    longint due;
  } ingress_t;

  ingress_t ingress_q[$];
  bit [CH_HALVES-1:0] half_busy;
  bit [CH_HALVES-1:0] half_done;  // decoded or failed, may be released
  int unsigned half_key[CH_HALVES];
  bit [DEC_CTX-1:0] ctx_busy;
  int unsigned ctx_key[DEC_CTX];
  bit [DM_JOBS-1:0] dm_busy;
  int unsigned dm_key[DM_JOBS];
  int unsigned loads_past_decisions = 0;
  int unsigned retries_loaded[16];

  always @(posedge clk) begin
    if (!rst_n) begin
      load_ready <= 1'b0;
      load_done_valid <= 1'b0;
      load_done <= '0;
      half_busy = '0;
      half_done = '0;
    end else begin
      load_done_valid <= 1'b0;
      if (load_valid && load_ready) begin
        ingress_t entry;
        job_plan  p;
        entry.tag   = load.job.tag;
        entry.block = load.block;
        entry.half  = load.half;
        entry.drain = load.drain_only;
        entry.due   = cycle + $urandom_range(2, 60);
        if (load_expect.size() == 0 || load_expect[0] != block_key(load.job.tag, load.block)) begin
          fail($sformatf("load for tag %0h block %0d out of order", load.job.tag, load.block));
        end else begin
          void'(load_expect.pop_front());
          p = plans[entry.tag];
          if (load.drain_only != p.drain)
            fail($sformatf("tag %0h drain_only %0d", p.tag, load.drain_only));
          if (load.job.factor != p.factor || load.job.shift != p.shift) begin
            fail($sformatf(
                 "tag %0h scale %h/%h, expected %h/%h",
                 p.tag,
                 load.job.factor,
                 load.job.shift,
                 p.factor,
                 p.shift
                 ));
          end
          if (32'(load.job.a) != p.a || 32'(load.job.e) != p.e || load.job.link != p.link ||
              load.job.src_stream != p.src_stream || load.job.index != RING_IDX_W'(p.index) ||
              (load.job.src_stream == 0 && load.job.in_addr != p.in_addr)) begin
            fail($sformatf("tag %0h load fields %p", p.tag, load.job));
          end
          if (!load.drain_only) begin
            if (32'(load.job.retries) != p.retries) begin
              fail($sformatf("tag %0h RETRIES %0d, expected %0d", p.tag, load.job.retries,
                             p.retries));
            end
            retries_loaded[p.retries]++;
            // Every decision-memory slot held by earlier decodes, and a load goes ahead anyway
            if (&dm_busy) loads_past_decisions++;
            if (half_busy[load.half]) fail($sformatf("load into busy half %0d", load.half));
            half_busy[load.half] = 1'b1;
            half_done[load.half] = 1'b0;
            half_key[load.half]  = block_key(entry.tag, entry.block);
            check_code("load", p, entry.block, load.code);
          end
        end
        ingress_q.push_back(entry);
      end
      load_ready <= (ingress_q.size() < 3) && ($urandom_range(0, 2) != 0);

      if (ingress_q.size() != 0 && ingress_q[0].due <= cycle) begin
        ingress_t entry;
        job_plan  p;
        entry = ingress_q.pop_front();
        p = plans[entry.tag];
        load_done_valid  <= 1'b1;
        load_done.half   <= entry.half;
        load_done.status <= entry.drain ? ST_OK : p.block_status[entry.block];
        if (!entry.drain && p.block_status[entry.block] != ST_OK) begin
          // The ingress frees the half of a failed load itself
          p.block_failed[entry.block] = 1'b1;
          half_busy[entry.half] = 1'b0;
          for (int ctx = 0; ctx < DEC_CTX; ctx++) begin
            if (ctx_busy[ctx] && ctx_key[ctx] == block_key(entry.tag, entry.block))
              ctx_busy[ctx] = 1'b0;
          end
        end
        if (ingress_q.size() != 0 && ingress_q[0].due <= cycle) ingress_q[0].due = cycle + 1;
      end

      if (half_release_valid) begin
        if (!half_busy[half_release] || !half_done[half_release]) begin
          fail($sformatf(
               "release of half %0d busy %0d done %0d",
               half_release,
               half_busy[half_release],
               half_done[half_release]
               ));
        end
        half_busy[half_release] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CODE CONSTRUCTION
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      build_ready <= 1'b0;
      ctx_busy = '0;
    end else begin
      if (build_valid && build_ready) begin
        job_plan p;
        int unsigned key;
        int unsigned block;
        if (build_expect.size() == 0) begin
          fail("build without a job");
        end else begin
          key = build_expect.pop_front();
          block = key % 2;
          p = plans[key/2];
          if (ctx_busy[build.slot]) fail($sformatf("build into busy context %0d", build.slot));
          // A build that arrives after its block's load failed leaves the context free.
          ctx_busy[build.slot] = !p.block_failed[block];
          ctx_key[build.slot]  = key;
          check_code("build", p, block, build.code);
          if (build.tail_en != p.tail_en) begin
            fail($sformatf("tag %0h block %0d build tail_en %0d", p.tag, block, build.tail_en));
          end
          // The entry is the one copied when CONS passed the descriptor, and 0 without TAIL_EN.
          if (p.fetch_cycle < 0) begin
            fail($sformatf("tag %0h block %0d built before its fetch", p.tag, block));
          end else if (build.tail != (p.tail_en ? tail_at(p.tail_idx, p.fetch_cycle) : '0)) begin
            fail($sformatf("tag %0h block %0d build tail entry %h, copied %h", p.tag, block,
                           build.tail, tail_at(p.tail_idx, p.fetch_cycle)));
          end
          if (build.tail_en) begin
            tail_builds++;
            if (build.tail != tail_entry_t'(tail_table[p.tail_idx])) tail_builds_stale++;
            if (p.window >= 0) window_checked[p.window]++;
          end
        end
      end
      build_ready <= ($urandom_range(0, 2) == 0);
    end
  end

  // ---------------------------------------------------------------------------
  // DECODER CORE
  // ---------------------------------------------------------------------------
  bit core_busy = 0;
  int unsigned core_wait = 0;
  logic [HALF_W-1:0] core_half;
  logic [DM_SLOT_W-1:0] core_dm;
  bit [DM_JOBS-1:0] dm_done;  // decode finished into the slot

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_start_ready <= 1'b0;
      dec_done_valid  <= 1'b0;
      dec_done_cycles <= '0;
      end_valid <= 1'b0;
      end_dm_slot <= '0;
      dm_busy   = '0;
      dm_done   = '0;
      core_busy = 0;
    end else begin
      dec_done_valid <= 1'b0;
      end_valid <= 1'b0;
      if (dec_start_valid && dec_start_ready) begin
        int unsigned key;
        block_code_t want;
        key = half_key[dec_start.half];
        if (decode_expect.size() == 0 || decode_expect[0] != key) begin
          fail($sformatf("decode of tag %0h block %0d out of order", key / 2, key % 2));
        end else begin
          void'(decode_expect.pop_front());
          want = model_code(plans[key/2].link, plans[key/2].a, plans[key/2].e);
          if (32'(dec_start.log2n) != want.log2n) begin
            fail($sformatf("decode of tag %0h with log2n %0d", key / 2, dec_start.log2n));
          end
        end
        if (!half_busy[dec_start.half] || half_done[dec_start.half])
          fail("decode of an unloaded half");
        foreach (ingress_q[i]) begin
          if (!ingress_q[i].drain && ingress_q[i].half == dec_start.half)
            fail("decode before load done");
        end
        if (!ctx_busy[dec_start.ctx] || ctx_key[dec_start.ctx] != key)
          fail("decode with a wrong context");
        if (dm_busy[dec_start.dm_slot])
          fail($sformatf("decode into busy dm slot %0d", dec_start.dm_slot));
        dm_busy[dec_start.dm_slot] = 1'b1;
        dm_done[dec_start.dm_slot] = 1'b0;
        dm_key[dec_start.dm_slot] = key;
        core_busy = 1;
        core_half = dec_start.half;
        core_dm = dec_start.dm_slot;
        core_wait = $urandom_range(10, 250);
      end else if (core_busy && core_wait != 0) begin
        // The end capture comes in the cycle before the done
        core_wait--;
        if (core_wait == 0) begin
          end_valid <= 1'b1;
          end_dm_slot <= core_dm;
        end
      end else if (core_busy) begin
        core_busy = 0;
        dec_done_valid  <= 1'b1;
        dec_done_cycles <= 16'($urandom);
        half_done[core_half] = 1'b1;
        dm_done[core_dm] = 1'b1;
      end
      dec_start_ready <= !core_busy && ($urandom_range(0, 1) == 0);
    end
  end

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  typedef enum int {
    DCS_IDLE,
    DCS_WORK,
    DCS_RESULT,
    DCS_PAY
  } dcs_state_e;

  dcs_state_e dcs_state = DCS_IDLE;
  dcs_start_t dcs_cur;
  job_plan dcs_plan;
  int unsigned dcs_wait = 0;
  int unsigned pay_beat = 0;
  int unsigned dcs_blocks;
  bit [1:0] dcs_held;  // code blocks that hold a context and a decision-memory slot
  bit dcs_slow;  // frees the contexts at once and holds the decision-memory slots
  bit dm_hold;
  int unsigned split_decisions = 0;
  int unsigned split_second_failures = 0;
  int unsigned ctx_released;
  int unsigned dm_released;

  function automatic logic [127:0] payload_beat(job_plan p, int unsigned beat);
    logic [127:0] value;
    int unsigned bits_left;
    value = '0;
    for (int i = 0; i < 16; i++) begin
      if (beat * 16 + i < p.payload.size()) value[8*i+:8] = p.payload[beat*16+i];
    end
    // Stray bits past A, which must never reach memory
    bits_left = p.a - beat * 128;
    if (bits_left < 128) value = value | (p.garbage << bits_left);
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dcs_start_ready <= 1'b0;
      dec_res_valid <= 1'b0;
      dec_res <= '0;
      pay_valid <= 1'b0;
      pay_data <= '0;
      ctx_release_valid <= 1'b0;
      ctx_release <= '0;
      dm_release_valid <= 1'b0;
      dm_release <= '0;
      dcs_state = DCS_IDLE;
    end else begin
      ctx_release_valid <= 1'b0;
      dm_release_valid  <= 1'b0;
      case (dcs_state)
        DCS_IDLE: begin
          if (dcs_start_valid && dcs_start_ready) begin
            int unsigned tag;
            dcs_cur = dcs_start;
            dcs_start_ready <= 1'b0;
            tag = dcs_start.job.tag;
            if (dcs_expect.size() == 0 || dcs_expect[0] != tag) begin
              fail($sformatf("decision of tag %0h out of order", tag));
            end else begin
              void'(dcs_expect.pop_front());
            end
            dcs_plan = (plans.exists(tag) && tag != 0) ? plans[tag] : null;
            if (dcs_start.status != dcs_start.job.status) fail("decision status fields differ");

            // Code blocks that decoded, and the slots that each must name
            dcs_held = '0;
            if (dcs_plan != null && dcs_plan.full) begin
              for (int block = 0; block < dcs_plan.blocks; block++) begin
                dcs_held[block] = (dcs_plan.block_status[block] == ST_OK);
              end
              check_code("decision", dcs_plan, 0, dcs_start.code);
            end
            if ((dcs_start.split != (dcs_plan != null && dcs_plan.blocks == 2)) ||
                (dcs_start.decoded != dcs_held)) begin
              fail($sformatf(
                   "decision of tag %0h split %0d decoded %b, expected %b",
                   tag,
                   dcs_start.split,
                   dcs_start.decoded,
                   dcs_held
                   ));
            end
            for (int block = 0; block < 2; block++) begin
              logic [CTX_W-1:0] ctx;
              logic [DM_SLOT_W-1:0] dm_slot;
              ctx = block ? dcs_start.ctx_second : dcs_start.ctx;
              dm_slot = block ? dcs_start.dm_second : dcs_start.dm_slot;
              if (dcs_held[block]) begin
                if (!ctx_busy[ctx] || ctx_key[ctx] != block_key(tag, block))
                  fail($sformatf("decision context of tag %0h block %0d", tag, block));
                if (!dm_busy[dm_slot] || dm_key[dm_slot] != block_key(tag, block))
                  fail($sformatf("decision dm slot of tag %0h block %0d", tag, block));
                if (!dm_done[dm_slot])
                  fail($sformatf("decision of tag %0h before block %0d decoded", tag, block));
              end
            end
            if (dcs_held == 2'b11) split_decisions++;
            if (dcs_held == 2'b01 && dcs_start.split) split_second_failures++;
            dcs_blocks   = dcs_start.split ? 2 : 1;
            ctx_released = 0;
            dm_released  = 0;

            if (dcs_start.status == ST_OK) begin
              if (dcs_plan == null || !dcs_plan.decoded)
                fail($sformatf("decision of tag %0h", tag));
              dcs_wait = $urandom_range(3, 70);
              dcs_slow = dcs_plan.slow_decision;
              if (dcs_slow) dcs_wait = $urandom_range(200, 600);
            end else begin
              if (dcs_plan != null && dcs_start.status != dcs_plan.exp_status) begin
                fail($sformatf(
                     "empty job %0h status %0h, expected %0h",
                     tag,
                     dcs_start.status,
                     dcs_plan.exp_status
                     ));
              end
              if (dcs_plan == null && dcs_start.status != ST_DESC_READ_ERR)
                fail("tag 0 without read error");
              // Empty jobs release the slots named in their start as well
              dcs_wait = $urandom_range(0, 4);
              dcs_slow = 1'b0;
            end
            dcs_state = DCS_WORK;
          end else begin
            dcs_start_ready <= ($urandom_range(0, 1) == 0);
          end
        end
        DCS_WORK: begin
          // Releases per code block, first block first
          dm_hold = dcs_slow && (dcs_wait != 0);
          if ((ctx_released < dcs_blocks) && ($urandom_range(0, 3) == 0)) begin
            logic [CTX_W-1:0] ctx;
            ctx = (ctx_released == 1) ? dcs_cur.ctx_second : dcs_cur.ctx;
            ctx_release_valid <= 1'b1;
            ctx_release <= ctx;
            if (dcs_held[ctx_released]) ctx_busy[ctx] = 1'b0;
            ctx_released++;
          end else if ((dm_released < dcs_blocks) && !dm_hold && ($urandom_range(0, 3) == 0)) begin
            logic [DM_SLOT_W-1:0] dm_slot;
            dm_slot = (dm_released == 1) ? dcs_cur.dm_second : dcs_cur.dm_slot;
            dm_release_valid <= 1'b1;
            dm_release <= dm_slot;
            if (dcs_held[dm_released]) begin
              dm_busy[dm_slot] = 1'b0;
              dm_done[dm_slot] = 1'b0;
            end
            dm_released++;
          end
          if (dcs_wait != 0) begin
            dcs_wait--;
          end else if ((ctx_released == dcs_blocks) && (dm_released == dcs_blocks)) begin
            dec_res_valid <= 1'b1;
            dec_res.job <= dcs_cur.job;
            dec_res.status <= dcs_cur.status;
            dec_res.rnti_hit <= 1'b0;
            dec_res.rnti_idx <= '0;
            dec_res.rnti <= '0;
            dec_res.path <= '0;
            dec_res.metric <= '0;
            dec_res.cycles <= '0;
            dec_res.attempt <= '0;
            if (dcs_cur.status == ST_OK) begin
              dec_res.status <= dcs_plan.crc_fail ? ST_CRC_FAIL : ST_OK;
              dec_res.cycles <= 16'(dcs_plan.cycles);
              dec_res.attempt <= 4'(dcs_plan.attempt);
              // The record must not carry these for a failed CRC
              dec_res.rnti_hit <= 1'b1;
              dec_res.rnti_idx <= 3'(dcs_plan.rnti_idx);
              dec_res.rnti <= 16'(dcs_plan.rnti);
              dec_res.path <= 3'(dcs_plan.path);
              dec_res.metric <= 10'(dcs_plan.metric);
            end
            dcs_state = DCS_RESULT;
          end
        end
        DCS_RESULT: begin
          if (dec_res_valid && dec_res_ready) begin
            dec_res_valid <= 1'b0;
            pay_beat = 0;
            if (dec_res.status == ST_OK) begin
              dcs_state = DCS_PAY;
            end else begin
              dcs_state = DCS_IDLE;
            end
          end
        end
        default: begin
          if (pay_valid && pay_ready) begin
            pay_beat++;
          end
          if (!pay_valid || pay_ready) begin
            pay_valid <= 1'b0;
            if (pay_beat * 128 >= dcs_plan.a) begin
              dcs_state = DCS_IDLE;
            end else if ($urandom_range(0, 2) != 0) begin
              pay_valid <= 1'b1;
              pay_data  <= payload_beat(dcs_plan, pay_beat);
            end
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // EVENT COUNTS
  // ---------------------------------------------------------------------------
  int unsigned count_stat_job = 0;
  int unsigned count_stat_crc = 0;
  int unsigned count_stat_error = 0;
  int unsigned count_stat_retry_ok = 0;
  int unsigned count_written = 0;
  int unsigned count_job_err = 0;
  int unsigned count_write_err = 0;

  int unsigned ring_full_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (((32'(cpl_prod) + 1) % CPL_SIZE) == 32'(cpl_cons)) ring_full_cycles++;
      count_stat_job += 32'(stat_job);
      count_stat_crc += 32'(stat_crc_fail);
      count_stat_error += 32'(stat_error);
      count_stat_retry_ok += 32'(stat_retry_ok);
      count_written += 32'(cpl_written);
      count_job_err += 32'(job_err_event);
      count_write_err += 32'(cpl_write_err_event);
    end
  end

  // ---------------------------------------------------------------------------
  // END OF TEST
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned total;
    cfg_factor = 8'($urandom);
    cfg_shift  = 4'($urandom);
    for (int i = 0; i < TAIL_ENTRIES; i++) begin
      tail_table[i] = $bits(tail_entry_t)'({$urandom, $urandom, $urandom, $urandom});
      tail_history[i].push_back('{0, tail_table[i]});
    end
    total = DEC_JOBS + BLIND_JOBS + ENC_JOBS;
    wait (rst_n);
    while (consumed < total && cycle < WATCHDOG_CYCLES) @(posedge clk);
    if (consumed < total) begin
      fail($sformatf("watchdog: %0d of %0d records after %0d cycles", consumed, total, cycle));
    end
    repeat (50) @(posedge clk);

    for (int ring = 0; ring < REQ_RINGS; ring++) begin
      if (cpl_expect[ring].size() != 0)
        fail($sformatf("ring %0d: %0d records missing", ring, cpl_expect[ring].size()));
      if (32'(req_cons[ring]) != sw_prod[ring])
        fail($sformatf("ring %0d CONS %0d, PROD %0d", ring, req_cons[ring], sw_prod[ring]));
    end
    if (load_expect.size() != 0 || build_expect.size() != 0 || decode_expect.size() != 0 ||
        dcs_expect.size() != 0 || enc_expect.size() != 0) begin
      fail("decoder pipeline left jobs behind");
    end
    if (!jobq_idle || dec_busy)
      fail($sformatf("not idle at the end: jobq %0d dec %0d", jobq_idle, dec_busy));
    if (count_stat_job != total || count_written != total)
      fail($sformatf("STAT_JOBS %0d of %0d", count_stat_job, total));
    if (count_stat_crc != count_crc_fail)
      fail($sformatf("STAT_CRC_FAIL %0d, expected %0d", count_stat_crc, count_crc_fail));
    if (count_stat_error != count_error || count_job_err != count_error) begin
      fail(
          $sformatf(
          "STAT_ERRORS %0d, JOB_ERR %0d, expected %0d", count_stat_error, count_job_err, count_error
          ));
    end
    if (count_stat_retry_ok != count_retry_ok) begin
      fail($sformatf("STAT_RETRY_OK %0d, expected %0d", count_stat_retry_ok, count_retry_ok));
    end
    // Three injected faults and the one of the directed halt
    if (count_write_err != 4 || record_faults != 4 || halts_seen != 4) begin
      fail($sformatf(
           "record write errors %0d, injected %0d, halts %0d, expected 4",
           count_write_err,
           record_faults,
           halts_seen
           ));
    end
    if (half_busy != 0 || ctx_busy != 0 || dm_busy != 0) fail("resources left allocated");
    if (clears_done != CLEAR_KINDS)
      fail($sformatf("%0d of %0d ring clears ran", clears_done, CLEAR_KINDS));

    // The run must have reached the cases it claims to cover
    if (ring_full_cycles == 0) fail("completion ring never full");
    if (ENCODER && ((enc_jobs_seen < 10) || (enc_records_checked < 10) || (enc_done_held == 0))) begin
      fail($sformatf("%0d encode jobs, %0d records after done, %0d held dones", enc_jobs_seen,
                     enc_records_checked, enc_done_held));
    end
    if (loads_past_decisions == 0) fail("no load while every decision-memory slot was held");
    if (split_decisions == 0) fail("no segmented job decided");
    if (split_second_failures == 0) fail("no segmented job with a failed second block");
    if (tail_rewrites == 0) fail("no tail-table rewrite");
    if (retry_jobs) begin
      for (int retries = 0; retries <= 8; retries++) begin
        if (retries_loaded[retries] == 0) fail($sformatf("no job with RETRIES %0d loaded", retries));
      end
      if (retries_rejected == 0) fail("no decode descriptor rejected for RETRIES above 8");
      if (count_retry_ok == 0 || retry_crc_fail == 0 || retry_write_err == 0) begin
        fail($sformatf("records with ATTEMPT above 0: %0d OK, %0d CRC_FAIL, %0d WRITE_ERR",
                       count_retry_ok, retry_crc_fail, retry_write_err));
      end
    end
    if (TAIL && (tail_builds == 0)) fail("no build in tail mode");
    if (TAIL && (tail_builds_stale == 0)) fail("no tail build after its entry was rewritten");
    foreach (window_checked[i]) begin
      if (TAIL && (window_checked[i] == 0)) begin
        fail($sformatf("no tail build with rewrite window %0d", i));
      end
    end
    if (!TAIL && (tail_unsupported == 0)) fail("no tail-mode job completed as unsupported");
    if (stray_acks == 0) fail("no ERR_ACK while the ring was running");
    // Only a build without the encoder or without tail mode has descriptors that are unsupported
    foreach (status_seen[i]) begin
      if ((i <= ST_UNSUPPORTED || i == ST_MISSING_FRAME) && i != ST_TIMEOUT && i != ST_LENGTH_ERR &&
          i != ST_LLR_READ_ERR && !(i == ST_UNSUPPORTED && ENCODER && TAIL) &&
          status_seen[i] == 0) begin
        fail($sformatf("no record with status %0h", i));
      end
    end

    $display("jobq: %0d records, %0d CRC_FAIL, %0d other errors, %0d cycles, ring full %0d cycles",
             consumed, count_crc_fail, count_error, cycle, ring_full_cycles);
    $display("jobq: %0d loads while every decision-memory slot was held", loads_past_decisions);
    $display("jobq: %0d segmented decisions, %0d with a failed second block", split_decisions,
             split_second_failures);
    $display("jobq: %0d tail builds, %0d tail jobs unsupported, %0d tail-table rewrites",
             tail_builds, tail_unsupported, tail_rewrites);
    $display("jobq: %0d tail builds after a rewrite, windows before/at/after the fetch %0d/%0d/%0d",
             tail_builds_stale, window_checked[WINDOW_BEFORE], window_checked[WINDOW_SAME],
             window_checked[WINDOW_AFTER]);
    $display("jobq: %0d encode jobs, %0d encode records after their done", enc_jobs_seen,
             enc_records_checked);
    if (retry_jobs) begin
      $display("jobq: ATTEMPT above 0 in %0d OK, %0d CRC_FAIL and %0d WRITE_ERR records, %0d descriptors rejected for RETRIES",
               count_retry_ok, retry_crc_fail, retry_write_err, retries_rejected);
    end
    $display(
        "jobq: status counts OK %0d CRC %0d DESC %0d LLR %0d WRITE %0d PARAM %0d LEN %0d TIMEOUT %0d UNSUP %0d MISSING %0d",
        status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4],
        status_seen[5], status_seen[6], status_seen[7], status_seen[8], status_seen[9]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
