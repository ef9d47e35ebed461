// Cover points of the codes built for decoding.
module cfec_cover_codecon
  import cfec_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_build,
    input code_t i_build_code
);

  function automatic logic built(link_e link, rm_mode_e mode);
    return i_build && (i_build_code.link == link) && (i_build_code.mode == mode);
  endfunction

  function automatic logic sized(int unsigned log2n);
    return i_build && (i_build_code.log2n == LOG2_W'(log2n));
  endfunction

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_dl_puncture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) built(LINK_DL, RM_PUNCTURE));

  c_dl_shorten :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) built(LINK_DL, RM_SHORTEN));

  c_dl_repeat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) built(LINK_DL, RM_REPEAT));

  c_ul_puncture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) built(LINK_UL, RM_PUNCTURE));

  c_ul_shorten :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) built(LINK_UL, RM_SHORTEN));

  c_ul_repeat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) built(LINK_UL, RM_REPEAT));

  c_n32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sized(5));

  c_n64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sized(6));

  c_n128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sized(7));

  c_n256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sized(8));

  c_n512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sized(9));

  c_n1024 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sized(10));

endmodule

bind cfec_codecon cfec_cover_codecon u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_build     (i_build_valid && o_build_ready),
    .i_build_code(i_build.code)
);
