// Completion interrupt coalescer for one channel: counts HEAD advances and fires on
// IRQ_COUNT completions or on the oldest unsignalled completion waiting IRQ_TIME ticks.
module fdm_wb_irq
  import fdm_pkg::*;
#(
    localparam int unsigned LimBits = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               rebase_i,     // take head_i as the baseline, drop what is pending
    input  logic [IdxBits-1:0] head_i,       // HEAD from the status snapshot
    input  logic [LimBits-1:0] count_lim_i,  // IRQ_COUNT, 0 = off
    input  logic [LimBits-1:0] time_lim_i,   // IRQ_TIME, 0 = off
    input  logic               tick_i,       // time base pulse
    output logic               fire_o        // pulse: set the completion status bit
);

  localparam logic [LimBits-1:0] LimMax = '1;

  logic [IdxBits-1:0] last_head_q;
  logic [LimBits-1:0] pend_q;  // completions not yet signalled, saturating
  logic [LimBits-1:0] wait_q;  // ticks since the oldest of them, saturating
  logic               fire_q;

  logic [IdxBits-1:0] head_delta;
  logic [  LimBits:0] pend_sum;
  logic [LimBits-1:0] pend_next;
  logic               hit_count;
  logic               hit_time;
  logic               fire;

  // HEAD runs modulo 2^16, so the difference is the number of new completions.
  assign head_delta = head_i - last_head_q;
  assign pend_sum   = {1'b0, pend_q} + (LimBits + 1)'(head_delta);
  assign pend_next  = pend_sum[LimBits] ? LimMax : pend_sum[LimBits-1:0];
  assign hit_count  = (count_lim_i != '0) && (pend_next >= count_lim_i);
  assign hit_time   = (time_lim_i != '0) && (pend_q != '0) && (wait_q >= time_lim_i);
  assign fire       = hit_count || hit_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_head_q <= '0;
      pend_q      <= '0;
      wait_q      <= '0;
      fire_q      <= 1'b0;
    end else begin
      last_head_q <= head_i;
      fire_q      <= 1'b0;
      if (rebase_i) begin
        pend_q <= '0;
        wait_q <= '0;
      end else if (fire) begin
        // Either event restarts both the count and the timer.
        pend_q <= '0;
        wait_q <= '0;
        fire_q <= 1'b1;
      end else begin
        pend_q <= pend_next;
        if (pend_q == '0) wait_q <= '0;
        else if (tick_i && (wait_q != LimMax)) wait_q <= wait_q + 1'b1;
      end
    end
  end

  assign fire_o = fire_q;

`ifndef SYNTHESIS
  a_wait_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pend_q == '0) |=> (wait_q == '0));
  // Either threshold fires in the next cycle and restarts both the count and the timer.
  a_count_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rebase_i && hit_count |=> fire_q);
  a_time_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rebase_i && hit_time |=> fire_q);
  a_fire_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_q |-> pend_q == '0 && wait_q == '0);
  a_fire_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_q |-> $past(
      !rebase_i && (hit_count || hit_time)
  ));

  c_coal_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !rebase_i && hit_count);
  c_coal_time :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !rebase_i && hit_time);
`endif

endmodule
