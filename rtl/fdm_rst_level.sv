// Another domain's reset as a level in clk_i's domain: the reset synchronizer catches a
// pulse of any length, the two-flop sync makes both edges synchronous; low >= 1 cycle.
module fdm_rst_level (
    input  logic clk_i,
    input  logic rst_ni,      // this domain's reset
    input  logic src_rst_ni,  // the other domain's reset
    output logic up_o         // 0 while the other domain is, or was just, in reset
);

  logic held_n;

  fdm_rst_sync u_hold (
      .clk_i (clk_i),
      .rst_ni(src_rst_ni),
      .rst_no(held_n)
  );

  fdm_sync #(
      .RstVal(1'b1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (held_n),
      .q_o   (up_o)
  );

`ifndef SYNTHESIS
  // Any reset pulse of the other domain gives a low level here, two edges later ...
  a_catch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_n |-> ##2 !up_o);
  // ... and the level rises only from a sample of the other domain out of reset.
  a_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(up_o) |-> $past(held_n, 2));
`endif

endmodule
