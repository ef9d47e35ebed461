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
    input  logic                   i_exec_combine,
    input  logic [     LOG2_W-1:0] i_exec_stage,
    input  logic [            3:0] i_exec_row,
    input  logic                   i_exec_final,
    output logic [PE_PER_PATH-1:0] o_beta        [L],

    // SURVIVOR UPDATE
    input logic                 i_upd_valid,
    input logic [$clog2(L)-1:0] i_upd_parent  [L],
    input logic [        L-1:0] i_upd_bit,
    input logic [        L-1:0] i_upd_live,
    input logic [    IDX_W-1:0] i_upd_first,
    input logic [   LOG2_W-1:0] i_upd_log2size,
    input logic                 i_upd_to_slot,
    input logic                 i_upd_last,

    // END OF DECODE
    input logic i_check
);

  localparam int unsigned LANES = PE_PER_PATH;
  localparam int unsigned STAGES = LOG2_N_MAX;  // left-child slots of stages 0 to 9
  localparam int unsigned RIGHT_W = N_MAX / 4;  // widest combine result that is not final
  localparam int unsigned SLOT_MAX = N_MAX / 2;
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
    if (i_init) begin
      for (int path = 0; path < L; path++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          ptr_nxt[path][stage] = path_t'(path);
        end
      end
    end else if (i_upd_valid) begin
      for (int path = 0; path < L; path++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          ptr_nxt[path][stage] = ptr_r[i_upd_parent[path]][stage];
        end
        if (i_upd_to_slot) begin
          ptr_nxt[path][i_upd_log2size] = path_t'(path);
        end
      end
    end else if (i_exec_combine && i_exec_final) begin
      for (int path = 0; path < L; path++) begin
        if (live_r[path]) begin
          ptr_nxt[path][i_exec_stage] = path_t'(path);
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
  // RIGHT-CHILD REGISTER
  // ---------------------------------------------------------------------------
  // Holds the beta of the right child that the next combine consumes.
  logic [RIGHT_W-1:0] right_r[L];

  // ---------------------------------------------------------------------------
  // LEFT-CHILD SLOTS
  // ---------------------------------------------------------------------------
  logic [SLOT_MAX-1:0] left_sel[STAGES][L];  // left beta seen by each path
  logic [SLOT_MAX-1:0] combined[L];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_slot
    localparam int unsigned SIZE = 1 << stage;

    logic [SIZE-1:0] slot_r[L];

    always_ff @(posedge i_clk) begin
      for (int bank = 0; bank < L; bank++) begin
        if (i_upd_valid && i_upd_to_slot && i_upd_live[bank] &&
            (i_upd_log2size == STAGE_W'(stage))) begin
          slot_r[bank] <= SIZE'(i_upd_bit[bank]);
        end else if (i_exec_combine && i_exec_final && live_r[bank] &&
                     (i_exec_stage == STAGE_W'(stage))) begin
          slot_r[bank] <= combined[bank][SIZE-1:0];
        end
      end
    end

    always_comb begin
      for (int path = 0; path < L; path++) begin
        left_sel[stage][path] = '0;
        left_sel[stage][path][SIZE-1:0] = slot_r[ptr_r[path][stage]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMBINE
  // ---------------------------------------------------------------------------
  logic [ STAGE_W-1:0] child_stage;
  logic [SLOT_MAX-1:0] child_left  [L];

  assign child_stage = (i_exec_stage != '0) ? i_exec_stage - 1'b1 : '0;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      child_left[path] = '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (child_stage == STAGE_W'(stage)) begin
          child_left[path] = left_sel[stage][path];
        end
      end
    end
  end

  always_comb begin
    for (int path = 0; path < L; path++) begin
      logic        [SLOT_MAX-1:0] left;
      logic        [SLOT_MAX-1:0] right;
      int unsigned                half;
      left = child_left[path];
      right = SLOT_MAX'(right_r[path]);
      half = 1 << child_stage;
      combined[path] = '0;
      for (int index = 0; index < SLOT_MAX / 2; index++) begin
        if (index < half) begin
          combined[path][index]      = left[index] ^ right[index];
          combined[path][index+half] = right[index];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int path = 0; path < L; path++) begin
      if (i_upd_valid && !i_upd_to_slot && i_upd_live[path]) begin
        right_r[path] <= RIGHT_W'(i_upd_bit[path]);
      end else if (i_exec_combine && !i_exec_final && live_r[path]) begin
        right_r[path] <= combined[path][RIGHT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // G OPERAND
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int path = 0; path < L; path++) begin
      logic [SLOT_MAX-1:0] left;
      left = child_left[path];
      o_beta[path] = left[i_exec_row*LANES+:LANES];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  update_not_in_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> !i_exec_step && !i_exec_combine);

  combine_stage_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exec_combine |-> (i_exec_stage != '0) && (i_exec_stage < i_log2n));

  combine_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_exec_combine && !i_exec_final) |-> ((1 << i_exec_stage) <= RIGHT_W));

  // Re-encoding the decided bits of every live path must give its partial sums. The
  // decided bits are followed here through the survivor updates alone.
  logic [N_MAX-1:0] decided_r[L];
  logic [N_MAX-1:0] decided_nxt[L];
  logic [STAGE_W-1:0] last_size_r;

  always_comb begin
    for (int path = 0; path < L; path++) begin
      decided_nxt[path] = decided_r[i_upd_parent[path]];
      decided_nxt[path][i_upd_first] = i_upd_bit[path];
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

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_check) begin
      for (int path = 0; path < L; path++) begin
        if (live_r[path]) begin
          logic [N_MAX-1:0] beta;
          logic [N_MAX-1:0] expect_beta;
          int               n;
          n    = 1 << i_log2n;
          beta = N_MAX'(right_r[path][0]);
          for (int stage = int'(last_size_r); stage < int'(i_log2n); stage++) begin
            logic [N_MAX-1:0] folded;
            folded = '0;
            for (int index = 0; index < (1 << stage); index++) begin
              folded[index]            = left_sel[stage][path][index] ^ beta[index];
              folded[index+(1<<stage)] = beta[index];
            end
            beta = folded;
          end
          expect_beta = polar_transform(decided_r[path], n);
          assert (beta == expect_beta)
          else $error("path %0d: partial sums differ from the re-encoded decisions", path);
        end
      end
    end
  end
`endif

endmodule
