// Row pointer copy of the decision memory at L = 4 for the prover.
module cfec_decmem_formal
  import cfec_pkg::*;
#(
    parameter int unsigned L     = 4,
    parameter int unsigned LOG2N = 8
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_init,
    input logic       [DM_SLOT_W-1:0] i_dm_slot,
    // survivor updates
    input logic                       i_upd_valid,
    input logic       [$clog2(L)-1:0] i_upd_parent  [L],
    input leaf_bits_t                 i_upd_beta    [L],
    input logic       [        L-1:0] i_upd_live,
    input logic       [    IDX_W-1:0] i_upd_first,
    input logic       [   LOG2_W-1:0] i_upd_log2size,
    input logic                       i_upd_last,
    input leaf_type_e                 i_upd_kind,
    input logic                       i_capture,
    // decision read, held for the whole run
    input logic       [DM_SLOT_W-1:0] i_rd_slot,
    input logic       [   SLOT_W-1:0] i_rd_path,
    input logic       [          3:0] i_rd_row,
    // token each bank writes into a row
    input logic       [        L-1:0] i_token
);

  // ---------------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------------
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned ROWS = DM_ROWS_PER_CB;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned USED_ROWS = (1 << LOG2N) / DM_ROW_W;
  localparam int unsigned SLOTS = DM_JOBS;
  localparam int unsigned OFFSET_W = $clog2(DM_ROW_W);

  typedef logic [PATH_W-1:0] path_t;

  // ---------------------------------------------------------------------------
  // RESET AT START
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  logic checking;
  assign checking = started_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // DEVICE UNDER PROOF
  // ---------------------------------------------------------------------------
  logic [DM_SLOT_W-1:0] rd_slot_r;
  logic [   SLOT_W-1:0] rd_path_r;
  logic [          3:0] rd_row_r;
  logic [        L-1:0] pc_bit;
  logic [ DM_ROW_W-1:0] rd_data;

  // The read port changes no other state, so one address held for the whole run checks
  // every captured row at every cycle.
  cfec_decmem #(
      .L(L)
  ) u_dm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (i_init),
      .i_dm_slot     (i_dm_slot),
      .i_upd_valid   (i_upd_valid),
      .i_upd_parent  (i_upd_parent),
      .i_upd_beta    (i_upd_beta),
      .i_upd_live    (i_upd_live),
      .i_upd_first   (i_upd_first),
      .i_upd_log2size(i_upd_log2size),
      .i_upd_last    (i_upd_last),
      .i_upd_kind    (i_upd_kind),
      .o_pc_bit      (pc_bit),
      .i_capture     (i_capture),
      .i_rd_slot     (rd_slot_r),
      .i_rd_path     (rd_path_r),
      .i_rd_row      (rd_row_r),
      .o_rd_data     (rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_slot_r <= i_rd_slot;
      rd_path_r <= i_rd_path;
      rd_row_r  <= i_rd_row;
    end
  end

  // ---------------------------------------------------------------------------
  // DECODE STATE
  // ---------------------------------------------------------------------------
  logic [        L-1:0] live_r;
  logic [DM_SLOT_W-1:0] slot_r;  // slot of the decode since init
  logic                 ended_r;  // captured, no update until the next init
  logic                 row_done;
  logic [    ROW_W-1:0] upd_row;
  logic                 write_r;  // row write follows a completing update
  logic [ OFFSET_W-1:0] leaf_span;

  assign leaf_span = OFFSET_W'((1 << i_upd_log2size) - 1);
  assign row_done  = i_upd_last || (&(i_upd_first[OFFSET_W-1:0] | leaf_span));
  assign upd_row   = i_upd_first[IDX_W-1-:ROW_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      live_r  <= L'(1);
      slot_r  <= i_dm_slot;
      ended_r <= 1'b0;
    end else begin
      if (i_upd_valid) begin
        live_r <= i_upd_live;
      end
      if (i_capture) begin
        ended_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= i_upd_valid && row_done && !i_init;
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT CONTRACT
  // ---------------------------------------------------------------------------
  logic parents_live;

  always_comb begin
    parents_live = 1'b1;
    for (int path = 0; path < L; path++) begin
      if (i_upd_live[path] && !live_r[i_upd_parent[path]]) parents_live = 1'b0;
    end
  end

  reset_first_m :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Aligned leaves of up to 64 bits inside the code
  leaf_m :
  assume property (@(posedge i_clk) !i_upd_valid ||
      ((i_upd_log2size <= LOG2_W'(MAX_FAST_LOG2)) &&
       ((i_upd_first[OFFSET_W-1:0] & leaf_span) == '0) &&
       (i_upd_first < IDX_W'(1 << LOG2N))));

  // Survivors descend from live paths.
  parents_live_m :
  assume property (@(posedge i_clk) !i_upd_valid || parents_live);

  // The capture follows the last row write, and the decode slot is held from init to init.
  capture_m :
  assume property (@(posedge i_clk) !i_capture || (!write_r && !i_upd_valid));

  // A row write still pending at init would take the new decode's slot.
  init_m :
  assume property (@(posedge i_clk) !i_init || !write_r);

  slot_held_m :
  assume property (@(posedge i_clk) i_init || !i_rst_n || (i_dm_slot == slot_r));

  ended_m :
  assume property (@(posedge i_clk) !ended_r || i_init || !i_upd_valid);

  read_path_m :
  assume property (@(posedge i_clk) !checking || (rd_path_r < SLOT_W'(L)));

  // ---------------------------------------------------------------------------
  // TOKENS OF EACH ROW
  // ---------------------------------------------------------------------------
  // A token stands for the data of a row write. The store mirrors the row memories at the
  // write ports the unit drives, and each path keeps the tokens its own line wrote. As in the
  // unit, a row write in the cycle of an update lands before the update copies. A completing
  // update points every path at its own bank a cycle before the row lands there, so the row is
  // unknown in between.
  logic [    SLOTS-1:0][USED_ROWS-1:0] store_r       [L];
  logic [USED_ROWS-1:0]                line_r        [L];
  logic [USED_ROWS-1:0]                known_r       [L];  // row written since init
  logic [USED_ROWS-1:0]                line_written  [L];
  logic [USED_ROWS-1:0]                known_written [L];
  logic [        L-1:0]                bank_write;
  logic [    ROW_W-1:0]                write_row;
  logic [DM_SLOT_W-1:0]                write_slot;
  logic                                write_tracked;

  for (genvar bank = 0; bank < L; bank++) begin : g_port
    assign bank_write[bank] = u_dm.g_bank[bank].u_ram.i_wr_en;
  end

  assign write_slot    = u_dm.wr_addr[ROW_W+:DM_SLOT_W];
  assign write_row     = u_dm.wr_addr[ROW_W-1:0];
  assign write_tracked = (write_row < ROW_W'(USED_ROWS));

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < L; bank++) begin
      if (bank_write[bank] && write_tracked) begin
        store_r[bank][write_slot][write_row] <= i_token[bank];
      end
    end
  end

  always_comb begin
    line_written  = line_r;
    known_written = known_r;
    for (int bank = 0; bank < L; bank++) begin
      if (bank_write[bank] && write_tracked) begin
        line_written[bank][write_row]  = i_token[bank];
        known_written[bank][write_row] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      for (int path = 0; path < L; path++) begin
        known_r[path] <= '0;
      end
    end else if (i_upd_valid) begin
      for (int path = 0; path < L; path++) begin
        line_r[path]  <= line_written[i_upd_parent[path]];
        known_r[path] <= known_written[i_upd_parent[path]];
        if (row_done && (upd_row < ROW_W'(USED_ROWS))) begin
          known_r[path][upd_row] <= 1'b0;
        end
      end
    end else begin
      line_r  <= line_written;
      known_r <= known_written;
    end
  end

  // Token of the read row at capture. An init in the capture cycle starts over the same slot.
  logic captured_r;
  logic end_known_r;
  logic end_token_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= 1'b0;
    end else if (i_init && (i_dm_slot == rd_slot_r)) begin
      captured_r <= 1'b0;
    end else if (i_capture && (i_dm_slot == rd_slot_r)) begin
      captured_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_capture && (i_dm_slot == rd_slot_r)) begin
      end_known_r <= live_r[rd_path_r[PATH_W-1:0]] &&
          (rd_row_r < 4'(USED_ROWS)) && known_r[rd_path_r[PATH_W-1:0]][rd_row_r];
      end_token_r <= line_r[rd_path_r[PATH_W-1:0]][rd_row_r];
    end
  end

  // ---------------------------------------------------------------------------
  // RESTART
  // ---------------------------------------------------------------------------
  // An init may follow a stop in mid-decode, which leaves its slot without a capture.
  logic restarted_r;

  always_ff @(posedge i_clk) begin
    restarted_r <= i_rst_n && i_init;
  end

  // ---------------------------------------------------------------------------
  // PROPERTY TERMS
  // ---------------------------------------------------------------------------
  logic         live_ok;
  logic         fresh_ok;
  logic [L-1:0] write_owned;
  logic [L-1:0] line_ok;
  logic         read_ok;

  always_comb begin
    live_ok = (u_dm.live_r == live_r) && (u_dm.write_r == write_r);

    // A row write goes to the decode's slot, and every path names its own bank for that row.
    for (int bank = 0; bank < L; bank++) begin
      write_owned[bank] = !bank_write[bank] || (write_r && live_r[bank] && (write_slot == slot_r) &&
                                                 (u_dm.rowptr_r[bank][write_row] == path_t'(bank)));
    end

    for (int path = 0; path < L; path++) begin
      line_ok[path] = 1'b1;
      for (int row = 0; row < USED_ROWS; row++) begin
        if (known_r[path][row] &&
            (store_r[u_dm.rowptr_r[path][row]][slot_r][row] != line_r[path][row])) begin
          line_ok[path] = 1'b0;
        end
      end
    end

    // one live path, open rows and PC registers clear, every row on the path's own bank
    fresh_ok = (u_dm.live_r == L'(1)) && !u_dm.write_r;
    for (int path = 0; path < L; path++) begin
      if ((u_dm.open_r[path] != '0) || (u_dm.pc_r[path] != '0)) fresh_ok = 1'b0;
      for (int row = 0; row < ROWS; row++) begin
        if (u_dm.rowptr_r[path][row] != path_t'(path)) fresh_ok = 1'b0;
      end
    end

    read_ok = !captured_r || !end_known_r ||
        (store_r[u_dm.rd_bank][rd_slot_r][rd_row_r[$clog2(USED_ROWS)-1:0]] == end_token_r);
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  live_matches_a :
  assert property (@(posedge i_clk) !checking || live_ok);

  write_owned_a :
  assert property (@(posedge i_clk) !checking || (&write_owned));

  // Every live path's rows still hold what its own line wrote.
  line_intact_a :
  assert property (@(posedge i_clk) !checking || (&(line_ok | ~live_r)));

  // A captured row reads back from the bank its path's line wrote.
  read_own_row_a :
  assert property (@(posedge i_clk) !checking || read_ok);

  restart_fresh_a :
  assert property (@(posedge i_clk) !checking || !restarted_r || fresh_ok);

  // After the capture nothing is written, so the captured rows stay.
  ended_quiet_a :
  assert property (@(posedge i_clk) !checking || !ended_r || !write_r);

  captured_ended_a :
  assert property (@(posedge i_clk) !checking || !captured_r || (slot_r != rd_slot_r) || ended_r);

  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  // a captured row read from a bank its path inherited, while another decode runs
  borrowed_read_c :
  cover property (@(posedge i_clk) checking && captured_r && end_known_r &&
      (u_dm.rd_bank != rd_path_r[PATH_W-1:0]) && (slot_r != rd_slot_r) && write_r);

endmodule
