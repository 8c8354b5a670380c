// Two-flop synchronizer for a level, or for a gray-coded bus that changes one bit at a time.
module fdm_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] RstVal = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RstVal;
      sync_q <= RstVal;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

`ifndef SYNTHESIS
  logic [1:0] up_q;  // edges since the reset, saturating at two

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) up_q <= '0;
    else if (up_q != 2'd2) up_q <= up_q + 1'b1;
  end

  a_reset_value :
  assert property (@(posedge clk_i) !rst_ni |-> q_o == RstVal);
  // Exactly two stages: the output is the input as sampled two edges ago.
  a_two_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_q == 2'd2 |-> q_o == $past(d_i, 2));
`endif

endmodule
