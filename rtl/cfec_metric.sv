// Path metrics, the fork steps of every leaf kind and the survivor map of the leaf.
module cfec_metric
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init,

    // LEAF
    input logic                    i_leaf_valid,
    input leaf_type_e              i_leaf_kind,
    input logic       [ IDX_W-1:0] i_leaf_first,
    input logic       [LOG2_W-1:0] i_leaf_log2size,
    input logic                    i_leaf_to_slot,
    input logic                    i_leaf_last,
    input logic                    i_leaf_capped,
    /* verilator lint_off UNUSEDSIGNAL */
    // A cap is below L - 1, so the bits above the path width are 0.
    input logic       [SLOT_W-1:0] i_leaf_forks,
    /* verilator lint_on UNUSEDSIGNAL */
    input llr_t                    i_llr          [L][LEAF_MAX],
    input logic       [     L-1:0] i_pc_bit,

    // SORTER
    output logic                      o_sort_valid,
    output metric_t                   o_sort_metric    [2*L],
    output logic                      o_sort_cand_valid[2*L],
    output logic                      o_sort_again,
    input  logic                      i_sort_valid,
    input  logic                      i_surv_valid     [  L],
    input  logic    [$clog2(2*L)-1:0] i_surv_cand      [  L],
    input  metric_t                   i_surv_metric    [  L],

    // SHIFTED PRUNING
    input logic           i_flip,  // the next fork step keeps the candidates ranked L and later
    input logic [2*L-1:0] i_kept,  // candidates the first pass kept, invalid in the second

    // LEAF UPDATE
    output logic                       o_upd_valid,
    output logic       [$clog2(L)-1:0] o_upd_parent  [L],
    output leaf_bits_t                 o_upd_beta    [L],
    output logic       [        L-1:0] o_upd_live,
    output logic       [    IDX_W-1:0] o_upd_first,
    output logic       [   LOG2_W-1:0] o_upd_log2size,
    output logic                       o_upd_to_slot,
    output logic                       o_upd_last,
    output leaf_type_e                 o_upd_kind,

    // PATH STATE
    output metric_t         o_metric[L],
    output logic    [L-1:0] o_live
);

  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned LIST = L - 1;  // fork steps a path can still take
  localparam int unsigned NEXT = (LIST > 1) ? 1 : 0;  // list entry of the step after the head
  localparam int unsigned SUM_W = LEAF_MAG_W + LEAF_OFFSET_W;

  typedef logic [PATH_W-1:0] path_t;
  typedef logic [LEAF_MAG_W-1:0] magnitude_t;
  typedef logic [LEAF_OFFSET_W-1:0] offset_t;
  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    offset_t    offset;
    magnitude_t magnitude;
  } entry_t;

  function automatic metric_t add_saturate(input metric_t metric, input sum_t penalty);
    logic [SUM_W:0] total;
    total = (SUM_W + 1)'(metric) + (SUM_W + 1)'(penalty);
    return (total > (SUM_W + 1)'(METRIC_MAX)) ? metric_t'(METRIC_MAX) : metric_t'(total);
  endfunction

  function automatic leaf_bits_t size_mask(input logic [LOG2_W-1:0] log2size);
    leaf_bits_t mask;
    for (int lane = 0; lane < LEAF_MAX; lane++) begin
      mask[lane] = (32'(log2size) >= MAX_FAST_LOG2) || (lane < (1 << log2size));
    end
    return mask;
  endfunction

  function automatic leaf_bits_t lane_bit(input offset_t offset);
    return leaf_bits_t'(1) << offset;
  endfunction

  // ---------------------------------------------------------------------------
  // LEAF START
  // ---------------------------------------------------------------------------
  logic       leaf_start;
  logic       single_leaf;  // frozen or parity-check bit, decided in place
  logic       info_leaf;
  logic       sum_leaf;  // repetition and Rate-0 of two bits or more
  logic       order_leaf;  // Rate-1 and SPC
  leaf_bits_t lane_used;

  assign leaf_start  = i_leaf_valid && !i_init;
  assign single_leaf = leaf_start && ((i_leaf_kind == LEAF_PC) ||
                                      ((i_leaf_kind == LEAF_RATE0) && (i_leaf_log2size == '0)));
  assign info_leaf   = leaf_start && (i_leaf_kind == LEAF_INFO);
  assign sum_leaf    = leaf_start && ((i_leaf_kind == LEAF_REP) ||
                                      ((i_leaf_kind == LEAF_RATE0) && (i_leaf_log2size != '0)));
  assign order_leaf  = leaf_start && ((i_leaf_kind == LEAF_RATE1) || (i_leaf_kind == LEAF_SPC));
  assign lane_used   = size_mask(i_leaf_log2size);

  // ---------------------------------------------------------------------------
  // LANES
  // ---------------------------------------------------------------------------
  metric_t    metric_r       [L];
  logic       [L-1:0] live_r;
  leaf_bits_t hard           [L];
  magnitude_t lane_magnitude [L][LEAF_MAX];
  magnitude_t order_input    [L][LEAF_MAX];
  magnitude_t against_zero   [L][LEAF_MAX];
  magnitude_t against_one    [L][LEAF_MAX];
  logic       [L-1:0] parity;

  // Dead paths are not gated here, to keep the live flags off the path into the candidate adders.
  // Whatever a dead path computes is masked by its live flag before the sorter, the minimum and
  // the update. Only the least-reliable search sees dead paths as zero, because its order checks
  // hold for every path. The size mask is applied after the magnitude, which keeps the late leaf
  // size off the path into that search.
  always_comb begin
    for (int path = 0; path < L; path++) begin
      for (int lane = 0; lane < LEAF_MAX; lane++) begin
        llr_t value;
        value = i_llr[path][lane];
        lane_magnitude[path][lane] = value[LLR_W-1] ? LEAF_MAG_W'(-value) : LEAF_MAG_W'(value);
        order_input[path][lane] = live_r[path] ? lane_magnitude[path][lane] : '0;
        hard[path][lane] = value[LLR_W-1] && lane_used[lane];
        against_zero[path][lane] = hard[path][lane] ? lane_magnitude[path][lane] : '0;
        against_one[path][lane] = (!value[LLR_W-1] && lane_used[lane]) ? lane_magnitude[path][lane] : '0;
      end
      parity[path] = ^hard[path];
    end
  end

  // ---------------------------------------------------------------------------
  // LANE SUMS
  // ---------------------------------------------------------------------------
  sum_t sum_zero[L];
  sum_t sum_one [L];

  cfec_metric_sum #(
      .L(L)
  ) u_sum (
      .i_clk         (i_clk),
      .i_load        (sum_leaf),
      .i_against_zero(against_zero),
      .i_against_one (against_one),
      .o_sum_zero    (sum_zero),
      .o_sum_one     (sum_one)
  );

  // ---------------------------------------------------------------------------
  // LEAST-RELIABLE SEARCH
  // ---------------------------------------------------------------------------
  logic    order_valid;
  offset_t order_offset   [L][L];
  magnitude_t order_magnitude[L][L];

  cfec_leaf_order #(
      .L(L)
  ) u_leaf_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (order_leaf),
      .i_log2size (i_leaf_log2size),
      .i_magnitude(order_input),
      .o_valid    (order_valid),
      .o_offset   (order_offset),
      .o_magnitude(order_magnitude)
  );

  // ---------------------------------------------------------------------------
  // LEAF CONTROL
  // ---------------------------------------------------------------------------
  leaf_type_e              leaf_kind_r;
  logic       [ IDX_W-1:0] leaf_first_r;
  logic       [LOG2_W-1:0] leaf_log2size_r;
  logic                    leaf_to_slot_r;
  logic                    leaf_last_r;
  leaf_bits_t              leaf_mask_r;
  logic       [     L-1:0] parity_r;
  logic                    leaf_open_r;  // a leaf past its first cycle
  logic                    sum_wait_r;
  logic                    order_wait_r;
  logic                    norm_pending_r;
  logic                    fork_wait_r;
  logic                    flip_pass_r;  // first of the two sorter passes of a shifted step
  path_t                   forks_r;  // fork steps not yet sent to the sorter
  path_t                   full_forks;  // fork steps of the list rules
  path_t                   leaf_forks;
  logic                    sum_ready;
  logic                    order_ready;
  logic                    survivors;
  logic                    repeat_pass;  // shifted step: the first pass back, the second goes out
  logic                    fork_launch;  // next step of a Rate-1 or SPC leaf
  logic                    sort_launch;
  logic                    leaf_done;

  always_comb begin
    unique case (i_leaf_kind)
      LEAF_RATE1: full_forks = (i_leaf_log2size >= LOG2_W'(PATH_W)) ? path_t'(L - 1) :
                               path_t'(1 << i_leaf_log2size);
      LEAF_SPC:   full_forks = (i_leaf_log2size >= LOG2_W'(PATH_W)) ? path_t'(L - 1) :
                               path_t'((1 << i_leaf_log2size) - 1);
      LEAF_REP, LEAF_INFO: full_forks = path_t'(1);
      default:    full_forks = '0;
    endcase
  end

  // Capped Rate-1 and SPC leaves stop after their first forks steps. SPC keeps its parity step.
  always_comb begin
    leaf_forks = full_forks;
    if (i_leaf_capped && ((i_leaf_kind == LEAF_RATE1) || (i_leaf_kind == LEAF_SPC)) &&
        (path_t'(i_leaf_forks) < full_forks)) begin
      leaf_forks = path_t'(i_leaf_forks);
    end
  end

  assign sum_ready   = sum_wait_r;
  assign order_ready = order_wait_r && order_valid;
  assign survivors   = fork_wait_r && i_sort_valid && !flip_pass_r;
  assign repeat_pass = fork_wait_r && i_sort_valid && flip_pass_r;
  assign sort_launch = info_leaf || (sum_ready && (leaf_kind_r == LEAF_REP)) || fork_launch;

  always_comb begin
    fork_launch = 1'b0;
    leaf_done   = 1'b0;
    if (survivors) begin
      fork_launch = (forks_r != '0);
      leaf_done   = (forks_r == '0);
    end else if (norm_pending_r && leaf_open_r) begin
      fork_launch = (leaf_kind_r == LEAF_SPC) && (forks_r != '0);
      leaf_done   = !fork_launch;
    end else if (order_ready) begin
      fork_launch = (leaf_kind_r == LEAF_RATE1) && (forks_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      leaf_kind_r    <= LEAF_RATE0;
      leaf_open_r    <= 1'b0;
      sum_wait_r     <= 1'b0;
      order_wait_r   <= 1'b0;
      norm_pending_r <= 1'b0;
      fork_wait_r    <= 1'b0;
      flip_pass_r    <= 1'b0;
      forks_r        <= '0;
    end else begin
      if (leaf_start) begin
        leaf_kind_r <= i_leaf_kind;
        leaf_open_r <= !single_leaf;
        forks_r     <= info_leaf ? '0 : leaf_forks;
      end else begin
        if (leaf_done) begin
          leaf_open_r <= 1'b0;
        end
        if (sort_launch) begin
          forks_r <= forks_r - path_t'(1);
        end
      end

      sum_wait_r     <= sum_leaf;
      order_wait_r   <= order_leaf || (order_wait_r && !order_valid);
      norm_pending_r <= single_leaf || (sum_ready && (leaf_kind_r == LEAF_RATE0)) ||
                        (order_ready && (leaf_kind_r == LEAF_SPC));
      fork_wait_r    <= sort_launch || (fork_wait_r && !survivors);
      if (sort_launch) begin
        flip_pass_r <= i_flip;
      end else if (repeat_pass) begin
        flip_pass_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (leaf_start) begin
      leaf_first_r    <= i_leaf_first;
      leaf_log2size_r <= i_leaf_log2size;
      leaf_to_slot_r  <= i_leaf_to_slot;
      leaf_last_r     <= i_leaf_last;
      leaf_mask_r     <= lane_used;
      parity_r        <= parity;
    end
  end

  // ---------------------------------------------------------------------------
  // PATH STATE
  // ---------------------------------------------------------------------------
  // Every slot carries its decided bits, the lanes it can still flip (list, head first), the least
  // reliable lane of an SPC leaf with its flip flag, and the slot it came from at the leaf start.
  leaf_bits_t bits_r    [L];
  entry_t     list_r    [L][LIST];
  entry_t     least_r   [L];
  logic       [L-1:0] flag_r;
  path_t      origin_r  [L];
  metric_t    forced_r  [L];
  metric_t    forced_key_r[L];  // forced_r, or METRIC_MAX on a dead path

  metric_t    metric_nxt[L];
  logic       [L-1:0] live_nxt;
  leaf_bits_t bits_nxt  [L];
  entry_t     list_nxt  [L][LIST];
  entry_t     least_nxt [L];
  logic       [L-1:0] flag_nxt;
  path_t      origin_nxt[L];
  metric_t    forced_nxt[L];

  logic       [L-1:0] forced_bit;
  path_t      parent    [L];
  logic       [L-1:0] decided;
  logic       [L-1:0] swap_r;
  metric_t    forced_min;

  // Smallest live metric after a one-candidate step
  // A compare tree in heap order keeps this and the subtract inside one cycle at L = 8. Node n is
  // the smaller of nodes 2n+1 and 2n+2, path p is leaf L-1+p, and a dead path enters as METRIC_MAX
  // through a key masked when forced_r is written, so no live gate sits in front of the tree.
  metric_t    min_node  [2*L-1];

  always_comb begin
    for (int path = 0; path < L; path++) begin
      min_node[L-1+path] = forced_key_r[path];
    end
    for (int node = L - 2; node >= 0; node--) begin
      if (min_node[2*node+2] < min_node[2*node+1]) begin
        min_node[node] = min_node[2*node+2];
      end else begin
        min_node[node] = min_node[2*node+1];
      end
    end
    forced_min = min_node[0];
  end

  assign forced_bit = (i_leaf_kind == LEAF_PC) ? i_pc_bit : '0;

  // Survivor parents and decisions
  always_comb begin
    for (int slot = 0; slot < L; slot++) begin
      parent[slot]  = i_surv_valid[slot] ? path_t'(i_surv_cand[slot] >> 1) : path_t'(slot);
      decided[slot] = i_surv_valid[slot] && (i_surv_cand[slot][0] ^ swap_r[parent[slot]]);
    end
  end

  always_comb begin
    metric_nxt = metric_r;
    live_nxt   = live_r;
    bits_nxt   = bits_r;
    list_nxt   = list_r;
    least_nxt  = least_r;
    flag_nxt   = flag_r;
    origin_nxt = origin_r;
    forced_nxt = forced_r;

    if (survivors) begin
      // fork step
      live_nxt = '0;
      for (int slot = 0; slot < L; slot++) begin
        leaf_bits_t flip;
        unique case (leaf_kind_r)
          LEAF_RATE1: flip = lane_bit(list_r[parent[slot]][0].offset);
          LEAF_SPC:
          flip = lane_bit(list_r[parent[slot]][0].offset) | lane_bit(least_r[parent[slot]].offset);
          default: flip = leaf_mask_r;
        endcase
        live_nxt[slot]   = i_surv_valid[slot];
        metric_nxt[slot] = i_surv_valid[slot] ? i_surv_metric[slot] - i_surv_metric[0] : '0;
        bits_nxt[slot]   = bits_r[parent[slot]] ^ (decided[slot] ? flip : '0);
        for (int k = 0; k + 1 < LIST; k++) begin
          list_nxt[slot][k] = list_r[parent[slot]][k+1];
        end
        list_nxt[slot][LIST-1] = '0;
        least_nxt[slot]        = least_r[parent[slot]];
        flag_nxt[slot]         = flag_r[parent[slot]] ^ decided[slot];
        origin_nxt[slot]       = origin_r[parent[slot]];
      end
    end else if (norm_pending_r) begin
      // subtract the minimum after a one-candidate step
      for (int path = 0; path < L; path++) begin
        metric_nxt[path] = live_r[path] ? forced_r[path] - forced_min : '0;
      end
    end else if (order_ready) begin
      // reliability order in, SPC parity step
      for (int path = 0; path < L; path++) begin
        logic flip_least;
        flip_least = (leaf_kind_r == LEAF_SPC) && parity_r[path];
        for (int k = 0; k < LIST; k++) begin
          if (leaf_kind_r == LEAF_SPC) begin
            list_nxt[path][k] = '{offset: order_offset[path][k+1], magnitude: order_magnitude[path][k+1]};
          end else begin
            list_nxt[path][k] = '{offset: order_offset[path][k], magnitude: order_magnitude[path][k]};
          end
        end
        least_nxt[path] = '{offset: order_offset[path][0], magnitude: order_magnitude[path][0]};
        flag_nxt[path] = flip_least;
        bits_nxt[path] = bits_r[path] ^ (flip_least ? lane_bit(order_offset[path][0]) : '0);
        forced_nxt[path] = add_saturate(metric_r[path],
                                        flip_least ? SUM_W'(order_magnitude[path][0]) : '0);
      end
    end else if (sum_ready) begin
      // Rate-0 step
      for (int path = 0; path < L; path++) begin
        forced_nxt[path] = add_saturate(metric_r[path], sum_zero[path]);
      end
    end else if (leaf_start) begin
      for (int path = 0; path < L; path++) begin
        origin_nxt[path] = path_t'(path);
        if (single_leaf) begin
          bits_nxt[path] = leaf_bits_t'(forced_bit[path]);
          forced_nxt[path] = add_saturate(
              metric_r[path], (forced_bit[path] != hard[path][0]) ? SUM_W'(lane_magnitude[path][0]) : '0
          );
        end else if (order_leaf) begin
          bits_nxt[path] = hard[path];
        end else begin
          bits_nxt[path] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      live_r <= L'(1);
      for (int path = 0; path < L; path++) begin
        metric_r[path] <= '0;
      end
    end else begin
      live_r   <= live_nxt;
      metric_r <= metric_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    bits_r   <= bits_nxt;
    list_r   <= list_nxt;
    least_r  <= least_nxt;
    flag_r   <= flag_nxt;
    origin_r <= origin_nxt;
    forced_r <= forced_nxt;
    for (int path = 0; path < L; path++) begin
      forced_key_r[path] <= live_nxt[path] ? forced_nxt[path] : metric_t'(METRIC_MAX);
    end
  end

  assign o_metric = metric_r;
  assign o_live   = live_r;

  // ---------------------------------------------------------------------------
  // FORK CANDIDATES
  // ---------------------------------------------------------------------------
  // Both candidates of a path go to the sorter in (metric, bit) order, and the swap is undone on
  // the survivors. Rate-1 and SPC candidates never swap because d1 is never below d0 = 0.
  sum_t            step_cost    [L];  // flip cost of the step after the current one
  sum_t            step_cost_add[L];
  sum_t            step_cost_sub[L];
  sum_t            flip_cost    [L];
  logic   [L-1:0]  pair_live;
  sum_t            pair_penalty0[L];
  sum_t            pair_penalty1[L];
  metric_t         pair_zero    [L];
  metric_t         pair_one     [L];
  logic   [L-1:0]  pair_swap;
  logic   [L-1:0]  cand_live;
  metric_t         cand_low     [L];
  metric_t         cand_high    [L];
  logic   [L-1:0]  cand_swap;

  // Flip costs
  // On survivors the costs of the next step are formed on every path before the parent select, so
  // no adder sits between the sorter outputs and the candidate add.
  always_comb begin
    for (int path = 0; path < L; path++) begin
      sum_t head;
      sum_t least;
      head                = SUM_W'(list_r[path][NEXT].magnitude);
      least               = SUM_W'(least_r[path].magnitude);
      step_cost[path]     = head;
      step_cost_add[path] = head + least;
      step_cost_sub[path] = head - least;
    end

    for (int slot = 0; slot < L; slot++) begin
      sum_t head;
      sum_t least;
      head  = SUM_W'(list_nxt[slot][0].magnitude);
      least = SUM_W'(least_nxt[slot].magnitude);
      if (survivors) begin
        if (leaf_kind_r != LEAF_SPC) begin
          flip_cost[slot] = step_cost[parent[slot]];
        end else if (flag_nxt[slot]) begin
          flip_cost[slot] = step_cost_sub[parent[slot]];
        end else begin
          flip_cost[slot] = step_cost_add[parent[slot]];
        end
      end else begin
        if (leaf_kind_r != LEAF_SPC) begin
          flip_cost[slot] = head;
        end else if (flag_nxt[slot]) begin
          flip_cost[slot] = head - least;
        end else begin
          flip_cost[slot] = head + least;
        end
      end
    end
  end

  // Information bit and repetition
  always_comb begin
    for (int path = 0; path < L; path++) begin
      if (info_leaf) begin
        pair_penalty0[path] = SUM_W'(against_zero[path][0]);
        pair_penalty1[path] = SUM_W'(against_one[path][0]);
      end else begin
        pair_penalty0[path] = sum_zero[path];
        pair_penalty1[path] = sum_one[path];
      end
      pair_live[path] = live_r[path];
      pair_zero[path] = add_saturate(metric_r[path], pair_penalty0[path]);
      pair_one[path]  = add_saturate(metric_r[path], pair_penalty1[path]);
      pair_swap[path] = (pair_one[path] < pair_zero[path]);
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      if (fork_launch) begin
        cand_live[path] = live_nxt[path];
        cand_swap[path] = 1'b0;
        cand_low[path]  = metric_nxt[path];
        cand_high[path] = add_saturate(metric_nxt[path], flip_cost[path]);
      end else begin
        cand_live[path] = pair_live[path];
        cand_swap[path] = pair_swap[path];
        cand_low[path]  = pair_swap[path] ? pair_one[path] : pair_zero[path];
        cand_high[path] = pair_swap[path] ? pair_zero[path] : pair_one[path];
      end
    end
  end

  logic    sort_valid_r;
  logic    sort_again_r;
  metric_t sort_metric_r    [2*L];
  logic    sort_cand_valid_r[2*L];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sort_valid_r <= 1'b0;
      sort_again_r <= 1'b0;
    end else begin
      sort_valid_r <= sort_launch || repeat_pass;
      sort_again_r <= repeat_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sort_launch) begin
      for (int path = 0; path < L; path++) begin
        sort_metric_r[2*path]       <= cand_live[path] ? cand_low[path] : '0;
        sort_metric_r[2*path+1]     <= cand_live[path] ? cand_high[path] : '0;
        sort_cand_valid_r[2*path]   <= cand_live[path];
        sort_cand_valid_r[2*path+1] <= cand_live[path];
      end
      swap_r <= cand_swap;
    end else if (repeat_pass) begin
      // The metrics stay, so the second pass ranks the same candidates less the kept ones.
      for (int cand = 0; cand < 2 * L; cand++) begin
        sort_cand_valid_r[cand] <= sort_cand_valid_r[cand] && !i_kept[cand];
      end
    end
  end

  assign o_sort_valid      = sort_valid_r;
  assign o_sort_again      = sort_again_r;
  assign o_sort_metric     = sort_metric_r;
  assign o_sort_cand_valid = sort_cand_valid_r;

  // ---------------------------------------------------------------------------
  // LEAF UPDATE
  // ---------------------------------------------------------------------------
  always_comb begin
    o_upd_valid = single_leaf || leaf_done;
    o_upd_live  = live_nxt;
    for (int slot = 0; slot < L; slot++) begin
      o_upd_parent[slot] = origin_nxt[slot];
      o_upd_beta[slot]   = live_nxt[slot] ? bits_nxt[slot] : '0;
    end
    if (single_leaf) begin
      o_upd_first    = i_leaf_first;
      o_upd_log2size = i_leaf_log2size;
      o_upd_to_slot  = i_leaf_to_slot;
      o_upd_last     = i_leaf_last;
      o_upd_kind     = i_leaf_kind;
    end else begin
      o_upd_first    = leaf_first_r;
      o_upd_log2size = leaf_log2size_r;
      o_upd_to_slot  = leaf_to_slot_r;
      o_upd_last     = leaf_last_r;
      o_upd_kind     = leaf_kind_r;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  logic [L-1:0] live_at_zero;
  logic [  2:0] events;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      live_at_zero[path] = live_r[path] && (metric_r[path] == '0);
    end
    events = 3'(leaf_start) + 3'(survivors) + 3'(repeat_pass) + 3'(norm_pending_r) +
             3'(order_ready) + 3'(sum_ready);
  end

  // best survivor first, so subtracting its metric never goes negative
  for (genvar slot = 0; slot < L; slot++) begin : g_metric_check
    survivor_order_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_sort_valid && i_surv_valid[slot]) |-> (i_surv_metric[slot] >= i_surv_metric[0]));

    forced_key_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        norm_pending_r |-> (forced_key_r[slot] == (live_r[slot] ? forced_r[slot] :
                                                   metric_t'(METRIC_MAX))));

    forced_no_wrap_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (norm_pending_r && live_r[slot]) |-> (forced_r[slot] >= forced_min));

    dead_metric_zero_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        !live_r[slot] |-> (metric_r[slot] == '0));

    // the least reliable lane comes first, so taking its flip back never goes negative
    spc_cost_no_wrap_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (fork_launch && (leaf_kind_r == LEAF_SPC) && live_nxt[slot] && flag_nxt[slot]) |->
        (list_nxt[slot][0].magnitude >= least_nxt[slot].magnitude));

    beta_inside_leaf_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        o_upd_valid |-> ((o_upd_beta[slot] & ~size_mask(o_upd_log2size)) == '0));

    for (genvar lane = 0; lane < LEAF_MAX; lane++) begin : g_lane_check
      llr_in_range_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
          (leaf_start && live_r[slot] && lane_used[lane]) |->
          (i_llr[slot][lane] != llr_t'(-LLR_MAX - 1)));
    end
  end

  best_path_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (survivors || norm_pending_r) |=> (live_r != '0));

  best_metric_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) live_at_zero != '0);

  survivor_first_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) i_sort_valid |-> i_surv_valid[0]);

  // the second pass of a shifted step follows its first at once
  repeat_not_launch_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) repeat_pass |-> !sort_launch);

  repeat_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n || i_init)
      repeat_pass |=> o_sort_valid && o_sort_again ##SORT_LAT survivors);

  one_event_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) events <= 3'd1);

  // a leaf finds the previous one finished and its metrics settled
  leaf_after_settle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_leaf_valid |-> !leaf_open_r && !norm_pending_r && !fork_wait_r);

  // a cap lies between 1 and L - 2
  cap_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      leaf_start && i_leaf_capped |-> (i_leaf_forks != '0) && (32'(i_leaf_forks) < L - 1));

  uncapped_forks_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      leaf_start && !i_leaf_capped |-> (leaf_forks == full_forks));

  sorter_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n || i_init)
      o_sort_valid |-> ##SORT_LAT i_sort_valid);

  order_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n || i_init)
      order_leaf |-> ##ORDER_LAT order_ready);

  update_inside_leaf_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_upd_valid |-> (single_leaf || leaf_open_r));

  known_update_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_upd_valid |-> !$isunknown(o_upd_live) && !$isunknown(o_upd_beta[0]));
`endif

endmodule
