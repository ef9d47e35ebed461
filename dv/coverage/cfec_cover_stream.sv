// Cover points of the stream frame decision.
module cfec_cover_stream
  import cfec_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_stale,
    input logic    i_finish,
    input status_e i_finish_status
);

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_stale_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stale);

  c_frame_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_finish && (i_finish_status == ST_MISSING_FRAME));

endmodule

bind cfec_ingress_stream cfec_cover_stream u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stale        (drop_nxt),
    .i_finish       (o_finish),
    .i_finish_status(o_finish_status)
);
