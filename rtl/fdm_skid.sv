// Registered skid buffer (2W+2 flops): both directions registered, one transfer per cycle.
module fdm_skid #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic             out_valid_q;
  logic [Width-1:0] out_data_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [Width-1:0] skid_data_q;
  logic             in_ready_q;
  logic             out_load;

  // The output register is free: take the overflow slot first, else the input.
  assign out_load = !out_valid_q || out_ready_i;

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (out_load) skid_valid_d = 1'b0;
    else if (in_valid_i && in_ready_q) skid_valid_d = 1'b1;
  end

  // in_ready is its own flop (the inverse of the next overflow state), low in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      if (out_load) out_valid_q <= skid_valid_q || (in_valid_i && in_ready_q);
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= !skid_valid_d;
    end
  end

  // Datapath flops are not reset.
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end else if (in_valid_i && in_ready_q) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

`ifndef SYNTHESIS
  // Beats accepted and not yet delivered, for the checks only.
  logic [1:0] held_q;
  logic       in_hs;
  logic       out_hs;

  assign in_hs  = in_valid_i && in_ready_q;
  assign out_hs = out_valid_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= held_q + 2'(in_hs) - 2'(out_hs);
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Output holds until taken; nothing is accepted into a full slot.
  a_out_stable :
  assert property (out_valid_q && !out_ready_i |=> out_valid_q && $stable(out_data_q));
  a_no_overflow :
  assert property (skid_valid_q |-> out_valid_q);
  a_ready_tracks_slot :
  assert property ($past(rst_ni) |-> in_ready_q == !skid_valid_q);
  // No beat lost or duplicated: every held beat is in the output or skid register.
  a_beats_held :
  assert property (held_q == 2'(out_valid_q) + 2'(skid_valid_q));
  // TREADY is a flop that is high whenever a slot is free.
  a_in_ready_flop :
  assert property ($past(rst_ni) |-> in_ready_q == (held_q != 2'd2));
  // Order: the skid beat leaves before the input; a stalled input waits in the skid.
  a_order_skid_first :
  assert property (out_load && skid_valid_q |=> out_data_q == $past(skid_data_q));
  a_order_in_direct :
  assert property (out_load && !skid_valid_q && in_hs |=> out_data_q == $past(in_data_i));
  a_order_in_skid :
  assert property (!out_load && in_hs |=> skid_valid_q && skid_data_q == $past(in_data_i));
`endif

endmodule
