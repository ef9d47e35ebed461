module cfec_tb_axi_memory
  import cfec_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  localparam int IDS = 1 << AXI_ID_W;

  // ---------------------------------------------------------------------------
  // KNOBS
  // ---------------------------------------------------------------------------
  int protocol_errors;

  function automatic void report(string message);
    $error("%s", message);
    protocol_errors++;
  endfunction

  int latency_min = 2;
  int latency_max = 40;
  bit nominal = 0;  // fixed latency, every ready high, no reordering
  int nominal_latency = 10;
  int ready_percent = 70;
  int wready_percent = -1;  // W channel alone, -1 follows ready_percent
  bit interleave = 1;  // read beats of different IDs may interleave

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  bit [7:0] storage[bit [AXI_ADDR_W-1:0]];
  bit written[bit [AXI_ADDR_W-1:0]];  // bytes the master wrote with OKAY

  function automatic void poke(longint unsigned address, byte unsigned value);
    storage[AXI_ADDR_W'(address)] = value;
  endfunction

  function automatic byte unsigned peek(longint unsigned address);
    bit [AXI_ADDR_W-1:0] key = AXI_ADDR_W'(address);
    if (storage.exists(key)) return storage[key];
    return 8'h00;
  endfunction

  function automatic void poke_word(longint unsigned address, int unsigned value);
    for (int i = 0; i < 4; i++) poke(address + i, byte'(value >> (8 * i)));
  endfunction

  function automatic int unsigned peek_word(longint unsigned address);
    int unsigned value = 0;
    for (int i = 0; i < 4; i++) value |= int'(peek(address + i)) << (8 * i);
    return value;
  endfunction

  function automatic bit was_written(longint unsigned address);
    return written.exists(AXI_ADDR_W'(address));
  endfunction

  function automatic void clear_written();
    written.delete();
  endfunction

  function automatic void clear_range(longint unsigned address, int bytes);
    for (int i = 0; i < bytes; i++) begin
      storage.delete(AXI_ADDR_W'(address + i));
      written.delete(AXI_ADDR_W'(address + i));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ERROR INJECTION
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned low;
    longint unsigned high;  // exclusive
    bit              is_write;
    bit [1:0]        resp;
  } error_range_t;

  // One-shot trigger. A read trigger hits the beat that reads its address. A
  // write trigger hits the first burst that overlaps [low, high) and, with
  // match_enable, whose first data word matches under match_mask.
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    bit              is_write;
    bit [1:0]        resp;
    bit              match_enable;
    int unsigned     match_mask;
    int unsigned     match_value;
  } trigger_t;

  error_range_t error_ranges[$];
  trigger_t     triggers[$];
  int           triggers_fired;

  function automatic void add_error_range(longint unsigned low, longint unsigned high, bit is_write,
                                          bit [1:0] resp);
    error_range_t range;
    range.low = low;
    range.high = high;
    range.is_write = is_write;
    range.resp = resp;
    error_ranges.push_back(range);
  endfunction

  function automatic void add_read_trigger(longint unsigned address, bit [1:0] resp);
    trigger_t trigger;
    trigger = '{default: 0};
    trigger.low = address & ~longint'(15);
    trigger.high = trigger.low + 16;
    trigger.is_write = 0;
    trigger.resp = resp;
    triggers.push_back(trigger);
  endfunction

  function automatic void add_write_trigger(longint unsigned low, longint unsigned high,
                                           bit [1:0] resp, bit match_enable,
                                           int unsigned match_mask, int unsigned match_value);
    trigger_t trigger;
    trigger.low = low;
    trigger.high = high;
    trigger.is_write = 1;
    trigger.resp = resp;
    trigger.match_enable = match_enable;
    trigger.match_mask = match_mask;
    trigger.match_value = match_value;
    triggers.push_back(trigger);
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
    triggers.delete();
  endfunction

  function automatic bit [1:0] read_beat_resp(longint unsigned address);
    foreach (triggers[i]) begin
      if (!triggers[i].is_write && address >= triggers[i].low && address < triggers[i].high) begin
        bit [1:0] resp = triggers[i].resp;
        triggers.delete(i);
        triggers_fired++;
        return resp;
      end
    end
    foreach (error_ranges[i]) begin
      if (!error_ranges[i].is_write && address < error_ranges[i].high &&
          address + 16 > error_ranges[i].low)
        return error_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic bit [1:0] write_burst_resp(longint unsigned low, longint unsigned high,
                                                int unsigned first_word);
    foreach (triggers[i]) begin
      if (triggers[i].is_write && low < triggers[i].high && high > triggers[i].low &&
          (!triggers[i].match_enable ||
           ((first_word & triggers[i].match_mask) == triggers[i].match_value))) begin
        bit [1:0] resp = triggers[i].resp;
        triggers.delete(i);
        triggers_fired++;
        return resp;
      end
    end
    foreach (error_ranges[i]) begin
      if (error_ranges[i].is_write && low < error_ranges[i].high && high > error_ranges[i].low)
        return error_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  // ---------------------------------------------------------------------------
  // TRANSACTION LOGS
  // ---------------------------------------------------------------------------
  typedef struct {
    int              id;
    longint unsigned address;
    int              beats;
    longint          request_cycle;
    longint          valid_cycle;  // first cycle of the address valid that ended in the handshake
    longint          last_data_cycle;
    longint          response_cycle;  // B for writes, -1 until it is sent
    bit [1:0]        resp;
    int unsigned     first_word;
  } log_entry_t;

  log_entry_t write_log[$];
  log_entry_t read_log[$];

  // ---------------------------------------------------------------------------
  // READ CHANNEL
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned address;
    int              beats;
    int              beat;
    longint          ready_cycle;
    int              log_index;
  } read_burst_t;

  read_burst_t read_queue[IDS][$];
  int          reads_in_flight;
  int          read_current;  // ID of the burst being returned, -1 when none
  int          read_beat_id;
  bit          read_valid;
  longint      ar_valid_since = -1;

  function automatic int draw_latency();
    if (nominal) return nominal_latency;
    return $urandom_range(latency_max, latency_min);
  endfunction

  function automatic bit draw_ready();
    if (nominal) return 1'b1;
    return ($urandom_range(99, 0) < ready_percent);
  endfunction

  function automatic int pick_id(ref read_burst_t queues[IDS][$]);
    int eligible[$];
    for (int id = 0; id < IDS; id++) begin
      if (queues[id].size() > 0 && queues[id][0].ready_cycle <= i_cycle) eligible.push_back(id);
    end
    if (eligible.size() == 0) return -1;
    if (nominal) return eligible[0];
    return eligible[$urandom_range(eligible.size() - 1, 0)];
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) read_queue[id].delete();
      reads_in_flight = 0;
      read_current = -1;
      read_valid = 0;
      ar_valid_since = -1;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
    end else begin

      // Beat taken
      if (read_valid && i_rready) begin
        automatic read_burst_t burst = read_queue[read_beat_id][0];
        read_log[burst.log_index].resp |= o_rresp;
        burst.beat++;
        if (burst.beat == burst.beats) begin
          read_log[burst.log_index].last_data_cycle = i_cycle;
          void'(read_queue[read_beat_id].pop_front());
          reads_in_flight--;
          read_current = -1;
        end else begin
          read_queue[read_beat_id][0] = burst;
          read_current = read_beat_id;
        end
        read_valid = 0;
      end

      // Address accepted
      if (i_arvalid && ar_valid_since < 0) ar_valid_since = i_cycle;
      if (!i_arvalid) ar_valid_since = -1;
      if (i_arvalid && o_arready) begin
        read_burst_t burst;
        log_entry_t  entry;
        entry.id = int'(i_arid);
        entry.address = longint'(i_araddr);
        entry.beats = int'(i_arlen) + 1;
        entry.request_cycle = i_cycle;
        entry.valid_cycle = ar_valid_since;
        ar_valid_since = -1;
        entry.last_data_cycle = -1;
        entry.response_cycle = -1;
        entry.resp = 2'b00;
        entry.first_word = 0;
        read_log.push_back(entry);
        burst.address = longint'(i_araddr);
        burst.beats = int'(i_arlen) + 1;
        burst.beat = 0;
        burst.ready_cycle = i_cycle + longint'(draw_latency());
        burst.log_index = read_log.size() - 1;
        read_queue[i_arid].push_back(burst);
        reads_in_flight++;
        if (reads_in_flight > AXI_MAX_READS)
          report($sformatf("axi: %0d reads in flight, limit %0d", reads_in_flight, AXI_MAX_READS));
      end
      o_arready <= draw_ready();

      // Next beat
      if (!read_valid) begin
        automatic int id = -1;
        if (read_current >= 0 && !(interleave && !nominal)) id = read_current;
        else id = pick_id(read_queue);
        if (id >= 0 && read_queue[id].size() > 0 && read_queue[id][0].ready_cycle <= i_cycle) begin
          automatic read_burst_t burst = read_queue[id][0];
          automatic longint unsigned address = burst.address + 16 * burst.beat;
          logic [AXI_DATA_W-1:0] data;
          for (int i = 0; i < BYTES_PER_BEAT; i++) data[8*i+:8] = peek(address + i);
          read_valid = 1;
          read_beat_id = id;
          o_rvalid <= 1'b1;
          o_rid <= AXI_ID_W'(id);
          o_rdata <= data;
          o_rresp <= read_beat_resp(address);
          o_rlast <= (burst.beat == burst.beats - 1);
        end else begin
          o_rvalid <= 1'b0;
          o_rlast <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE CHANNELS
  // ---------------------------------------------------------------------------
  typedef struct {
    int                                    id;
    longint unsigned                       address;
    int                                    beats;
    int                                    beat;
    int                                    log_index;
    logic [AXI_MAX_BURST-1:0][AXI_DATA_W-1:0] data;
    logic [AXI_MAX_BURST-1:0][AXI_STRB_W-1:0] strobe;
  } write_burst_t;

  typedef struct {
    longint   ready_cycle;
    bit [1:0] resp;
    int       log_index;
  } write_response_t;

  write_burst_t    write_queue[$];
  write_response_t response_queue[IDS][$];
  bit              response_valid;
  int              response_id;
  longint          aw_valid_since = -1;

  function automatic bit draw_wready();
    if (nominal || wready_percent < 0) return draw_ready();
    return ($urandom_range(99, 0) < wready_percent);
  endfunction

  function automatic int pick_response();
    int eligible[$];
    for (int id = 0; id < IDS; id++) begin
      if (response_queue[id].size() > 0 && response_queue[id][0].ready_cycle <= i_cycle)
        eligible.push_back(id);
    end
    if (eligible.size() == 0) return -1;
    if (nominal) return eligible[0];
    return eligible[$urandom_range(eligible.size() - 1, 0)];
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_queue.delete();
      for (int id = 0; id < IDS; id++) response_queue[id].delete();
      response_valid = 0;
      aw_valid_since = -1;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
    end else begin

      // Response taken
      if (response_valid && i_bready) begin
        automatic write_response_t response = response_queue[response_id].pop_front();
        write_log[response.log_index].response_cycle = i_cycle;
        response_valid = 0;
      end

      // Data beat
      if (i_wvalid && o_wready) begin
        if (write_queue.size() == 0) begin
          report("axi: W beat without a write address");
        end else begin
          automatic write_burst_t burst = write_queue[0];
          automatic bit last = (burst.beat == burst.beats - 1);
          if (i_wlast !== last)
            report($sformatf("axi: WLAST=%0b on beat %0d of a %0d-beat burst at %h", i_wlast, burst.beat,
                   burst.beats, burst.address));
          burst.data[burst.beat] = i_wdata;
          burst.strobe[burst.beat] = i_wstrb;
          if (burst.beat == 0) write_log[burst.log_index].first_word = i_wdata[31:0];
          burst.beat++;
          if (last) begin
            write_response_t response;
            bit [1:0] resp;
            resp = write_burst_resp(burst.address, burst.address + 16 * burst.beats,
                                    write_log[burst.log_index].first_word);
            if (resp == 2'b00) begin
              for (int b = 0; b < burst.beats; b++) begin
                for (int i = 0; i < BYTES_PER_BEAT; i++) begin
                  if (burst.strobe[b][i]) begin
                    poke(burst.address + 16 * b + i, burst.data[b][8*i+:8]);
                    written[AXI_ADDR_W'(burst.address+16*b+i)] = 1;
                  end
                end
              end
            end
            write_log[burst.log_index].last_data_cycle = i_cycle;
            write_log[burst.log_index].resp = resp;
            response.ready_cycle = i_cycle + longint'(draw_latency());
            response.resp = resp;
            response.log_index = burst.log_index;
            response_queue[burst.id].push_back(response);
            void'(write_queue.pop_front());
          end else begin
            write_queue[0] = burst;
          end
        end
      end

      // Address accepted
      if (i_awvalid && aw_valid_since < 0) aw_valid_since = i_cycle;
      if (!i_awvalid) aw_valid_since = -1;
      if (i_awvalid && o_awready) begin
        write_burst_t burst;
        log_entry_t   entry;
        entry.id = int'(i_awid);
        entry.address = longint'(i_awaddr);
        entry.beats = int'(i_awlen) + 1;
        entry.request_cycle = i_cycle;
        entry.valid_cycle = aw_valid_since;
        aw_valid_since = -1;
        entry.last_data_cycle = -1;
        entry.response_cycle = -1;
        entry.resp = 2'b00;
        entry.first_word = 0;
        write_log.push_back(entry);
        burst.id = int'(i_awid);
        burst.address = longint'(i_awaddr);
        burst.beats = int'(i_awlen) + 1;
        burst.beat = 0;
        burst.log_index = write_log.size() - 1;
        burst.data = '0;
        burst.strobe = '0;
        write_queue.push_back(burst);
      end
      o_awready <= draw_ready() && (write_queue.size() < 8);
      o_wready <= (write_queue.size() > 0) && draw_wready();

      // Next response
      if (!response_valid) begin
        automatic int id = pick_response();
        if (id >= 0) begin
          response_valid = 1;
          response_id = id;
          o_bvalid <= 1'b1;
          o_bid <= AXI_ID_W'(id);
          o_bresp <= response_queue[id][0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  function automatic bit crosses_4k(logic [AXI_ADDR_W-1:0] address, logic [AXI_LEN_W-1:0] length);
    return (int'(address[11:0]) + (int'(length) + 1) * BYTES_PER_BEAT) > 4096;
  endfunction

  ar_burst_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> i_arlen < AXI_LEN_W'(AXI_MAX_BURST) && i_arsize == 3'd4 && i_arburst == 2'b01 &&
                  i_araddr[3:0] == 4'd0 && !crosses_4k(i_araddr, i_arlen))
  else report($sformatf("axi: illegal read burst addr=%h len=%0d size=%0d burst=%0d", i_araddr, i_arlen,
              i_arsize, i_arburst));

  aw_burst_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awlen < AXI_LEN_W'(AXI_MAX_BURST) && i_awsize == 3'd4 && i_awburst == 2'b01 &&
                  i_awaddr[3:0] == 4'd0 && !crosses_4k(i_awaddr, i_awlen))
  else report($sformatf("axi: illegal write burst addr=%h len=%0d size=%0d burst=%0d", i_awaddr, i_awlen,
              i_awsize, i_awburst));

  ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable({i_arid, i_araddr, i_arlen, i_arsize, i_arburst}))
  else report("axi: read address changed or dropped while stalled");

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}))
  else report("axi: write address changed or dropped while stalled");

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable({i_wdata, i_wstrb, i_wlast}))
  else report("axi: write data changed or dropped while stalled");

endmodule
