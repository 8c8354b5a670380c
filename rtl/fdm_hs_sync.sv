// Handshake bundle synchronizer: carries a whole bundle across clock domains.
// The source resamples src_data_i after every completed transfer (latest value wins).
// Resets clear only the toggles: the held bundle changes only at a launch.
module fdm_hs_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] RstVal = '0
) (
    input  logic             src_clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic             src_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [Width-1:0] src_data_i,
    input  logic             dst_clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic             dst_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic [Width-1:0] dst_data_o,
    output logic             dst_update_o  // one dst cycle when dst_data_o was reloaded
);

  // After a reset the ack synchronizer holds its reset value for two edges; launching
  // before it shows the real ack could open a transfer the destination already took.
  localparam int unsigned SrcWait = 2;

  logic               src_req_q;
  logic [SrcWait-1:0] src_up_q;
  logic [  Width-1:0] src_hold_q;
  logic               src_ack_sync;
  logic               src_launch;
  logic               dst_ack_q;
  logic               dst_req_sync;
  logic [  Width-1:0] dst_data_q;
  logic               dst_update_q;
  logic               dst_load;

  // Source: launch a new transfer whenever the previous one is acknowledged.
  assign src_launch = src_up_q[SrcWait-1] && (src_ack_sync == src_req_q);

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
      src_up_q  <= '0;
    end else begin
      src_up_q <= {src_up_q[SrcWait-2:0], 1'b1};
      if (src_launch) src_req_q <= ~src_req_q;
    end
  end

  // Not reset: a reset on either side must never change the bundle under a capture.
  // The destination loads it only after a toggle, which follows a launch.
  always_ff @(posedge src_clk_i) begin
    if (src_launch) src_hold_q <= src_data_i;
  end

  fdm_sync u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  // Destination: src_hold_q is stable from the req toggle until the ack returns.
  assign dst_load = (dst_req_sync != dst_ack_q);

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q    <= 1'b0;
      dst_data_q   <= RstVal;
      dst_update_q <= 1'b0;
    end else begin
      dst_update_q <= dst_load;
      if (dst_load) begin
        dst_ack_q  <= dst_req_sync;
        dst_data_q <= src_hold_q;
      end
    end
  end

  fdm_sync u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  assign dst_data_o   = dst_data_q;
  assign dst_update_o = dst_update_q;

  if (SrcWait < 2) begin : gen_wait_check
    $error("fdm_hs_sync: SrcWait must cover the two-flop ack synchronizer");
  end

`ifndef SYNTHESIS
  // Sampled at the destination: the bundle a load takes has been still for a whole dst
  // cycle (no capture while the source changes it) ...
  a_hold_stable_at_load :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_load |-> $stable(src_hold_q));
  // ... and the destination changes its copy only with a load.
  a_load_only_on_toggle :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) !dst_load |=> $stable(
      dst_data_q
  ) && !dst_update_q);
  a_ack_follows_req :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_load |=> dst_ack_q == $past(
      dst_req_sync
  ));
  // Sampled at the source: a launch closes the previous transfer for real (the ack it
  // sees is the destination's, not a synchronizer's reset value), and the held bundle
  // changes only at a launch.
  a_launch_acked :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !dst_rst_ni)
    src_launch |-> dst_ack_q == src_req_q);
  a_hold_only_on_launch :
  assert property (@(posedge src_clk_i) !src_launch |=> $stable(src_hold_q));
  a_dst_first_edge :
  assert property (@(posedge dst_clk_i) $rose(dst_rst_ni) |=> !dst_ack_q);
  a_no_launch_first_edges :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    !src_up_q[SrcWait-1] |-> !src_launch);
`endif

endmodule
