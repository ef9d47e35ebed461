// Partial-sum (beta) vectors per path and stage, shared through stage pointers.
module cfec_psum
  import cfec_pkg::*;
#(
    parameter int unsigned L = 2
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_init,
    input logic [LOG2_W-1:0] i_log2n,

    // EXECUTE
    input  logic                   i_exec_step,
    input  logic                   i_exec_g,
    input  logic                   i_exec_combine,
    input  logic [     LOG2_W-1:0] i_exec_stage,
    input  logic [            3:0] i_exec_row,
    input  logic                   i_exec_final,
    output logic [PE_PER_PATH-1:0] o_beta        [L],

    // SURVIVOR UPDATE
    input logic                       i_upd_valid,
    input logic       [$clog2(L)-1:0] i_upd_parent  [L],
    input leaf_bits_t                 i_upd_beta    [L],
    input logic       [        L-1:0] i_upd_live,
    input logic       [    IDX_W-1:0] i_upd_first,
    input logic       [   LOG2_W-1:0] i_upd_log2size,
    input logic                       i_upd_to_slot,
    input logic                       i_upd_last,

    // END OF DECODE
    input logic i_check
);

  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned STAGES = LOG2_N_MAX;  // left-child slots of stages 0 to 9
  localparam int unsigned RIGHT_W = N_MAX / 4;  // widest combine result that is not final
  localparam int unsigned RIGHT_STAGES = $clog2(RIGHT_W);  // highest stage of such a combine
  localparam int unsigned SLOT_MAX = N_MAX / 2;
  localparam int unsigned LEFT_STAGES = STAGES - 1;  // child stages that a combine reads
  localparam int unsigned PATH_W = $clog2(L);
  localparam int unsigned STAGE_W = LOG2_W;

  typedef logic [PATH_W-1:0] path_t;

  // ---------------------------------------------------------------------------
  // POINTERS AND LIVE PATHS
  // ---------------------------------------------------------------------------
  path_t         ptr_r  [L][STAGES];
  path_t         ptr_nxt[L][STAGES];
  logic  [L-1:0] live_r;

  always_comb begin
    ptr_nxt = ptr_r;
    for (int path = 0; path < L; path++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (i_init) begin
          ptr_nxt[path][stage] = path_t'(path);
        end else if (i_upd_valid) begin
          if (i_upd_to_slot && (i_upd_log2size == STAGE_W'(stage))) begin
            ptr_nxt[path][stage] = path_t'(path);
          end else begin
            ptr_nxt[path][stage] = ptr_r[i_upd_parent[path]][stage];
          end
        end else if (i_exec_combine && i_exec_final && live_r[path] &&
                     (i_exec_stage == STAGE_W'(stage))) begin
          ptr_nxt[path][stage] = path_t'(path);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= L'(1);
      for (int path = 0; path < L; path++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          ptr_r[path][stage] <= path_t'(path);
        end
      end
    end else begin
      ptr_r <= ptr_nxt;
      if (i_init) begin
        live_r <= L'(1);
      end else if (i_upd_valid) begin
        live_r <= i_upd_live;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEFT-CHILD SLOTS
  // ---------------------------------------------------------------------------
  logic [SLOT_MAX-1:0] leaf_beta   [     L];
  logic [SLOT_MAX-1:0] slot_view   [STAGES] [L];  // zero above the slot size
  logic [SLOT_MAX-1:0] combine_view[STAGES] [L];  // by parent stage, zero above the result
  logic [   LANES-1:0] row_view    [STAGES] [L];

  always_comb begin
    for (int path = 0; path < L; path++) begin
      leaf_beta[path] = SLOT_MAX'(i_upd_beta[path]);
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_slot
    localparam int unsigned SIZE = 1 << stage;

    logic [SIZE-1:0] slot_r[L];

    always_ff @(posedge i_clk) begin
      for (int bank = 0; bank < L; bank++) begin
        if ((stage <= MAX_FAST_LOG2) && i_upd_valid && i_upd_to_slot && i_upd_live[bank] &&
            (i_upd_log2size == STAGE_W'(stage))) begin
          slot_r[bank] <= leaf_beta[bank][SIZE-1:0];
        end else if ((stage > 0) && i_exec_combine && i_exec_final && live_r[bank] &&
                     (i_exec_stage == STAGE_W'(stage))) begin
          slot_r[bank] <= combine_view[stage][bank][SIZE-1:0];
        end
      end
    end

    for (genvar bank = 0; bank < L; bank++) begin : g_view
      assign slot_view[stage][bank] = SLOT_MAX'(slot_r[bank]);

      if (SIZE > LANES) begin : g_rows
        localparam int unsigned ROW_W = $clog2(SIZE / LANES);

        logic [SIZE/LANES-1:0][LANES-1:0] rows;

        assign rows = slot_r[bank];
        assign row_view[stage][bank] = rows[i_exec_row[ROW_W-1:0]];
      end else begin : g_one_row
        assign row_view[stage][bank] = LANES'(slot_r[bank]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CHILD SELECTION
  // ---------------------------------------------------------------------------
  // Pick the child stage in every bank with a one-hot AND-OR of the fixed-width slots, then
  // the bank for every path. A variable shift of the full slot vector per path and stage
  // costs an order of magnitude more logic.
  logic  [ STAGES-1:0] child_hot;
  path_t               child_ptr [L];
  logic  [RIGHT_W-1:0] bank_left [L];
  logic  [  LANES-1:0] bank_row  [L];
  logic  [RIGHT_W-1:0] path_left [L];

  // Decode the child stage from the exec stage without a decrement, because i_exec_stage to
  // o_beta is the critical path of the unit.
  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      child_hot[stage] = (i_exec_stage == STAGE_W'(stage + 1));
    end
  end

  always_comb begin
    for (int bank = 0; bank < L; bank++) begin
      bank_left[bank] = '0;
      bank_row[bank]  = '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        bank_row[bank] = bank_row[bank] | ({LANES{child_hot[stage]}} & row_view[stage][bank]);
      end
      for (int stage = 0; stage < LEFT_STAGES; stage++) begin
        bank_left[bank] = bank_left[bank] |
            ({RIGHT_W{child_hot[stage]}} & slot_view[stage][bank][RIGHT_W-1:0]);
      end
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      child_ptr[path] = '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        child_ptr[path] = child_ptr[path] | ({PATH_W{child_hot[stage]}} & ptr_r[path][stage]);
      end
      path_left[path] = bank_left[child_ptr[path]];
    end
  end

  // ---------------------------------------------------------------------------
  // COMBINE
  // ---------------------------------------------------------------------------
  logic [RIGHT_W-1:0] right_r       [L];
  logic [RIGHT_W-1:0] right_combined[L];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_combine
    localparam int unsigned HALF = (1 << stage) / 2;

    for (genvar path = 0; path < L; path++) begin : g_path
      if (stage > 0) begin : g_half
        assign combine_view[stage][path] = SLOT_MAX'({
          right_r[path][HALF-1:0], path_left[path][HALF-1:0] ^ right_r[path][HALF-1:0]
        });
      end else begin : g_none
        assign combine_view[stage][path] = '0;
      end
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      right_combined[path] = '0;
      for (int stage = 1; stage <= RIGHT_STAGES; stage++) begin
        right_combined[path] = right_combined[path] |
            ({RIGHT_W{child_hot[stage-1]}} & combine_view[stage][path][RIGHT_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int path = 0; path < L; path++) begin
      if (i_upd_valid && !i_upd_to_slot && i_upd_live[path]) begin
        right_r[path] <= RIGHT_W'(i_upd_beta[path]);
      end else if (i_exec_combine && !i_exec_final && live_r[path]) begin
        right_r[path] <= right_combined[path];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // G OPERAND
  // ---------------------------------------------------------------------------
  // A G step follows the left child's leaf or final combine with no update in between, so
  // every live path still points at its own bank there. The operand skips the bank mux,
  // because i_exec_stage to o_beta is the critical path of the unit.
  always_comb begin
    for (int path = 0; path < L; path++) begin
      o_beta[path] = bank_row[path];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  // the G operand reads the path's own bank
  for (genvar path = 0; path < L; path++) begin : g_own_bank
    g_own_bank_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_exec_step && i_exec_g && live_r[path] && (i_exec_stage != '0)) |->
        (ptr_r[path][i_exec_stage-1'b1] == path_t'(path)));
  end

  update_not_in_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_upd_valid |-> !i_exec_step && !i_exec_combine);

  combine_stage_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_exec_combine |-> (i_exec_stage != '0) && (i_exec_stage < i_log2n));

  combine_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (i_exec_combine && !i_exec_final) |-> ((1 << i_exec_stage) <= RIGHT_W));

  leaf_size_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      i_upd_valid |-> (i_upd_log2size <= STAGE_W'(MAX_FAST_LOG2)));

  // bits above the leaf are zero in every live slot
  for (genvar path = 0; path < L; path++) begin : g_beta_check
    leaf_beta_width_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
        (i_upd_valid && i_upd_live[path]) |->
        ((i_upd_beta[path] >> (1 << i_upd_log2size)) == '0));
  end

  // Re-encoding the decided bits of every live path must give its partial sums. The
  // decided bits are followed here through the survivor updates alone.
  function automatic logic [N_MAX-1:0] polar_transform(input logic [N_MAX-1:0] u, input int n);
    logic [N_MAX-1:0] x;
    x = u;
    for (int span = 1; span < n; span = span * 2) begin
      for (int index = 0; index < n; index++) begin
        if ((index & span) == 0) begin
          x[index] = x[index] ^ x[index+span];
        end
      end
    end
    return x;
  endfunction

  logic [N_MAX-1:0] decided_r[L];
  logic [N_MAX-1:0] decided_nxt[L];
  logic [STAGE_W-1:0] last_size_r;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      logic [N_MAX-1:0] leaf_u;
      leaf_u = polar_transform(N_MAX'(i_upd_beta[path]), LEAF_MAX);
      decided_nxt[path] = decided_r[i_upd_parent[path]];
      for (int offset = 0; offset < (1 << i_upd_log2size); offset++) begin
        decided_nxt[path][IDX_W'(i_upd_first+offset)] = leaf_u[offset];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_init) begin
      for (int path = 0; path < L; path++) begin
        decided_r[path] <= '0;
      end
    end else if (i_upd_valid) begin
      decided_r <= decided_nxt;
      if (i_upd_last) begin
        last_size_r <= i_upd_log2size;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_check) begin
      for (int path = 0; path < L; path++) begin
        if (live_r[path]) begin
          logic [N_MAX-1:0] beta;
          logic [N_MAX-1:0] expect_beta;
          beta = '0;
          for (int index = 0; index < (1 << last_size_r); index++) begin
            beta[index] = right_r[path][index];
          end
          for (int stage = int'(last_size_r); stage < int'(i_log2n); stage++) begin
            logic [N_MAX-1:0] folded;
            logic [N_MAX-1:0] left;
            left   = N_MAX'(slot_view[stage][ptr_r[path][stage]]);
            folded = '0;
            for (int index = 0; index < (1 << stage); index++) begin
              folded[index]            = left[index] ^ beta[index];
              folded[index+(1<<stage)] = beta[index];
            end
            beta = folded;
          end
          expect_beta = polar_transform(decided_r[path], 1 << i_log2n);
          assert (beta == expect_beta)
          else $error("path %0d: partial sums differ from the re-encoded decisions", path);
        end
      end
    end
  end
`endif

endmodule
