// Ring completion properties of the job queues as concurrent assertions.
module cfec_rings_sva
  import cfec_pkg::*;
#(
    parameter bit          LIVENESS   = 1'b0,
    parameter int unsigned LIVE_BOUND = 64,
    parameter int unsigned AGE_W      = 8
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_checking,
    // descriptor reads
    input logic                     i_rd_accept,
    input logic                     i_rd_addr_ok,
    input logic    [           1:0] i_rd_slot,
    input logic    [           1:0] i_rd_expected_slot,
    input logic                     i_rd_posted,
    input logic                     i_cons_ok,
    // decoder jobs
    input logic                     i_table_accept,
    input logic                     i_table_ok,
    input logic                     i_dispatch,
    input logic                     i_dispatch_ok,
    input logic                     i_enc_dispatch,
    input logic                     i_enc_dispatch_ok,
    // completion ring
    input logic                     i_wr_accept,
    input logic                     i_wr_is_record,
    input logic                     i_wr_is_payload,
    input logic                     i_payload_ok,
    input logic                     i_pay_done,
    input logic                     i_pay_done_ok,
    input logic                     i_record_writes_ok,
    input logic    [           1:0] i_wr_slot,
    input logic                     i_record_beat,
    input cpl_t                     i_record_data,
    input logic                     i_record_busy,
    input logic    [           1:0] i_sw_cons,
    input logic    [           1:0] i_commit_slot,
    input logic                     i_phase,
    input logic                     i_phase_hw,
    input logic                     i_record_fail,
    input logic                     i_fail_pending,
    input logic    [           1:0] i_fail_slot,
    input cpl_t                     i_fail_record,
    input logic    [RING_IDX_W-1:0] i_cpl_prod,
    input logic                     i_cpl_halted,
    input logic    [RING_IDX_W-1:0] i_err_slot,
    input cpl_t                     i_err_rec,
    // completions
    input logic                     i_commit,
    input cpl_t                     i_commit_record,
    input logic                     i_commit_ready,
    input logic    [           1:0] i_commit_index,
    input logic    [          15:0] i_commit_tag,
    input status_e                  i_commit_status,
    input logic    [           1:0] i_commit_pass,
    input logic                     i_outstanding_ok,
    input logic                     i_result_fire,
    input logic                     i_payload_open,
    // tracked descriptor
    input logic                     i_track_active,
    input logic    [     AGE_W-1:0] i_track_age
);

  int failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // ---------------------------------------------------------------------------
  // FETCH
  // ---------------------------------------------------------------------------
  read_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_rd_accept |-> i_rd_addr_ok && (i_rd_slot == i_rd_expected_slot) && i_rd_posted)
  else failed("read_in_order_a");

  cons_after_read_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_cons_ok)
  else failed("cons_after_read_a");

  outstanding_range_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_outstanding_ok)
  else failed("outstanding_range_a");

  // ---------------------------------------------------------------------------
  // DECODER JOBS
  // ---------------------------------------------------------------------------
  table_read_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_table_accept |-> i_table_ok)
  else failed("table_read_a");

  dispatch_job_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_dispatch |-> i_dispatch_ok)
  else failed("dispatch_job_a");

  enc_dispatch_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_enc_dispatch |-> i_enc_dispatch_ok)
  else failed("enc_dispatch_a");

  // ---------------------------------------------------------------------------
  // PAYLOAD AND ENTRY WRITES
  // ---------------------------------------------------------------------------
  write_target_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_wr_accept |-> i_wr_is_record || i_wr_is_payload)
  else failed("write_target_a");

  payload_owed_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_wr_accept && i_wr_is_payload |-> i_payload_ok)
  else failed("payload_owed_a");

  payload_done_owed_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_pay_done |-> i_pay_done_ok)
  else failed("payload_done_owed_a");

  record_after_writes_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_record_beat |-> i_record_writes_ok)
  else failed("record_after_writes_a");

  // ---------------------------------------------------------------------------
  // COMPLETION RING
  // ---------------------------------------------------------------------------

  record_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_wr_accept && i_wr_is_record |-> (i_wr_slot == i_commit_slot) && !i_record_busy)
  else failed("record_slot_a");

  record_room_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_wr_accept && i_wr_is_record |-> (2'(i_wr_slot + 2'd1) != i_sw_cons))
  else failed("record_room_a");

  record_phase_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_record_beat |-> (i_record_data.phase == i_phase))
  else failed("record_phase_a");

  phase_wrap_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_commit && (i_commit_slot == 2'd3) |=> (i_phase_hw != $past(
      i_phase_hw
  )))
  else failed("phase_wrap_a");

  phase_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      !(i_commit && (i_commit_slot == 2'd3)) |=> $stable(
      i_phase_hw
  ))
  else failed("phase_hold_a");

  prod_step_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_commit |=> (i_cpl_prod == RING_IDX_W'(2'($past(
      i_cpl_prod
  ) + 1'b1))))
  else failed("prod_step_a");

  prod_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) !i_commit |=> $stable(i_cpl_prod))
  else failed("prod_hold_a");

  // ---------------------------------------------------------------------------
  // RECORD WRITE ERRORS
  // ---------------------------------------------------------------------------
  fail_halts_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_record_fail |=> i_cpl_halted && (i_err_slot == RING_IDX_W'(i_fail_slot)) &&
      (i_err_rec == i_fail_record))
  else failed("fail_halts_a");

  retry_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_wr_accept && i_wr_is_record && i_fail_pending |-> (i_wr_slot == i_fail_slot))
  else failed("retry_slot_a");

  retry_record_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_record_beat && i_fail_pending |-> (i_record_data == i_fail_record))
  else failed("retry_record_a");

  // ---------------------------------------------------------------------------
  // COMPLETIONS
  // ---------------------------------------------------------------------------
  payload_before_result_a :
  assert property (@(posedge i_clk) disable iff (!i_checking) i_result_fire |-> !i_payload_open)
  else failed("payload_before_result_a");

  commit_ring_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_commit |-> (i_commit_record.ring != RING_CPL) && i_commit_ready)
  else failed("commit_ring_a");

  commit_index_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_commit |-> (i_commit_record.index == RING_IDX_W'(i_commit_index)))
  else failed("commit_index_a");

  commit_tag_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_commit |-> (i_commit_record.tag == i_commit_tag))
  else failed("commit_tag_a");

  commit_status_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_commit |-> (i_commit_record.status == i_commit_status))
  else failed("commit_status_a");

  commit_pass_a :
  assert property (@(posedge i_clk) disable iff (!i_checking)
      i_commit |-> (i_commit_record.cand_pass == 7'(i_commit_pass)))
  else failed("commit_pass_a");

  if (LIVENESS) begin : g_liveness
    progress_a :
    assert property (@(posedge i_clk) disable iff (!i_checking)
        i_track_active |-> (i_track_age < AGE_W'(LIVE_BOUND)))
    else failed("progress_a");
  end

endmodule
