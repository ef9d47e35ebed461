// Compaction of the marked bits of one row toward its top bit.
module cfec_compact #(
    parameter int unsigned ROW_W = 64
) (
    // first stage
    input  logic [        ROW_W-1:0] i_mask,
    output logic [$clog2(ROW_W)-1:0] o_distance     [ROW_W],
    // second stage, with the mask and distances of the first
    input  logic [        ROW_W-1:0] i_held_mask,
    input  logic [$clog2(ROW_W)-1:0] i_held_distance[ROW_W],
    input  logic [        ROW_W-1:0] i_bits,
    output logic [        ROW_W-1:0] o_packed
);

  localparam int unsigned POS_W = $clog2(ROW_W);

  // ---------------------------------------------------------------------------
  // DISTANCES
  // ---------------------------------------------------------------------------
  // Unmarked bits at or above each bit, summed over doubling spans
  logic [POS_W:0] above[POS_W+1][ROW_W];

  always_comb begin
    for (int b = 0; b < int'(ROW_W); b++) above[0][b] = (POS_W + 1)'(!i_mask[b]);

    for (int s = 0; s < int'(POS_W); s++) begin
      for (int b = 0; b < int'(ROW_W); b++) begin
        if (b + (1 << s) < int'(ROW_W)) begin
          above[s+1][b] = above[s][b] + above[s][b+(1<<s)];
        end else begin
          above[s+1][b] = above[s][b];
        end
      end
    end

    for (int b = 0; b < int'(ROW_W); b++) begin
      o_distance[b] = (b + 1 < int'(ROW_W)) ? POS_W'(above[POS_W][b+1]) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // MOVES
  // ---------------------------------------------------------------------------
  // Every marked bit moves up by the number of unmarked bits above it, in binary steps of 1, 2,
  // 4 and so on. Taking the short steps first keeps every move free of collisions.
  logic             value   [POS_W+1][ROW_W];
  logic [POS_W-1:0] distance[POS_W+1][ROW_W];
  logic             present [POS_W+1][ROW_W];

  always_comb begin
    for (int b = 0; b < int'(ROW_W); b++) begin
      value[0][b]    = i_bits[b] && i_held_mask[b];
      present[0][b]  = i_held_mask[b];
      distance[0][b] = i_held_distance[b];
    end

    for (int s = 0; s < int'(POS_W); s++) begin
      for (int q = 0; q < int'(ROW_W); q++) begin
        value[s+1][q]    = 1'b0;
        distance[s+1][q] = '0;
        present[s+1][q]  = 1'b0;
        if ((q >= (1 << s)) && present[s][q-(1<<s)] && distance[s][q-(1<<s)][s]) begin
          value[s+1][q]    = value[s][q-(1<<s)];
          distance[s+1][q] = distance[s][q-(1<<s)];
          present[s+1][q]  = 1'b1;
        end else if (present[s][q] && !distance[s][q][s]) begin
          value[s+1][q]    = value[s][q];
          distance[s+1][q] = distance[s][q];
          present[s+1][q]  = 1'b1;
        end
      end
    end

    for (int q = 0; q < int'(ROW_W); q++) o_packed[q] = value[POS_W][q];
  end

endmodule
