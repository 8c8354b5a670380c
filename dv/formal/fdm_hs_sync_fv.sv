// Formal harness of fdm_hs_sync on two unrelated free-running clocks (multiclock): one
// transfer per request toggle and a stable bundle whenever the destination may capture.
module fdm_hs_sync_fv #(
    parameter int unsigned Width    = 4,
    parameter bit          SrcReset = 1'b0,  // src_rst_ni may assert again at any time
    parameter bit          DstReset = 1'b0   // dst_rst_ni may assert again at any time
) (
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic [Width-1:0] src_data_i,
    input logic             dst_clk_i,
    input logic             dst_rst_ni
);

  logic [Width-1:0] dst_data;
  logic             dst_update;


  // Both sides start in reset. A side without the reset option leaves it at an edge of
  // its clock once its reset input is high, and stays up; the other follows its input.
  logic init_q = 1'b1;
  logic src_up_q = 1'b0;
  logic dst_up_q = 1'b0;
  logic src_rst_n;
  logic dst_rst_n;
  always_ff @(posedge src_clk_i) begin
    init_q   <= 1'b0;
    src_up_q <= src_up_q || src_rst_ni;
  end
  always_ff @(posedge dst_clk_i) dst_up_q <= dst_up_q || dst_rst_ni;
  assign src_rst_n = SrcReset ? src_rst_ni : src_up_q;
  assign dst_rst_n = DstReset ? dst_rst_ni : dst_up_q;
  always_comb if (init_q) assume (!src_rst_ni && !dst_rst_ni);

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

  // The bundle moved without a request toggle (a source reset loads RstVal).
  logic hold_moved_q;
  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) hold_moved_q <= 1'b1;
    else if (u_dut.src_ack_sync == u_dut.src_req_q) hold_moved_q <= 1'b0;
  end

  // The bundle as loaded at the last launch.
  logic [Width-1:0] hold_launched_q;
  always_ff @(posedge src_clk_i or negedge src_rst_n) begin
    if (!src_rst_n) hold_launched_q <= '0;
    else if (u_dut.src_ack_sync == u_dut.src_req_q) hold_launched_q <= src_data_i;
  end

  // Transfers launched by the source and delivered (dst_update_o pulses), modulo 4. A
  // pulse counts from the edge that raises it, so it adds while still high.
  logic [1:0] launch_cnt_q = '0;
  logic [1:0] update_cnt_q = '0;
  logic [1:0] update_cnt;
  always_ff @(posedge src_clk_i) begin
    if (src_rst_n && u_dut.src_ack_sync == u_dut.src_req_q) launch_cnt_q <= launch_cnt_q + 1'b1;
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
      // Matches a_capture_stable: the bundle holds its launched value, and the source
      // has not launched again nor been reset, since the toggle about to be captured.
      a_capture_stable : assert (!capture_pending ||
                                 (u_dut.src_req_q == u_dut.dst_req_sync && !hold_moved_q &&
                                  u_dut.src_hold_q == hold_launched_q));
      // Matches a_one_per_toggle: each launch is captured once, never merged with the
      // next (reset-free: a reset may drop or repeat the transfer it interrupts).
      if (!SrcReset && !DstReset) begin
        a_one_per_toggle : assert (in_flight <= 2'd1);
        a_launch_captured : assert (in_flight != '0 ||
                                    u_dut.dst_ack_q == u_dut.src_req_q);
      end
    end
  end

endmodule
