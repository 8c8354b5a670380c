// Formal harness of fdm_wb_irq against a reference coalescer written from the
// specification (Interrupts): fire on IRQ_COUNT completions or IRQ_TIME ticks of waiting.
module fdm_wb_irq_fv
  import fdm_pkg::IdxBits;
#(
    localparam int unsigned LimBits = 16
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               rebase_i,
    input logic [IdxBits-1:0] head_i,
    input logic [LimBits-1:0] count_lim_i,
    input logic [LimBits-1:0] time_lim_i,
    input logic               tick_i
);

  logic fire;

  fdm_wb_irq u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rebase_i   (rebase_i),
      .head_i     (head_i),
      .count_lim_i(count_lim_i),
      .time_lim_i (time_lim_i),
      .tick_i     (tick_i),
      .fire_o     (fire)
  );

  logic init_q = 1'b1;  // the proof starts in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Reference: completions since the last interrupt and the ticks the oldest of them has
  // waited; both saturate at 0xFFFF, past any limit. HEAD is 0 out of reset.
  localparam int unsigned Sat = 2 ** LimBits - 1;

  logic [IdxBits-1:0] ref_head_q;
  logic [LimBits-1:0] ref_done_q;
  logic [LimBits-1:0] ref_age_q;
  logic               ref_fire_q;

  int unsigned        new_done;
  int unsigned        done_now;
  logic               by_count;
  logic               by_time;

  always_comb begin
    new_done = int'(IdxBits'(head_i - ref_head_q));  // HEAD wraps modulo 2^16
    done_now = int'(ref_done_q) + new_done;
    if (done_now > Sat) done_now = Sat;
    by_count = (count_lim_i != 0) && (done_now >= int'(count_lim_i));
    by_time  = (time_lim_i != 0) && (ref_done_q != 0) && (ref_age_q >= time_lim_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q <= '0;
      ref_done_q <= '0;
      ref_age_q  <= '0;
      ref_fire_q <= 1'b0;
    end else begin
      ref_head_q <= head_i;
      ref_fire_q <= !rebase_i && (by_count || by_time);
      if (rebase_i || by_count || by_time) begin
        // An interrupt (or a new baseline) restarts both the count and the timer.
        ref_done_q <= '0;
        ref_age_q  <= '0;
      end else begin
        ref_done_q <= LimBits'(done_now);
        // The oldest completion waits from the cycle after it arrived.
        if (ref_done_q == '0) ref_age_q <= '0;
        else if (tick_i && ref_age_q != LimBits'(Sat)) ref_age_q <= ref_age_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      // Matches a_count_fire, a_time_fire and a_fire_has_cause: fires exactly when due.
      a_fire_exact : assert (fire == ref_fire_q);
      // Matches a_fire_restarts and a_wait_only_pending: the count and timer agree.
      a_done_match : assert (u_dut.pend_q == ref_done_q && u_dut.last_head_q == ref_head_q);
      a_age_match : assert (u_dut.wait_q == ref_age_q);
    end
  end

endmodule
