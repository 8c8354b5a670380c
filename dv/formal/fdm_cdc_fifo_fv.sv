// Formal harness of fdm_cdc_fifo on two free-running unrelated clocks (multiclock): a
// tracked entry checks order and data; true occupancy checks the flags and the pointers,
// with the clears tied off or driven by fdm_pktfifo's flush.
module fdm_cdc_fifo_fv
  import fdm_pkg::GrayBits, fdm_pkg::gray_from_bin;
#(
    parameter  int unsigned Width      = 4,
    parameter  int unsigned Depth      = 4,
    parameter  bit          Flush      = 1'b0,  // clears driven by fdm_pktfifo's flush
    parameter  bit          CoreIsRead = 1'b1,  // the flush requester is the read side
    localparam int unsigned PtrBits    = $clog2(Depth) + 1
) (
    input logic             wr_clk_i,
    input logic             wr_rst_ni,
    input logic             wr_push_i,
    input logic [Width-1:0] wr_data_i,
    input logic             track_i,    // pick this push as the tracked entry
    input logic             rd_clk_i,
    input logic             rd_rst_ni,
    input logic             rd_pop_i,
    input logic             flush_req_i  // core side: request a flush
);

  typedef logic [PtrBits-1:0] ptr_t;

  logic             wr_full;
  logic             wr_empty;
  logic [Width-1:0] wr_oldest;
  logic             wr_peer_zero;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic             rd_peer_zero;

  // Both sides start in reset and leave it independently, each at an edge of its clock
  // once its reset input is high; no later reset.
  logic wr_up_q = 1'b0;
  logic rd_up_q = 1'b0;
  always_ff @(posedge wr_clk_i) wr_up_q <= wr_up_q || wr_rst_ni;
  always_ff @(posedge rd_clk_i) rd_up_q <= rd_up_q || rd_rst_ni;

  // Flush as in fdm_pktfifo: the core raises its request; the stream side clears on
  // the synchronized request; the core clears once it sees that acknowledged, and drops
  // the request only when its clear, held two cycles, sees the stream pointer at zero
  // (a_done_q there). Without Flush the clears are tied off.
  logic core_clk;
  logic stream_clk;
  logic req_q;
  logic stream_meta_q;
  logic stream_clr_q;
  logic core_meta_q;
  logic core_ack_q;
  logic core_clr_q;
  logic core_clr;
  logic stream_clr;
  logic core_peer_zero;
  logic wr_clr;
  logic rd_clr;
  logic wr_push;
  logic rd_pop;

  assign core_clk   = CoreIsRead ? rd_clk_i : wr_clk_i;
  assign stream_clk = CoreIsRead ? wr_clk_i : rd_clk_i;

  always_ff @(posedge core_clk) begin
    req_q       <= Flush && flush_req_i;
    core_meta_q <= stream_clr_q;
    core_ack_q  <= core_meta_q;
    core_clr_q  <= core_clr;
  end
  always_ff @(posedge stream_clk) begin
    stream_meta_q <= req_q;
    stream_clr_q  <= stream_meta_q;
  end

  assign core_clr       = req_q && core_ack_q;
  assign stream_clr     = stream_clr_q;
  assign core_peer_zero = CoreIsRead ? rd_peer_zero : wr_peer_zero;
  assign wr_clr         = CoreIsRead ? stream_clr : core_clr;
  assign rd_clr         = CoreIsRead ? core_clr : stream_clr;
  // The core side stops its own pushes or pops while it requests.
  assign wr_push        = wr_push_i && !(!CoreIsRead && req_q);
  assign rd_pop         = rd_pop_i && !(CoreIsRead && req_q);

  logic flush_init_q = 1'b1;
  always_ff @(posedge core_clk) flush_init_q <= 1'b0;
  always_comb begin
    if (flush_init_q) assume (!req_q && !stream_meta_q && !stream_clr_q && !core_meta_q &&
                              !core_ack_q && !core_clr_q);
    if (req_q && !flush_req_i) assume (core_clr && core_clr_q && core_peer_zero);
    if (!(wr_up_q && rd_up_q)) assume (!flush_req_i);  // a flush runs with both sides up
    if (!req_q && core_ack_q) assume (!flush_req_i);  // four-phase: the ack falls first
  end

  fdm_cdc_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .wr_clk_i      (wr_clk_i),
      .wr_rst_ni     (wr_up_q),
      .wr_clr_i      (wr_clr),
      .wr_push_i     (wr_push),
      .wr_data_i     (wr_data_i),
      .wr_full_o     (wr_full),
      .wr_empty_o    (wr_empty),
      .wr_oldest_o   (wr_oldest),
      .wr_peer_zero_o(wr_peer_zero),
      .rd_clk_i      (rd_clk_i),
      .rd_rst_ni     (rd_up_q),
      .rd_clr_i      (rd_clr),
      .rd_pop_i      (rd_pop),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .rd_peer_zero_o(rd_peer_zero)
  );

  logic up;  // both sides out of reset
  logic run;  // and neither clearing
  assign up  = wr_up_q && rd_up_q;
  assign run = up && !wr_clr && !rd_clr;

  // True occupancy from both source registers, not the synchronized copies.
  ptr_t occupancy;
  assign occupancy = u_dut.wr_bin_q - u_dut.rd_bin_q;

  // Last source-cycle pointer codes, for the one-bit step check; only a clear jumps.
  ptr_t wr_gray_prev_q;
  ptr_t rd_gray_prev_q;
  logic wr_cleared_q;
  logic rd_cleared_q;
  always_ff @(posedge wr_clk_i or negedge wr_up_q) begin
    if (!wr_up_q) begin
      wr_gray_prev_q <= '0;
      wr_cleared_q   <= 1'b0;
    end else begin
      wr_gray_prev_q <= u_dut.wr_gray_q;
      wr_cleared_q   <= wr_clr;
    end
  end
  always_ff @(posedge rd_clk_i or negedge rd_up_q) begin
    if (!rd_up_q) begin
      rd_gray_prev_q <= '0;
      rd_cleared_q   <= 1'b0;
    end else begin
      rd_gray_prev_q <= u_dut.rd_gray_q;
      rd_cleared_q   <= rd_clr;
    end
  end

  ptr_t wr_gray_diff;
  ptr_t rd_gray_diff;
  assign wr_gray_diff = u_dut.wr_gray_q ^ wr_gray_prev_q;
  assign rd_gray_diff = u_dut.rd_gray_q ^ rd_gray_prev_q;

  // One tracked entry: its pointer and data at the push, checked when it is at the head;
  // a flush discards it.
  logic             trk_set_q = 1'b0;
  logic             trk_flushed_q = 1'b0;
  logic             trk_done_q = 1'b0;
  ptr_t             trk_ptr_q;
  logic [Width-1:0] trk_data_q;
  always_ff @(posedge wr_clk_i) begin
    if (up && !trk_set_q && track_i && u_dut.do_push) begin
      trk_set_q  <= 1'b1;
      trk_ptr_q  <= u_dut.wr_bin_q;
      trk_data_q <= wr_data_i;
    end
    if (trk_set_q && wr_clr) trk_flushed_q <= 1'b1;
  end
  always_ff @(posedge rd_clk_i) begin
    if (up && trk_set_q && u_dut.do_pop && u_dut.rd_bin_q == trk_ptr_q) trk_done_q <= 1'b1;
    if (trk_set_q && rd_clr) trk_done_q <= 1'b1;
  end

  logic trk_live;
  assign trk_live = trk_set_q && !trk_flushed_q && !trk_done_q;

  always_comb begin
    if (run) begin
      // Matches a_occupancy: no overflow, no underflow.
      a_occupancy : assert (int'(occupancy) <= Depth);
      // Matches a_full_safe, a_valid_safe, a_wr_empty_safe: never the unsafe direction.
      a_full_safe : assert (wr_full || int'(occupancy) < Depth);
      a_valid_safe : assert (!rd_valid || occupancy != '0);
      a_wr_empty_safe : assert (!wr_empty || occupancy == '0);
      // Order and data: the tracked entry stays queued until popped, intact.
      a_trk_queued : assert (!trk_live || ptr_t'(trk_ptr_q - u_dut.rd_bin_q) < occupancy);
      a_trk_data : assert (!trk_live || u_dut.rd_bin_q != trk_ptr_q || !rd_valid ||
                           rd_data == trk_data_q);
      a_trk_held : assert (!trk_live ||
                           u_dut.mem_q[trk_ptr_q[PtrBits-2:0]] == trk_data_q);
    end
    if (up) begin
      // Matches a_wr_gray_step, a_rd_gray_step, a_wr_gray_code, a_rd_gray_code.
      a_wr_gray_step : assert (wr_cleared_q || (wr_gray_diff & (wr_gray_diff - 1'b1)) == '0);
      a_rd_gray_step : assert (rd_cleared_q || (rd_gray_diff & (rd_gray_diff - 1'b1)) == '0);
      a_wr_gray_code : assert (u_dut.wr_gray_q == ptr_t'(gray_from_bin(GrayBits'(u_dut.wr_bin_q))));
      a_rd_gray_code : assert (u_dut.rd_gray_q == ptr_t'(gray_from_bin(GrayBits'(u_dut.rd_bin_q))));
    end
  end

endmodule
