// AXI4-Lite register file of the block.
module cfec_regs
  import cfec_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // AXI4-Lite slave
    input  logic                        i_axil_awvalid,
    output logic                        o_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits [1:0] of both addresses are ignored.
    input  logic      [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                        i_axil_wvalid,
    output logic                        o_axil_wready,
    input  logic      [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic      [            3:0] i_axil_wstrb,
    output logic                        o_axil_bvalid,
    input  logic                        i_axil_bready,
    output logic      [            1:0] o_axil_bresp,
    input  logic                        i_axil_arvalid,
    output logic                        o_axil_arready,
    input  logic      [AXIL_ADDR_W-1:0] i_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_axil_rvalid,
    input  logic                        i_axil_rready,
    output logic      [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic      [            1:0] o_axil_rresp,
    // Block state
    output regs_cfg_t                   o_cfg,
    input  regs_hw_t                    i_hw,
    input  logic      [           31:0] i_cap,
    // Interrupt unit
    output logic      [   IRQ_BITS-1:0] o_irq_clear,
    output logic      [   IRQ_BITS-1:0] o_irq_en,
    output logic      [            7:0] o_coal_count,
    output logic      [           15:0] o_coal_timer,
    input  logic      [   IRQ_BITS-1:0] i_irq_status
);

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'hCFEC_0101;

  // Writable bits
  localparam logic [31:0] FIELDS_NIBBLE = 32'h0000_000F;  // CTRL, IRQ_*, SIZE
  localparam logic [31:0] FIELDS_BYTE = 32'h0000_00FF;  // COAL_COUNT, BASE_HI
  localparam logic [31:0] FIELDS_HALF = 32'h0000_FFFF;  // COAL_TIMER
  localparam logic [31:0] FIELDS_WORD = 32'hFFFF_FFFF;  // STREAM_TIMEOUT
  localparam logic [31:0] FIELDS_SCALE = 32'h0000_0FFF;
  localparam logic [31:0] FIELDS_BASE_LO = 32'hFFFF_FFF0;
  localparam logic [31:0] FIELDS_INDEX = 32'h0000_0FFF;
  localparam logic [31:0] FIELDS_RNTI = 32'h0001_FFFF;
  localparam logic [31:0] FIELDS_TAIL_T = 32'h0000_F7FF;
  localparam logic [31:0] FIELDS_TAIL_S = 32'h83FF_83FF;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int unsigned BASE_W = AXI_ADDR_W - 4;  // base address bits [39:4]
  localparam int unsigned T_W = IDX_W + 1;
  localparam int unsigned TAIL_PAIRS = TAIL_S_MAX / 2;
  localparam int unsigned PAIR_W = $clog2(TAIL_PAIRS);
  localparam int unsigned S_SLOT_W = $clog2(TAIL_S_MAX);
  localparam logic [3:0] LOG2_LIMIT = 4'(RING_LOG2_MAX);

  // ---------------------------------------------------------------------------
  // ADDRESS DECODE
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CAP,
    REG_CTRL,
    REG_STATUS,
    REG_LLR_SCALE,
    REG_STREAM_TIMEOUT,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_COAL_COUNT,
    REG_COAL_TIMER,
    REG_ERR_ACK,
    REG_ERR_REC,
    REG_ERR_SLOT,
    REG_STAT_JOBS,
    REG_STAT_CRC_FAIL,
    REG_STAT_STREAM_DROP,
    REG_STAT_ERRORS,
    REG_STAT_RETRIES,
    REG_STAT_RETRY_OK,
    REG_BASE_LO,
    REG_BASE_HI,
    REG_SIZE,
    REG_PROD,
    REG_CONS,
    REG_RNTI,
    REG_TAIL_T,
    REG_TAIL_S
  } reg_e;

  typedef struct packed {
    reg_e              kind;
    logic [3:0]        index;  // ring, record word, RNTI or tail entry
    logic [PAIR_W-1:0] pair;   // S pair of a tail entry
  } target_t;

  function automatic target_t decode(input logic [WORD_ADDR_W-1:0] word);
    target_t target;
    logic [AXIL_ADDR_W-1:0] addr;
    addr = {word, 2'b00};
    target.kind = REG_NONE;
    target.index = '0;
    target.pair = '0;

    case (addr[11:8])
      4'h0: begin
        case (addr[7:0])
          8'h00:   target.kind = REG_ID;
          8'h04:   target.kind = REG_CAP;
          8'h08:   target.kind = REG_CTRL;
          8'h0C:   target.kind = REG_STATUS;
          8'h10:   target.kind = REG_LLR_SCALE;
          8'h14:   target.kind = REG_STREAM_TIMEOUT;
          8'h20:   target.kind = REG_IRQ_STATUS;
          8'h24:   target.kind = REG_IRQ_ENABLE;
          8'h28:   target.kind = REG_COAL_COUNT;
          8'h2C:   target.kind = REG_COAL_TIMER;
          8'h30:   target.kind = REG_ERR_ACK;
          8'h40, 8'h44, 8'h48, 8'h4C: begin
            target.kind  = REG_ERR_REC;
            target.index = {2'b00, addr[3:2]};
          end
          8'h50:   target.kind = REG_ERR_SLOT;
          8'h60:   target.kind = REG_STAT_JOBS;
          8'h64:   target.kind = REG_STAT_CRC_FAIL;
          8'h68:   target.kind = REG_STAT_STREAM_DROP;
          8'h6C:   target.kind = REG_STAT_ERRORS;
          8'h70:   target.kind = REG_STAT_RETRIES;
          8'h74:   target.kind = REG_STAT_RETRY_OK;
          default: target.kind = REG_NONE;
        endcase
      end
      4'h1: begin
        target.index = {2'b00, addr[6:5]};
        if (!addr[7]) begin
          case (addr[4:2])
            3'd0: target.kind = REG_BASE_LO;
            3'd1: target.kind = REG_BASE_HI;
            3'd2: target.kind = REG_SIZE;
            3'd3: target.kind = REG_PROD;
            3'd4: target.kind = REG_CONS;
            default: target.kind = REG_NONE;
          endcase
        end
      end
      4'h2: begin
        target.index = {1'b0, addr[4:2]};
        if (addr[7:5] == 3'd0) begin
          target.kind = REG_RNTI;
        end
      end
      // Tail entries of 32 bytes from 0x300, so entry 8 starts the 0x400 page
      4'h3, 4'h4: begin
        target.index = {!addr[8], addr[7:5]};
        target.pair  = PAIR_W'(addr[4:2] - 3'd1);
        case (addr[4:2])
          3'd0: target.kind = REG_TAIL_T;
          3'd1, 3'd2, 3'd3, 3'd4: target.kind = REG_TAIL_S;
          default: target.kind = REG_NONE;
        endcase
      end
      default: target.kind = REG_NONE;
    endcase
    return target;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strb, input logic [31:0] field_mask);
    logic [31:0] mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & field_mask;
    return (old_value & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // RESET RELEASE
  // ---------------------------------------------------------------------------
  // No access is taken in the first cycle after reset. The reset input also
  // gates the handshake outputs, because the flops clear only at the first
  // edge of a reset.
  logic run_r;
  logic live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign live = run_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // WRITE CHANNELS
  // ---------------------------------------------------------------------------
  logic                      aw_held_r;
  logic    [WORD_ADDR_W-1:0] aw_word_r;
  logic                      w_held_r;
  logic    [           31:0] w_data_r;
  logic    [            3:0] w_strb_r;
  logic                      b_valid_r;
  logic    [            1:0] b_resp_r;
  logic                      commit;
  target_t                   write_target;

  assign o_axil_awready = live && !aw_held_r && !b_valid_r;
  assign o_axil_wready = live && !w_held_r && !b_valid_r;
  assign commit = aw_held_r && w_held_r;
  assign write_target = decode(aw_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      b_valid_r <= 1'b0;
      b_resp_r  <= RESP_OKAY;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_held_r <= 1'b1;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_held_r <= 1'b1;
      end

      if (commit) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        b_valid_r <= 1'b1;
        b_resp_r  <= (write_target.kind == REG_NONE) ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axil_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && o_axil_awready) begin
      aw_word_r <= i_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (i_axil_wvalid && o_axil_wready) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  assign o_axil_bvalid = b_valid_r && i_rst_n;
  assign o_axil_bresp  = b_resp_r;

  // ---------------------------------------------------------------------------
  // SOFTWARE REGISTERS
  // ---------------------------------------------------------------------------
  logic [             3:0] ctrl_r;
  logic [     SCALE_W-1:0] scale_factor_r;
  logic [     SHIFT_W-1:0] scale_shift_r;
  logic [            31:0] stream_timeout_r;
  logic [    IRQ_BITS-1:0] irq_en_r;
  logic [             7:0] coal_count_r;
  logic [            15:0] coal_timer_r;
  logic [      BASE_W-1:0] base_r           [       RINGS];
  logic [             3:0] log2_r           [       RINGS];
  logic [  RING_IDX_W-1:0] req_prod_r       [   REQ_RINGS];
  logic [  RING_IDX_W-1:0] cpl_cons_r;
  logic [            15:0] rnti_r           [RNTI_ENTRIES];
  logic [RNTI_ENTRIES-1:0] rnti_en_r;
  logic [         T_W-1:0] tail_t_r         [TAIL_ENTRIES];
  logic [TAIL_FORKS_W-1:0] tail_forks_r     [TAIL_ENTRIES];
  logic [       IDX_W-1:0] tail_s_r         [TAIL_ENTRIES] [TAIL_S_MAX];
  logic [  TAIL_S_MAX-1:0] tail_s_valid_r   [TAIL_ENTRIES];
  logic [       RINGS-1:0] ring_clear_r;
  logic                    err_ack_r;
  logic [    IRQ_BITS-1:0] irq_clear_r;

  // Ring setup write to a disabled ring
  logic                    ring_setup_write;
  logic [             1:0] ring;
  logic [             3:0] size_written;

  assign ring = write_target.index[1:0];
  assign ring_setup_write = commit && (w_strb_r != '0) && !ctrl_r[ring] &&
      ((write_target.kind == REG_BASE_LO) || (write_target.kind == REG_BASE_HI) ||
       (write_target.kind == REG_SIZE));
  assign size_written = 4'(merge({28'h0, log2_r[ring]}, w_data_r, w_strb_r, FIELDS_NIBBLE));

  // Tail T and FORKS, and an S pair of two indices with their valid bits
  logic [S_SLOT_W-1:0] pair_low;
  logic [S_SLOT_W-1:0] pair_high;
  logic [        31:0] pair_old;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of both words are never stored.
  logic [        31:0] pair_written;
  logic [        31:0] t_written;
  /* verilator lint_on UNUSEDSIGNAL */

  assign t_written = merge(
      {
        16'h0, tail_forks_r[write_target.index], 1'b0, tail_t_r[write_target.index]
      },
      w_data_r,
      w_strb_r,
      FIELDS_TAIL_T
  );
  assign pair_low = {write_target.pair, 1'b0};
  assign pair_high = {write_target.pair, 1'b1};
  assign pair_old = {
    tail_s_valid_r[write_target.index][pair_high],
    5'h0,
    tail_s_r[write_target.index][pair_high],
    tail_s_valid_r[write_target.index][pair_low],
    5'h0,
    tail_s_r[write_target.index][pair_low]
  };
  assign pair_written = merge(pair_old, w_data_r, w_strb_r, FIELDS_TAIL_S);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      scale_factor_r <= SCALE_W'(1);
      scale_shift_r <= '0;
      stream_timeout_r <= '0;
      irq_en_r <= '0;
      coal_count_r <= 8'd1;
      coal_timer_r <= '0;
      for (int r = 0; r < RINGS; r++) begin
        base_r[r] <= '0;
        log2_r[r] <= '0;
      end
      for (int r = 0; r < REQ_RINGS; r++) begin
        req_prod_r[r] <= '0;
      end
      cpl_cons_r <= '0;
      for (int entry = 0; entry < RNTI_ENTRIES; entry++) begin
        rnti_r[entry] <= '0;
      end
      rnti_en_r <= '0;
      for (int entry = 0; entry < TAIL_ENTRIES; entry++) begin
        tail_t_r[entry] <= '0;
        tail_forks_r[entry] <= '0;
        tail_s_valid_r[entry] <= '0;
        for (int slot = 0; slot < TAIL_S_MAX; slot++) begin
          tail_s_r[entry][slot] <= '0;
        end
      end
      ring_clear_r <= '0;
      err_ack_r <= 1'b0;
      irq_clear_r <= '0;
    end else begin
      ring_clear_r <= '0;
      err_ack_r <= 1'b0;
      irq_clear_r <= '0;

      if (commit) begin
        case (write_target.kind)
          REG_CTRL: begin
            ctrl_r <= 4'(merge({28'h0, ctrl_r}, w_data_r, w_strb_r, FIELDS_NIBBLE));
          end
          REG_LLR_SCALE: begin
            {scale_shift_r, scale_factor_r} <= 12
                '(merge({20'h0, scale_shift_r, scale_factor_r}, w_data_r, w_strb_r, FIELDS_SCALE));
          end
          REG_STREAM_TIMEOUT: begin
            stream_timeout_r <= merge(stream_timeout_r, w_data_r, w_strb_r, FIELDS_WORD);
          end
          REG_IRQ_STATUS: begin
            irq_clear_r <= IRQ_BITS'(merge(32'h0, w_data_r, w_strb_r, FIELDS_NIBBLE));
          end
          REG_IRQ_ENABLE: begin
            irq_en_r <= IRQ_BITS'(merge({28'h0, irq_en_r}, w_data_r, w_strb_r, FIELDS_NIBBLE));
          end
          REG_COAL_COUNT: begin
            coal_count_r <= 8'(merge({24'h0, coal_count_r}, w_data_r, w_strb_r, FIELDS_BYTE));
          end
          REG_COAL_TIMER: begin
            coal_timer_r <= 16'(merge({16'h0, coal_timer_r}, w_data_r, w_strb_r, FIELDS_HALF));
          end
          REG_ERR_ACK: begin
            err_ack_r <= w_strb_r[0] && w_data_r[0];
          end
          REG_BASE_LO: begin
            if (!ctrl_r[ring]) begin
              base_r[ring][27:0] <=
                  28'(merge({base_r[ring][27:0], 4'h0}, w_data_r, w_strb_r, FIELDS_BASE_LO) >> 4);
            end
          end
          REG_BASE_HI: begin
            if (!ctrl_r[ring]) begin
              base_r[ring][BASE_W-1:28] <=
                  8'(merge({24'h0, base_r[ring][BASE_W-1:28]}, w_data_r, w_strb_r, FIELDS_BYTE));
            end
          end
          REG_SIZE: begin
            if (!ctrl_r[ring]) begin
              log2_r[ring] <= (size_written > LOG2_LIMIT) ? LOG2_LIMIT : size_written;
            end
          end
          REG_PROD: begin
            for (int r = 0; r < REQ_RINGS; r++) begin
              if (ring == 2'(r)) begin
                req_prod_r[r] <=
                    RING_IDX_W'(merge({20'h0, req_prod_r[r]}, w_data_r, w_strb_r, FIELDS_INDEX));
              end
            end
          end
          REG_CONS: begin
            if (ring == 2'(RING_CPL)) begin
              cpl_cons_r <=
                  RING_IDX_W'(merge({20'h0, cpl_cons_r}, w_data_r, w_strb_r, FIELDS_INDEX));
            end
          end
          REG_RNTI: begin
            {rnti_en_r[write_target.index[2:0]], rnti_r[write_target.index[2:0]]} <= 17'(merge(
                {
                  15'h0, rnti_en_r[write_target.index[2:0]], rnti_r[write_target.index[2:0]]
                },
                w_data_r,
                w_strb_r,
                FIELDS_RNTI
            ));
          end
          REG_TAIL_T: begin
            tail_t_r[write_target.index] <= t_written[T_W-1:0];
            tail_forks_r[write_target.index] <= t_written[15:12];
          end
          REG_TAIL_S: begin
            tail_s_r[write_target.index][pair_low] <= pair_written[9:0];
            tail_s_valid_r[write_target.index][pair_low] <= pair_written[15];
            tail_s_r[write_target.index][pair_high] <= pair_written[25:16];
            tail_s_valid_r[write_target.index][pair_high] <= pair_written[31];
          end
          default: ;
        endcase
      end

      // Setup of a disabled ring restarts both of its indices
      if (ring_setup_write) begin
        ring_clear_r[ring] <= 1'b1;
        if (ring == 2'(RING_CPL)) begin
          cpl_cons_r <= '0;
        end
        for (int r = 0; r < REQ_RINGS; r++) begin
          if (ring == 2'(r)) begin
            req_prod_r[r] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STATISTICS
  // ---------------------------------------------------------------------------
  logic [31:0] stat_jobs_r;
  logic [31:0] stat_crc_fail_r;
  logic [31:0] stat_stream_drop_r;
  logic [31:0] stat_errors_r;
  logic [31:0] stat_retries_r;
  logic [31:0] stat_retry_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_jobs_r <= '0;
      stat_crc_fail_r <= '0;
      stat_stream_drop_r <= '0;
      stat_errors_r <= '0;
      stat_retries_r <= '0;
      stat_retry_ok_r <= '0;
    end else begin
      stat_jobs_r <= stat_jobs_r + 32'(i_hw.stat_job);
      stat_crc_fail_r <= stat_crc_fail_r + 32'(i_hw.stat_crc_fail);
      stat_stream_drop_r <= stat_stream_drop_r + 32'(i_hw.stat_stream_drop);
      stat_errors_r <= stat_errors_r + 32'(i_hw.stat_error);
      stat_retries_r <= stat_retries_r + 32'(i_hw.stat_retry);
      stat_retry_ok_r <= stat_retry_ok_r + 32'(i_hw.stat_retry_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // READ CHANNELS
  // ---------------------------------------------------------------------------
  logic                      ar_held_r;
  logic    [WORD_ADDR_W-1:0] ar_word_r;
  logic                      r_valid_r;
  logic    [           31:0] r_data_r;
  logic    [            1:0] r_resp_r;
  target_t                   read_target;
  logic    [           31:0] read_value;
  logic    [            1:0] read_ring;
  logic    [            3:0] read_entry;

  assign o_axil_arready = live && !ar_held_r && !r_valid_r;
  assign read_target = decode(ar_word_r);
  assign read_ring = read_target.index[1:0];
  assign read_entry = read_target.index;

  always_comb begin
    read_value = '0;
    case (read_target.kind)
      REG_ID: read_value = ID_VALUE;
      REG_CAP: read_value = i_cap;
      REG_CTRL: read_value = {28'h0, ctrl_r};
      REG_STATUS: read_value = {28'h0, i_hw.idle, i_hw.cpl_halted, i_hw.enc_busy, i_hw.dec_busy};
      REG_LLR_SCALE: read_value = {20'h0, scale_shift_r, scale_factor_r};
      REG_STREAM_TIMEOUT: read_value = stream_timeout_r;
      REG_IRQ_STATUS: read_value = 32'(i_irq_status);
      REG_IRQ_ENABLE: read_value = 32'(irq_en_r);
      REG_COAL_COUNT: read_value = {24'h0, coal_count_r};
      REG_COAL_TIMER: read_value = {16'h0, coal_timer_r};
      REG_ERR_REC: read_value = i_hw.err_rec[32*read_entry[1:0]+:32];
      REG_ERR_SLOT: read_value = 32'(i_hw.err_slot);
      REG_STAT_JOBS: read_value = stat_jobs_r;
      REG_STAT_CRC_FAIL: read_value = stat_crc_fail_r;
      REG_STAT_STREAM_DROP: read_value = stat_stream_drop_r;
      REG_STAT_ERRORS: read_value = stat_errors_r;
      REG_STAT_RETRIES: read_value = stat_retries_r;
      REG_STAT_RETRY_OK: read_value = stat_retry_ok_r;
      REG_BASE_LO: read_value = {base_r[read_ring][27:0], 4'h0};
      REG_BASE_HI: read_value = {24'h0, base_r[read_ring][BASE_W-1:28]};
      REG_SIZE: read_value = {28'h0, log2_r[read_ring]};
      REG_PROD: begin
        read_value = 32'(i_hw.cpl_prod);
        for (int r = 0; r < REQ_RINGS; r++) begin
          if (read_ring == 2'(r)) begin
            read_value = 32'(req_prod_r[r]);
          end
        end
      end
      REG_CONS: begin
        read_value = 32'(cpl_cons_r);
        for (int r = 0; r < REQ_RINGS; r++) begin
          if (read_ring == 2'(r)) begin
            read_value = 32'(i_hw.req_cons[r]);
          end
        end
      end
      REG_RNTI: read_value = {15'h0, rnti_en_r[read_entry[2:0]], rnti_r[read_entry[2:0]]};
      REG_TAIL_T: read_value = {16'h0, tail_forks_r[read_entry], 1'b0, tail_t_r[read_entry]};
      REG_TAIL_S: begin
        read_value = {
          tail_s_valid_r[read_entry][{read_target.pair, 1'b1}],
          5'h0,
          tail_s_r[read_entry][{read_target.pair, 1'b1}],
          tail_s_valid_r[read_entry][{read_target.pair, 1'b0}],
          5'h0,
          tail_s_r[read_entry][{read_target.pair, 1'b0}]
        };
      end
      default: read_value = '0;
    endcase
  end

  // The read samples the registers before any write committed in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      r_valid_r <= 1'b0;
      r_resp_r  <= RESP_OKAY;
      r_data_r  <= '0;
    end else begin
      if (i_axil_arvalid && o_axil_arready) begin
        ar_held_r <= 1'b1;
      end

      if (ar_held_r) begin
        ar_held_r <= 1'b0;
        r_valid_r <= 1'b1;
        r_data_r  <= read_value;
        r_resp_r  <= (read_target.kind == REG_NONE) ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axil_rready) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_arvalid && o_axil_arready) begin
      ar_word_r <= i_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  assign o_axil_rvalid = r_valid_r && i_rst_n;
  assign o_axil_rdata  = r_data_r;
  assign o_axil_rresp  = r_resp_r;

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  tail_entry_t tail_out[TAIL_ENTRIES];

  for (genvar entry = 0; entry < TAIL_ENTRIES; entry++) begin : g_tail_out
    assign tail_out[entry].t = tail_t_r[entry];
    assign tail_out[entry].forks = tail_forks_r[entry];
    assign tail_out[entry].s_valid = tail_s_valid_r[entry];
    for (genvar slot = 0; slot < TAIL_S_MAX; slot++) begin : g_slot
      assign tail_out[entry].s[slot] = tail_s_r[entry][slot];
    end
  end

  always_comb begin
    o_cfg = '0;
    for (int r = 0; r < RINGS; r++) begin
      o_cfg.ring_en[r]   = ctrl_r[r];
      o_cfg.ring_base[r] = {base_r[r], 4'h0};
      o_cfg.ring_log2[r] = log2_r[r];
    end
    o_cfg.ring_clear = ring_clear_r;
    for (int r = 0; r < REQ_RINGS; r++) begin
      o_cfg.req_prod[r] = req_prod_r[r];
    end
    o_cfg.cpl_cons = cpl_cons_r;
    o_cfg.scale_factor = scale_factor_r;
    o_cfg.scale_shift = scale_shift_r;
    o_cfg.stream_timeout = stream_timeout_r;
    for (int entry = 0; entry < RNTI_ENTRIES; entry++) begin
      o_cfg.rnti[entry] = rnti_r[entry];
    end
    o_cfg.rnti_en = rnti_en_r;
    for (int entry = 0; entry < TAIL_ENTRIES; entry++) begin
      o_cfg.tail[entry] = tail_out[entry];
    end
    o_cfg.err_ack = err_ack_r;
  end

  assign o_irq_clear = irq_clear_r;
  assign o_irq_en = irq_en_r;
  assign o_coal_count = coal_count_r;
  assign o_coal_timer = coal_timer_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_axil_bvalid |-> !o_axil_awready && !o_axil_wready);

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_axil_rvalid |-> !o_axil_arready);

  a_quiet_after_reset :
  assert property (@(posedge i_clk) !live |->
      !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid);

  a_size_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      log2_r[0] <= LOG2_LIMIT && log2_r[1] <= LOG2_LIMIT && log2_r[2] <= LOG2_LIMIT &&
      log2_r[3] <= LOG2_LIMIT);

`endif

`ifndef SYNTHESIS
  for (genvar r = 0; r < RINGS; r++) begin : g_ring_checks
    logic              enabled_before_r;
    logic [       3:0] log2_before_r;
    logic [BASE_W-1:0] base_before_r;
    logic [       3:0] log2_view;
    logic [BASE_W-1:0] base_view;

    assign log2_view = log2_r[r];
    assign base_view = base_r[r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enabled_before_r <= 1'b0;
      end else begin
        enabled_before_r <= ctrl_r[r];
      end
      log2_before_r <= log2_view;
      base_before_r <= base_view;
    end

    a_setup_ignored_when_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        enabled_before_r |-> (log2_view == log2_before_r) && (base_view == base_before_r));
  end
`endif

endmodule
