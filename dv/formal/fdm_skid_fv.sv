// Formal harness of fdm_skid: a shadow FIFO of the beats held checks that none is lost,
// duplicated or reordered, that TREADY follows state alone and that a stalled beat holds.
module fdm_skid_fv #(
    parameter int unsigned Width = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i
);

  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;

  fdm_skid #(
      .Width(Width)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  logic init_q = 1'b1;  // the proof starts in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  logic in_hs;
  logic out_hs;
  assign in_hs  = in_valid_i && in_ready;
  assign out_hs = out_valid && out_ready_i;

  // Shadow FIFO: beats accepted and not yet delivered, oldest in [0].
  logic [      1:0] held_q;
  logic [Width-1:0] shadow_q[2];
  logic             stall_q;
  logic [Width-1:0] stall_data_q;
  logic             up_q;  // a clock edge has passed since reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      stall_q <= 1'b0;
      up_q    <= 1'b0;
    end else begin
      up_q    <= 1'b1;
      held_q  <= held_q + 2'(in_hs) - 2'(out_hs);
      stall_q <= out_valid && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stall_data_q <= out_data;
    if (out_hs) begin
      shadow_q[0] <= shadow_q[1];
      if (in_hs) shadow_q[held_q == 2'd1 ? 0 : 1] <= in_data_i;
    end else if (in_hs) begin
      shadow_q[held_q[0]] <= in_data_i;
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      // Matches a_beats_held: every accepted beat is held until it leaves.
      a_held_range : assert (held_q <= 2'd2);
      a_valid_held : assert (out_valid == (held_q != '0));
      // Matches a_in_ready_flop: TREADY is a function of the held beats only, low for
      // the first cycle out of reset.
      a_ready_held : assert (in_ready == (up_q && held_q != 2'd2));
      // Matches a_order_*: the oldest beat is at the output, the next in the skid slot.
      a_head_data : assert (!out_valid || out_data == shadow_q[0]);
      a_skid_data : assert (held_q != 2'd2 || u_dut.skid_data_q == shadow_q[1]);
      // Matches a_out_stable.
      a_stall_hold : assert (!stall_q || (out_valid && out_data == stall_data_q));
    end
  end

endmodule
