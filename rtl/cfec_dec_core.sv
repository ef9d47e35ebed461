// List decoder core with the sequencer, processing array, path memories, metric unit and sorter.
module cfec_dec_core
  import cfec_pkg::*;
#(
    parameter int unsigned L    = L_MAX,
    parameter bit          TAIL = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // START AND DONE
    input  logic              i_start_valid,
    output logic              o_start_ready,
    input  dec_start_t        i_start,
    output logic              o_done_valid,
    output logic       [15:0] o_done_cycles,

    // STOP
    input  logic i_stop,         // held until o_stop_ack and lowered in the cycle after it
    output logic o_stop_ack,
    output logic o_stop_aborted, // with o_stop_ack: a running decode was abandoned

    // CODE CONTEXT
    output logic  [      CTX_W-1:0] o_leaf_slot,
    output logic  [LEAF_ADDR_W-1:0] o_leaf_addr,
    input  leaf_t                   i_leaf,
    input  logic  [        IDX_W:0] i_leaf_count[DEC_CTX],
    input  logic                    i_sched_done[DEC_CTX],

    // CHANNEL BUFFER
    output logic    [HALF_W-1:0] o_ch_rd_half,
    output logic    [       4:0] o_ch_rd_grp [2],
    input  ch_llr_t              i_ch_rd_llr [2][PE_PER_PATH],

    // END CAPTURE
    output logic                    o_end_valid,
    output logic    [DM_SLOT_W-1:0] o_end_dm_slot,
    output metric_t                 o_end_metric [L],
    output logic                    o_end_live   [L],
    output logic    [         15:0] o_end_cycles,
    output logic    [  RETRY_W-1:0] o_end_attempt,
    output flip_list_t              o_end_flip,

    // DECISION-MEMORY READ
    input  logic [DM_SLOT_W-1:0] i_dm_rd_slot,
    input  logic [   SLOT_W-1:0] i_dm_rd_path,
    input  logic [          3:0] i_dm_rd_row,
    output logic [ DM_ROW_W-1:0] o_dm_rd_data
);

  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned CAND_W = $clog2(2 * L);

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  logic                       init;
  logic       [   LOG2_W-1:0] log2n;
  logic       [DM_SLOT_W-1:0] dm_slot;
  logic                       issue_valid;
  logic       [   LOG2_W-1:0] issue_stage;
  logic       [          3:0] issue_row;
  logic                       issue_src_macro;
  logic                       exec_step;
  logic                       exec_g;
  logic                       exec_combine;
  logic                       exec_leaf;
  logic                       exec_load;
  logic       [   LOG2_W-1:0] exec_stage;
  logic       [          3:0] exec_row;
  logic                       exec_src_ch;
  logic                       exec_narrow;
  logic                       exec_dst_macro;
  logic                       exec_final;
  leaf_type_e                 exec_leaf_kind;
  logic       [    IDX_W-1:0] exec_leaf_first;
  logic       [   LOG2_W-1:0] exec_leaf_log2size;
  logic                       exec_leaf_to_slot;
  logic                       exec_leaf_last;
  logic                       exec_leaf_tail;
  logic                       exec_leaf_capped;
  logic       [   SLOT_W-1:0] exec_leaf_forks;

  logic                       upd_valid;
  logic       [   PATH_W-1:0] upd_parent         [L];
  leaf_bits_t                 upd_beta           [L];
  logic       [        L-1:0] upd_live;
  logic       [    IDX_W-1:0] upd_first;
  logic       [   LOG2_W-1:0] upd_log2size;
  logic                       upd_to_slot;
  logic                       upd_last;
  leaf_type_e                 upd_kind;

  cfec_seq #(
      .TAIL(TAIL)
  ) u_seq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start_valid       (i_start_valid),
      .o_start_ready       (o_start_ready),
      .i_start             (i_start),
      .o_done_valid        (o_done_valid),
      .o_done_cycles       (o_done_cycles),
      .i_stop              (i_stop),
      .o_stop_ack          (o_stop_ack),
      .o_stop_aborted      (o_stop_aborted),
      .o_leaf_slot         (o_leaf_slot),
      .o_leaf_addr         (o_leaf_addr),
      .i_leaf              (i_leaf),
      .i_leaf_count        (i_leaf_count),
      .i_sched_done        (i_sched_done),
      .o_ch_rd_half        (o_ch_rd_half),
      .o_ch_rd_grp         (o_ch_rd_grp),
      .o_init              (init),
      .o_log2n             (log2n),
      .o_dm_slot           (dm_slot),
      .o_issue_valid       (issue_valid),
      .o_issue_stage       (issue_stage),
      .o_issue_row         (issue_row),
      .o_issue_src_macro   (issue_src_macro),
      .o_exec_step         (exec_step),
      .o_exec_g            (exec_g),
      .o_exec_combine      (exec_combine),
      .o_exec_leaf         (exec_leaf),
      .o_exec_load         (exec_load),
      .o_exec_stage        (exec_stage),
      .o_exec_row          (exec_row),
      .o_exec_src_ch       (exec_src_ch),
      .o_exec_narrow       (exec_narrow),
      .o_exec_dst_macro    (exec_dst_macro),
      .o_exec_final        (exec_final),
      .o_exec_leaf_kind    (exec_leaf_kind),
      .o_exec_leaf_first   (exec_leaf_first),
      .o_exec_leaf_log2size(exec_leaf_log2size),
      .o_exec_leaf_to_slot (exec_leaf_to_slot),
      .o_exec_leaf_last    (exec_leaf_last),
      .o_exec_leaf_tail    (exec_leaf_tail),
      .o_exec_leaf_capped  (exec_leaf_capped),
      .o_exec_leaf_forks   (exec_leaf_forks),
      .i_upd_valid         (upd_valid),
      .i_upd_last          (upd_last),
      .o_end_valid         (o_end_valid),
      .o_end_dm_slot       (o_end_dm_slot),
      .o_end_cycles        (o_end_cycles)
  );

  // ---------------------------------------------------------------------------
  // ARRAY AND LLR MEMORY
  // ---------------------------------------------------------------------------
  llr_t              rd_a     [L] [LANES];
  llr_t              rd_b     [L] [LANES];
  logic [ LANES-1:0] beta     [L];
  logic [     L-1:0] live;
  logic              wr_valid;
  logic [LOG2_W-1:0] wr_stage;
  logic [       3:0] wr_row;
  logic              wr_macro;
  llr_t              wr_llr   [L] [LANES];
  logic [     L-1:0] wr_mask;

  cfec_llr_mem #(
      .L(L)
  ) u_llr_mem (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init           (init),
      .i_issue_valid    (issue_valid),
      .i_issue_stage    (issue_stage),
      .i_issue_row      (issue_row),
      .i_issue_src_macro(issue_src_macro),
      .i_exec_stage     (exec_stage),
      .o_rd_a           (rd_a),
      .o_rd_b           (rd_b),
      .i_wr_valid       (wr_valid),
      .i_wr_stage       (wr_stage),
      .i_wr_row         (wr_row),
      .i_wr_macro       (wr_macro),
      .i_wr_llr         (wr_llr),
      .i_wr_mask        (wr_mask),
      .i_upd_valid      (upd_valid),
      .i_upd_parent     (upd_parent),
      .i_upd_live       (upd_live)
  );

  cfec_array #(
      .L(L)
  ) u_array (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_exec_step     (exec_step),
      .i_exec_g        (exec_g),
      .i_exec_src_ch   (exec_src_ch),
      .i_exec_narrow   (exec_narrow),
      .i_exec_stage    (exec_stage),
      .i_exec_row      (exec_row),
      .i_exec_dst_macro(exec_dst_macro),
      .i_rd_a          (rd_a),
      .i_rd_b          (rd_b),
      .i_ch_llr        (i_ch_rd_llr),
      .i_beta          (beta),
      .i_live          (live),
      .o_wr_valid      (wr_valid),
      .o_wr_stage      (wr_stage),
      .o_wr_row        (wr_row),
      .o_wr_macro      (wr_macro),
      .o_wr_llr        (wr_llr),
      .o_wr_mask       (wr_mask)
  );

  // ---------------------------------------------------------------------------
  // PARTIAL SUMS
  // ---------------------------------------------------------------------------
  cfec_psum #(
      .L(L)
  ) u_psum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (init),
      .i_log2n       (log2n),
      .i_exec_step   (exec_step),
      .i_exec_g      (exec_g),
      .i_exec_combine(exec_combine),
      .i_exec_stage  (exec_stage),
      .i_exec_row    (exec_row),
      .i_exec_final  (exec_final),
      .o_beta        (beta),
      .i_upd_valid   (upd_valid),
      .i_upd_parent  (upd_parent),
      .i_upd_beta    (upd_beta),
      .i_upd_live    (upd_live),
      .i_upd_first   (upd_first),
      .i_upd_log2size(upd_log2size),
      .i_upd_to_slot (upd_to_slot),
      .i_upd_last    (upd_last),
      .i_check       (o_end_valid)
  );

  // ---------------------------------------------------------------------------
  // METRIC AND SORTER
  // ---------------------------------------------------------------------------
  llr_t                 leaf_llr       [  L] [LEAF_MAX];
  logic    [     L-1:0] pc_bit;
  metric_t              metric         [  L];
  logic                 sort_valid;
  logic                 sort_again;
  metric_t              sort_metric    [2*L];
  logic                 sort_cand_valid[2*L];
  logic                 flip;
  logic    [   2*L-1:0] kept;
  logic                 surv_valid_out;
  logic                 surv_valid     [  L];
  logic    [CAND_W-1:0] surv_cand      [  L];
  metric_t              surv_metric    [  L];

  logic                       list_leaf;
  logic                       tail_leaf;
  logic                       list_upd_valid;
  logic       [   PATH_W-1:0] list_upd_parent  [L];
  leaf_bits_t                 list_upd_beta    [L];
  logic       [        L-1:0] list_upd_live;
  logic       [    IDX_W-1:0] list_upd_first;
  logic       [   LOG2_W-1:0] list_upd_log2size;
  logic                       list_upd_to_slot;
  logic                       list_upd_last;
  leaf_type_e                 list_upd_kind;
  logic                       tail_upd_valid;
  logic       [   PATH_W-1:0] tail_upd_parent  [L];
  leaf_bits_t                 tail_upd_beta    [L];
  logic       [        L-1:0] tail_upd_live;
  logic       [    IDX_W-1:0] tail_upd_first;
  logic       [   LOG2_W-1:0] tail_upd_log2size;
  logic                       tail_upd_to_slot;
  logic                       tail_upd_last;
  leaf_type_e                 tail_upd_kind;

  // ---------------------------------------------------------------------------
  // LEAF LLRS
  // ---------------------------------------------------------------------------
  // The leaf's stage vector is the last row the array wrote, except that a 64-bit leaf takes its
  // lower half from the row written a cycle earlier and a leaf that is the whole code takes the
  // channel LLRs, which are the same for every path.
  localparam int unsigned WIDE_STAGE = 6;  // stage of 64-bit leaves, written as two rows

  llr_t    low_r        [L][LANES];
  ch_llr_t channel_r    [2][LANES];
  logic    from_channel_r;
  logic    row_low_now;

  always_ff @(posedge i_clk) begin
    if (wr_valid && (wr_stage == LOG2_W'(WIDE_STAGE)) && (wr_row == '0)) begin
      low_r <= wr_llr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exec_load) begin
      channel_r <= i_ch_rd_llr;
    end
  end

  // A flop drives the leaf mux select, whose fanout is every leaf lane of every path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init) begin
      from_channel_r <= 1'b0;
    end else if (exec_load) begin
      from_channel_r <= 1'b1;
    end
  end
  assign row_low_now  = wr_valid && (wr_row == '0);

  always_comb begin
    for (int path = 0; path < L; path++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (from_channel_r) begin
          leaf_llr[path][lane]       = llr_t'(channel_r[0][lane]);
          leaf_llr[path][lane+LANES] = llr_t'(channel_r[1][lane]);
        end else begin
          leaf_llr[path][lane]       = row_low_now ? wr_llr[path][lane] : low_r[path][lane];
          leaf_llr[path][lane+LANES] = wr_llr[path][lane];
        end
      end
    end
  end

  cfec_metric #(
      .L(L)
  ) u_metric (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init           (init),
      .i_leaf_valid     (list_leaf),
      .i_leaf_kind      (exec_leaf_kind),
      .i_leaf_first     (exec_leaf_first),
      .i_leaf_log2size  (exec_leaf_log2size),
      .i_leaf_to_slot   (exec_leaf_to_slot),
      .i_leaf_last      (exec_leaf_last),
      .i_leaf_capped    (exec_leaf_capped),
      .i_leaf_forks     (exec_leaf_forks),
      .i_llr            (leaf_llr),
      .i_pc_bit         (pc_bit),
      .o_sort_valid     (sort_valid),
      .o_sort_metric    (sort_metric),
      .o_sort_cand_valid(sort_cand_valid),
      .o_sort_again     (sort_again),
      .i_sort_valid     (surv_valid_out),
      .i_surv_valid     (surv_valid),
      .i_surv_cand      (surv_cand),
      .i_surv_metric    (surv_metric),
      .i_flip           (flip),
      .i_kept           (kept),
      .o_upd_valid      (list_upd_valid),
      .o_upd_parent     (list_upd_parent),
      .o_upd_beta       (list_upd_beta),
      .o_upd_live       (list_upd_live),
      .o_upd_first      (list_upd_first),
      .o_upd_log2size   (list_upd_log2size),
      .o_upd_to_slot    (list_upd_to_slot),
      .o_upd_last       (list_upd_last),
      .o_upd_kind       (list_upd_kind),
      .o_metric         (metric),
      .o_live           (live)
  );

  // ---------------------------------------------------------------------------
  // TAIL MODE
  // ---------------------------------------------------------------------------
  // A tail leaf never reaches the metric unit, and the sequencer issues nothing between a leaf
  // and its update, so the two update sources are never active together.
  assign tail_leaf = TAIL && exec_leaf && exec_leaf_tail;
  assign list_leaf = exec_leaf && !tail_leaf;

  if (TAIL) begin : g_tail
    cfec_tail #(
        .L(L)
    ) u_tail (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_leaf_valid   (tail_leaf),
        .i_leaf_kind    (exec_leaf_kind),
        .i_leaf_first   (exec_leaf_first),
        .i_leaf_log2size(exec_leaf_log2size),
        .i_leaf_to_slot (exec_leaf_to_slot),
        .i_leaf_last    (exec_leaf_last),
        .i_llr          (leaf_llr),
        .i_pc_bit       (pc_bit),
        .i_live         (live),
        .o_upd_valid    (tail_upd_valid),
        .o_upd_parent   (tail_upd_parent),
        .o_upd_beta     (tail_upd_beta),
        .o_upd_live     (tail_upd_live),
        .o_upd_first    (tail_upd_first),
        .o_upd_log2size (tail_upd_log2size),
        .o_upd_to_slot  (tail_upd_to_slot),
        .o_upd_last     (tail_upd_last),
        .o_upd_kind     (tail_upd_kind)
    );
  end else begin : g_no_tail
    always_comb begin
      tail_upd_valid    = 1'b0;
      tail_upd_live     = '0;
      tail_upd_first    = '0;
      tail_upd_log2size = '0;
      tail_upd_to_slot  = 1'b0;
      tail_upd_last     = 1'b0;
      tail_upd_kind     = LEAF_RATE0;
      for (int slot = 0; slot < L; slot++) begin
        tail_upd_parent[slot] = PATH_W'(slot);
        tail_upd_beta[slot]   = '0;
      end
    end
  end

  // Update bundle
  always_comb begin
    upd_valid = list_upd_valid || tail_upd_valid;
    if (tail_upd_valid) begin
      upd_parent   = tail_upd_parent;
      upd_beta     = tail_upd_beta;
      upd_live     = tail_upd_live;
      upd_first    = tail_upd_first;
      upd_log2size = tail_upd_log2size;
      upd_to_slot  = tail_upd_to_slot;
      upd_last     = tail_upd_last;
      upd_kind     = tail_upd_kind;
    end else begin
      upd_parent   = list_upd_parent;
      upd_beta     = list_upd_beta;
      upd_live     = list_upd_live;
      upd_first    = list_upd_first;
      upd_log2size = list_upd_log2size;
      upd_to_slot  = list_upd_to_slot;
      upd_last     = list_upd_last;
      upd_kind     = list_upd_kind;
    end
  end

  cfec_sorter #(
      .L(L)
  ) u_sorter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (sort_valid),
      .i_metric     (sort_metric),
      .i_cand_valid (sort_cand_valid),
      .o_valid      (surv_valid_out),
      .o_surv_valid (surv_valid),
      .o_surv_cand  (surv_cand),
      .o_surv_metric(surv_metric)
  );

  // ---------------------------------------------------------------------------
  // FLIP LIST AND SHIFTED PRUNING
  // ---------------------------------------------------------------------------
  cfec_flip_list #(
      .L(L)
  ) u_flip_list (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init           (init),
      .i_attempt        (i_start.attempt),
      .i_flip_step      (i_start.flip_step),
      .i_sort_valid     (sort_valid),
      .i_sort_again     (sort_again),
      .i_sort_metric    (sort_metric),
      .i_sort_cand_valid(sort_cand_valid),
      .i_surv_ready     (surv_valid_out),
      .i_surv_valid     (surv_valid),
      .i_surv_cand      (surv_cand),
      .i_surv_metric    (surv_metric),
      .o_flip           (flip),
      .o_kept           (kept),
      .o_attempt        (o_end_attempt),
      .o_list           (o_end_flip)
  );

  // ---------------------------------------------------------------------------
  // DECISION MEMORY
  // ---------------------------------------------------------------------------
  cfec_decmem #(
      .L(L)
  ) u_decmem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (init),
      .i_dm_slot     (dm_slot),
      .i_upd_valid   (upd_valid),
      .i_upd_parent  (upd_parent),
      .i_upd_beta    (upd_beta),
      .i_upd_live    (upd_live),
      .i_upd_first   (upd_first),
      .i_upd_log2size(upd_log2size),
      .i_upd_last    (upd_last),
      .i_upd_kind    (upd_kind),
      .o_pc_bit      (pc_bit),
      .i_capture     (o_end_valid),
      .i_rd_slot     (i_dm_rd_slot),
      .i_rd_path     (i_dm_rd_path),
      .i_rd_row      (i_dm_rd_row),
      .o_rd_data     (o_dm_rd_data)
  );

  // ---------------------------------------------------------------------------
  // END CAPTURE
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int path = 0; path < L; path++) begin
      o_end_metric[path] = metric[path];
      o_end_live[path]   = live[path];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  for (genvar path = 0; path < L; path++) begin : g_end_check
    end_metric_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_end_valid |-> !$isunknown(
        o_end_metric[path]
    ));
  end

  logic [L-1:0] end_best;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      end_best[path] = o_end_live[path] && (o_end_metric[path] == '0);
    end
  end

  one_update_source_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) !(tail_upd_valid && list_upd_valid));

  tail_update_after_leaf_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      tail_upd_valid |-> tail_leaf || $past(tail_leaf, 2));

  end_best_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) o_end_valid |-> (end_best != '0));

  // the leaf meets the write of its own stage vector, the last row of a 64-bit leaf
  leaf_meets_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      exec_leaf && !from_channel_r |-> wr_valid && !wr_macro && (wr_stage == exec_leaf_log2size) &&
      (wr_row == ((exec_leaf_log2size == LOG2_W'(WIDE_STAGE)) ? 4'd1 : 4'd0)));

  leaf_from_channel_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      exec_load |=> exec_leaf && from_channel_r && !wr_valid);

  // Partial sums of a tail leaf
  // The decisions are formed again from the leaf vector by the tail-mode rules in the execute
  // cycle, and the cycle after the update the slot that the update wrote must hold them.
  function automatic leaf_bits_t tail_decision(input leaf_type_e kind,
                                               input logic [LOG2_W-1:0] log2size,
                                               input llr_t llr[LEAF_MAX], input logic pc);
    leaf_bits_t bits;
    int         sum;
    int         least;
    bits  = '0;
    sum   = 0;
    least = 0;
    for (int lane = 0; lane < (1 << log2size); lane++) begin
      bits[lane] = llr[lane] < 0;
      sum += int'(llr[lane]);
      if ((llr[lane] < 0 ? -int'(llr[lane]) : int'(llr[lane])) <
          (llr[least] < 0 ? -int'(llr[least]) : int'(llr[least]))) begin
        least = lane;
      end
    end
    unique case (kind)
      LEAF_RATE1, LEAF_INFO: return bits;
      LEAF_REP: return (sum < 0) ? leaf_bits_t'((65'(1) << (1 << log2size)) - 1) : '0;
      LEAF_SPC: return (^bits) ? bits ^ (leaf_bits_t'(1) << least) : bits;
      LEAF_PC: return leaf_bits_t'(pc);
      default: return '0;
    endcase
  endfunction

  leaf_bits_t              tail_expect  [L];
  leaf_bits_t              tail_expect_r[L];
  logic                    tail_check_r;
  logic                    tail_slot_r;
  logic       [LOG2_W-1:0] tail_size_r;
  logic       [     L-1:0] tail_live_r;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      tail_expect[path] = tail_decision(exec_leaf_kind, exec_leaf_log2size, leaf_llr[path],
                                        pc_bit[path]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_check_r <= 1'b0;
    end else begin
      tail_check_r <= tail_upd_valid;
    end
    if (tail_leaf) begin
      tail_expect_r <= tail_expect;
    end
    tail_slot_r <= upd_to_slot;
    tail_size_r <= upd_log2size;
    tail_live_r <= upd_live;
  end

  for (genvar path = 0; path < L; path++) begin : g_tail_check
    tail_update_bits_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        tail_upd_valid && upd_live[path] |->
        (upd_beta[path] == (tail_leaf ? tail_expect[path] : tail_expect_r[path])));

    tail_right_psum_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        tail_check_r && !tail_slot_r && tail_live_r[path] |->
        ((65'(u_psum.right_r[path][LEAF_MAX-1:0]) & ((65'(1) << (1 << tail_size_r)) - 1)) ==
         65'(tail_expect_r[path])));

    for (genvar stage = 0; stage <= MAX_FAST_LOG2; stage++) begin : g_stage
      tail_slot_psum_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
          tail_check_r && tail_slot_r && (tail_size_r == LOG2_W'(stage)) && tail_live_r[path] |->
          (u_psum.g_slot[stage].slot_r[path] == tail_expect_r[path][(1<<stage)-1:0]));
    end
  end

  for (genvar path = 0; path < L; path++) begin : g_leaf_check
    leaf_llr_known_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        exec_leaf && live[path] |-> !$isunknown(
        leaf_llr[path][0]
    ) && !$isunknown(
        leaf_llr[path][(1<<exec_leaf_log2size)-1]
    ));
  end
`endif

endmodule
