// Unit testbench of the register file and the interrupt unit.

module tb;
  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  logic [31:0] rng_state;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                        axil_awvalid;
  logic                        axil_awready;
  logic      [AXIL_ADDR_W-1:0] axil_awaddr;
  logic                        axil_wvalid;
  logic                        axil_wready;
  logic      [           31:0] axil_wdata;
  logic      [            3:0] axil_wstrb;
  logic                        axil_bvalid;
  logic                        axil_bready;
  logic      [            1:0] axil_bresp;
  logic                        axil_arvalid;
  logic                        axil_arready;
  logic      [AXIL_ADDR_W-1:0] axil_araddr;
  logic                        axil_rvalid;
  logic                        axil_rready;
  logic      [           31:0] axil_rdata;
  logic      [            1:0] axil_rresp;

  regs_cfg_t                   cfg;
  regs_hw_t                    hw;
  logic      [           31:0] cap;
  logic      [   IRQ_BITS-1:0] irq_clear;
  logic      [   IRQ_BITS-1:0] irq_en;
  logic      [            7:0] coal_count;
  logic      [           15:0] coal_timer;
  logic      [   IRQ_BITS-1:0] irq_status;
  logic                        irq_cpl;
  logic                        irq_err;
  logic                        cpl_written_base;
  logic      [   IRQ_BITS-1:0] err_event_base;
  logic      [   IRQ_BITS-1:0] collide_mask;
  logic                        cpl_written;
  logic      [   IRQ_BITS-1:0] err_event;

  // An event can be placed exactly in the cycle of a clear
  assign err_event   = err_event_base | (collide_mask & irq_clear & 4'b1110);
  assign cpl_written = cpl_written_base | (collide_mask[IRQ_CPL] & irq_clear[IRQ_CPL]);

  cfec_regs dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_cfg         (cfg),
      .i_hw          (hw),
      .i_cap         (cap),
      .o_irq_clear   (irq_clear),
      .o_irq_en      (irq_en),
      .o_coal_count  (coal_count),
      .o_coal_timer  (coal_timer),
      .i_irq_status  (irq_status)
  );

  cfec_irq irq (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cpl_written(cpl_written),
      .i_err_event  (err_event),
      .i_irq_clear  (irq_clear),
      .i_irq_en     (irq_en),
      .i_coal_count (coal_count),
      .i_coal_timer (coal_timer),
      .o_irq_status (irq_status),
      .o_irq_cpl    (irq_cpl),
      .o_irq_err    (irq_err)
  );

  // Second interrupt unit, driven directly for cycle-exact checks
  logic                solo_cpl;
  logic [IRQ_BITS-1:0] solo_event;
  logic [IRQ_BITS-1:0] solo_clear;
  logic [IRQ_BITS-1:0] solo_en;
  logic [         7:0] solo_count;
  logic [        15:0] solo_timer;
  logic [IRQ_BITS-1:0] solo_status;
  logic                solo_irq_cpl;
  logic                solo_irq_err;
  bit                  solo_run;

  cfec_irq solo (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cpl_written(solo_cpl),
      .i_err_event  (solo_event),
      .i_irq_clear  (solo_clear),
      .i_irq_en     (solo_en),
      .i_coal_count (solo_count),
      .i_coal_timer (solo_timer),
      .o_irq_status (solo_status),
      .o_irq_cpl    (solo_irq_cpl),
      .o_irq_err    (solo_irq_err)
  );

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  task automatic expect_equal(string what, logic [31:0] seen, logic [31:0] wanted);
    checks++;
    if (seen !== wanted) fail($sformatf("%s: %h, expected %h", what, seen, wanted));
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER MODEL
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'hCFEC_0101;

  logic [31:0] m_ctrl;
  logic [31:0] m_llr_scale;
  logic [31:0] m_stream_timeout;
  logic [31:0] m_irq_enable;
  logic [31:0] m_coal_count;
  logic [31:0] m_coal_timer;
  logic [31:0] m_base_lo                                                  [ 4];
  logic [31:0] m_base_hi                                                  [ 4];
  logic [31:0] m_size                                                     [ 4];
  logic [31:0] m_req_prod                                                 [ 3];
  logic [31:0] m_cpl_cons;
  logic [31:0] m_rnti                                                     [ 8];
  logic [31:0] m_tail                                                     [16] [5];
  logic [31:0] m_stat                                                     [ 6];
  int          m_ring_clears                                              [ 4];
  int          m_err_acks;
  logic [ 3:0] m_irq_status;  // integrated unit, settled between accesses

  int          seen_ring_clears                                           [ 4];
  int          seen_err_acks;
  bit          retry_stats;  // +retries: retry counters pulsed and read

  function automatic bit is_mapped(logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    case (a)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h02C,
      12'h030, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h060, 12'h064, 12'h068, 12'h06C,
      12'h070, 12'h074:
      return 1'b1;
      default: ;
    endcase
    if (a >= 12'h100 && a < 12'h180) return (a[4:0] <= 5'h10);
    if (a >= 12'h200 && a < 12'h220) return 1'b1;
    if (a >= 12'h300 && a < 12'h500) return (a[4:2] <= 3'd4);
    return 1'b0;
  endfunction

  // Without +retries the stimulus takes STAT_RETRIES and STAT_RETRY_OK for unmapped words, as it
  // did before they existed, so that it draws the same addresses and data. Their responses are
  // still checked against the real map.
  function automatic bit stimulus_mapped(logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    if (!retry_stats && (a == 12'h070 || a == 12'h074)) return 1'b0;
    return is_mapped(addr);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merged(logic [31:0] old_value, logic [31:0] data,
                                         logic [3:0] strb, logic [31:0] fields);
    logic [31:0] mask;
    mask = strobe_mask(strb) & fields;
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [11:0] a;
    int ring;
    a = {addr[11:2], 2'b00};
    ring = int'(a[6:5]);
    case (a)
      12'h000: return ID_VALUE;
      12'h004: return cap;
      12'h008: return m_ctrl;
      12'h00C: return {28'h0, hw.idle, hw.cpl_halted, hw.enc_busy, hw.dec_busy};
      12'h010: return m_llr_scale;
      12'h014: return m_stream_timeout;
      12'h020: return {28'h0, m_irq_status};
      12'h024: return m_irq_enable;
      12'h028: return m_coal_count;
      12'h02C: return m_coal_timer;
      12'h030: return 32'h0;
      12'h040: return hw.err_rec[31:0];
      12'h044: return hw.err_rec[63:32];
      12'h048: return hw.err_rec[95:64];
      12'h04C: return hw.err_rec[127:96];
      12'h050: return {20'h0, hw.err_slot};
      12'h060: return m_stat[0];
      12'h064: return m_stat[1];
      12'h068: return m_stat[2];
      12'h06C: return m_stat[3];
      12'h070: return m_stat[4];
      12'h074: return m_stat[5];
      default: ;
    endcase
    if (a >= 12'h100 && a < 12'h180) begin
      case (a[4:0])
        5'h00:   return m_base_lo[ring];
        5'h04:   return m_base_hi[ring];
        5'h08:   return m_size[ring];
        5'h0C:   return (ring == 3) ? {20'h0, hw.cpl_prod} : m_req_prod[ring];
        5'h10:   return (ring == 3) ? m_cpl_cons : {20'h0, hw.req_cons[ring]};
        default: return 32'h0;
      endcase
    end
    if (a >= 12'h200 && a < 12'h220) return m_rnti[a[4:2]];
    if (a >= 12'h300 && a < 12'h500 && a[4:2] <= 3'd4) return m_tail[tail_entry(a)][a[4:2]];
    return 32'h0;
  endfunction

  // Tail entry i at 0x300 + 32 i
  function automatic int tail_entry(logic [11:0] a);
    return (int'(a) - 'h300) / 32;
  endfunction

  // Effect of one accepted write, as the register map states it
  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [11:0] a;
    int ring;
    bit enabled;
    logic [31:0] size;
    a = {addr[11:2], 2'b00};
    ring = int'(a[6:5]);
    case (a)
      12'h008: m_ctrl = merged(m_ctrl, data, strb, 32'h0000_000F);
      12'h010: m_llr_scale = merged(m_llr_scale, data, strb, 32'h0000_0FFF);
      12'h014: m_stream_timeout = merged(m_stream_timeout, data, strb, 32'hFFFF_FFFF);
      12'h020: m_irq_status = m_irq_status & ~4'(strobe_mask(strb) & data);
      12'h024: m_irq_enable = merged(m_irq_enable, data, strb, 32'h0000_000F);
      12'h028: m_coal_count = merged(m_coal_count, data, strb, 32'h0000_00FF);
      12'h02C: m_coal_timer = merged(m_coal_timer, data, strb, 32'h0000_FFFF);
      12'h030: if (strb[0] && data[0]) m_err_acks++;
      default: ;
    endcase
    if (a >= 12'h100 && a < 12'h180) begin
      enabled = m_ctrl[ring];
      case (a[4:0])
        5'h00: if (!enabled) m_base_lo[ring] = merged(m_base_lo[ring], data, strb, 32'hFFFF_FFF0);
        5'h04: if (!enabled) m_base_hi[ring] = merged(m_base_hi[ring], data, strb, 32'h0000_00FF);
        5'h08: begin
          if (!enabled) begin
            size = merged(m_size[ring], data, strb, 32'h0000_000F);
            m_size[ring] = (size > 12) ? 32'd12 : size;
          end
        end
        5'h0C:
        if (ring != 3) m_req_prod[ring] = merged(m_req_prod[ring], data, strb, 32'h0000_0FFF);
        5'h10: if (ring == 3) m_cpl_cons = merged(m_cpl_cons, data, strb, 32'h0000_0FFF);
        default: ;
      endcase
      if (!enabled && a[4:0] <= 5'h08 && strb != 4'h0) begin
        m_ring_clears[ring]++;
        if (ring == 3) m_cpl_cons = 32'h0;
        else m_req_prod[ring] = 32'h0;
      end
    end
    if (a >= 12'h200 && a < 12'h220)
      m_rnti[a[4:2]] = merged(m_rnti[a[4:2]], data, strb, 32'h0001_FFFF);
    if (a >= 12'h300 && a < 12'h500) begin
      case (a[4:2])
        3'd0: m_tail[tail_entry(a)][0] = merged(m_tail[tail_entry(a)][0], data, strb, 32'h0000_F7FF);
        3'd1, 3'd2, 3'd3, 3'd4:
        m_tail[tail_entry(a)][a[4:2]] = merged(m_tail[tail_entry(a)][a[4:2]], data, strb,
                                              32'h83FF_83FF);
        default: ;
      endcase
    end
  endtask

  task automatic model_reset();
    m_ctrl = 0;
    m_llr_scale = 32'h1;
    m_stream_timeout = 0;
    m_irq_enable = 0;
    m_coal_count = 32'h1;
    m_coal_timer = 0;
    for (int r = 0; r < 4; r++) begin
      m_base_lo[r] = 0;
      m_base_hi[r] = 0;
      m_size[r] = 0;
    end
    for (int r = 0; r < 3; r++) m_req_prod[r] = 0;
    m_cpl_cons = 0;
    for (int e = 0; e < 8; e++) m_rnti[e] = 0;
    for (int e = 0; e < 16; e++) begin
      for (int w = 0; w < 5; w++) m_tail[e][w] = 0;
    end
    for (int s = 0; s < 6; s++) m_stat[s] = 0;
    m_irq_status = 0;
  endtask

  // Configuration outputs against the model
  task automatic check_cfg();
    for (int r = 0; r < 4; r++) begin
      expect_equal($sformatf("ring %0d enable", r), 32'(cfg.ring_en[r]), 32'(m_ctrl[r]));
      expect_equal($sformatf("ring %0d base low", r), cfg.ring_base[r][31:0], m_base_lo[r]);
      expect_equal($sformatf("ring %0d base high", r), 32'(cfg.ring_base[r][39:32]), m_base_hi[r]);
      expect_equal($sformatf("ring %0d size", r), 32'(cfg.ring_log2[r]), m_size[r]);
    end
    for (int r = 0; r < 3; r++) begin
      expect_equal($sformatf("ring %0d producer", r), 32'(cfg.req_prod[r]), m_req_prod[r]);
    end
    expect_equal("completion consumer", 32'(cfg.cpl_cons), m_cpl_cons);
    expect_equal("scale", {20'h0, cfg.scale_shift, cfg.scale_factor}, m_llr_scale);
    expect_equal("stream timeout", cfg.stream_timeout, m_stream_timeout);
    for (int e = 0; e < 8; e++) begin
      expect_equal($sformatf("RNTI %0d", e), {15'h0, cfg.rnti_en[e], cfg.rnti[e]}, m_rnti[e]);
    end
    for (int e = 0; e < 16; e++) begin
      tail_entry_t entry;
      entry = cfg.tail[e];
      expect_equal($sformatf("tail %0d T and FORKS", e), {16'h0, entry.forks, 1'b0, entry.t},
                   m_tail[e][0]);
      for (int pair = 0; pair < 4; pair++) begin
        expect_equal($sformatf("tail %0d S pair %0d", e, pair), {
                     entry.s_valid[2*pair+1], 5'h0, entry.s[2*pair+1], entry.s_valid[2*pair], 5'h0,
                     entry.s[2*pair]}, m_tail[e][pair+1]);
      end
    end
    expect_equal("interrupt enables", 32'(irq_en), m_irq_enable);
    expect_equal("coalescing count", 32'(coal_count), m_coal_count);
    expect_equal("coalescing timer", 32'(coal_timer), m_coal_timer);
    for (int r = 0; r < 4; r++) begin
      expect_equal($sformatf("ring %0d clear pulses", r), seen_ring_clears[r], m_ring_clears[r]);
    end
    expect_equal("error acknowledge pulses", seen_err_acks, m_err_acks);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < 4; r++) begin
        if (cfg.ring_clear[r]) seen_ring_clears[r]++;
      end
      if (cfg.err_ack) seen_err_acks++;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER
  // ---------------------------------------------------------------------------
  int unsigned aw_delay_max;
  int unsigned ready_delay_max;

  task automatic drive_aw(logic [11:0] addr, int delay);
    repeat (delay) @(posedge clk);
    axil_awvalid <= 1'b1;
    axil_awaddr  <= addr;
    do @(posedge clk); while (!axil_awready);
    axil_awvalid <= 1'b0;
  endtask

  task automatic drive_w(logic [31:0] data, logic [3:0] strb, int delay);
    repeat (delay) @(posedge clk);
    axil_wvalid <= 1'b1;
    axil_wdata  <= data;
    axil_wstrb  <= strb;
    do @(posedge clk); while (!axil_wready);
    axil_wvalid <= 1'b0;
  endtask

  task automatic drive_ar(logic [11:0] addr, int delay);
    repeat (delay) @(posedge clk);
    axil_arvalid <= 1'b1;
    axil_araddr  <= addr;
    do @(posedge clk); while (!axil_arready);
    axil_arvalid <= 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp);
    repeat (rand_range(0, ready_delay_max)) @(posedge clk);
    axil_bready <= 1'b1;
    do @(posedge clk); while (!axil_bvalid);
    resp = axil_bresp;
    axil_bready <= 1'b0;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp);
    repeat (rand_range(0, ready_delay_max)) @(posedge clk);
    axil_rready <= 1'b1;
    do @(posedge clk); while (!axil_rvalid);
    data = axil_rdata;
    resp = axil_rresp;
    axil_rready <= 1'b0;
  endtask

  // Address and data in either order, each after its own random delay
  task automatic axil_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    aw_delay = rand_range(0, aw_delay_max);
    w_delay  = rand_range(0, aw_delay_max);
    fork
      drive_aw(addr, aw_delay);
      drive_w(data, strb, w_delay);
    join
    take_b(resp);
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    drive_ar(addr, rand_range(0, aw_delay_max));
    take_r(data, resp);
  endtask

  // Write with the model and response check
  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    expect_equal($sformatf("write response at %h", addr), 32'(resp), 32'(is_mapped(addr
                 ) ? OKAY : SLVERR));
    if (is_mapped(addr)) model_write(addr, data, strb);
  endtask

  task automatic read_check(logic [11:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    expect_equal($sformatf("read response at %h", addr), 32'(resp), 32'(is_mapped(addr
                 ) ? OKAY : SLVERR));
    if (stimulus_mapped(addr)) expect_equal($sformatf("read at %h", addr), data, model_read(addr));
  endtask

  task automatic read_all();
    for (int word = 0; word < 1024; word++) read_check(12'(4 * word));
  endtask

  // Handshake rules of the slave
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axil_bvalid && !axil_bready |=> axil_bvalid && $stable(
      axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axil_rvalid && !axil_rready |=> axil_rvalid && $stable(
      axil_rdata
  ) && $stable(
      axil_rresp
  ));

  // ---------------------------------------------------------------------------
  // HARDWARE SIDE
  // ---------------------------------------------------------------------------
  // Changed only between accesses, so that every read has one expected value
  task automatic random_hw();
    logic [127:0] record;
    logic [ 31:0] flags;
    record = {rand32(), rand32(), rand32(), rand32()};
    flags  = rand32();
    hw.req_cons[0] <= 12'(rand32());
    hw.req_cons[1] <= 12'(rand32());
    hw.req_cons[2] <= 12'(rand32());
    hw.cpl_prod <= 12'(rand32());
    hw.dec_busy <= flags[0];
    hw.enc_busy <= flags[1];
    hw.cpl_halted <= flags[2];
    hw.idle <= flags[3];
    hw.err_rec <= record;
    hw.err_slot <= 12'(rand32());
    @(posedge clk);
  endtask

  task automatic stat_pulses(int count);
    for (int n = 0; n < count; n++) begin
      logic [5:0] pick;
      pick = 6'(rand32());
      if (!retry_stats) pick[5:4] = 2'b00;
      hw.stat_job <= pick[0];
      hw.stat_crc_fail <= pick[1];
      hw.stat_stream_drop <= pick[2];
      hw.stat_error <= pick[3];
      hw.stat_retry <= pick[4];
      hw.stat_retry_ok <= pick[5];
      for (int s = 0; s < 6; s++) if (pick[s]) m_stat[s]++;
      @(posedge clk);
    end
    hw.stat_job <= 1'b0;
    hw.stat_crc_fail <= 1'b0;
    hw.stat_stream_drop <= 1'b0;
    hw.stat_error <= 1'b0;
    hw.stat_retry <= 1'b0;
    hw.stat_retry_ok <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic pulse_events(logic [3:0] bits, int completions);
    err_event_base <= bits;
    @(posedge clk);
    err_event_base <= '0;
    m_irq_status = m_irq_status | (bits & 4'b1110);
    for (int n = 0; n < completions; n++) begin
      cpl_written_base <= 1'b1;
      @(posedge clk);
    end
    cpl_written_base <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // INTERRUPT MODEL, CYCLE BY CYCLE
  // ---------------------------------------------------------------------------
  logic        [3:0] r_status;
  int unsigned       r_pending;
  longint            r_first;
  longint            r_cycle;
  logic              r_irq_cpl;
  logic              r_irq_err;
  int unsigned       solo_collisions;
  int unsigned       solo_count_hits;
  int unsigned       solo_timer_hits;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_status  = '0;
      r_pending = 0;
      r_first   = 0;
      r_cycle   = 0;
      r_irq_cpl = 1'b0;
      r_irq_err = 1'b0;
      solo_cpl <= 1'b0;
      solo_event <= '0;
      solo_clear <= '0;
      solo_en <= '0;
      solo_count <= 8'd1;
      solo_timer <= '0;
    end else begin
      logic [3:0] set;
      int unsigned counted;
      int unsigned threshold;
      bit by_count;
      bit by_timer;

      // Compare
      if (solo_run) begin
        expect_equal("solo status", 32'(solo_status), 32'(r_status));
        expect_equal("solo completion interrupt", 32'(solo_irq_cpl), 32'(r_irq_cpl));
        expect_equal("solo error interrupt", 32'(solo_irq_err), 32'(r_irq_err));
      end

      // Step
      set = solo_event & 4'b1110;
      counted = r_pending + 32'(solo_cpl);
      if (r_pending == 0 && solo_cpl) r_first = r_cycle;
      threshold = (solo_count == 0) ? 1 : 32'(solo_count);
      by_count = (counted != 0) && (counted >= threshold);
      by_timer = (counted != 0) && (solo_timer != 0) && (r_cycle - r_first >= longint'(solo_timer));
      if (by_count || by_timer) begin
        set[0] = 1'b1;
        r_pending = 0;
        if (by_count) solo_count_hits++;
        else solo_timer_hits++;
      end else begin
        r_pending = counted;
      end
      if ((set & solo_clear & r_status) != 0) solo_collisions++;
      r_status  = (r_status & ~solo_clear) | set;
      r_irq_cpl = r_status[0] && solo_en[0];
      r_irq_err = (r_status[3:1] & solo_en[3:1]) != 0;
      r_cycle++;

      // Stimulus
      if (solo_run) begin
        solo_cpl   <= chance(30);
        solo_event <= chance(10) ? 4'(rand32()) : 4'h0;
        solo_clear <= chance(20) ? 4'(rand32()) : 4'h0;
        if (chance(3)) solo_en <= 4'(rand32());
        if (chance(1)) solo_count <= chance(10) ? 8'(rand32()) : 8'(rand_range(0, 6));
        if (chance(1)) solo_timer <= chance(30) ? 16'h0 : 16'(rand_range(1, 40));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  bit quiet_check;

  always @(posedge clk) begin
    if (quiet_check && (axil_awready !== 1'b0 || axil_wready !== 1'b0 || axil_arready !== 1'b0 ||
                        axil_bvalid !== 1'b0 || axil_rvalid !== 1'b0)) begin
      fail("AXI4-Lite ready or valid high in reset or in the first cycle after it");
    end
  end

  // Reset; the first access after it is presented in the first cycle out of reset
  task automatic reset_block(int cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    quiet_check  <= 1'b1;
    axil_awvalid <= 1'b0;
    axil_wvalid  <= 1'b0;
    axil_arvalid <= 1'b0;
    axil_bready  <= 1'b0;
    axil_rready  <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
    model_reset();
    for (int r = 0; r < 4; r++) begin
      seen_ring_clears[r] = 0;
      m_ring_clears[r] = 0;
    end
    seen_err_acks = 0;
    m_err_acks = 0;
    first_cycle_access();
  endtask

  // A read and a write presented in the first cycle after reset complete later
  task automatic first_cycle_access();
    logic [31:0] data;
    logic [ 1:0] read_resp;
    logic [ 1:0] write_resp;
    axil_arvalid <= 1'b1;
    axil_araddr  <= 12'h000;
    axil_awvalid <= 1'b1;
    axil_awaddr  <= 12'h014;
    axil_wvalid  <= 1'b1;
    axil_wdata   <= 32'h0000_0C5D;
    axil_wstrb   <= 4'hF;
    @(posedge clk);
    quiet_check <= 1'b0;
    fork
      begin
        do @(posedge clk); while (!axil_arready);
        axil_arvalid <= 1'b0;
        take_r(data, read_resp);
      end
      begin
        do @(posedge clk); while (!axil_awready);
        axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!axil_wready);
        axil_wvalid <= 1'b0;
      end
    join
    take_b(write_resp);
    expect_equal("ID read right after reset", data, ID_VALUE);
    expect_equal("read response right after reset", 32'(read_resp), 32'(OKAY));
    expect_equal("write response right after reset", 32'(write_resp), 32'(OKAY));
    model_write(12'h014, 32'h0000_0C5D, 4'hF);
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] value_before;
    logic [11:0] addr;
    logic [1:0] read_resp_clear;

    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (seed == 0) seed = 1;
    rng_state = seed;
    $display("regs bench seed %0d", seed);
    retry_stats = $test$plusargs("retries");

    errors = 0;
    checks = 0;
    solo_run = 1'b0;
    solo_collisions = 0;
    solo_count_hits = 0;
    solo_timer_hits = 0;
    quiet_check = 1'b0;
    aw_delay_max = 3;
    ready_delay_max = 3;
    cap = rand32();
    hw <= '0;
    cpl_written_base <= 1'b0;
    err_event_base <= '0;
    collide_mask <= '0;
    axil_awvalid <= 1'b0;
    axil_awaddr <= '0;
    axil_wvalid <= 1'b0;
    axil_wdata <= '0;
    axil_wstrb <= '0;
    axil_arvalid <= 1'b0;
    axil_araddr <= '0;
    axil_bready <= 1'b0;
    axil_rready <= 1'b0;
    rst_n <= 1'b0;
    for (int r = 0; r < 4; r++) seen_ring_clears[r] = 0;
    seen_err_acks = 0;
    repeat (2) @(posedge clk);

    // Reset values, with an access waiting from the first cycle after reset
    reset_block(4);
    read_check(12'h000);
    read_all();
    check_cfg();

    // Hardware state and statistics
    random_hw();
    stat_pulses(50);
    for (int word = 0; word < (retry_stats ? 30 : 28); word++) read_check(12'(4 * word));

    // Retry counters alone, then written as read-only registers
    if (retry_stats) begin
      for (int n = 0; n < 3; n++) begin
        hw.stat_retry <= 1'b1;
        @(posedge clk);
      end
      hw.stat_retry <= 1'b0;
      hw.stat_retry_ok <= 1'b1;
      @(posedge clk);
      hw.stat_retry_ok <= 1'b0;
      repeat (2) @(posedge clk);
      m_stat[4] += 3;
      m_stat[5] += 1;
      for (int word = 24; word < 30; word++) read_check(12'(4 * word));
      write_reg(12'h070, 32'hFFFF_FFFF);
      write_reg(12'h074, 32'h0000_0000);
      write_reg(12'h074, 32'h5A5A_5A5A, 4'h5);
      for (int word = 24; word < 30; word++) read_check(12'(4 * word));
    end

    // Unmapped writes answer SLVERR and change nothing
    for (int word = 0; word < 1024; word++) begin
      if (!stimulus_mapped(12'(4 * word))) write_reg(12'(4 * word), rand32(), 4'hF);
    end
    read_all();
    check_cfg();

    // Random writes with strobes, reads in between
    for (int n = 0; n < 3000; n++) begin
      do
      addr = 12'(4 * rand_range(0, 255) + ((rand32() % 4 == 0) ? 12'h100 : 12'h000));
      while (!stimulus_mapped(
          addr
      ) && !chance(
          5
      ));
      if (addr == 12'h000 && chance(50)) addr = 12'h300 + 12'(4 * rand_range(0, 127));
      if (chance(20)) addr = 12'h100 + 12'(4 * rand_range(0, 31));
      if (chance(10)) addr = 12'h008;
      data = rand32();
      if (addr == 12'h008) data = data & 32'h0000_000F;
      write_reg(addr, data, chance(50) ? 4'hF : 4'(rand32()));
      if (chance(30)) read_check(addr);
      if (chance(5)) begin
        random_hw();
        stat_pulses(rand_range(1, 5));
      end
    end
    read_all();
    check_cfg();

    // Ring setup while enabled is ignored, while disabled clears the indices
    for (int ring = 0; ring < 4; ring++) begin
      logic [11:0] base;
      base = 12'h100 + 12'(32 * ring);
      write_reg(12'h008, 32'h0);
      write_reg(base + 12'h00C, 32'h0000_0ABC);
      write_reg(base + 12'h010, 32'h0000_0123);
      write_reg(base + 12'h008, 32'h0000_000F);
      read_check(base + 12'h008);
      write_reg(base + 12'h000, 32'hDEAD_BEEF);
      write_reg(base + 12'h00C, 32'h0000_0055);
      write_reg(base + 12'h010, 32'h0000_0066);
      write_reg(12'h008, 32'(1 << ring));
      write_reg(base + 12'h000, 32'h1234_5670);
      write_reg(base + 12'h004, 32'h0000_00AB);
      write_reg(base + 12'h008, 32'h0000_0003);
      for (int offset = 0; offset <= 16; offset += 4) read_check(base + 12'(offset));
      write_reg(12'h008, 32'h0);
      write_reg(base + 12'h008, 32'h0000_0004, 4'h2);
      for (int offset = 0; offset <= 16; offset += 4) read_check(base + 12'(offset));
      check_cfg();
    end

    // Interrupt status through the bus
    write_reg(12'h024, 32'h0);
    write_reg(12'h028, 32'h3);
    write_reg(12'h02C, 32'h0);
    write_reg(12'h020, 32'hF);
    pulse_events(4'b1000, 0);
    read_check(12'h020);
    expect_equal("error interrupt, disabled", 32'(irq_err), 32'h0);
    write_reg(12'h024, 32'hF);
    repeat (2) @(posedge clk);
    expect_equal("error interrupt, enabled", 32'(irq_err), 32'h1);
    write_reg(12'h020, 32'h8);
    repeat (2) @(posedge clk);
    read_check(12'h020);
    expect_equal("error interrupt after clear", 32'(irq_err), 32'h0);

    // Coalescing by count, and a lower count applied to pending records
    pulse_events(4'b0000, 2);
    read_check(12'h020);
    expect_equal("completion interrupt before count", 32'(irq_cpl), 32'h0);
    pulse_events(4'b0000, 1);
    m_irq_status[0] = 1'b1;
    read_check(12'h020);
    expect_equal("completion interrupt at count", 32'(irq_cpl), 32'h1);
    write_reg(12'h020, 32'h1);
    write_reg(12'h028, 32'h5);
    pulse_events(4'b0000, 3);
    read_check(12'h020);
    write_reg(12'h028, 32'h2);
    repeat (2) @(posedge clk);
    m_irq_status[0] = 1'b1;
    read_check(12'h020);
    write_reg(12'h020, 32'h1);
    read_check(12'h020);

    // A clear in the cycle of a set leaves the bit set
    pulse_events(4'b0110, 0);
    collide_mask <= 4'b0100;
    write_reg(12'h020, 32'h6);
    collide_mask <= 4'b0000;
    m_irq_status[2] = 1'b1;
    repeat (2) @(posedge clk);
    read_check(12'h020);
    write_reg(12'h028, 32'h1);
    collide_mask <= 4'b0001;
    pulse_events(4'b0000, 1);
    m_irq_status[0] = 1'b1;
    write_reg(12'h020, 32'h1);
    collide_mask <= 4'b0000;
    m_irq_status[0] = 1'b1;
    repeat (2) @(posedge clk);
    read_check(12'h020);
    write_reg(12'h020, 32'hF);
    read_check(12'h020);

    // Read and write in the same cycle: the read sees the old value
    for (int n = 0; n < 40; n++) begin
      logic [31:0] read_data;
      logic [ 1:0] read_resp;
      logic [ 1:0] write_resp;
      case (n % 4)
        0: addr = 12'h014;
        1: addr = 12'h200 + 12'(4 * (n % 8));
        2: addr = 12'h300 + 12'(32 * (n % 16) + 4 * (n % 5));
        default: addr = 12'h010;
      endcase
      data = rand32();
      value_before = model_read(addr);
      @(posedge clk);
      fork
        drive_aw(addr, 0);
        drive_w(data, 4'hF, 0);
        drive_ar(addr, 0);
      join
      fork
        take_b(write_resp);
        take_r(read_data, read_resp);
      join
      expect_equal("write response, same cycle", 32'(write_resp), 32'(OKAY));
      expect_equal("read response, same cycle", 32'(read_resp), 32'(OKAY));
      expect_equal($sformatf("read at %h in the cycle of a write", addr), read_data, value_before);
      model_write(addr, data, 4'hF);
      read_check(addr);
    end

    // Interrupt status read in the cycle of its clear
    pulse_events(4'b1110, 0);
    value_before = model_read(12'h020);
    @(posedge clk);
    fork
      drive_aw(12'h020, 0);
      drive_w(32'hF, 4'hF, 0);
      drive_ar(12'h020, 0);
    join
    fork
      take_b(resp);
      take_r(data, read_resp_clear);
    join
    expect_equal("interrupt status read in the cycle of its clear", data, value_before);
    model_write(12'h020, 32'hF, 4'hF);
    repeat (2) @(posedge clk);
    read_check(12'h020);

    // Back-to-back accesses with the slave never waiting on the master
    aw_delay_max = 0;
    ready_delay_max = 0;
    for (int n = 0; n < 200; n++) begin
      addr = 12'h200 + 12'(4 * rand_range(0, 7));
      write_reg(addr, rand32(), 4'hF);
      read_check(addr);
    end
    aw_delay_max = 3;
    ready_delay_max = 3;

    // Reset in the middle of a write and of a read
    write_reg(12'h014, 32'h5555_AAAA);
    write_reg(12'h008, 32'h0000_000F);
    fork
      drive_aw(12'h014, 0);
      drive_ar(12'h014, 0);
    join
    reset_block(3);
    read_all();
    check_cfg();
    fork
      drive_w(32'h1234_5678, 4'hF, 0);
    join
    reset_block(5);
    read_check(12'h014);
    write_reg(12'h014, 32'h0BAD_F00D);
    read_check(12'h014);

    // Interrupt unit against its cycle model
    solo_run = 1'b1;
    repeat (30000) @(posedge clk);
    solo_run = 1'b0;
    @(posedge clk);
    $display("interrupt model: %0d count hits, %0d timer hits, %0d set-and-clear collisions",
             solo_count_hits, solo_timer_hits, solo_collisions);
    if (solo_count_hits == 0 || solo_timer_hits == 0 || solo_collisions == 0) begin
      fail("interrupt stimulus missed a case");
    end

    $display("%0d checks", checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    fail("watchdog: bench did not finish");
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
