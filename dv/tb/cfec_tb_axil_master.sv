module cfec_tb_axil_master
  import cfec_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    output logic                   o_awvalid,
    input  logic                   i_awready,
    output logic [AXIL_ADDR_W-1:0] o_awaddr,
    output logic                   o_wvalid,
    input  logic                   i_wready,
    output logic [AXIL_DATA_W-1:0] o_wdata,
    output logic [            3:0] o_wstrb,
    input  logic                   i_bvalid,
    output logic                   o_bready,
    input  logic [            1:0] i_bresp,
    output logic                   o_arvalid,
    input  logic                   i_arready,
    output logic [AXIL_ADDR_W-1:0] o_araddr,
    input  logic                   i_rvalid,
    output logic                   o_rready,
    input  logic [AXIL_DATA_W-1:0] i_rdata,
    input  logic [            1:0] i_rresp
);

  // ---------------------------------------------------------------------------
  // KNOBS AND STATE
  // ---------------------------------------------------------------------------
  int     gap_max = 3;  // random idle cycles before each channel
  int     timeout = 2000;
  bit     write_busy;
  bit     read_busy;
  longint last_write_cycle;  // W handshake of the latest write
  longint last_aw_cycle;
  longint last_b_cycle;  // B handshake of the latest write
  longint last_ar_cycle;
  int     errors;
  int     reset_count;
  bit     aborted;  // the latest transfer was cut by a reset

  initial begin
    o_awvalid = 1'b0;
    o_wvalid = 1'b0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_rready = 1'b0;
    o_awaddr = '0;
    o_wdata = '0;
    o_wstrb = '0;
    o_araddr = '0;
  end

  task automatic idle(int cycles);
    repeat (cycles) @(posedge i_clk);
  endtask

  function automatic int draw_gap();
    if (gap_max <= 0) return 0;
    return $urandom_range(gap_max, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // WRITE
  // ---------------------------------------------------------------------------
  // Address and data channels start independently after their own gaps. With
  // no_gap both are presented at the next clock edge.
  task automatic write_strobe(input int address, input int unsigned data, input logic [3:0] strobe,
                              output logic [1:0] resp, input bit no_gap = 0);
    int resets;
    while (write_busy) @(posedge i_clk);
    write_busy = 1;
    resets = reset_count;
    fork
      begin : address_phase
        int waited = 0;
        if (!no_gap) idle(draw_gap());
        @(posedge i_clk);
        o_awvalid <= 1'b1;
        o_awaddr <= AXIL_ADDR_W'(address);
        do begin
          @(posedge i_clk);
          waited++;
        end while (!(i_awready === 1'b1) && waited < timeout && resets == reset_count);
        if (waited >= timeout && resets == reset_count) begin
          $error("axil: AWREADY timeout at %h", address);
          errors++;
        end
        last_aw_cycle = i_cycle;
        o_awvalid <= 1'b0;
      end
      begin : data_phase
        int waited = 0;
        if (!no_gap) idle(draw_gap());
        @(posedge i_clk);
        o_wvalid <= 1'b1;
        o_wdata <= data;
        o_wstrb <= strobe;
        do begin
          @(posedge i_clk);
          waited++;
        end while (!(i_wready === 1'b1) && waited < timeout && resets == reset_count);
        if (waited >= timeout && resets == reset_count) begin
          $error("axil: WREADY timeout at %h", address);
          errors++;
        end
        last_write_cycle = i_cycle;
        o_wvalid <= 1'b0;
      end
    join
    begin
      int waited = 0;
      o_bready <= 1'b1;
      while (!(i_bvalid === 1'b1) && waited < timeout && resets == reset_count) begin
        @(posedge i_clk);
        waited++;
      end
      if (waited >= timeout && resets == reset_count) begin
        $error("axil: no B response at %h", address);
        errors++;
      end
      if (resets == reset_count && $isunknown(i_bresp)) begin
        $error("axil: unknown B response %b at %h", i_bresp, address);
        errors++;
      end
      resp = i_bresp;
      last_b_cycle = i_cycle;
      @(posedge i_clk);
      o_bready <= 1'b0;
    end
    aborted = (resets != reset_count);
    if (aborted) resp = 2'bxx;
    write_busy = 0;
  endtask

  task automatic write(input int address, input int unsigned data);
    logic [1:0] resp;
    write_strobe(address, data, 4'hF, resp);
    if (!aborted && resp !== 2'b00) begin
      $error("axil: write %h=%h got resp %0d", address, data, resp);
      errors++;
    end
  endtask

  task automatic write_expect(input int address, input int unsigned data, input logic [1:0] expect_resp);
    logic [1:0] resp;
    write_strobe(address, data, 4'hF, resp);
    if (!aborted && resp !== expect_resp) begin
      $error("axil: write %h got resp %0d, expected %0d", address, resp, expect_resp);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  task automatic read_resp(input int address, output int unsigned data, output logic [1:0] resp,
                           input bit no_gap = 0);
    int waited = 0;
    int resets;
    while (read_busy) @(posedge i_clk);
    read_busy = 1;
    resets = reset_count;
    if (!no_gap) idle(draw_gap());
    @(posedge i_clk);
    o_arvalid <= 1'b1;
    o_araddr <= AXIL_ADDR_W'(address);
    do begin
      @(posedge i_clk);
      waited++;
    end while (!(i_arready === 1'b1) && waited < timeout && resets == reset_count);
    if (waited >= timeout && resets == reset_count) begin
      $error("axil: ARREADY timeout at %h", address);
      errors++;
    end
    last_ar_cycle = i_cycle;
    o_arvalid <= 1'b0;
    o_rready <= 1'b1;
    waited = 0;
    while (!(i_rvalid === 1'b1) && waited < timeout && resets == reset_count) begin
      @(posedge i_clk);
      waited++;
    end
    if (waited >= timeout && resets == reset_count) begin
      $error("axil: no R response at %h", address);
      errors++;
    end
    // Unknown bits would read as 0 in the two-state result
    if (resets == reset_count && $isunknown({i_rdata, i_rresp})) begin
      $error("axil: unknown R data %h resp %b at %h", i_rdata, i_rresp, address);
      errors++;
    end
    data = i_rdata;
    resp = i_rresp;
    @(posedge i_clk);
    o_rready <= 1'b0;
    aborted = (resets != reset_count);
    if (aborted) resp = 2'bxx;
    read_busy = 0;
  endtask

  task automatic read(input int address, output int unsigned data);
    logic [1:0] resp;
    read_resp(address, data, resp);
    if (!aborted && resp !== 2'b00) begin
      $error("axil: read %h got resp %0d", address, resp);
      errors++;
    end
  endtask

  task automatic read_expect(input int address, input int unsigned mask, input int unsigned expect_data,
                             input string name = "");
    int unsigned data;
    read(address, data);
    if (!aborted && (data & mask) !== (expect_data & mask)) begin
      $error("axil: %s at %h reads %h, expected %h under mask %h", name, address, data, expect_data,
             mask);
      errors++;
    end
  endtask

  task automatic read_expect_resp(input int address, input logic [1:0] expect_resp);
    int unsigned data;
    logic [1:0] resp;
    read_resp(address, data, resp);
    if (!aborted && resp !== expect_resp) begin
      $error("axil: read %h got resp %0d, expected %0d", address, resp, expect_resp);
      errors++;
    end
  endtask

  // A reset that starts during a transfer abandons it with its channels idle.
  always @(negedge i_rst_n) reset_count++;

endmodule
