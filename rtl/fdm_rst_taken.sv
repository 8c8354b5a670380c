// Stream framing reset: a reset synchronizer that asserts on a clk_i edge (as fdm_rst_sync
// with SyncAssert), and a level that rises only once that reset has been taken and released.
module fdm_rst_taken (
    input  logic clk_i,
    input  logic rst_ni,   // the pin
    output logic rst_no,   // synchronized reset, asserts two edges after the pin
    output logic taken_no  // 0 from the pin until rst_no has been low and is high again
);

  logic       sync_n;  // the synchronizer's sync stage: cleared by the pin
  logic [1:0] assert_q;
  logic       taken_q;

  fdm_rst_sync u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(sync_n)
  );

  // Not reset: they take the synchronizer's level within two edges of the reset.
  always_ff @(posedge clk_i) begin
    assert_q <= {assert_q[0], sync_n};
  end

  assign rst_no = assert_q[1];

  // Set when the sync stage and both assert flops are high: sync_n is held low by the pin,
  // so rst_no has been low before. assert_q[0] counts too, as a pin falling in its setup
  // window may resolve to 1 and rst_no then falls one edge late (low for at least one
  // clk_i period). A flop, so the other domain's reset input sees no glitch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= sync_n && (&assert_q);
    end
  end

  assign taken_no = taken_q;

`ifndef SYNTHESIS
  // A pulse of any length clears sync_n; the output follows two edges later.
  a_catch :
  assert property (@(posedge clk_i) !sync_n |-> ##2 !rst_no);
  // De-assertion is synchronous: rst_ni was high three edges before rst_no rose.
  a_release :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 3));

  // Check only: a pin pulse whose framing reset has not been seen low yet.
  logic chk_wait_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wait_low_q <= 1'b1;
    end else if (!rst_no) begin
      chk_wait_low_q <= 1'b0;
    end
  end

  // The taken level rises only after the framing reset was low for that pulse ...
  a_taken_after_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(taken_q) |-> !chk_wait_low_q);
  // ... and is never high while it is low.
  a_taken_not_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rst_no |-> !taken_q);

  c_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(taken_q));
`endif

endmodule
