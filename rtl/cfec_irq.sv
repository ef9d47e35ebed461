// Interrupt status, enables and completion coalescing.
module cfec_irq
  import cfec_pkg::*;
#(
    localparam int unsigned COUNT_W = 8,
    localparam int unsigned TIMER_W = 16
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_cpl_written,  // pulse per completion record
    input  logic [IRQ_BITS-1:0] i_err_event,    // pulses, bit IRQ_CPL unused
    input  logic [IRQ_BITS-1:0] i_irq_clear,    // pulse, bits written with 1
    input  logic [IRQ_BITS-1:0] i_irq_en,
    input  logic [ COUNT_W-1:0] i_coal_count,
    input  logic [ TIMER_W-1:0] i_coal_timer,
    output logic [IRQ_BITS-1:0] o_irq_status,
    output logic                o_irq_cpl,
    output logic                o_irq_err
);

  // ---------------------------------------------------------------------------
  // COALESCING
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] pending_r;  // records since CPL was last set
  logic [COUNT_W-1:0] pending_nxt;
  logic [  COUNT_W:0] pending_sum;
  logic [COUNT_W-1:0] threshold;
  logic [TIMER_W-1:0] age_r;  // cycles since the first pending record
  logic [TIMER_W-1:0] age_nxt;
  logic               count_hit;
  logic               timer_hit;
  logic               cpl_set;

  assign pending_sum = (COUNT_W + 1)'(pending_r) + (COUNT_W + 1)'(i_cpl_written);
  assign threshold = (i_coal_count == '0) ? COUNT_W'(1) : i_coal_count;
  assign count_hit = (pending_sum != '0) && (pending_sum >= (COUNT_W + 1)'(threshold));
  assign timer_hit = (pending_r != '0) && (i_coal_timer != '0) && (age_r >= i_coal_timer);
  assign cpl_set = count_hit || timer_hit;

  always_comb begin
    pending_nxt = pending_r;
    age_nxt = age_r;

    if (cpl_set) begin
      pending_nxt = '0;
      age_nxt = '0;
    end else if (pending_r != '0) begin
      pending_nxt = COUNT_W'(pending_sum);
      if (age_r != '1) begin
        age_nxt = age_r + 1'b1;
      end
    end else if (i_cpl_written) begin
      pending_nxt = COUNT_W'(1);
      age_nxt = TIMER_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      age_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      age_r <= age_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  logic [IRQ_BITS-1:0] status_r;
  logic [IRQ_BITS-1:0] status_set;
  logic [IRQ_BITS-1:0] status_nxt;

  // A set in the cycle of a clear wins.
  always_comb begin
    status_set = i_err_event;
    status_set[IRQ_CPL] = cpl_set;
    status_nxt = (status_r & ~i_irq_clear) | status_set;
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  logic irq_cpl_r;
  logic irq_err_r;
  logic [IRQ_BITS-1:0] active;

  assign active = status_nxt & i_irq_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r  <= '0;
      irq_cpl_r <= 1'b0;
      irq_err_r <= 1'b0;
    end else begin
      status_r  <= status_nxt;
      irq_cpl_r <= active[IRQ_CPL];
      irq_err_r <= |active[IRQ_JOB_ERR:IRQ_CPL_WRITE_ERR];
    end
  end

  assign o_irq_status = status_r;
  assign o_irq_cpl = irq_cpl_r;
  assign o_irq_err = irq_err_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic past_rst_n;  // reset one cycle back, so that the checks also skip the edge after a one-cycle reset

  always_ff @(posedge i_clk) past_rst_n <= i_rst_n;

  a_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      (status_set != '0) |=> ((o_irq_status & $past(
      status_set
  )) == $past(
      status_set
  )));

  a_cpl_clears_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) cpl_set |=> pending_r == '0);

  a_pending_has_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n) pending_r != '0 |-> age_r != '0);

  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_rst_n)
      o_irq_cpl == (o_irq_status[IRQ_CPL] && $past(
      i_irq_en[IRQ_CPL]
  )));
`endif

endmodule
