// Formal harness of fdm_hs_sync on two unrelated free-running clocks (multiclock): one
// transfer per request toggle and a stable bundle whenever the destination may capture.
module fdm_hs_sync_fv #(
    parameter int unsigned Width    = 4,
    parameter bit          SrcReset = 1'b0,  // the source's reset may lead a block reset
    parameter bit          DstReset = 1'b0   // the destination's reset may lead a block reset
) (
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic [Width-1:0] src_data_i,
    input logic             dst_clk_i,
    input logic             dst_rst_ni
);

  logic [Width-1:0] dst_data;
  logic             dst_update;

  // Both sides start in reset; each side's reset changes at an edge of its clock (to the
  // other side an asynchronous assertion looks the same). Without a reset option a side
  // leaves reset once its input is high and stays up. With a reset option both follow
  // block-reset events as fdm_rst_seq orders them: a side that may lead asserts at any
  // time, the other only while the leader is in reset, and neither leaves reset before it
  // has seen the other in reset since its own fall.
  localparam bit AnyReset = SrcReset || DstReset;

  logic init_q = 1'b1;
  logic src_rst_n_q = 1'b0;
  logic dst_rst_n_q = 1'b0;
  logic src_saw_dst_q = 1'b0;  // dst seen in reset at a src edge during this src reset
  logic dst_saw_src_q = 1'b0;
  logic src_rst_n;
  logic dst_rst_n;

  always_ff @(posedge src_clk_i) begin
    init_q        <= 1'b0;
    src_rst_n_q   <= AnyReset ? src_rst_ni : (src_rst_n_q || src_rst_ni);
    src_saw_dst_q <= !src_rst_ni && ((!src_rst_n_q && src_saw_dst_q) || !dst_rst_n_q);
  end
  always_ff @(posedge dst_clk_i) begin
    dst_rst_n_q   <= AnyReset ? dst_rst_ni : (dst_rst_n_q || dst_rst_ni);
    dst_saw_src_q <= !dst_rst_ni && ((!dst_rst_n_q && dst_saw_src_q) || !src_rst_n_q);
  end
  assign src_rst_n = src_rst_n_q;
  assign dst_rst_n = dst_rst_n_q;

  always_comb begin
    if (init_q) assume (!src_rst_ni && !dst_rst_ni);
    if (AnyReset) begin
      assume (src_rst_n_q || !src_rst_ni || src_saw_dst_q);
      assume (dst_rst_n_q || !dst_rst_ni || dst_saw_src_q);
      if (!SrcReset) assume (!src_rst_n_q || src_rst_ni || !dst_rst_n_q);
      if (!DstReset) assume (!dst_rst_n_q || dst_rst_ni || !src_rst_n_q);
    end
  end

  fdm_hs_sync #(
      .Width(Width)
  ) u_dut (
      .src_clk_i   (src_clk_i),
      .src_rst_ni  (src_rst_n),
      .src_data_i  (src_data_i),
      .dst_clk_i   (dst_clk_i),
      .dst_rst_ni  (dst_rst_n),
      .dst_data_o  (dst_data),
      .dst_update_o(dst_update)
  );

  // The bundle as the destination saw it at its last edge.
  logic [Width-1:0] hold_at_dst_q;
  always_ff @(posedge dst_clk_i) hold_at_dst_q <= u_dut.src_hold_q;

  // Transfers launched by the source and delivered (dst_update_o pulses), modulo 4. A
  // pulse counts from the edge that raises it, so it adds while still high.
  logic [1:0] launch_cnt_q = '0;
  logic [1:0] update_cnt_q = '0;
  logic [1:0] update_cnt;
  always_ff @(posedge src_clk_i) begin
    if (src_rst_n && u_dut.src_launch) launch_cnt_q <= launch_cnt_q + 1'b1;
  end
  always_ff @(posedge dst_clk_i) begin
    if (dst_update) update_cnt_q <= update_cnt_q + 1'b1;
  end
  assign update_cnt = update_cnt_q + 2'(dst_update);

  logic capture_pending;  // the next destination edge loads src_hold_q
  assign capture_pending = dst_rst_n && (u_dut.dst_req_sync != u_dut.dst_ack_q);

  logic [1:0] in_flight;
  assign in_flight = launch_cnt_q - update_cnt;

  always_comb begin
    if (!init_q) begin
      // Matches a_hold_stable_at_load and a_launch_acked: while the destination may
      // capture, the bundle is as it saw it at its last edge and the source cannot launch.
      a_capture_stable :
      assert (!capture_pending || (!u_dut.src_launch && u_dut.src_hold_q == hold_at_dst_q));
      // Each launch is captured once, never merged with the next (reset-free: a reset may
      // drop or repeat the transfer it interrupts).
      if (!SrcReset && !DstReset) begin
        a_one_per_toggle : assert (in_flight <= 2'd1);
        a_launch_captured : assert (in_flight != '0 ||
                                    u_dut.dst_ack_q == u_dut.src_req_q);
      end
    end
  end

endmodule
