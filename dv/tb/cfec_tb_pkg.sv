package cfec_tb_pkg;

  // ---------------------------------------------------------------------------
  // REGISTER OFFSETS
  // ---------------------------------------------------------------------------
  localparam int REG_ID = 'h000;
  localparam int REG_CAP = 'h004;
  localparam int REG_CTRL = 'h008;
  localparam int REG_STATUS = 'h00C;
  localparam int REG_LLR_SCALE = 'h010;
  localparam int REG_STREAM_TIMEOUT = 'h014;
  localparam int REG_IRQ_STATUS = 'h020;
  localparam int REG_IRQ_ENABLE = 'h024;
  localparam int REG_COAL_COUNT = 'h028;
  localparam int REG_COAL_TIMER = 'h02C;
  localparam int REG_ERR_ACK = 'h030;
  localparam int REG_ERR_REC0 = 'h040;
  localparam int REG_ERR_SLOT = 'h050;
  localparam int REG_STAT_JOBS = 'h060;
  localparam int REG_STAT_CRC_FAIL = 'h064;
  localparam int REG_STAT_STREAM_DROP = 'h068;
  localparam int REG_STAT_ERRORS = 'h06C;
  localparam int REG_STAT_RETRIES = 'h070;
  localparam int REG_STAT_RETRY_OK = 'h074;
  localparam int REG_RING_BASE = 'h100;  // decode, blind, encode, completion at 0x20 steps
  localparam int REG_RING_STEP = 'h020;
  localparam int RING_BASE_LO = 'h0;
  localparam int RING_BASE_HI = 'h4;
  localparam int RING_SIZE = 'h8;
  localparam int RING_PROD = 'hC;
  localparam int RING_CONS = 'h10;
  localparam int REG_RNTI0 = 'h200;
  localparam int REG_TAIL_T0 = 'h300;
  localparam int REG_TAIL_STRIDE = 32;
  localparam int TAIL_S_WORDS = 4;  // S01 to S67

  localparam int CTRL_DEC_EN = 32'h1;
  localparam int CTRL_BLIND_EN = 32'h2;
  localparam int CTRL_ENC_EN = 32'h4;
  localparam int CTRL_CPL_EN = 32'h8;

  localparam int STATUS_DEC_BUSY = 32'h1;
  localparam int STATUS_ENC_BUSY = 32'h2;
  localparam int STATUS_CPL_HALTED = 32'h4;
  localparam int STATUS_IDLE = 32'h8;

  localparam int CAP_RETRY = 32'h40;

  localparam int IRQ_STATUS_CPL = 32'h1;
  localparam int IRQ_STATUS_CPL_WRITE_ERR = 32'h2;
  localparam int IRQ_STATUS_STREAM_DROP = 32'h4;
  localparam int IRQ_STATUS_JOB_ERR = 32'h8;

  localparam int RING_DECODE = 0;
  localparam int RING_BLIND_SEARCH = 1;
  localparam int RING_ENCODE = 2;
  localparam int RING_COMPLETION = 3;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // STATUS CODES
  // ---------------------------------------------------------------------------
  localparam int STATUS_OK = 'h00;
  localparam int STATUS_CRC_FAIL = 'h01;
  localparam int STATUS_DESC_READ_ERR = 'h02;
  localparam int STATUS_LLR_READ_ERR = 'h03;
  localparam int STATUS_WRITE_ERR = 'h04;
  localparam int STATUS_PARAM_ERR = 'h05;
  localparam int STATUS_LENGTH_ERR = 'h06;
  localparam int STATUS_TIMEOUT = 'h07;
  localparam int STATUS_UNSUPPORTED = 'h08;
  localparam int STATUS_MISSING_FRAME = 'h09;
  localparam int STATUS_TABLE_ERR = 'h0A;
  localparam int STATUS_CAND_ERR = 'h0B;

  function automatic int ring_register(int ring, int field);
    return REG_RING_BASE + ring * REG_RING_STEP + field;
  endfunction

  // ---------------------------------------------------------------------------
  // COVER OBSERVATIONS
  // ---------------------------------------------------------------------------
  localparam int MODE_PUNCTURE = 0;
  localparam int MODE_SHORTEN = 1;
  localparam int MODE_REPEAT = 2;

  // A completion record or blind result entry as software read it back, with
  // what the case file says of its stimulus
  typedef struct packed {
    logic        entry;         // blind result entry, else completion record
    logic [1:0]  ring;
    logic [7:0]  status;
    logic        link;
    logic        stream;
    logic [10:0] a;
    logic [13:0] e;
    logic [7:0]  count;         // candidates in word 1 of a blind descriptor
    logic [7:0]  first_status;  // STATUS of result entry 0, 0xFF if not written
    logic        held;          // waited while the completion ring was full
    logic        later_lap;     // written after the completion ring wrapped
    logic        rnti_hit;
    logic [15:0] rnti;
    logic        sent_known;
    logic [15:0] sent_rnti;
    logic [1:0]  block_fail;    // code blocks in which no path passed
    logic        code_known;
    logic [3:0]  log2n;
    logic [1:0]  mode;
  } cover_seen_t;

  // ---------------------------------------------------------------------------
  // JOB RECORD
  // ---------------------------------------------------------------------------
  // One request descriptor as read from a case file, with its layout in memory
  // and what the bench saw of it. A blind descriptor keeps its candidates in
  // candidates[], itself first, so its expect fields are those of entry 0 and
  // its own result sits in the blind fields.
  class cfec_tb_job;
    int                ring;
    int                tag;
    int                src_stream;
    int                link;
    int                a;
    int                e;
    int                rnti_mask;
    int                tail_en;
    int                tail_idx;
    int                scale_ovr;
    int                factor;
    int                shift;
    int                stream_tag;
    int                retries;          // RETRIES of word 1, reserved outside decode jobs
    byte unsigned      llr[$];
    string             fault_kind[$];
    int                fault_arg[$];

    int                expect_status;
    int                expect_rnti_hit;
    int                expect_rnti_idx;
    int                expect_rnti;
    int                expect_path;
    int                expect_metric;
    bit                expect_has_payload;
    byte unsigned      expect_payload[$];
    bit                has_expect;
    bit                has_blind_expect;  // descriptor result of a blind search
    int                expect_blind_status;
    int                expect_cand_pass;
    bit                has_record_expect;  // ATTEMPT, CYCLES and retry decodes from the model
    int                expect_attempt;
    int                expect_cycles;
    int                expect_retries_run;

    cfec_tb_job        candidates[$];
    int                source_tag;       // encode job whose codeword this decode job carries
    int                sent_rnti = -1;   // RNTI of the codeword its LLRs were made from
    int                code_n = -1;      // mother code length of an encode job
    int                code_mode = -1;
    int                block_fail = -1;  // per code block, 1 where no path passed
    cfec_tb_job        source;
    cfec_tb_job        alternate;        // a second outcome the specification allows
    bit                took_alternate;

    int                number;           // position in the case file
    int                position;         // position in its ring
    int                batch = -1;       // posted together, after the records of the batch before
    int                batch_reference = -1;  // batch of the same jobs that the test compares with
    bit                batch_hold;       // posted with CPL_EN clear
    int                slot;
    longint unsigned   desc_addr;
    longint unsigned   in_addr;
    longint unsigned   out_addr;
    longint unsigned   table_addr;
    int                out_bytes;

    bit                posted;
    bit                queued;           // posted while another job was outstanding
    bit                done;
    bit                optional;         // may end without a record
    bit                dropped;          // optional, and a later job of its ring completed first
    longint            doorbell_cycle;
    int                descriptor_bytes_read;
    longint            last_llr_cycle;
    longint            record_cycle;
    longint            record_request = -1;  // AW handshake of its record write
    int                cycles;
    int                slot_record;      // completion ring slot of its record

    function bit has_fault(string kind);
      foreach (fault_kind[i]) if (fault_kind[i] == kind) return 1;
      return 0;
    endfunction

    function int fault_value(string kind);
      foreach (fault_kind[i]) if (fault_kind[i] == kind) return fault_arg[i];
      return -1;
    endfunction

    function bit expects(int status, int path, int metric);
      return status == expect_status && path == expect_path && metric == expect_metric;
    endfunction

    function void take_alternate();
      expect_status = alternate.expect_status;
      expect_rnti_hit = alternate.expect_rnti_hit;
      expect_rnti_idx = alternate.expect_rnti_idx;
      expect_rnti = alternate.expect_rnti;
      expect_path = alternate.expect_path;
      expect_metric = alternate.expect_metric;
      expect_has_payload = alternate.expect_has_payload;
      expect_payload = alternate.expect_payload;
      took_alternate = 1;
    endfunction
  endclass

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic string status_name(int status);
    case (status)
      STATUS_OK: return "OK";
      STATUS_CRC_FAIL: return "CRC_FAIL";
      STATUS_DESC_READ_ERR: return "DESC_READ_ERR";
      STATUS_LLR_READ_ERR: return "LLR_READ_ERR";
      STATUS_WRITE_ERR: return "WRITE_ERR";
      STATUS_PARAM_ERR: return "PARAM_ERR";
      STATUS_LENGTH_ERR: return "LENGTH_ERR";
      STATUS_TIMEOUT: return "TIMEOUT";
      STATUS_UNSUPPORTED: return "UNSUPPORTED";
      STATUS_MISSING_FRAME: return "MISSING_FRAME";
      STATUS_TABLE_ERR: return "TABLE_ERR";
      STATUS_CAND_ERR: return "CAND_ERR";
      default: return "UNKNOWN";
    endcase
  endfunction

endpackage
