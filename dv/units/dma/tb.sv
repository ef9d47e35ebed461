// Unit testbench of the DMA against a memory model with random latency, backpressure and errors.

module tb;
  import cfec_pkg::*;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  localparam int unsigned LLR_BUF_BEATS = 256;
  localparam int unsigned RD_BUF_BEATS = 16;
  localparam int unsigned WR_MAX_BURSTS = 16;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam logic [39:0] WRITE_REGION = 40'h80_0000_0000;
  localparam logic [39:0] WRITE_REGION_STEP = 40'h01_0000_0000;
  localparam int unsigned PHASE_CYCLE_LIMIT = 400000;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned SLOW_LATENCY = 150;
  localparam int unsigned SLOW_REQUESTS = 4;
  localparam int unsigned SLOW_BYTES = 65520;  // 4,095 beats per request
  localparam int unsigned SLOW_SKIP_BEATS = 1024;  // pipe filling, left out of the rate

  typedef struct packed {
    logic [39:0] addr;
    logic [15:0] bytes;
    logic [31:0] serial;
  } request_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [63:0] ready_time;
  } read_burst_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic        fault;
  } write_burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } write_beat_t;

  typedef struct packed {
    logic [7:0]  len;
    logic        fault;
    logic [63:0] ready_time;
  } response_t;

  typedef struct packed {
    logic [31:0] serial;
    logic [15:0] beat;
  } data_slot_t;

  // Phase settings
  int unsigned bus_ready_pct;  // AR, AW, W ready
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned r_gap_pct;
  int unsigned b_gap_pct;
  int unsigned sink_ready_pct;
  int unsigned request_gap_pct;
  int unsigned data_gap_pct;
  int unsigned fault_permille;
  logic [63:0] fault_salt;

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
  // MEMORY CONTENTS
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mix(logic [63:0] value);
    logic [63:0] x;
    x = value;
    x ^= x >> 33;
    x *= 64'hFF51_AFD7_ED55_8CCD;
    x ^= x >> 33;
    x *= 64'hC4CE_B9FE_1A85_EC53;
    x ^= x >> 33;
    return x[31:0];
  endfunction

  function automatic logic [127:0] read_word(logic [39:0] addr);
    return {mix({24'h1, addr}), mix({24'h2, addr}), mix({24'h3, addr}), mix({24'h4, addr})};
  endfunction

  function automatic bit read_fault(logic [39:0] addr);
    return (fault_permille != 0) && ((mix({24'hE, addr} ^ fault_salt) % 1000) < fault_permille);
  endfunction

  function automatic bit write_fault(logic [39:0] addr);
    return (fault_permille != 0) && ((mix({24'hF, addr} ^ fault_salt) % 1000) < fault_permille);
  endfunction

  function automatic logic [127:0] write_word(int client, logic [31:0] serial, int beat);
    return {
      mix({client[7:0], serial, beat[15:0], 8'h1}),
      mix({client[7:0], serial, beat[15:0], 8'h2}),
      mix({client[7:0], serial, beat[15:0], 8'h3}),
      mix({client[7:0], serial, beat[15:0], 8'h4})
    };
  endfunction

  function automatic int beats_of(logic [15:0] bytes);
    return (int'(bytes) + 15) / 16;
  endfunction

  function automatic int rd_buffer(int client);
    return (client == RD_LLR) ? LLR_BUF_BEATS : RD_BUF_BEATS;
  endfunction

  function automatic int rd_client_of(logic [3:0] id);
    if (id == ID_RD_DESC) return RD_DESC;
    if (id == ID_RD_LLR) return RD_LLR;
    if (id == ID_RD_TABLE) return RD_TABLE;
    if (id == ID_RD_PAYLOAD) return RD_PAYLOAD;
    return -1;
  endfunction

  function automatic int wr_client_of(logic [3:0] id);
    if (id == ID_WR_JOB) return WR_JOB;
    if (id == ID_WR_ENC) return WR_ENC;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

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

  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [ AXI_LEN_W-1:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [  AXI_ID_W-1:0] axi_bid;
  logic [           1:0] axi_bresp;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [  AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [ AXI_LEN_W-1:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [  AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [           1:0] axi_rresp;
  logic                  axi_rlast;

  cfec_dma #(
      .LLR_BUF_BEATS(LLR_BUF_BEATS),
      .RD_BUF_BEATS (RD_BUF_BEATS),
      .WR_MAX_BURSTS(WR_MAX_BURSTS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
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
      .o_wr_done_err  (wr_done_err),
      .o_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (axi_awready),
      .o_axi_awid     (axi_awid),
      .o_axi_awaddr   (axi_awaddr),
      .o_axi_awlen    (axi_awlen),
      .o_axi_awsize   (axi_awsize),
      .o_axi_awburst  (axi_awburst),
      .o_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (axi_wready),
      .o_axi_wdata    (axi_wdata),
      .o_axi_wstrb    (axi_wstrb),
      .o_axi_wlast    (axi_wlast),
      .i_axi_bvalid   (axi_bvalid),
      .o_axi_bready   (axi_bready),
      .i_axi_bid      (axi_bid),
      .i_axi_bresp    (axi_bresp),
      .o_axi_arvalid  (axi_arvalid),
      .i_axi_arready  (axi_arready),
      .o_axi_arid     (axi_arid),
      .o_axi_araddr   (axi_araddr),
      .o_axi_arlen    (axi_arlen),
      .o_axi_arsize   (axi_arsize),
      .o_axi_arburst  (axi_arburst),
      .i_axi_rvalid   (axi_rvalid),
      .o_axi_rready   (axi_rready),
      .i_axi_rid      (axi_rid),
      .i_axi_rdata    (axi_rdata),
      .i_axi_rresp    (axi_rresp),
      .i_axi_rlast    (axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // SCOREBOARD STATE
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned progress;  // handshakes seen, for the watchdog

  request_t rd_backlog[DMA_RD_CLIENTS][$];
  request_t rd_expect[DMA_RD_CLIENTS][$];
  request_t rd_split[DMA_RD_CLIENTS][$];
  int rd_split_beats[DMA_RD_CLIENTS];
  int rd_beat[DMA_RD_CLIENTS];
  bit rd_sticky[DMA_RD_CLIENTS];
  int rd_issued_beats[DMA_RD_CLIENTS];
  int rd_taken_beats[DMA_RD_CLIENTS];
  int rd_requests_done;
  int rd_beats_checked;
  int rd_errors_seen;

  request_t wr_backlog[DMA_WR_CLIENTS][$];
  request_t wr_expect[DMA_WR_CLIENTS][$];
  request_t wr_split[DMA_WR_CLIENTS][$];
  int wr_split_beats[DMA_WR_CLIENTS];
  data_slot_t wr_data_backlog[DMA_WR_CLIENTS][$];
  int wr_acked_beats[DMA_WR_CLIENTS];
  int wr_done_beats[DMA_WR_CLIENTS];
  int wr_requests_done;
  int wr_errors_seen;
  logic [39:0] wr_next_addr[DMA_WR_CLIENTS];
  int unsigned serial;

  read_burst_t mem_reads[IDS][$];
  write_burst_t mem_writes[$];
  write_beat_t mem_wbeats[$];
  int mem_wbeat;
  response_t mem_responses[IDS][$];

  logic [7:0] wmem[logic [39:0]];  // written bytes

  int reads_in_flight;
  int max_reads_in_flight;
  logic [3:0] r_id_now;
  logic [3:0] b_id_now;

  // Throughput probes
  bit probe_on;
  longint probe_r_first;
  longint probe_r_last;
  int probe_r_beats;
  longint probe_w_first;
  longint probe_w_last;
  int probe_w_beats;
  bit probe_llr_on;
  int probe_llr_beats;
  longint probe_llr_start;  // cycle of the first beat inside the window
  longint probe_llr_end;
  longint probe_inflight_sum;

  bit quiet_check;
  bit ask_in_reset;
  logic rst_n_before;

  task automatic fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic clear_bench();
    for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
      rd_backlog[c].delete();
      rd_expect[c].delete();
      rd_split[c].delete();
      rd_split_beats[c] = 0;
      rd_beat[c] = 0;
      rd_sticky[c] = 1'b0;
      rd_issued_beats[c] = 0;
      rd_taken_beats[c] = 0;
    end
    for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
      wr_backlog[c].delete();
      wr_expect[c].delete();
      wr_split[c].delete();
      wr_split_beats[c] = 0;
      wr_data_backlog[c].delete();
      wr_acked_beats[c] = 0;
      wr_done_beats[c]  = 0;
    end
    for (int id = 0; id < IDS; id++) begin
      mem_reads[id].delete();
      mem_responses[id].delete();
    end
    mem_writes.delete();
    mem_wbeats.delete();
    mem_wbeat = 0;
    reads_in_flight = 0;
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY MODEL: READS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid <= 1'b0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= '0;
      axi_rlast <= 1'b0;
    end else begin
      // Address channel
      if (axi_arvalid && axi_arready) begin
        int client;
        read_burst_t burst;
        progress++;
        client = rd_client_of(axi_arid);
        if (client < 0) begin
          fail($sformatf("read with unknown ID %0d", axi_arid));
        end else begin
          if (axi_araddr[3:0] != 4'h0) fail("unaligned read address");
          if (axi_arsize != 3'd4) fail("read size is not 16 bytes");
          if (axi_arburst != 2'b01) fail("read burst is not INCR");
          if (axi_arlen > 8'd15) fail($sformatf("read burst of %0d beats", axi_arlen + 1));
          if (int'(axi_araddr[11:0]) + 16 * (int'(axi_arlen) + 1) > 4096) begin
            fail($sformatf("read burst at %h of %0d beats crosses 4 KB", axi_araddr, axi_arlen + 1
                 ));
          end

          // The bursts of a client cover its requests in order
          if (rd_split[client].size() == 0) begin
            fail($sformatf("read burst for client %0d without a request", client));
          end else begin
            request_t request;
            request = rd_split[client][0];
            if (axi_araddr != request.addr + 40'(16 * rd_split_beats[client])) begin
              fail($sformatf(
                   "client %0d read burst at %h, expected %h",
                   client,
                   axi_araddr,
                   request.addr + 40'(16 * rd_split_beats[client])
                   ));
            end
            rd_split_beats[client] += int'(axi_arlen) + 1;
            if (rd_split_beats[client] > beats_of(request.bytes)) begin
              fail($sformatf("client %0d read bursts exceed the request", client));
            end
            if (rd_split_beats[client] >= beats_of(request.bytes)) begin
              void'(rd_split[client].pop_front());
              rd_split_beats[client] = 0;
            end
          end

          rd_issued_beats[client] <= rd_issued_beats[client] + int'(axi_arlen) + 1;
          burst.addr = axi_araddr;
          burst.len = axi_arlen;
          burst.beat = '0;
          burst.ready_time = cycle + 64'(rand_range(latency_min, latency_max));
          mem_reads[axi_arid].push_back(burst);
          reads_in_flight++;
          if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
          if (reads_in_flight > AXI_MAX_READS) begin
            fail($sformatf("%0d reads in flight", reads_in_flight));
          end
        end
      end
      axi_arready <= chance(bus_ready_pct);

      // Data channel
      if (axi_rvalid && axi_rready) begin
        progress++;
        begin
          read_burst_t head;
          head = mem_reads[r_id_now][0];
          head.beat = head.beat + 8'd1;
          mem_reads[r_id_now][0] = head;
        end
        if (axi_rlast) begin
          void'(mem_reads[r_id_now].pop_front());
          reads_in_flight--;
        end
        if (probe_on) begin
          if (probe_r_beats == 0) probe_r_first = longint'(cycle);
          probe_r_last = longint'(cycle);
          probe_r_beats++;
        end
      end
      if (!axi_rvalid || axi_rready) begin
        bit found;
        int start;
        int id;
        found = 1'b0;
        id = 0;
        if (!chance(r_gap_pct)) begin
          start = int'(rand32() % IDS);
          for (int step = 0; step < IDS; step++) begin
            int candidate;
            candidate = (start + step) % IDS;
            if (!found && mem_reads[candidate].size() > 0 &&
                mem_reads[candidate][0].ready_time <= cycle) begin
              found = 1'b1;
              id = candidate;
            end
          end
        end
        if (found) begin
          read_burst_t burst;
          logic [39:0] addr;
          burst = mem_reads[id][0];
          addr  = burst.addr + 40'(16 * int'(burst.beat));
          r_id_now <= 4'(id);
          axi_rvalid <= 1'b1;
          axi_rid <= 4'(id);
          axi_rdata <= read_word(addr);
          axi_rresp <= read_fault(addr) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
          axi_rlast <= (burst.beat == burst.len);
        end else begin
          axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MEMORY MODEL: WRITES
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_bid <= '0;
      axi_bresp <= '0;
    end else begin
      // Address channel
      if (axi_awvalid && axi_awready) begin
        int client;
        write_burst_t burst;
        progress++;
        client = wr_client_of(axi_awid);
        if (client < 0) begin
          fail($sformatf("write with unknown ID %0d", axi_awid));
        end else begin
          if (axi_awaddr[3:0] != 4'h0) fail("unaligned write address");
          if (axi_awsize != 3'd4) fail("write size is not 16 bytes");
          if (axi_awburst != 2'b01) fail("write burst is not INCR");
          if (axi_awlen > 8'd15) fail($sformatf("write burst of %0d beats", axi_awlen + 1));
          if (int'(axi_awaddr[11:0]) + 16 * (int'(axi_awlen) + 1) > 4096) begin
            fail($sformatf("write burst at %h of %0d beats crosses 4 KB", axi_awaddr, axi_awlen + 1
                 ));
          end
          if (wr_split[client].size() == 0) begin
            fail($sformatf("write burst for client %0d without a request", client));
          end else begin
            request_t request;
            request = wr_split[client][0];
            if (axi_awaddr != request.addr + 40'(16 * wr_split_beats[client])) begin
              fail($sformatf(
                   "client %0d write burst at %h, expected %h",
                   client,
                   axi_awaddr,
                   request.addr + 40'(16 * wr_split_beats[client])
                   ));
            end
            wr_split_beats[client] += int'(axi_awlen) + 1;
            if (wr_split_beats[client] > beats_of(request.bytes)) begin
              fail($sformatf("client %0d write bursts exceed the request", client));
            end
            if (wr_split_beats[client] >= beats_of(request.bytes)) begin
              void'(wr_split[client].pop_front());
              wr_split_beats[client] = 0;
            end
          end
          burst.id = axi_awid;
          burst.addr = axi_awaddr;
          burst.len = axi_awlen;
          burst.fault = 1'b0;
          for (int beat = 0; beat <= int'(axi_awlen); beat++) begin
            if (write_fault(axi_awaddr + 40'(16 * beat))) burst.fault = 1'b1;
          end
          mem_writes.push_back(burst);
        end
      end
      axi_awready <= chance(bus_ready_pct);

      // Data channel, which may run ahead of its address
      if (axi_wvalid && axi_wready) begin
        write_beat_t beat;
        progress++;
        beat.data = axi_wdata;
        beat.strb = axi_wstrb;
        beat.last = axi_wlast;
        mem_wbeats.push_back(beat);
        if (probe_on) begin
          if (probe_w_beats == 0) probe_w_first = longint'(cycle);
          probe_w_last = longint'(cycle);
          probe_w_beats++;
        end
      end
      axi_wready <= chance(bus_ready_pct);

      while (mem_writes.size() > 0 && mem_wbeats.size() > 0) begin
        write_burst_t burst;
        write_beat_t beat;
        logic [39:0] addr;
        burst = mem_writes[0];
        beat  = mem_wbeats.pop_front();
        addr  = burst.addr + 40'(16 * mem_wbeat);
        if (beat.last != (mem_wbeat == int'(burst.len))) begin
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst", beat.last, mem_wbeat, burst.len + 1));
        end
        if (!burst.fault) begin
          for (int lane = 0; lane < 16; lane++) begin
            if (beat.strb[lane]) wmem[addr+40'(lane)] = beat.data[8*lane+:8];
          end
        end
        if (mem_wbeat == int'(burst.len)) begin
          response_t response;
          response.len = burst.len;
          response.fault = burst.fault;
          response.ready_time = cycle + 64'(rand_range(latency_min, latency_max));
          mem_responses[burst.id].push_back(response);
          void'(mem_writes.pop_front());
          mem_wbeat = 0;
        end else begin
          mem_wbeat++;
        end
      end

      // Response channel
      if (axi_bvalid && axi_bready) begin
        response_t response;
        progress++;
        response = mem_responses[b_id_now].pop_front();
        wr_acked_beats[wr_client_of(b_id_now)] += int'(response.len) + 1;
      end
      if (!axi_bvalid || axi_bready) begin
        bit found;
        int start;
        int id;
        found = 1'b0;
        id = 0;
        if (!chance(b_gap_pct)) begin
          start = int'(rand32() % IDS);
          for (int step = 0; step < IDS; step++) begin
            int candidate;
            candidate = (start + step) % IDS;
            if (!found && mem_responses[candidate].size() > 0 &&
                mem_responses[candidate][0].ready_time <= cycle) begin
              found = 1'b1;
              id = candidate;
            end
          end
        end
        if (found) begin
          b_id_now <= 4'(id);
          axi_bvalid <= 1'b1;
          axi_bid <= 4'(id);
          axi_bresp <= mem_responses[id][0].fault ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        end else begin
          axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ CLIENTS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      // Clients may already ask while the block is in reset
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        rd_req_valid[c]  <= ask_in_reset && (rd_backlog[c].size() > 0);
        rd_req_addr[c]   <= (rd_backlog[c].size() > 0) ? rd_backlog[c][0].addr : '0;
        rd_req_bytes[c]  <= (rd_backlog[c].size() > 0) ? rd_backlog[c][0].bytes : '0;
        rd_data_ready[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        bit presenting;

        // Requests
        presenting = rd_req_valid[c];
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          request_t request;
          progress++;
          request = rd_backlog[c].pop_front();
          rd_expect[c].push_back(request);
          rd_split[c].push_back(request);
          presenting = 1'b0;
        end
        if (!presenting) begin
          if (rd_backlog[c].size() > 0 && !chance(request_gap_pct)) begin
            rd_req_valid[c] <= 1'b1;
            rd_req_addr[c]  <= rd_backlog[c][0].addr;
            rd_req_bytes[c] <= rd_backlog[c][0].bytes;
          end else begin
            rd_req_valid[c] <= 1'b0;
          end
        end

        // Data
        if (rd_data_valid[c] && rd_data_ready[c]) begin
          progress++;
          rd_taken_beats[c] <= rd_taken_beats[c] + 1;
          if (probe_llr_on && c == RD_LLR) begin
            probe_llr_beats++;
            if (probe_llr_beats == SLOW_SKIP_BEATS + 1) probe_llr_start = longint'(cycle);
            probe_llr_end = longint'(cycle);
          end
          if (rd_expect[c].size() == 0) begin
            fail($sformatf("client %0d read beat without a request", c));
          end else begin
            request_t request;
            logic [39:0] addr;
            bit expect_err;
            bit expect_last;
            request = rd_expect[c][0];
            addr = request.addr + 40'(16 * rd_beat[c]);
            expect_err = rd_sticky[c] || read_fault(addr);
            expect_last = (rd_beat[c] == beats_of(request.bytes) - 1);
            if (rd_data[c] !== read_word(addr)) begin
              fail($sformatf(
                   "client %0d beat %0d of %h: data %h, expected %h",
                   c,
                   rd_beat[c],
                   request.addr,
                   rd_data[c],
                   read_word(
                       addr
                   )
                   ));
            end
            if (rd_data_err[c] !== expect_err) begin
              fail($sformatf(
                   "client %0d beat %0d of %h: error flag %b, expected %b",
                   c,
                   rd_beat[c],
                   request.addr,
                   rd_data_err[c],
                   expect_err
                   ));
            end
            if (rd_data_last[c] !== expect_last) begin
              fail($sformatf(
                   "client %0d beat %0d of %h: last %b, expected %b",
                   c,
                   rd_beat[c],
                   request.addr,
                   rd_data_last[c],
                   expect_last
                   ));
            end
            if (expect_err) rd_errors_seen++;
            rd_beats_checked++;
            rd_sticky[c] = expect_err;
            rd_beat[c]++;
            if (expect_last) begin
              void'(rd_expect[c].pop_front());
              rd_beat[c]   = 0;
              rd_sticky[c] = 1'b0;
              rd_requests_done++;
            end
          end
        end
        rd_data_ready[c] <= chance(sink_ready_pct);
      end
    end
  end

  // Buffer room: beats promised to a client never exceed its buffer
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        if (rd_issued_beats[c] - rd_taken_beats[c] > rd_buffer(c)) begin
          fail($sformatf(
               "client %0d has %0d beats outstanding with a buffer of %0d",
               c,
               rd_issued_beats[c] - rd_taken_beats[c],
               rd_buffer(
                   c
               )
               ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE CLIENTS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        wr_req_valid[c] <= ask_in_reset && (wr_backlog[c].size() > 0);
        wr_req_addr[c] <= (wr_backlog[c].size() > 0) ? wr_backlog[c][0].addr : '0;
        wr_req_bytes[c] <= (wr_backlog[c].size() > 0) ? wr_backlog[c][0].bytes : '0;
        wr_data_valid[c] <= 1'b0;
        wr_data[c] <= '0;
      end
    end else begin
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        bit presenting;

        // Requests
        presenting = wr_req_valid[c];
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          request_t request;
          progress++;
          request = wr_backlog[c].pop_front();
          wr_expect[c].push_back(request);
          wr_split[c].push_back(request);
          for (int beat = 0; beat < beats_of(request.bytes); beat++) begin
            data_slot_t slot;
            slot.serial = request.serial;
            slot.beat   = 16'(beat);
            wr_data_backlog[c].push_back(slot);
          end
          presenting = 1'b0;
        end
        if (!presenting) begin
          if (wr_backlog[c].size() > 0 && !chance(request_gap_pct)) begin
            wr_req_valid[c] <= 1'b1;
            wr_req_addr[c]  <= wr_backlog[c][0].addr;
            wr_req_bytes[c] <= wr_backlog[c][0].bytes;
          end else begin
            wr_req_valid[c] <= 1'b0;
          end
        end

        // Data
        presenting = wr_data_valid[c];
        if (wr_data_valid[c] && wr_data_ready[c]) begin
          progress++;
          void'(wr_data_backlog[c].pop_front());
          presenting = 1'b0;
        end
        if (!presenting) begin
          if (wr_data_backlog[c].size() > 0 && !chance(data_gap_pct)) begin
            wr_data_valid[c] <= 1'b1;
            wr_data[c] <= write_word(
                c, wr_data_backlog[c][0].serial, int'(wr_data_backlog[c][0].beat)
            );
          end else begin
            wr_data_valid[c] <= 1'b0;
          end
        end

        // Completions
        if (wr_done_valid[c]) begin
          progress++;
          if (wr_expect[c].size() == 0) begin
            fail($sformatf("client %0d write done without a request", c));
          end else begin
            request_t request;
            bit expect_err;
            int beats;
            request = wr_expect[c].pop_front();
            beats = beats_of(request.bytes);
            expect_err = 1'b0;
            for (int beat = 0; beat < beats; beat++) begin
              if (write_fault(request.addr + 40'(16 * beat))) expect_err = 1'b1;
            end
            wr_done_beats[c] += beats;
            if (wr_acked_beats[c] < wr_done_beats[c]) begin
              fail($sformatf(
                   "client %0d write done before its B responses (%0d of %0d beats)",
                   c,
                   wr_acked_beats[c],
                   wr_done_beats[c]
                   ));
            end
            if (wr_done_err[c] !== expect_err) begin
              fail($sformatf(
                   "client %0d write %h done error %b, expected %b",
                   c,
                   request.addr,
                   wr_done_err[c],
                   expect_err
                   ));
            end
            if (expect_err) wr_errors_seen++;
            if (!expect_err) begin
              for (int offset = 0; offset < 16 * beats; offset++) begin
                logic [ 39:0] addr;
                logic [127:0] word;
                addr = request.addr + 40'(offset);
                word = write_word(c, request.serial, offset / 16);
                if (offset < int'(request.bytes)) begin
                  if (!wmem.exists(addr) || wmem[addr] !== word[8*(offset%16)+:8]) begin
                    fail(
                        $sformatf(
                        "client %0d byte %0d of %h not written as expected", c, offset, request.addr
                        ));
                  end
                end else if (wmem.exists(addr)) begin
                  fail($sformatf(
                       "client %0d byte %0d of %h written past %0d bytes",
                       c,
                       offset,
                       request.addr,
                       request.bytes
                       ));
                end
              end
            end
            wr_requests_done++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESET BEHAVIOUR
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (quiet_check) begin
      if (axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0 || axi_arvalid !== 1'b0 ||
          axi_bready !== 1'b0 || axi_rready !== 1'b0) begin
        fail("AXI valid or ready high in reset or in the first cycle after it");
      end
      for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
        if (rd_req_ready[c] !== 1'b0) fail($sformatf("read client %0d request ready in reset", c));
      end
      for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
        if (wr_req_ready[c] !== 1'b0 || wr_data_ready[c] !== 1'b0) begin
          fail($sformatf("write client %0d ready in reset", c));
        end
      end
    end
  end

  // Ready outputs stay high out of reset, so read data never backs up
  always @(posedge clk) begin
    if (rst_n && rst_n_before && (axi_rready !== 1'b1 || axi_bready !== 1'b1)) begin
      fail("RREADY or BREADY low out of reset");
    end
    rst_n_before <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // HANDSHAKE RULES
  // ---------------------------------------------------------------------------
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ) && $stable(
      axi_arid
  ));

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ) && $stable(
      axi_awid
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ));

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic logic [39:0] read_address();
    logic [39:0] addr;
    logic [31:0] high;
    logic [31:0] low;
    high = rand32();
    low  = rand32();
    addr = {1'b0, high[6:0], low[31:4], 4'h0};
    if (chance(35)) begin
      high = rand32();
      addr[11:0] = {4'hF, high[7:4], 4'h0};
    end
    return addr;
  endfunction

  function automatic logic [15:0] read_bytes(int client);
    case (client)
      RD_DESC:  return chance(70) ? 16'd32 : 16'(rand_range(1, 64));
      RD_LLR:   return chance(20) ? 16'(rand_range(1024, 8192)) : 16'(rand_range(1, 700));
      RD_TABLE: return 16'(rand_range(1, 1024));
      default:  return 16'(rand_range(1, 214));
    endcase
  endfunction

  function automatic logic [15:0] write_bytes();
    return chance(15) ? 16'(rand_range(512, 3000)) : 16'(rand_range(1, 400));
  endfunction

  task automatic add_read(int client, logic [39:0] addr, logic [15:0] bytes);
    request_t request;
    request.addr   = addr;
    request.bytes  = bytes;
    request.serial = serial++;
    rd_backlog[client].push_back(request);
  endtask

  task automatic add_write(int client, logic [15:0] bytes);
    request_t request;
    logic [39:0] addr;
    addr = wr_next_addr[client] + 40'(16 * rand_range(0, 8));
    if (chance(30)) begin
      addr = {addr[39:12] + 28'd1, 12'h000} + 40'(16 * rand_range(0, 20)) - 40'(16 * 20);
      if (addr < wr_next_addr[client]) addr = addr + 40'h1000;
    end
    request.addr = addr;
    request.bytes = bytes;
    request.serial = serial++;
    wr_next_addr[client] = addr + 40'(16 * beats_of(bytes));
    wr_backlog[client].push_back(request);
  endtask

  function automatic bit all_done();
    for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
      if (rd_backlog[c].size() != 0 || rd_expect[c].size() != 0) return 1'b0;
    end
    for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
      if (wr_backlog[c].size() != 0 || wr_expect[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_done(string phase);
    int unsigned start;
    int unsigned last_progress;
    int unsigned stall;
    start = 0;
    stall = 0;
    last_progress = progress;
    while (!all_done()) begin
      @(posedge clk);
      start++;
      if (progress == last_progress) begin
        stall++;
      end else begin
        stall = 0;
        last_progress = progress;
      end
      if (stall > STALL_LIMIT || start > PHASE_CYCLE_LIMIT) begin
        fail($sformatf("watchdog: phase %s stuck after %0d cycles", phase, start));
        for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
          $display("  read client %0d: %0d to issue, %0d open", c, rd_backlog[c].size(),
                   rd_expect[c].size());
        end
        for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
          $display("  write client %0d: %0d to issue, %0d open", c, wr_backlog[c].size(),
                   wr_expect[c].size());
        end
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic set_random_bus();
    bus_ready_pct = rand_range(40, 95);
    latency_min = 1;
    latency_max = rand_range(4, 40);
    r_gap_pct = rand_range(0, 40);
    b_gap_pct = rand_range(0, 40);
    sink_ready_pct = rand_range(30, 100);
    request_gap_pct = rand_range(0, 60);
    data_gap_pct = rand_range(0, 40);
  endtask

  task automatic load_random_traffic(int reads_per_client, int writes_per_client);
    for (int c = 0; c < DMA_RD_CLIENTS; c++) begin
      for (int n = 0; n < reads_per_client; n++) add_read(c, read_address(), read_bytes(c));
    end
    for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
      for (int n = 0; n < writes_per_client; n++) add_write(c, write_bytes());
    end
  endtask

  // Reset for some cycles, with new requests waiting from the first cycle
  // after it; the bench drops everything that was in flight.
  task automatic reset_with_traffic(int count, int reads_per_client, int writes_per_client);
    ask_in_reset = 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    clear_bench();
    quiet_check <= 1'b1;
    load_random_traffic(reads_per_client, writes_per_client);
    ask_in_reset = 1'b1;
    repeat (count - 1) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    quiet_check <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic finish_test(bit expect_errors);
    $display("reads: %0d requests, %0d beats, %0d flagged; writes: %0d requests, %0d flagged",
             rd_requests_done, rd_beats_checked, rd_errors_seen, wr_requests_done, wr_errors_seen);
    $display("most reads in flight: %0d", max_reads_in_flight);
    if (expect_errors && (rd_errors_seen == 0 || wr_errors_seen == 0))
      fail("no error was injected");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

  // LLR stream at long memory latency, consumer always ready
  task automatic long_latency_stream();
    int peak_before;
    longint window;
    int window_beats;
    peak_before = max_reads_in_flight;
    max_reads_in_flight = 0;
    bus_ready_pct = 100;
    r_gap_pct = 0;
    sink_ready_pct = 100;
    request_gap_pct = 0;
    fault_permille = 0;
    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    probe_llr_beats = 0;
    probe_inflight_sum = 0;
    probe_llr_on = 1'b1;
    for (int n = 0; n < SLOW_REQUESTS; n++) begin
      add_read(RD_LLR, 40'h00_0100_0000 + 40'(n * SLOW_BYTES), 16'(SLOW_BYTES));
    end
    wait_done("long latency");
    probe_llr_on = 1'b0;
    window = probe_llr_end - probe_llr_start + 1;
    window_beats = probe_llr_beats - SLOW_SKIP_BEATS;
    $display(
        "long latency: %0d reads in flight at most, %0d beats in %0d cycles, %0.2f reads in flight on average",
        max_reads_in_flight, window_beats, window, real'(probe_inflight_sum) / real'(window));
    if (max_reads_in_flight != AXI_MAX_READS) begin
      fail($sformatf(
           "long latency: %0d reads in flight at most, expected %0d",
           max_reads_in_flight,
           AXI_MAX_READS
           ));
    end
    if (probe_llr_beats != SLOW_REQUESTS * beats_of(16'(SLOW_BYTES))) begin
      fail($sformatf("long latency: %0d LLR beats taken", probe_llr_beats));
    end else if (longint'(window_beats) != window) begin
      fail(
          $sformatf(
          "long latency: %0d beats in %0d cycles, expected one beat per cycle", window_beats, window
          ));
    end
    if (peak_before > max_reads_in_flight) max_reads_in_flight = peak_before;
  endtask

  initial begin
    int unsigned seed;
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (seed == 0) seed = 1;
    rng_state = seed;
    $display("dma bench seed %0d", seed);

    errors = 0;
    progress = 0;
    serial = 0;
    rd_requests_done = 0;
    rd_beats_checked = 0;
    rd_errors_seen = 0;
    wr_requests_done = 0;
    wr_errors_seen = 0;
    max_reads_in_flight = 0;
    probe_on = 1'b0;
    probe_llr_on = 1'b0;
    quiet_check = 1'b0;
    fault_salt = {rand32(), rand32()};
    for (int c = 0; c < DMA_WR_CLIENTS; c++) begin
      wr_next_addr[c] = WRITE_REGION + WRITE_REGION_STEP * c;
    end
    set_random_bus();
    fault_permille = 0;
    clear_bench();

    // Reset at start, with the clients already asking
    rst_n = 1'b0;
    ask_in_reset = 1'b0;
    @(posedge clk);
    reset_with_traffic(4, 2, 2);
    wait_done("start");

    if (test_name == "long_latency") begin
      long_latency_stream();
      finish_test(1'b0);
    end else if (test_name != "all") begin
      fail($sformatf("unknown test %s", test_name));
      finish_test(1'b0);
    end

    // Directed bursts at 4 KB boundaries
    fault_permille = 0;
    add_read(RD_LLR, 40'h00_1234_5FF0, 16'd16);
    add_read(RD_LLR, 40'h00_1234_5FF0, 16'd17);
    add_read(RD_LLR, 40'h00_1234_5F10, 16'd256);
    add_read(RD_LLR, 40'h00_1234_5F00, 16'd257);
    add_read(RD_DESC, 40'h7F_FFFF_FFE0, 16'd32);
    add_read(RD_TABLE, 40'h00_0000_0000, 16'd1024);
    add_read(RD_PAYLOAD, 40'h00_0000_0FF0, 16'd1);
    add_write(WR_JOB, 16'd1);
    add_write(WR_JOB, 16'd15);
    add_write(WR_JOB, 16'd16);
    add_write(WR_JOB, 16'd17);
    add_write(WR_ENC, 16'd4096);
    add_write(WR_ENC, 16'd33);
    wait_done("boundaries");

    // Random traffic with error injection
    for (int round = 0; round < 4; round++) begin
      set_random_bus();
      fault_permille = (round == 0) ? 0 : rand_range(5, 60);
      load_random_traffic(30, 30);
      wait_done($sformatf("random %0d", round));
    end

    // Read throughput of one client on a ready bus
    bus_ready_pct = 100;
    latency_min = 8;
    latency_max = 8;
    r_gap_pct = 0;
    b_gap_pct = 0;
    sink_ready_pct = 100;
    request_gap_pct = 0;
    data_gap_pct = 0;
    fault_permille = 0;
    probe_r_beats = 0;
    probe_w_beats = 0;
    probe_on = 1'b1;
    add_read(RD_LLR, 40'h00_0040_0000, 16'd8192);
    wait_done("read throughput");
    probe_on = 1'b0;
    if (probe_r_beats != 512 || probe_r_last - probe_r_first + 1 != longint'(probe_r_beats)) begin
      fail($sformatf(
           "read stream of %0d beats took %0d cycles",
           probe_r_beats,
           probe_r_last - probe_r_first + 1
           ));
    end else begin
      $display("read stream: 512 beats in 512 cycles");
    end

    // Write throughput of one client on a ready bus
    probe_r_beats = 0;
    probe_w_beats = 0;
    probe_on = 1'b1;
    add_write(WR_ENC, 16'd8192);
    wait_done("write throughput");
    probe_on = 1'b0;
    if (probe_w_beats != 512 || probe_w_last - probe_w_first + 1 != longint'(probe_w_beats)) begin
      fail($sformatf(
           "write stream of %0d beats took %0d cycles",
           probe_w_beats,
           probe_w_last - probe_w_first + 1
           ));
    end else begin
      $display("write stream: 512 beats in 512 cycles");
    end

    long_latency_stream();

    // Reset in mid-traffic, then traffic from the first cycle after it
    set_random_bus();
    fault_permille = 20;
    load_random_traffic(20, 20);
    repeat (rand_range(200, 600)) @(posedge clk);
    reset_with_traffic(4, 10, 10);
    wait_done("after reset");

    finish_test(1'b1);
  end

  always @(posedge clk) begin
    if (probe_llr_on && probe_llr_beats > SLOW_SKIP_BEATS) begin
      probe_inflight_sum += longint'(reads_in_flight);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1;
    end
  end

endmodule
