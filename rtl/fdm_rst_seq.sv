// Block reset sequencer (aclk): any aresetn pulse holds the core and every other domain's
// block-reset group in reset until each has been seen in reset, so no width rule applies.
module fdm_rst_seq #(
    parameter int unsigned NumCh = 1,
    parameter int unsigned TimeoutCycles = 4096  // then a stream not seen is left behind
) (
    input  logic             clk_i,
    input  logic             rst_ni,        // aresetn
    input  logic [NumCh-1:0] s_blk_rst_ni,  // stream block resets as taken, s_clk domains
    input  logic             w_blk_rst_ni,  // control block reset as taken, wb_clk domain
    output logic             core_rst_no,   // core, and request to the control domain
    output logic [NumCh-1:0] ch_rst_no      // channel i: core FIFO half, stream, counter end
);

  localparam int unsigned WaitBits = $clog2(TimeoutCycles + 1);

  logic                pin_rst_n;
  logic [   NumCh-1:0] s_view;  // stream block resets as sampled here; reset to 1 by the pulse
  logic                w_view;
  logic [   NumCh-1:0] s_seen_q;
  logic                w_seen_q;
  logic [WaitBits-1:0] wait_q;
  logic                timeout;
  logic                release_now;
  logic                core_up_q;
  logic [   NumCh-1:0] ch_up_q;

  fdm_rst_sync u_pin_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(pin_rst_n)
  );

  // Plain level syncs reset to "up" by the pulse: a low counts only if sampled after it.
  // The far resets hold low while the request does, so no pulse catcher is needed.
  fdm_sync #(
      .Width (NumCh),
      .RstVal('1)
  ) u_s_view (
      .clk_i (clk_i),
      .rst_ni(pin_rst_n),
      .d_i   (s_blk_rst_ni),
      .q_o   (s_view)
  );

  fdm_sync #(
      .RstVal(1'b1)
  ) u_w_view (
      .clk_i (clk_i),
      .rst_ni(pin_rst_n),
      .d_i   (w_blk_rst_ni),
      .q_o   (w_view)
  );

  assign timeout     = (wait_q == WaitBits'(TimeoutCycles));
  // A stopped stream clock costs only its channel: the core leaves it in reset.
  assign release_now = w_seen_q && ((&s_seen_q) || timeout);

  always_ff @(posedge clk_i or negedge pin_rst_n) begin
    if (!pin_rst_n) begin
      s_seen_q  <= '0;
      w_seen_q  <= 1'b0;
      wait_q    <= '0;
      core_up_q <= 1'b0;
      ch_up_q   <= '0;
    end else begin
      s_seen_q <= s_seen_q | ~s_view;
      w_seen_q <= w_seen_q | ~w_view;
      if (!timeout) wait_q <= wait_q + 1'b1;
      if (release_now) core_up_q <= 1'b1;
      // Normally every channel rises with the core, in the same edge.
      ch_up_q <= ch_up_q | ({NumCh{release_now || core_up_q}} & s_seen_q);
    end
  end

  assign core_rst_no = core_up_q;
  assign ch_rst_no   = ch_up_q;

`ifndef SYNTHESIS
  logic             core_up_prev_q;
  logic             timeout_prev_q;
  logic [NumCh-1:0] ch_up_prev_q;

  always_ff @(posedge clk_i or negedge pin_rst_n) begin
    if (!pin_rst_n) begin
      core_up_prev_q <= 1'b0;
      timeout_prev_q <= 1'b0;
      ch_up_prev_q   <= '0;
    end else begin
      core_up_prev_q <= core_up_q;
      timeout_prev_q <= timeout;
      ch_up_prev_q   <= ch_up_q;
    end
  end

  a_core_after_seen :
  assert property (@(posedge clk_i) disable iff (!pin_rst_n)
    core_up_q |-> w_seen_q && ((&s_seen_q) || timeout));
  a_ch_after_seen :
  assert property (@(posedge clk_i) disable iff (!pin_rst_n) (ch_up_q & ~s_seen_q) == '0);
  a_ch_after_core :
  assert property (@(posedge clk_i) disable iff (!pin_rst_n) !core_up_q |-> ch_up_q == '0);
  // Without a timeout every channel leaves reset in the core's edge.
  a_ch_with_core :
  assert property (@(posedge clk_i) disable iff (!pin_rst_n)
    core_up_q && !core_up_prev_q && !timeout_prev_q |-> ch_up_q == '1);
  // Only the pin ends a release.
  a_up_holds :
  assert property (@(posedge clk_i) disable iff (!pin_rst_n)
    !(core_up_prev_q && !core_up_q) && ((ch_up_prev_q & ~ch_up_q) == '0));

  c_late_channel :
  cover property (@(posedge clk_i) disable iff (!pin_rst_n) core_up_q && (ch_up_q != '1));
`endif

endmodule
