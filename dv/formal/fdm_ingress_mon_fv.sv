// Formal harness of fdm_ingress_mon against the specification's PROTO and KEEP rules
// (Ingress flags): every case is flagged, on the right beat or close, and nothing else.
module fdm_ingress_mon_fv (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] tdata_i,
    input logic [ 3:0] tkeep_i,
    input logic        tlast_i,
    input logic        tvalid_i,
    input logic        tready_i,
    input logic        close_i
);

  logic proto;
  logic keep_err;

  fdm_ingress_mon u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tdata_i   (tdata_i),
      .tkeep_i   (tkeep_i),
      .tlast_i   (tlast_i),
      .tvalid_i  (tvalid_i),
      .tready_i  (tready_i),
      .close_i   (close_i),
      .proto_o   (proto),
      .keep_err_o(keep_err)
  );

  logic init_q = 1'b1;  // the proof starts in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    if (init_q) assume (!rst_ni);
    // The ingress closes an open packet only while TVALID is low (a_idle_fire_low).
    if (close_i) assume (!tvalid_i);
  end

  // PROTO: TVALID falls, or TDATA, TKEEP or TLAST change, while TVALID is high and TREADY
  // low; it belongs to the next beat handed over, or to the packet an idle close ends.
  logic        stalled_q;  // last cycle: TVALID high, TREADY low
  logic [36:0] stalled_bus_q;
  logic        owed_q;  // a violation not yet attached to a beat or close
  logic        violation;
  logic        handover;

  assign violation = stalled_q && (!tvalid_i || {tdata_i, tkeep_i, tlast_i} != stalled_bus_q);
  assign handover  = (tvalid_i && tready_i) || close_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      owed_q    <= 1'b0;
    end else begin
      stalled_q <= tvalid_i && !tready_i;
      owed_q    <= (owed_q || violation) && !handover;
    end
  end

  always_ff @(posedge clk_i) stalled_bus_q <= {tdata_i, tkeep_i, tlast_i};

  // KEEP: a non-final beat with empty or non-contiguous TKEEP, a final beat with
  // non-contiguous TKEEP. Contiguous: the kept lanes form one run.
  logic keep_contiguous;
  assign keep_contiguous = tkeep_i inside {4'b0000, 4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011,
                                           4'b0110, 4'b1100, 4'b0111, 4'b1110, 4'b1111};

  always_comb begin
    if (rst_ni && !init_q) begin
      // Matches a_proto_on_change, a_proto_carried and a_proto_cause.
      a_proto_exact : assert (!handover || proto == (owed_q || violation));
      a_proto_owed : assert (u_dut.proto_pend_q == owed_q);
      a_stall_seen : assert (u_dut.wait_q == stalled_q);
      a_stall_bus : assert (!stalled_q ||
                            {u_dut.wait_data_q, u_dut.wait_keep_q, u_dut.wait_last_q} == stalled_bus_q);
      // Matches a_keep_exact.
      a_keep_exact : assert (!tvalid_i ||
                             keep_err == (!keep_contiguous || (!tlast_i && tkeep_i == '0)));
    end
  end

endmodule
