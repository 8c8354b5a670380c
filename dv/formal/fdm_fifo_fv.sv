// Formal harness of fdm_fifo: a shift-register reference queue with free push, pop, clear
// and data checks count, flags and head data; pointer invariants close the induction.
module fdm_fifo_fv #(
    parameter  int unsigned Width   = 8,
    parameter  int unsigned Depth   = 4,
    localparam int unsigned CntBits = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clr_i,
    input logic             push_i,
    input logic [Width-1:0] data_i,
    input logic             pop_i
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic [  Width-1:0] data;
  logic               empty;
  logic               full;
  logic [CntBits-1:0] count;

  fdm_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clr_i  (clr_i),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty),
      .full_o (full),
      .count_o(count)
  );

  logic init_q = 1'b1;  // the proof starts in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // Reference queue, oldest entry in [0]. A push when full needs a pop in the same cycle.
  logic [CntBits-1:0] ref_count_q;
  logic [  Width-1:0] ref_q      [Depth];
  logic               ref_push;
  logic               ref_pop;

  assign ref_pop  = pop_i && (ref_count_q != '0);
  assign ref_push = push_i && ((ref_count_q != CntBits'(Depth)) || ref_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ref_count_q <= '0;
    else if (clr_i) ref_count_q <= '0;
    else ref_count_q <= ref_count_q + CntBits'(ref_push) - CntBits'(ref_pop);
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (ref_pop) ref_q[i] <= (i + 1 < Depth) ? ref_q[(i+1)%Depth] : ref_q[i];
      if (ref_push && (int'(ref_count_q) - int'(ref_pop) == i)) ref_q[i] <= data_i;
    end
  end

  // Slot of the i-th oldest entry in the DUT's array.
  function automatic int unsigned slot(int unsigned i);
    return (int'(u_dut.rd_ptr_q) + i) % Depth;
  endfunction

  always_comb begin
    if (rst_ni && !init_q) begin
      // Matches a_count_range, a_no_overflow and a_no_underflow: never past Depth or below 0.
      a_count : assert (count == ref_count_q);
      a_count_range : assert (int'(count) <= Depth);
      // Full and empty are exact (decoded from the count in the RTL).
      a_empty : assert (empty == (ref_count_q == '0));
      a_full : assert (full == (ref_count_q == CntBits'(Depth)));
      // Matches a_ptr_gap and a_ptr_range: data leave in order.
      a_head : assert (empty || data == ref_q[0]);
      a_ptr_range : assert (int'(u_dut.rd_ptr_q) < Depth && int'(u_dut.wr_ptr_q) < Depth);
      a_ptr_gap : assert (int'(u_dut.wr_ptr_q) == (int'(u_dut.rd_ptr_q) + int'(count)) % Depth);
      for (int i = 0; i < Depth; i++) begin
        assert (i >= int'(count) || u_dut.mem_q[slot(i)] == ref_q[i]);
      end
    end
  end

endmodule
