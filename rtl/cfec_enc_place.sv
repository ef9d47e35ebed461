// Code-context reads and placement of the information and parity-check bits into u.
module cfec_enc_place
  import cfec_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_start,
    input  link_e                                 i_link,
    input  logic [                       K_W-1:0] i_k,
    input  logic [                    LOG2_W-1:0] i_log2n,
    // Code context
    output logic                                  o_ctx_req_valid,
    input  logic                                  i_ctx_req_ready,
    output logic                                  o_ctx_req_il,
    output logic [            ENC_CTX_ADDR_W-1:0] o_ctx_req_addr,
    input  logic                                  i_ctx_rsp_valid,
    input  logic [                  DM_ROW_W-1:0] i_ctx_info_row,
    input  logic [                  DM_ROW_W-1:0] i_ctx_pc_row,
    input  logic [ENC_IL_LANES-1:0][    IL_W-1:0] i_ctx_il,
    // Interleaver entries to the information source
    output logic                                  o_il_valid,
    output logic [ENC_IL_LANES-1:0][    IL_W-1:0] o_il,
    // Information bits
    input  logic [                  DM_ROW_W-1:0] i_bits,
    input  logic [                           7:0] i_fill,
    output logic                                  o_take,
    output logic [        $clog2(DM_ROW_W):0]     o_take_count,
    // Rows of u, index order
    output logic                                  o_row_valid,
    input  logic                                  i_row_ready,
    output logic [                  DM_ROW_W-1:0] o_row,
    output logic                                  o_row_last
);

  localparam int unsigned ROW_W = DM_ROW_W;
  localparam int unsigned COUNT_W = $clog2(ROW_W) + 1;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = ROW_W / GROUP;
  localparam int unsigned ROW_FIFO_DEPTH = 4;
  localparam int unsigned FIFO_COUNT_W = $clog2(ROW_FIFO_DEPTH + 1);
  localparam int unsigned ADDR_W = ENC_CTX_ADDR_W;
  localparam int unsigned INDEX_W = ADDR_W + 1;
  localparam int unsigned CLASSES = PC_REG_W;

  // Rows are queued with their information-bit counts, which keeps the
  // popcount off the path from the queue head to the bit deposit.
  typedef struct packed {
    logic                           last;
    logic [COUNT_W-1:0]             ones;
    logic [GROUPS-1:0][COUNT_W-1:0] base;  // information bits below each group
    logic [ROW_W-1:0]               pc;
    logic [ROW_W-1:0]               info;
  } row_entry_t;

  row_entry_t row_in;
  row_entry_t row_head;
  logic row_empty;
  logic row_last_head;

  // ---------------------------------------------------------------------------
  // READ REQUESTS
  // ---------------------------------------------------------------------------
  // Downlink blocks read their interleaver groups first, then the bitmap rows.
  logic active_r;
  logic [INDEX_W-1:0] il_groups_r;
  logic [INDEX_W-1:0] reads_r;  // interleaver groups plus rows
  logic [INDEX_W-1:0] req_index_r;
  logic [INDEX_W-1:0] rsp_index_r;
  logic [FIFO_COUNT_W:0] rows_pending_r;  // requested and not yet in the queue
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic req_row;
  logic req_fire;
  logic rsp_row;
  logic row_push;
  logic row_pop;

  logic [INDEX_W-1:0] start_groups;
  logic [INDEX_W-1:0] start_rows;

  assign start_groups = (i_link == LINK_DL) ?
      INDEX_W'((i_k + K_W'(ENC_IL_LANES - 1)) >> $clog2(ENC_IL_LANES)) : '0;
  assign start_rows = (i_log2n > LOG2_W'($clog2(ROW_W))) ?
      (INDEX_W'(1) << (i_log2n - LOG2_W'($clog2(ROW_W)))) : INDEX_W'(1);
  assign req_row = req_index_r >= il_groups_r;
  assign o_ctx_req_valid = active_r && (req_index_r != reads_r) &&
      (!req_row || ((32'(rows_pending_r) + 32'(fifo_count)) < ROW_FIFO_DEPTH));
  assign o_ctx_req_il = !req_row;
  assign o_ctx_req_addr = req_row ? ADDR_W'(req_index_r - il_groups_r) : ADDR_W'(req_index_r);
  assign req_fire = o_ctx_req_valid && i_ctx_req_ready;
  assign rsp_row = rsp_index_r >= il_groups_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      il_groups_r <= '0;
      reads_r <= '0;
      req_index_r <= '0;
      rsp_index_r <= '0;
      rows_pending_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      il_groups_r <= start_groups;
      reads_r <= start_groups + start_rows;
      req_index_r <= '0;
      rsp_index_r <= '0;
      rows_pending_r <= '0;
    end else begin
      if (req_fire) begin
        req_index_r <= req_index_r + 1'b1;
      end
      if (i_ctx_rsp_valid) begin
        rsp_index_r <= rsp_index_r + 1'b1;
      end
      rows_pending_r <= rows_pending_r + (FIFO_COUNT_W + 1)'(req_fire && req_row) -
          (FIFO_COUNT_W + 1)'(row_push);
      if (row_pop && row_last_head) begin
        active_r <= 1'b0;
      end
    end
  end

  // Responses are registered before any use, because the context data
  // arrives late in the cycle.
  logic rsp_valid_r;
  logic rsp_row_r;
  logic rsp_last_r;
  logic [ROW_W-1:0] rsp_info_r;
  logic [ROW_W-1:0] rsp_pc_r;
  logic [ENC_IL_LANES-1:0][IL_W-1:0] rsp_il_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_ctx_rsp_valid && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctx_rsp_valid) begin
      rsp_row_r  <= rsp_row;
      rsp_last_r <= (rsp_index_r + 1'b1) == reads_r;
      rsp_info_r <= i_ctx_info_row;
      rsp_pc_r   <= i_ctx_pc_row;
      rsp_il_r   <= i_ctx_il;
    end
  end

  assign row_push = rsp_valid_r && rsp_row_r;
  assign o_il_valid = rsp_valid_r && !rsp_row_r;
  assign o_il = rsp_il_r;

  // ---------------------------------------------------------------------------
  // ROW QUEUE
  // ---------------------------------------------------------------------------
  logic [GROUPS-1:0][3:0] group_ones;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      group_ones[g] = 4'($countones(rsp_info_r[g*GROUP+:GROUP]));
    end
    row_in.last = rsp_last_r;
    row_in.pc = rsp_pc_r;
    row_in.info = rsp_info_r;
    for (int g = 0; g < int'(GROUPS); g++) begin
      row_in.base[g] = '0;
      for (int h = 0; h < g; h++) begin
        row_in.base[g] = row_in.base[g] + COUNT_W'(group_ones[h]);
      end
    end
    row_in.ones = row_in.base[GROUPS-1] + COUNT_W'(group_ones[GROUPS-1]);
  end

  // The head row sits in a register of its own, so that the bit deposit starts
  // from flops and not from the queue's read multiplexer. The rows behind it
  // wait in a queue one shorter, and the two together keep the depth and the
  // timing of a plain queue of ROW_FIFO_DEPTH.
  localparam int unsigned BODY_DEPTH = ROW_FIFO_DEPTH - 1;
  localparam int unsigned BODY_COUNT_W = $clog2(BODY_DEPTH + 1);

  row_entry_t head_r;
  logic head_valid_r;
  row_entry_t body_head;
  logic body_empty;
  logic body_push;
  logic body_pop;
  logic [BODY_COUNT_W-1:0] body_count;

  assign body_pop = row_pop && !body_empty;
  assign body_push = row_push && head_valid_r && !(row_pop && body_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (row_pop) begin
      head_valid_r <= !body_empty || row_push;
    end else if (row_push) begin
      head_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (body_pop) begin
      head_r <= body_head;
    end else if (row_push && (!head_valid_r || row_pop)) begin
      head_r <= row_in;
    end
  end

  cfec_fifo #(
      .WIDTH($bits(row_entry_t)),
      .DEPTH(BODY_DEPTH)
  ) u_rows (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (body_push),
      .i_push_data(row_in),
      .o_full     (),
      .i_pop      (body_pop),
      .o_pop_data (body_head),
      .o_empty    (body_empty),
      .o_count    (body_count)
  );

  assign row_head = head_r;
  assign row_empty = !head_valid_r;
  assign row_last_head = head_r.last;
  assign fifo_count = FIFO_COUNT_W'(head_valid_r) + FIFO_COUNT_W'(body_count);

  // ---------------------------------------------------------------------------
  // BIT DEPOSIT
  // ---------------------------------------------------------------------------
  // Information bit j of the row takes window bit rank(j), the number of
  // information positions below j.
  logic [COUNT_W-1:0] row_ones;
  logic [ROW_W-1:0] deposit;

  assign row_ones = row_head.ones;

  always_comb begin
    for (int j = 0; j < int'(ROW_W); j++) begin
      logic [COUNT_W-1:0] rank;
      rank = row_head.base[j/GROUP];
      for (int i = (j / GROUP) * GROUP; i < j; i++) begin
        rank = rank + COUNT_W'(row_head.info[i]);
      end
      deposit[j] = row_head.info[j] && i_bits[rank[COUNT_W-2:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  logic s1_valid_r;
  logic [ROW_W-1:0] s1_info_r;
  logic [ROW_W-1:0] s1_pc_r;
  logic s1_last_r;
  logic s2_valid_r;
  logic [ROW_W-1:0] s2_row_r;
  logic s2_last_r;
  logic s1_move;
  logic s2_move;

  assign s2_move = s1_valid_r && (!s2_valid_r || i_row_ready);
  assign s1_move = !row_empty && (32'(i_fill) >= 32'(row_ones)) && (!s1_valid_r || s2_move);
  assign row_pop = s1_move;
  assign o_take = s1_move;
  assign o_take_count = row_ones;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else if (i_start) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      if (s1_move) begin
        s1_valid_r <= 1'b1;
      end else if (s2_move) begin
        s1_valid_r <= 1'b0;
      end
      if (s2_move) begin
        s2_valid_r <= 1'b1;
      end else if (i_row_ready) begin
        s2_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move) begin
      s1_info_r <= deposit;
      s1_pc_r   <= row_head.pc;
      s1_last_r <= row_head.last;
    end
  end

  // ---------------------------------------------------------------------------
  // PARITY-CHECK BITS
  // ---------------------------------------------------------------------------
  // class_r[m] holds the parity of the earlier information bits whose index
  // is congruent to row position m modulo 5. A row of 64 moves the phase by
  // 4, so the classes rotate between rows.
  logic [CLASSES-1:0] class_r;
  logic [CLASSES-1:0] class_row;
  logic [ROW_W-1:0] pc_value;

  always_comb begin
    class_row = class_r;
    for (int j = 0; j < int'(ROW_W); j++) begin
      class_row[j%CLASSES] = class_row[j%CLASSES] ^ s1_info_r[j];
    end

    for (int j = 0; j < int'(ROW_W); j++) begin
      pc_value[j] = class_r[j%CLASSES];
      for (int i = j % CLASSES; i < j; i += CLASSES) begin
        pc_value[j] = pc_value[j] ^ s1_info_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_r <= '0;
    end else if (i_start) begin
      class_r <= '0;
    end else if (s2_move) begin
      for (int m = 0; m < int'(CLASSES); m++) begin
        class_r[m] <= class_row[(m+ROW_W)%CLASSES];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_move) begin
      s2_row_r  <= s1_info_r | (s1_pc_r & pc_value);
      s2_last_r <= s1_last_r;
    end
  end

  assign o_row_valid = s2_valid_r;
  assign o_row = s2_row_r;
  assign o_row_last = s2_last_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_rst_n && o_ctx_req_valid && !i_ctx_req_ready && !i_start |=> o_ctx_req_valid && $stable(
      {o_ctx_req_il, o_ctx_req_addr}
  ));

  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_ctx_rsp_valid |-> active_r && (rsp_index_r < req_index_r));

  a_row_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      row_push |-> 32'(fifo_count) < ROW_FIFO_DEPTH);

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) !body_empty |-> head_valid_r);

  a_pc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      s1_move |-> (row_head.pc & row_head.info) == '0);
`endif

endmodule
