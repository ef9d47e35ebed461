// Cover points of the records and result entries that software reads back.
module cfec_cover_records
  import cfec_tb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_valid,
    input cover_seen_t i_seen
);

  logic record;
  logic decode_record;
  logic blind_record;
  logic encode_record;
  logic segmented;
  logic decoded;
  logic passed;
  logic searched;
  logic uplink_job;
  logic split_decode;
  logic split_encode;
  logic other_rnti;

  always_comb begin
    record = i_valid && !i_seen.entry;
    decode_record = record && (i_seen.ring == 2'(RING_DECODE));
    blind_record = record && (i_seen.ring == 2'(RING_BLIND_SEARCH));
    encode_record = record && (i_seen.ring == 2'(RING_ENCODE));
    segmented = i_seen.link &&
        ((i_seen.a >= 11'd1013) || ((i_seen.a >= 11'd360) && (i_seen.e >= 14'd1088)));
    decoded = (i_seen.status == 8'(STATUS_OK)) || (i_seen.status == 8'(STATUS_CRC_FAIL));
    passed = i_seen.status == 8'(STATUS_OK);
    searched = !(i_seen.status inside
        {8'(STATUS_DESC_READ_ERR), 8'(STATUS_PARAM_ERR), 8'(STATUS_UNSUPPORTED)});
    uplink_job = decode_record && i_seen.link && decoded;
    split_decode = decode_record && segmented && decoded;
    split_encode = encode_record && segmented && passed;
    other_rnti = passed && i_seen.rnti_hit && i_seen.sent_known &&
        (i_seen.rnti != i_seen.sent_rnti);
  end

  function automatic logic encoded(logic link, int mode);
    return encode_record && passed && i_seen.code_known && (i_seen.link == link) &&
        (i_seen.mode == 2'(mode));
  endfunction

  function automatic logic encoded_size(int log2n);
    return encode_record && passed && i_seen.code_known && (i_seen.log2n == 4'(log2n));
  endfunction

  // ---------------------------------------------------------------------------
  // COMPLETION RING
  // ---------------------------------------------------------------------------
  c_full_decode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decode_record && !segmented && i_seen.held);

  c_full_segmented :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decode_record && segmented && i_seen.held);

  c_full_blind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) blind_record && i_seen.held);

  c_full_encode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      encode_record && !segmented && i_seen.held);

  c_full_segmented_encode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      encode_record && segmented && i_seen.held);

  c_wrap_decode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decode_record && !segmented && i_seen.later_lap);

  c_wrap_segmented :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      decode_record && segmented && i_seen.later_lap);

  c_wrap_blind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) blind_record && i_seen.later_lap);

  c_wrap_encode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      encode_record && !segmented && i_seen.later_lap);

  c_wrap_segmented_encode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      encode_record && segmented && i_seen.later_lap);

  // ---------------------------------------------------------------------------
  // RNTI NOT SENT
  // ---------------------------------------------------------------------------
  c_other_rnti :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decode_record && other_rnti);

  c_other_rnti_blind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_seen.entry && other_rnti);

  // ---------------------------------------------------------------------------
  // BLIND DESCRIPTORS
  // ---------------------------------------------------------------------------
  c_blind_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      blind_record && searched && (i_seen.count == 8'd1));

  c_blind_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      blind_record && searched && (i_seen.count inside {[8'd2 : 8'd63]}));

  c_blind_all :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      blind_record && searched && (i_seen.count == 8'd64));

  // An entry 0 with TABLE_ERR failed its own read, as no entry comes before it
  c_blind_first_entry_fails :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      blind_record && (i_seen.first_status == 8'(STATUS_TABLE_ERR)));

  // ---------------------------------------------------------------------------
  // SEGMENTATION THRESHOLDS
  // ---------------------------------------------------------------------------
  c_seg_at_a_threshold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_decode && (i_seen.a == 11'd1013));

  c_seg_at_both_thresholds :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      split_decode && (i_seen.a == 11'd360) && (i_seen.e == 14'd1088));

  c_one_block_below_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      uplink_job && !segmented && (i_seen.a == 11'd1012));

  c_one_block_below_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      uplink_job && !segmented && (i_seen.a >= 11'd360) && (i_seen.e == 14'd1087));

  c_one_block_below_360 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      uplink_job && !segmented && (i_seen.a == 11'd359) && (i_seen.e >= 14'd1088));

  // ---------------------------------------------------------------------------
  // SEGMENTED DECODE
  // ---------------------------------------------------------------------------
  c_seg_odd_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_decode && passed && i_seen.a[0]);

  c_seg_even_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_decode && passed && !i_seen.a[0]);

  c_seg_odd_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_decode && passed && i_seen.e[0]);

  c_seg_stream :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_decode && passed && i_seen.stream);

  // Which block failed comes from the model, because one record covers both
  c_seg_block0_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      split_decode && !passed && (i_seen.block_fail == 2'b01));

  c_seg_block1_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      split_decode && !passed && (i_seen.block_fail == 2'b10));

  // ---------------------------------------------------------------------------
  // ENCODER
  // ---------------------------------------------------------------------------
  c_seg_encode_odd_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_encode && i_seen.a[0]);

  c_seg_encode_even_a :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_encode && !i_seen.a[0]);

  c_seg_encode_odd_e :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_encode && i_seen.e[0]);

  c_enc_dl_puncture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded(1'b0, MODE_PUNCTURE));

  c_enc_dl_shorten :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded(1'b0, MODE_SHORTEN));

  c_enc_dl_repeat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded(1'b0, MODE_REPEAT));

  c_enc_ul_puncture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded(1'b1, MODE_PUNCTURE));

  c_enc_ul_shorten :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded(1'b1, MODE_SHORTEN));

  c_enc_ul_repeat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded(1'b1, MODE_REPEAT));

  c_enc_n32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded_size(5));

  c_enc_n64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded_size(6));

  c_enc_n128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded_size(7));

  c_enc_n256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded_size(8));

  c_enc_n512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded_size(9));

  c_enc_n1024 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) encoded_size(10));

endmodule

bind cfec_tb_harness cfec_cover_records u_cover (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(cover_valid),
    .i_seen (cover_seen)
);
