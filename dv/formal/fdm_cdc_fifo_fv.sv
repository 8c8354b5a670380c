// Formal harness of fdm_cdc_fifo on two free-running unrelated clocks (multiclock): a
// tracked entry checks order and data; true occupancy checks the flags and the pointers.
module fdm_cdc_fifo_fv
  import fdm_pkg::GrayBits, fdm_pkg::gray_from_bin;
#(
    parameter  int unsigned Width   = 4,
    parameter  int unsigned Depth   = 4,
    localparam int unsigned PtrBits = $clog2(Depth) + 1
) (
    input logic             wr_clk_i,
    input logic             wr_rst_ni,
    input logic             wr_push_i,
    input logic [Width-1:0] wr_data_i,
    input logic             track_i,    // pick this push as the tracked entry
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             rd_pop_i
);

  typedef logic [PtrBits-1:0] ptr_t;

  logic             wr_full;
  logic             wr_empty;
  logic [Width-1:0] wr_oldest;
  logic             wr_peer_zero;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic             rd_peer_zero;

  // Clears are tied off: the flush protocol around them is fdm_pktfifo's.
  fdm_cdc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .wr_clk_i      (wr_clk_i),
      .wr_rst_ni     (wr_rst_ni),
      .wr_clr_i      (1'b0),
      .wr_push_i     (wr_push_i),
      .wr_data_i     (wr_data_i),
      .wr_full_o     (wr_full),
      .wr_empty_o    (wr_empty),
      .wr_oldest_o   (wr_oldest),
      .wr_peer_zero_o(wr_peer_zero),
      .rd_clk_i      (rd_clk_i),
      .rd_rst_ni     (rd_rst_ni),
      .rd_clr_i      (1'b0),
      .rd_pop_i      (rd_pop_i),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .rd_peer_zero_o(rd_peer_zero)
  );

  // Both sides start in reset and leave it independently; no later reset.
  logic init_q = 1'b1;
  logic wr_up_q = 1'b0;
  logic rd_up_q = 1'b0;
  always_ff @(posedge wr_clk_i) begin
    init_q  <= 1'b0;
    wr_up_q <= wr_up_q || wr_rst_ni;
  end
  always_ff @(posedge rd_clk_i) rd_up_q <= rd_up_q || rd_rst_ni;
  always_comb begin
    if (init_q) assume (!wr_rst_ni && !rd_rst_ni);
    if (wr_up_q) assume (wr_rst_ni);
    if (rd_up_q) assume (rd_rst_ni);
  end

  logic up;
  assign up = wr_rst_ni && rd_rst_ni && !init_q;

  // True occupancy from both source registers, not the synchronized copies.
  ptr_t occupancy;
  assign occupancy = u_dut.wr_bin_q - u_dut.rd_bin_q;

  // Last source-cycle pointer codes, for the one-bit step check.
  ptr_t wr_gray_prev_q;
  ptr_t rd_gray_prev_q;
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) wr_gray_prev_q <= '0;
    else wr_gray_prev_q <= u_dut.wr_gray_q;
  end
  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) rd_gray_prev_q <= '0;
    else rd_gray_prev_q <= u_dut.rd_gray_q;
  end

  ptr_t wr_gray_diff;
  ptr_t rd_gray_diff;
  assign wr_gray_diff = u_dut.wr_gray_q ^ wr_gray_prev_q;
  assign rd_gray_diff = u_dut.rd_gray_q ^ rd_gray_prev_q;

  // One tracked entry: its pointer and data at the push, checked when it is at the head.
  logic             trk_set_q = 1'b0;
  logic             trk_done_q = 1'b0;
  ptr_t             trk_ptr_q;
  logic [Width-1:0] trk_data_q;
  always_ff @(posedge wr_clk_i) begin
    if (up && !trk_set_q && track_i && u_dut.do_push) begin
      trk_set_q  <= 1'b1;
      trk_ptr_q  <= u_dut.wr_bin_q;
      trk_data_q <= wr_data_i;
    end
  end
  always_ff @(posedge rd_clk_i) begin
    if (up && trk_set_q && u_dut.do_pop && u_dut.rd_bin_q == trk_ptr_q) trk_done_q <= 1'b1;
  end

  logic trk_live;
  assign trk_live = trk_set_q && !trk_done_q;

  always_comb begin
    if (up) begin
      // Matches a_occupancy: no overflow, no underflow.
      a_occupancy : assert (int'(occupancy) <= Depth);
      // Matches a_full_safe, a_valid_safe, a_wr_empty_safe: never the unsafe direction.
      a_full_safe : assert (wr_full || int'(occupancy) < Depth);
      a_valid_safe : assert (!rd_valid || occupancy != '0);
      a_wr_empty_safe : assert (!wr_empty || occupancy == '0);
      // Matches a_wr_gray_step, a_rd_gray_step, a_wr_gray_code, a_rd_gray_code.
      a_wr_gray_step : assert ((wr_gray_diff & (wr_gray_diff - 1'b1)) == '0);
      a_rd_gray_step : assert ((rd_gray_diff & (rd_gray_diff - 1'b1)) == '0);
      a_wr_gray_code : assert (u_dut.wr_gray_q == ptr_t'(gray_from_bin(GrayBits'(u_dut.wr_bin_q))));
      a_rd_gray_code : assert (u_dut.rd_gray_q == ptr_t'(gray_from_bin(GrayBits'(u_dut.rd_bin_q))));
      // Order and data: the tracked entry stays queued until popped, intact.
      a_trk_queued : assert (!trk_live || ptr_t'(trk_ptr_q - u_dut.rd_bin_q) < occupancy);
      a_trk_data : assert (!trk_live || u_dut.rd_bin_q != trk_ptr_q || !rd_valid ||
                           rd_data == trk_data_q);
      a_trk_held : assert (!trk_live ||
                           u_dut.mem_q[trk_ptr_q[PtrBits-2:0]] == trk_data_q);
    end
  end

endmodule
