// Single-clock FIFO in flops with registered flags; head visible while not empty.
module fdm_fifo #(
    parameter  int unsigned Width   = 8,
    parameter  int unsigned Depth   = 4,
    localparam int unsigned CntBits = $clog2(Depth + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clr_i,    // synchronous flush
    input  logic               push_i,
    input  logic [  Width-1:0] data_i,
    input  logic               pop_i,
    output logic [  Width-1:0] data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [CntBits-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrBits-1:0] rd_ptr_q;
  logic [PtrBits-1:0] wr_ptr_q;
  logic [CntBits-1:0] count_q;

  function automatic logic [PtrBits-1:0] ptr_inc(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic do_push;
  logic do_pop;

  assign do_push = push_i && ((count_q != CntBits'(Depth)) || pop_i);
  assign do_pop  = pop_i && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (clr_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (do_push) wr_ptr_q <= ptr_inc(wr_ptr_q);
      if (do_pop) rd_ptr_q <= ptr_inc(rd_ptr_q);
      count_q <= count_q + CntBits'(do_push) - CntBits'(do_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_push) mem_q[wr_ptr_q] <= data_i;
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CntBits'(Depth));
  assign count_o = count_q;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !clr_i |-> !full_o || pop_i);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && !clr_i |-> !empty_o);
  // The write pointer is the count ahead of the read pointer, so entries leave in order.
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= Depth);
  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(rd_ptr_q) < Depth && int'(wr_ptr_q) < Depth);
  a_ptr_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(wr_ptr_q) == (int'(rd_ptr_q) + int'(count_q)) % Depth);
`endif

endmodule
