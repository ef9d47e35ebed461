// Cover points of the completion records and the completion ring.
module cfec_cover_cpl
  import cfec_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_record_issue,
    input status_e i_record_status,
    input logic    i_entry_take,
    input status_e i_entry_status,
    input logic    i_record_wait,
    input logic    i_ring_full,
    input logic    i_ring_last,
    input logic    i_record_done
);

  // A status counts on a completion record or on a blind-search result entry
  function automatic logic written(status_e status);
    return (i_record_issue && (i_record_status == status)) ||
        (i_entry_take && (i_entry_status == status));
  endfunction

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  c_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_OK));

  c_crc_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_CRC_FAIL));

  c_desc_read_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_DESC_READ_ERR));

  c_llr_read_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_LLR_READ_ERR));

  c_write_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_WRITE_ERR));

  c_param_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_PARAM_ERR));

  c_length_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_LENGTH_ERR));

  c_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_TIMEOUT));

  c_unsupported :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_UNSUPPORTED));

  c_missing_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_MISSING_FRAME));

  c_table_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_TABLE_ERR));

  c_cand_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) written(ST_CAND_ERR));

  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_record_wait && i_ring_full);

  c_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_record_done && i_ring_last);

endmodule

// Result entries are taken in the result stage and records issued in the completion writer
bind cfec_jobq cfec_cover_cpl u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_record_issue (u_cpl.rec_issue && (u_cpl.rec_state_r == u_cpl.REC_IDLE)),
    .i_record_status(u_cpl.head_rec.status),
    .i_entry_take   (u_result.p_take && u_result.take_entry),
    .i_entry_status (u_result.take_head.status),
    .i_record_wait  (u_cpl.head_ready && u_cpl.cpl_en && (u_cpl.rec_state_r == u_cpl.REC_IDLE)),
    .i_ring_full    (u_cpl.ring_full),
    .i_ring_last    (u_cpl.prod_r == u_cpl.cpl_mask),
    .i_record_done  (u_cpl.o_record_pop && (u_cpl.rec_state_r == u_cpl.REC_WAIT))
);
