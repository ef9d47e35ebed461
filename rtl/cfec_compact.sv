// Compaction of the marked bits of one row toward its top bit.
module cfec_compact #(
    parameter int unsigned ROW_W = 64
) (
    input  logic [        ROW_W-1:0] i_mask,
    output logic [$clog2(ROW_W)-1:0] o_source [ROW_W],
    output logic [        ROW_W-1:0] o_present
);

  localparam int unsigned POS_W = $clog2(ROW_W);

  // Every marked bit moves up by the number of unmarked bits above it, in binary steps of 1, 2,
  // 4 and so on. Taking the short steps first keeps every move free of collisions.
  logic [POS_W-1:0] source  [POS_W+1][ROW_W];
  logic [POS_W-1:0] distance[POS_W+1][ROW_W];
  logic             present [POS_W+1][ROW_W];

  always_comb begin
    for (int b = 0; b < int'(ROW_W); b++) begin
      source[0][b]   = POS_W'(b);
      present[0][b]  = i_mask[b];
      distance[0][b] = '0;
      for (int above = b + 1; above < int'(ROW_W); above++) begin
        distance[0][b] = distance[0][b] + POS_W'(!i_mask[above]);
      end
    end

    for (int s = 0; s < int'(POS_W); s++) begin
      for (int q = 0; q < int'(ROW_W); q++) begin
        source[s+1][q]   = '0;
        distance[s+1][q] = '0;
        present[s+1][q]  = 1'b0;
        if ((q >= (1 << s)) && present[s][q-(1<<s)] && distance[s][q-(1<<s)][s]) begin
          source[s+1][q]   = source[s][q-(1<<s)];
          distance[s+1][q] = distance[s][q-(1<<s)];
          present[s+1][q]  = 1'b1;
        end else if (present[s][q] && !distance[s][q][s]) begin
          source[s+1][q]   = source[s][q];
          distance[s+1][q] = distance[s][q];
          present[s+1][q]  = 1'b1;
        end
      end
    end

    for (int q = 0; q < int'(ROW_W); q++) begin
      o_source[q]  = source[POS_W][q];
      o_present[q] = present[POS_W][q];
    end
  end

endmodule
