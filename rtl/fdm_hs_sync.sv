// Handshake bundle synchronizer: carries a whole bundle across clock domains.
// The source resamples src_data_i after every completed transfer (latest value wins);
// transfers are idempotent, so the two toggles re-converge after either side resets.
module fdm_hs_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] RstVal = '0
) (
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic [Width-1:0] src_data_i,
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic [Width-1:0] dst_data_o,
    output logic             dst_update_o  // one dst cycle when dst_data_o was reloaded
);

  logic             src_req_q;
  logic [Width-1:0] src_hold_q;
  logic             src_ack_sync;
  logic             dst_ack_q;
  logic             dst_req_sync;
  logic [Width-1:0] dst_data_q;
  logic             dst_update_q;

  // Source: launch a new transfer whenever the previous one is acknowledged.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q  <= 1'b0;
      src_hold_q <= RstVal;
    end else if (src_ack_sync == src_req_q) begin
      src_req_q  <= ~src_req_q;
      src_hold_q <= src_data_i;
    end
  end

  fdm_sync u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  // Destination: src_hold_q is stable from the req toggle until the ack returns.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q    <= 1'b0;
      dst_data_q   <= RstVal;
      dst_update_q <= 1'b0;
    end else begin
      dst_update_q <= 1'b0;
      if (dst_req_sync != dst_ack_q) begin
        dst_ack_q    <= dst_req_sync;
        dst_data_q   <= src_hold_q;
        dst_update_q <= 1'b1;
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

endmodule
