// AXI4-Stream ingress violation monitor on the raw bus: PROTO (TVALID withdrawn or payload
// changed while stalled) for the next beat or close, and KEEP for the current beat.
module fdm_ingress_mon (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] tdata_i,
    input  logic [ 3:0] tkeep_i,
    input  logic        tlast_i,
    input  logic        tvalid_i,
    input  logic        tready_i,
    input  logic        close_i,    // an idle close takes the pending PROTO for its packet
    output logic        proto_o,    // PROTO for the beat handed over or the close, this cycle
    output logic        keep_err_o  // KEEP for the beat on the bus
);

  localparam int unsigned StreamBytes = 4;  // 32-bit TDATA

  // A hole in TKEEP: a zero byte lane with kept lanes on both sides.
  function automatic logic keep_has_hole(logic [StreamBytes-1:0] keep);
    logic seen_one;
    logic seen_gap;
    logic hole;
    seen_one = 1'b0;
    seen_gap = 1'b0;
    hole     = 1'b0;
    for (int j = 0; j < StreamBytes; j++) begin
      if (keep[j]) begin
        hole     = hole || seen_gap;
        seen_one = 1'b1;
      end else begin
        seen_gap = seen_gap || seen_one;
      end
    end
    return hole;
  endfunction

  logic                   raw_hs;
  logic                   wait_q;  // TVALID high with TREADY low last cycle
  logic [           31:0] wait_data_q;
  logic [StreamBytes-1:0] wait_keep_q;
  logic                   wait_last_q;
  logic                   proto_now;
  logic                   proto_pend_q;  // PROTO not yet attached to a beat

  assign raw_hs = tvalid_i && tready_i;

  assign proto_now = wait_q && (!tvalid_i || (tdata_i != wait_data_q) ||
                                (tkeep_i != wait_keep_q) || (tlast_i != wait_last_q));

  // Non-final beat: empty or with a hole. Final beat: a hole (empty just ends the packet).
  assign keep_err_o = (!tlast_i && (tkeep_i == '0)) || keep_has_hole(tkeep_i);
  assign proto_o = proto_pend_q || proto_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= 1'b0;
      proto_pend_q <= 1'b0;
    end else begin
      wait_q <= tvalid_i && !tready_i;
      // A handshake carries pending PROTO with its beat; a close takes it for its packet.
      if (raw_hs || close_i) begin
        proto_pend_q <= 1'b0;
      end else if (proto_now) begin
        proto_pend_q <= 1'b1;
      end
    end
  end

  // Compared only in the cycle after a wait, so no reset is needed.
  always_ff @(posedge clk_i) begin
    wait_data_q <= tdata_i;
    wait_keep_q <= tkeep_i;
    wait_last_q <= tlast_i;
  end

`ifndef SYNTHESIS
  logic [StreamBytes-1:0] keep_low;  // lowest kept lane
  logic                   keep_run;  // kept lanes form one run from the lowest up

  assign keep_low = tkeep_i & (~tkeep_i + 1'b1);
  assign keep_run = ((tkeep_i + keep_low) & tkeep_i) == '0;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // PROTO: every withdrawal or change while stalled is flagged, now or on a later beat.
  a_proto_on_change :
  assert property ($past(
      rst_ni
  ) && $past(
      tvalid_i && !tready_i
  ) && (!tvalid_i || !$stable(
      tdata_i
  ) || !$stable(
      tkeep_i
  ) || !$stable(
      tlast_i
  )) |-> proto_o);
  a_proto_carried :
  assert property ($past(rst_ni) && $past(proto_o && !raw_hs && !close_i) |-> proto_o);
  // ... and nothing else is: a flag has a violation since the last beat or close.
  a_proto_cause :
  assert property ($past(
      rst_ni
  ) && proto_o |-> $past(
      proto_o && !raw_hs && !close_i
  ) || ($past(
      tvalid_i && !tready_i
  ) && (!tvalid_i || !$stable(
      tdata_i
  ) || !$stable(
      tkeep_i
  ) || !$stable(
      tlast_i
  ))));
  // KEEP: exactly a hole, or an empty non-final beat.
  a_keep_exact :
  assert property (tvalid_i |-> keep_err_o == (!keep_run || (!tlast_i && tkeep_i == '0)));
`endif

endmodule
