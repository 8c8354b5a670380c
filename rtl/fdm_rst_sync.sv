// Reset synchronizer: asynchronous assert, de-assert synchronized to clk_i. With
// SyncAssert the output asserts on a clk_i edge too, two cycles later, for reset groups
// whose neighbours in the same clock keep running (the clock runs during reset).
module fdm_rst_sync #(
    parameter bit SyncAssert = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  if (SyncAssert) begin : gen_sync_assert
    // Not reset: they take the synchronizer's level within two edges of the reset.
    logic [1:0] assert_q;

    always_ff @(posedge clk_i) begin
      assert_q <= {assert_q[0], sync_q};
    end

    assign rst_no = assert_q[1];
  end else begin : gen_async_assert
    assign rst_no = sync_q;
  end

`ifndef SYNTHESIS
  // A pulse of any length clears sync_q; the output follows on an edge (SyncAssert) or at once.
  if (SyncAssert) begin : gen_sync_assert_checks
    a_catch :
    assert property (@(posedge clk_i) !sync_q |-> ##2 !rst_no);
  end else begin : gen_async_assert_checks
    a_catch :
    assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
  end
  // De-assertion is synchronous: rst_ni was high at the edge before sync_q rose. With
  // SyncAssert a release already in the pipeline completes even if rst_ni falls again.
  localparam int unsigned Lat = SyncAssert ? 2 : 0;

  a_release :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, Lat + 1));
`endif

endmodule
