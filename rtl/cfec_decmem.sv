// Decision memory of decided u bits per path, with parity-check registers.
module cfec_decmem
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_init,
    input logic [DM_SLOT_W-1:0] i_dm_slot,

    // SURVIVOR UPDATE
    input  logic                       i_upd_valid,
    input  logic       [$clog2(L)-1:0] i_upd_parent  [L],
    input  leaf_bits_t                 i_upd_beta    [L],
    input  logic       [        L-1:0] i_upd_live,
    input  logic       [    IDX_W-1:0] i_upd_first,
    input  logic       [   LOG2_W-1:0] i_upd_log2size,
    input  logic                       i_upd_last,
    input  leaf_type_e                 i_upd_kind,
    output logic       [        L-1:0] o_pc_bit,

    // END OF DECODE
    input logic i_capture,

    // DECISION READ PORT
    input  logic [DM_SLOT_W-1:0] i_rd_slot,
    input  logic [   SLOT_W-1:0] i_rd_path,
    input  logic [          3:0] i_rd_row,
    output logic [ DM_ROW_W-1:0] o_rd_data
);

  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned ROWS = DM_ROWS_PER_CB;
  localparam int unsigned ROW_INDEX_W = $clog2(ROWS);
  localparam int unsigned OFFSET_W = $clog2(DM_ROW_W);
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [PATH_W-1:0] path_t;
  typedef logic [DM_ROW_W-1:0] row_t;

  // ---------------------------------------------------------------------------
  // LEAF U BITS
  // ---------------------------------------------------------------------------
  // One 64-bit network serves every leaf size, because the transform of a zero-extended
  // leaf is the zero-extended transform of the leaf.
  function automatic leaf_bits_t polar_transform(input leaf_bits_t bits);
    leaf_bits_t x;
    x = bits;
    for (int span = 1; span < LEAF_MAX; span = span * 2) begin
      for (int index = 0; index < LEAF_MAX; index++) begin
        if ((index & span) == 0) begin
          x[index] = x[index] ^ x[index+span];
        end
      end
    end
    return x;
  endfunction

  leaf_bits_t leaf_u[L];

  always_comb begin
    for (int path = 0; path < L; path++) begin
      leaf_u[path] = polar_transform(i_upd_beta[path]);
    end
  end

  // ---------------------------------------------------------------------------
  // OPEN ROWS AND ROW POINTERS
  // ---------------------------------------------------------------------------
  row_t                    open_r      [L];
  row_t                    open_nxt    [L];
  path_t                   rowptr_r    [L] [ROWS];
  path_t                   rowptr_nxt  [L] [ROWS];
  logic  [          L-1:0] live_r;
  logic                    row_done;
  logic  [ROW_INDEX_W-1:0] upd_row;
  logic  [   OFFSET_W-1:0] upd_offset;
  logic  [   OFFSET_W-1:0] leaf_span;
  row_t                    leaf_mask;
  logic                    write_r;
  logic  [ROW_INDEX_W-1:0] write_row_r;

  assign upd_row    = i_upd_first[IDX_W-1-:ROW_INDEX_W];
  assign upd_offset = i_upd_first[OFFSET_W-1:0];
  assign leaf_span  = OFFSET_W'((1 << i_upd_log2size) - 1);
  assign row_done   = i_upd_last || (&(upd_offset | leaf_span));

  always_comb begin
    for (int index = 0; index < DM_ROW_W; index++) begin
      leaf_mask[index] = ((OFFSET_W'(index) | leaf_span) == (upd_offset | leaf_span));
    end
  end

  // Init is folded in here rather than into the flops' reset, so the reset port reaches the
  // pointer flops directly and not through the survivor update logic.
  always_comb begin
    open_nxt   = open_r;
    rowptr_nxt = rowptr_r;
    if (i_init) begin
      for (int path = 0; path < L; path++) begin
        open_nxt[path] = '0;
        for (int row = 0; row < ROWS; row++) begin
          rowptr_nxt[path][row] = path_t'(path);
        end
      end
    end else if (i_upd_valid) begin
      for (int path = 0; path < L; path++) begin
        open_nxt[path] = (open_r[i_upd_parent[path]] & ~leaf_mask) |
            ((row_t'(leaf_u[path]) << upd_offset) & leaf_mask);
        rowptr_nxt[path] = rowptr_r[i_upd_parent[path]];
        if (row_done) begin
          rowptr_nxt[path][upd_row] = path_t'(path);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= L'(1);
      write_r <= 1'b0;
      for (int path = 0; path < L; path++) begin
        open_r[path] <= '0;
        for (int row = 0; row < ROWS; row++) begin
          rowptr_r[path][row] <= path_t'(path);
        end
      end
    end else begin
      write_r  <= i_upd_valid && row_done && !i_init;
      open_r   <= open_nxt;
      rowptr_r <= rowptr_nxt;
      if (i_init) begin
        live_r <= L'(1);
      end else if (i_upd_valid) begin
        live_r <= i_upd_live;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd_valid) begin
      write_row_r <= upd_row;
    end
  end

  // ---------------------------------------------------------------------------
  // PARITY-CHECK REGISTERS
  // ---------------------------------------------------------------------------
  // A leaf of S indices rotates the register S times in one cycle. The u bits of offsets
  // that are equal mod 5 land in one position, so the register takes the parity of each
  // class and then rotates by S mod 5. Frozen u bits of a valid leaf are zero and need no mask.
  typedef logic [PC_REG_W-1:0] pc_reg_t;

  function automatic logic [PC_REG_W-1:0][LEAF_MAX-1:0] class_mask_table();
    logic [PC_REG_W-1:0][LEAF_MAX-1:0] table_value;
    table_value = '0;
    for (int index = 0; index < LEAF_MAX; index++) begin
      table_value[index%PC_REG_W][index] = 1'b1;
    end
    return table_value;
  endfunction

  localparam logic [PC_REG_W-1:0][LEAF_MAX-1:0] CLASS_MASK = class_mask_table();

  // bit j of the result is bit j + places of the value
  function automatic pc_reg_t rotate(input pc_reg_t value, input logic [2:0] places);
    pc_reg_t result;
    result = value;
    for (int step = 1; step < PC_REG_W; step++) begin
      if (places == 3'(step)) begin
        result = (value >> step) | (value << (PC_REG_W - step));
      end
    end
    return result;
  endfunction

  pc_reg_t       pc_r       [L];
  pc_reg_t       leaf_parity[L];
  logic    [2:0] leaf_turn;
  logic          feed;

  assign feed = (i_upd_kind != LEAF_PC);

  always_comb begin
    leaf_turn = 3'd1;
    for (int size = 0; size <= MAX_FAST_LOG2; size++) begin
      if (i_upd_log2size == LOG2_W'(size)) begin
        leaf_turn = 3'((1 << size) % PC_REG_W);
      end
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      for (int class_index = 0; class_index < PC_REG_W; class_index++) begin
        leaf_parity[path][class_index] = feed && (^(leaf_u[path] & CLASS_MASK[class_index]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      for (int path = 0; path < L; path++) begin
        pc_r[path] <= '0;
      end
    end else if (i_upd_valid) begin
      for (int path = 0; path < L; path++) begin
        pc_reg_t fed;
        fed = pc_r[i_upd_parent[path]] ^
            {leaf_parity[path][PC_REG_W-2:0], leaf_parity[path][PC_REG_W-1]};
        pc_r[path] <= rotate(fed, leaf_turn);
      end
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      o_pc_bit[path] = pc_r[path][1];
    end
  end

  // ---------------------------------------------------------------------------
  // ROW POINTERS AT DECODE END
  // ---------------------------------------------------------------------------
  path_t end_ptr_r[DM_JOBS][L][ROWS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < DM_JOBS; slot++) begin
        for (int path = 0; path < L; path++) begin
          for (int row = 0; row < ROWS; row++) begin
            end_ptr_r[slot][path][row] <= path_t'(path);
          end
        end
      end
    end else if (i_capture) begin
      end_ptr_r[i_dm_slot] <= rowptr_r;
    end
  end

  // ---------------------------------------------------------------------------
  // ROW STORAGE
  // ---------------------------------------------------------------------------
  logic  [RAM_ADDR_W-1:0] wr_addr;
  logic  [RAM_ADDR_W-1:0] rd_addr;
  path_t                  rd_bank;
  path_t                  rd_bank_r;
  row_t                   bank_data [L];
  row_t                   rd_data_r;

  assign wr_addr = RAM_ADDR_W'({i_dm_slot, write_row_r});
  assign rd_addr = RAM_ADDR_W'({i_rd_slot, i_rd_row});
  assign rd_bank = end_ptr_r[i_rd_slot][i_rd_path[PATH_W-1:0]][i_rd_row];

  for (genvar bank = 0; bank < L; bank++) begin : g_bank
    cfec_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(DM_ROW_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (write_r && live_r[bank]),
        .i_wr_addr(wr_addr),
        .i_wr_data(open_r[bank]),
        .i_wr_mask('1),
        .i_rd_en  (!(write_r && (wr_addr == rd_addr))),
        .i_rd_addr(rd_addr),
        .o_rd_data(bank_data[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    rd_bank_r <= rd_bank;
    rd_data_r <= bank_data[rd_bank_r];
  end

  assign o_rd_data = rd_data_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  if (L < (1 << SLOT_W)) begin : g_path_check
    read_path_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) !$isunknown(
        i_rd_path
    ) |-> (i_rd_path < SLOT_W'(L)));
  end

  // a completed row is written once by the bank of every live path
  row_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_upd_valid && row_done) |=> write_r ##1 !write_r);

  capture_after_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_capture |-> !write_r && !i_upd_valid);

  // the row write takes i_dm_slot of its own cycle, so a new decode must not start under it
  init_after_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_init |-> !write_r);

  // a start, also one after a stop in mid-decode, finds open rows, row pointers and PC
  // registers of a fresh decode
  logic fresh;

  always_comb begin
    fresh = (live_r == L'(1));
    for (int path = 0; path < L; path++) begin
      if ((open_r[path] != '0) || (pc_r[path] != '0)) fresh = 1'b0;
      for (int row = 0; row < ROWS; row++) begin
        if (rowptr_r[path][row] != path_t'(path)) fresh = 1'b0;
      end
    end
  end

  init_fresh_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_init |=> fresh);

  leaf_size_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_upd_valid |-> (i_upd_log2size <= LOG2_W'(MAX_FAST_LOG2)));

  leaf_aligned_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_upd_valid |-> ((upd_offset & leaf_span) == '0));

  // u bits at the frozen positions of every live leaf are zero
  for (genvar path = 0; path < L; path++) begin : g_frozen_check
    leaf_bits_t leaf_ones;
    leaf_bits_t frozen;

    always_comb begin
      for (int index = 0; index < LEAF_MAX; index++) begin
        leaf_ones[index] = (index <= int'(leaf_span));
      end
      unique case (i_upd_kind)
        LEAF_RATE0: frozen = '1;
        LEAF_REP:   frozen = leaf_ones >> 1;
        LEAF_SPC:   frozen = leaf_bits_t'(1);
        default:    frozen = '0;
      endcase
    end

    frozen_u_zero_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_upd_valid && i_upd_live[path]) |-> ((leaf_u[path] & frozen) == '0));
  end
`endif

endmodule
