// Path metrics, leaf penalties, fork candidates and the survivor map.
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
    input llr_t                    i_llr          [L],
    input logic       [     L-1:0] i_pc_bit,

    // SORTER
    output logic                      o_sort_valid,
    output metric_t                   o_sort_metric    [2*L],
    output logic                      o_sort_cand_valid[2*L],
    input  logic                      i_sort_valid,
    input  logic                      i_surv_valid     [  L],
    input  logic    [$clog2(2*L)-1:0] i_surv_cand      [  L],
    input  metric_t                   i_surv_metric    [  L],

    // SURVIVOR UPDATE
    output logic                       o_upd_valid,
    output logic       [$clog2(L)-1:0] o_upd_parent  [L],
    output logic       [        L-1:0] o_upd_bit,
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
  localparam int unsigned MAG_W = LLR_W - 1;

  typedef logic [PATH_W-1:0] path_t;

  function automatic metric_t add_saturate(input metric_t metric, input logic [MAG_W-1:0] penalty);
    logic [METRIC_W:0] total;
    total = (METRIC_W + 1)'(metric) + (METRIC_W + 1)'(penalty);
    return (total > (METRIC_W + 1)'(METRIC_MAX)) ? metric_t'(METRIC_MAX) : metric_t'(total);
  endfunction

  // ---------------------------------------------------------------------------
  // PENALTIES
  // ---------------------------------------------------------------------------
  metric_t             metric_r                                         [L];
  logic    [    L-1:0] live_r;
  logic    [    L-1:0] hard;
  logic    [    L-1:0] forced_bit;  // frozen and parity-check decisions
  logic    [MAG_W-1:0] magnitude                                        [L];
  metric_t             forced_metric                                    [L];
  metric_t             cand_low                                         [L];
  metric_t             cand_high                                        [L];
  logic    [    L-1:0] cand_swap;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      llr_t value;
      value = live_r[path] ? i_llr[path] : '0;
      hard[path] = value[LLR_W-1];
      magnitude[path] = value[LLR_W-1] ? MAG_W'(-value) : MAG_W'(value);
      forced_bit[path] = (i_leaf_kind == LEAF_PC) && i_pc_bit[path];
      forced_metric[path] =
          add_saturate(metric_r[path], (forced_bit[path] != hard[path]) ? magnitude[path] : '0);

      // The two candidates of a path go to the sorter in (metric, bit) order.
      begin
        metric_t metric_zero;
        metric_t metric_one;
        metric_zero     = add_saturate(metric_r[path], hard[path] ? magnitude[path] : '0);
        metric_one      = add_saturate(metric_r[path], hard[path] ? '0 : magnitude[path]);
        cand_swap[path] = (metric_one < metric_zero);
        cand_low[path]  = cand_swap[path] ? metric_one : metric_zero;
        cand_high[path] = cand_swap[path] ? metric_zero : metric_one;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FORCED LEAVES
  // ---------------------------------------------------------------------------
  // Frozen and parity-check leaves update every path in place, then normalize a cycle later.
  logic    info_leaf;
  logic    forced_leaf;
  logic    norm_pending_r;
  metric_t forced_r [L];
  metric_t forced_min;

  assign info_leaf   = i_leaf_valid && (i_leaf_kind == LEAF_INFO);
  assign forced_leaf = i_leaf_valid && (i_leaf_kind != LEAF_INFO);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_pending_r <= 1'b0;
    end else begin
      norm_pending_r <= forced_leaf && !i_init;
    end
  end

  always_ff @(posedge i_clk) begin
    if (forced_leaf) begin
      forced_r <= forced_metric;
    end
  end

  // Smallest live metric
  // A compare tree in heap order keeps this and the subtract inside one cycle at L = 8. Node n is
  // the smaller of nodes 2n+1 and 2n+2, path p is leaf L-1+p, and a dead path enters as METRIC_MAX.
  metric_t min_node[2*L-1];

  always_comb begin
    for (int path = 0; path < L; path++) begin
      min_node[L-1+path] = live_r[path] ? forced_r[path] : metric_t'(METRIC_MAX);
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

  // ---------------------------------------------------------------------------
  // FORK CANDIDATES
  // ---------------------------------------------------------------------------
  logic                 sort_valid_r;
  metric_t              sort_metric_r    [2*L];
  logic                 sort_cand_valid_r[2*L];
  logic    [     L-1:0] swap_r;
  logic    [ IDX_W-1:0] info_first_r;
  logic    [LOG2_W-1:0] info_log2size_r;
  logic                 info_to_slot_r;
  logic                 info_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sort_valid_r <= 1'b0;
    end else begin
      sort_valid_r <= info_leaf && !i_init;
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_leaf) begin
      for (int path = 0; path < L; path++) begin
        sort_metric_r[2*path]       <= live_r[path] ? cand_low[path] : '0;
        sort_metric_r[2*path+1]     <= live_r[path] ? cand_high[path] : '0;
        sort_cand_valid_r[2*path]   <= live_r[path];
        sort_cand_valid_r[2*path+1] <= live_r[path];
      end
      swap_r          <= cand_swap;
      info_first_r    <= i_leaf_first;
      info_log2size_r <= i_leaf_log2size;
      info_to_slot_r  <= i_leaf_to_slot;
      info_last_r     <= i_leaf_last;
    end
  end

  assign o_sort_valid      = sort_valid_r;
  assign o_sort_metric     = sort_metric_r;
  assign o_sort_cand_valid = sort_cand_valid_r;

  // ---------------------------------------------------------------------------
  // SURVIVOR MAP
  // ---------------------------------------------------------------------------
  logic [L-1:0] surv_live;

  always_comb begin
    for (int slot = 0; slot < L; slot++) begin
      surv_live[slot] = i_surv_valid[slot];
    end

    o_upd_valid = forced_leaf || i_sort_valid;
    for (int slot = 0; slot < L; slot++) begin
      o_upd_parent[slot] = path_t'(slot);
      o_upd_bit[slot]    = forced_bit[slot];
    end
    if (i_sort_valid) begin
      o_upd_live     = surv_live;
      o_upd_first    = info_first_r;
      o_upd_log2size = info_log2size_r;
      o_upd_to_slot  = info_to_slot_r;
      o_upd_last     = info_last_r;
      o_upd_kind     = LEAF_INFO;
      for (int slot = 0; slot < L; slot++) begin
        if (surv_live[slot]) begin
          o_upd_parent[slot] = path_t'(i_surv_cand[slot] >> 1);
          o_upd_bit[slot]    = i_surv_cand[slot][0] ^ swap_r[o_upd_parent[slot]];
        end else begin
          o_upd_bit[slot] = 1'b0;
        end
      end
    end else begin
      o_upd_live     = live_r;
      o_upd_first    = i_leaf_first;
      o_upd_log2size = i_leaf_log2size;
      o_upd_to_slot  = i_leaf_to_slot;
      o_upd_last     = i_leaf_last;
      o_upd_kind     = i_leaf_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // METRICS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      live_r <= L'(1);
      for (int path = 0; path < L; path++) begin
        metric_r[path] <= '0;
      end
    end else if (i_sort_valid) begin
      live_r <= surv_live;
      for (int slot = 0; slot < L; slot++) begin
        metric_r[slot] <= surv_live[slot] ? i_surv_metric[slot] - i_surv_metric[0] : '0;
      end
    end else if (norm_pending_r) begin
      for (int path = 0; path < L; path++) begin
        metric_r[path] <= live_r[path] ? forced_r[path] - forced_min : '0;
      end
    end
  end

  assign o_metric = metric_r;
  assign o_live   = live_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic         sorting_r;
  logic [L-1:0] live_at_zero;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sorting_r <= 1'b0;
    end else if (info_leaf) begin
      sorting_r <= 1'b1;
    end else if (i_sort_valid) begin
      sorting_r <= 1'b0;
    end
  end

  // best survivor first, so subtracting its metric never goes negative
  for (genvar slot = 0; slot < L; slot++) begin : g_metric_check
    survivor_order_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_sort_valid && i_surv_valid[slot]) |-> (i_surv_metric[slot] >= i_surv_metric[0]));

    forced_no_wrap_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (norm_pending_r && live_r[slot]) |-> (forced_r[slot] >= forced_min));

    dead_metric_zero_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !live_r[slot] |-> (metric_r[slot] == '0));
  end

  best_path_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sort_valid || norm_pending_r) |=> (live_r != '0));

  // normalized metrics
  always_comb begin
    for (int path = 0; path < L; path++) begin
      live_at_zero[path] = live_r[path] && (metric_r[path] == '0);
    end
  end

  best_metric_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_at_zero != '0);

  survivor_first_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sort_valid |-> i_surv_valid[0]);

  one_update_source_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(forced_leaf && i_sort_valid));

  // a leaf finds the metrics of the previous one settled
  leaf_after_settle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leaf_valid |-> !norm_pending_r && !sorting_r);

  sorter_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sort_valid |-> ##SORT_LAT i_sort_valid);
`endif

endmodule
