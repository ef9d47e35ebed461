// Read data buffer of one DMA client, with the credits that keep a burst from overrunning it.
module cfec_dma_buffer
  import cfec_pkg::*;
#(
    parameter int unsigned DEPTH = 16,  // beats
    localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Room for the pending burst
    input  logic [   BURST_W-1:0] i_burst_beats,
    output logic                  o_room,
    input  logic                  i_reserve,
    // Beats from the read channel
    input  logic                  i_push,
    input  logic [AXI_DATA_W-1:0] i_push_data,
    input  logic                  i_push_last,       // last beat of the request
    input  logic                  i_push_err,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  i_push_burst_end,  // last beat of the burst, for words only
    /* verilator lint_on UNUSEDSIGNAL */
    // Client
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic [AXI_DATA_W-1:0] o_data,
    output logic                  o_last,
    output logic                  o_err
);

  typedef struct packed {
    logic last;
    logic err;
  } beat_flags_t;

  beat_flags_t push_flags;
  logic        pop;

  assign push_flags.last = i_push_last;
  assign push_flags.err = i_push_err;
  assign pop = o_valid && i_ready;

  if (DEPTH * (AXI_DATA_W + $bits(beat_flags_t)) <= 4096) begin : g_beats
    // -------------------------------------------------------------------------
    // FLOP QUEUE
    // -------------------------------------------------------------------------
    localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);

    typedef struct packed {
      logic [AXI_DATA_W-1:0] data;
      beat_flags_t           flags;
    } beat_t;

    beat_t                beat_in;
    beat_t                beat_out;
    logic                 empty;
    logic  [CREDIT_W-1:0] credit_r;
    logic  [CREDIT_W-1:0] credit_nxt;

    assign beat_in.data  = i_push_data;
    assign beat_in.flags = push_flags;

    cfec_fifo #(
        .WIDTH($bits(beat_t)),
        .DEPTH(DEPTH)
    ) u_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (i_push),
        .i_push_data(beat_in),
        .o_full     (),
        .i_pop      (pop),
        .o_pop_data (beat_out),
        .o_empty    (empty),
        .o_count    ()
    );

    assign o_valid = !empty;
    assign o_data  = beat_out.data;
    assign o_last  = beat_out.flags.last;
    assign o_err   = beat_out.flags.err;

    // Credits are free beats not yet promised to a burst
    assign o_room  = credit_r >= CREDIT_W'(i_burst_beats);

    always_comb begin
      credit_nxt = credit_r;
      if (i_reserve) begin
        credit_nxt = credit_nxt - CREDIT_W'(i_burst_beats);
      end
      if (pop) begin
        credit_nxt = credit_nxt + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r <= CREDIT_W'(DEPTH);
      end else begin
        credit_r <= credit_nxt;
      end
    end

`ifndef SYNTHESIS
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(DEPTH));
`endif

  end else begin : g_words
    // -------------------------------------------------------------------------
    // WORD ORGANIZATION
    // -------------------------------------------------------------------------
    // Two beats share a 256-bit word, so one beat in and one beat out per cycle
    // costs one write and one read every other cycle. Words alternate between
    // two one-port banks. A write always wins its bank, because RREADY is never
    // lowered, and a fetch of the same bank waits one cycle.
    localparam int unsigned WORDS = DEPTH / 2;
    localparam int unsigned BANK_WORDS = WORDS / 2;
    localparam int unsigned WORD_W = $clog2(WORDS);
    localparam int unsigned STORED_W = $clog2(WORDS + 1);
    localparam int unsigned OUT_WORDS = 4;
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_WORDS + 1);
    localparam int unsigned CREDIT_W = $clog2(WORDS + 1);

    typedef struct packed {
      logic        pair;  // high half holds a beat
      beat_flags_t high;
      beat_flags_t low;
    } word_flags_t;

    typedef struct packed {
      logic [AXI_DATA_W-1:0] high;
      logic [AXI_DATA_W-1:0] low;
      word_flags_t           flags;
    } word_t;

    if ((DEPTH < 8) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_bad_depth
      $error("cfec_dma_buffer: %0d beats is not a power of two of at least 8", DEPTH);
    end

    // -------------------------------------------------------------------------
    // WRITE SIDE
    // -------------------------------------------------------------------------
    // A burst that ends on a low half closes its word with an empty high half,
    // so no beat waits for a partner that may never come. Every burst then
    // starts a new word, and credits are counted in words.
    logic                           half_r;  // low half of the next word is held
    logic        [  AXI_DATA_W-1:0] low_data_r;
    beat_flags_t                    low_flags_r;
    logic        [      WORD_W-1:0] write_word_r;
    logic                           write;
    logic                           write_bank;
    logic        [2*AXI_DATA_W-1:0] write_data;
    word_flags_t                    write_flags;

    assign write = i_push && (half_r || i_push_burst_end);
    assign write_bank = write_word_r[0];
    assign write_data = {i_push_data, half_r ? low_data_r : i_push_data};
    assign write_flags.pair = half_r;
    assign write_flags.high = push_flags;
    assign write_flags.low = half_r ? low_flags_r : push_flags;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        half_r <= 1'b0;
        write_word_r <= '0;
      end else begin
        if (i_push) begin
          half_r <= !half_r && !i_push_burst_end;
        end
        if (write) begin
          write_word_r <= write_word_r + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_push && !half_r) begin
        low_data_r  <= i_push_data;
        low_flags_r <= push_flags;
      end
    end

    // -------------------------------------------------------------------------
    // FETCH SIDE
    // -------------------------------------------------------------------------
    logic [     WORD_W-1:0] fetch_word_r;
    logic [   STORED_W-1:0] stored_r;  // written and not yet fetched
    logic [   STORED_W-1:0] stored_nxt;
    logic                   fetch;
    logic                   fetch_bank;
    logic                   fetch_pending_r;  // read data on the bank outputs
    logic                   fetch_bank_r;
    logic [OUT_COUNT_W-1:0] out_count;

    // A fetch counts queue room from registers only, so the client's ready
    // never reaches the macro pins. Four words cover the two-cycle fetch and
    // one wait behind a write.
    assign fetch_bank = fetch_word_r[0];
    assign fetch = (stored_r != '0) && !(write && (write_bank == fetch_bank)) &&
        ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(fetch_pending_r) <
         (OUT_COUNT_W + 1)'(OUT_WORDS));

    always_comb begin
      stored_nxt = stored_r;
      if (write && !fetch) begin
        stored_nxt = stored_r + 1'b1;
      end else if (!write && fetch) begin
        stored_nxt = stored_r - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fetch_word_r <= '0;
        stored_r <= '0;
        fetch_pending_r <= 1'b0;
        fetch_bank_r <= 1'b0;
      end else begin
        if (fetch) begin
          fetch_word_r <= fetch_word_r + 1'b1;
        end
        stored_r <= stored_nxt;
        fetch_pending_r <= fetch;
        fetch_bank_r <= fetch_bank;
      end
    end

    // -------------------------------------------------------------------------
    // BANKS
    // -------------------------------------------------------------------------
    logic        [2*AXI_DATA_W-1:0] bank_data [2];
    word_flags_t                    bank_flags[2];

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic              write_here;
      logic              enable;
      logic [WORD_W-2:0] address;

      assign write_here = write && (write_bank == 1'(bank));
      assign enable = write_here || (fetch && (fetch_bank == 1'(bank)));
      assign address = write_here ? write_word_r[WORD_W-1:1] : fetch_word_r[WORD_W-1:1];

      cfec_ram_1p #(
          .DEPTH(BANK_WORDS),
          .WIDTH(2 * AXI_DATA_W)
      ) u_data (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (enable),
          .i_we   (write_here),
          .i_addr (address),
          .i_wdata(write_data),
          .o_rdata(bank_data[bank])
      );

      cfec_ram_1p #(
          .DEPTH(BANK_WORDS),
          .WIDTH($bits(word_flags_t))
      ) u_flags (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (enable),
          .i_we   (write_here),
          .i_addr (address),
          .i_wdata(write_flags),
          .o_rdata(bank_flags[bank])
      );
    end

    // -------------------------------------------------------------------------
    // OUTPUT QUEUE
    // -------------------------------------------------------------------------
    word_t out_in;
    word_t out_head;
    logic  out_empty;
    logic  out_pop;
    logic  high_next_r;  // low half of the head word already taken

    assign out_in.high  = bank_data[fetch_bank_r][2*AXI_DATA_W-1:AXI_DATA_W];
    assign out_in.low   = bank_data[fetch_bank_r][AXI_DATA_W-1:0];
    assign out_in.flags = bank_flags[fetch_bank_r];

    cfec_fifo #(
        .WIDTH($bits(word_t)),
        .DEPTH(OUT_WORDS)
    ) u_out (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (fetch_pending_r),
        .i_push_data(out_in),
        .o_full     (),
        .i_pop      (out_pop),
        .o_pop_data (out_head),
        .o_empty    (out_empty),
        .o_count    (out_count)
    );

    assign o_valid = !out_empty;
    assign o_data  = high_next_r ? out_head.high : out_head.low;
    assign o_last  = high_next_r ? out_head.flags.high.last : out_head.flags.low.last;
    assign o_err   = high_next_r ? out_head.flags.high.err : out_head.flags.low.err;
    assign out_pop = pop && (high_next_r || !out_head.flags.pair);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        high_next_r <= 1'b0;
      end else if (pop) begin
        high_next_r <= !high_next_r && out_head.flags.pair;
      end
    end

    // -------------------------------------------------------------------------
    // CREDITS
    // -------------------------------------------------------------------------
    // Free words not yet promised to a burst
    logic [CREDIT_W-1:0] credit_r;
    logic [CREDIT_W-1:0] credit_nxt;
    logic [CREDIT_W-1:0] burst_words;

    assign burst_words = (CREDIT_W'(i_burst_beats) + 1'b1) >> 1;
    assign o_room = credit_r >= burst_words;

    always_comb begin
      credit_nxt = credit_r;
      if (i_reserve) begin
        credit_nxt = credit_nxt - burst_words;
      end
      if (out_pop) begin
        credit_nxt = credit_nxt + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credit_r <= CREDIT_W'(WORDS);
      end else begin
        credit_r <= credit_nxt;
      end
    end

`ifndef SYNTHESIS
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(WORDS));

    a_no_overwrite :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> stored_r < STORED_W'(WORDS));

    a_words_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(credit_r) + int'(stored_r) + int'(fetch_pending_r) + int'(out_count) + int'(half_r) <= WORDS);

    a_idle_output :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_empty |-> !high_next_r);
`endif
  end

endmodule
