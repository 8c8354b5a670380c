// Dual-clock FIFO in flops with gray-coded pointers, for short queues between domains.
// Each side has a synchronous clear that holds its own pointer at zero (soft reset).
module fdm_cdc_fifo
  import fdm_pkg::GrayBits, fdm_pkg::gray_from_bin, fdm_pkg::bin_from_gray;
#(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned SlotBits = $clog2(Depth),
    localparam int unsigned PtrBits = SlotBits + 1
) (
    // Write side
    input  logic             wr_clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic             wr_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             wr_clr_i,
    input  logic             wr_push_i,
    input  logic [Width-1:0] wr_data_i,
    output logic             wr_full_o,
    output logic             wr_empty_o,      // every entry pushed has been seen popped
    output logic [Width-1:0] wr_oldest_o,     // oldest entry not yet seen popped
    output logic             wr_peer_zero_o,  // read pointer, as seen here, is zero
    // Read side
    input  logic             rd_clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic             rd_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             rd_clr_i,
    input  logic             rd_pop_i,
    output logic             rd_valid_o,
    output logic [Width-1:0] rd_data_o,
    output logic             rd_peer_zero_o   // write pointer, as seen here, is zero
);

  typedef logic [PtrBits-1:0] ptr_t;

  // Gray codes of a full FIFO differ from the read pointer in their two top bits.
  localparam ptr_t FullDiff = ptr_t'(3) << (PtrBits - 2);

  logic [Width-1:0] mem_q                                             [Depth];
  ptr_t             wr_bin_q;
  ptr_t             wr_gray_q;
  ptr_t             rd_bin_q;
  ptr_t             rd_gray_q;
  ptr_t             wr_rd_gray;  // rd_gray_q synchronized to wr_clk_i
  ptr_t             rd_wr_gray;  // wr_gray_q synchronized to rd_clk_i
  /* verilator lint_off UNUSEDSIGNAL */  // the wrap bit does not index the array
  ptr_t             wr_rd_bin;
  /* verilator lint_on UNUSEDSIGNAL */
  ptr_t             wr_bin_inc;
  ptr_t             rd_bin_inc;
  logic             do_push;
  logic             do_pop;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  fdm_sync #(
      .Width(PtrBits)
  ) u_rd_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (wr_rd_gray)
  );

  assign wr_full_o      = (wr_gray_q ^ wr_rd_gray) == FullDiff;
  assign wr_empty_o     = (wr_gray_q == wr_rd_gray);
  assign wr_rd_bin      = ptr_t'(bin_from_gray(GrayBits'(wr_rd_gray)));
  assign wr_oldest_o    = mem_q[wr_rd_bin[SlotBits-1:0]];
  assign wr_peer_zero_o = (wr_rd_gray == '0);

  assign do_push        = wr_push_i && !wr_clr_i && !wr_full_o;
  assign wr_bin_inc     = wr_bin_q + 1'b1;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_clr_i) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (do_push) begin
      wr_bin_q  <= wr_bin_inc;
      wr_gray_q <= ptr_t'(gray_from_bin(GrayBits'(wr_bin_inc)));
    end
  end

  // Payload flops are not reset; an entry is read only after its pointer crossed.
  always_ff @(posedge wr_clk_i) begin
    if (do_push) mem_q[wr_bin_q[SlotBits-1:0]] <= wr_data_i;
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  fdm_sync #(
      .Width(PtrBits)
  ) u_wr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (rd_wr_gray)
  );

  assign rd_valid_o     = (rd_gray_q != rd_wr_gray);
  assign rd_data_o      = mem_q[rd_bin_q[SlotBits-1:0]];
  assign rd_peer_zero_o = (rd_wr_gray == '0);

  assign do_pop         = rd_pop_i && !rd_clr_i && rd_valid_o;
  assign rd_bin_inc     = rd_bin_q + 1'b1;

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_clr_i) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (do_pop) begin
      rd_bin_q  <= rd_bin_inc;
      rd_gray_q <= ptr_t'(gray_from_bin(GrayBits'(rd_bin_inc)));
    end
  end

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : gen_depth_check
    $error("fdm_cdc_fifo: Depth must be a power of two, at least 2");
  end

`ifndef SYNTHESIS
  // True occupancy from both source registers, for the checks only; both sides must be
  // out of reset and clear, so a flush or a reset of either side suspends the checks.
  ptr_t occupancy;
  logic pair_idle;
  assign occupancy = wr_bin_q - rd_bin_q;
  assign pair_idle = !wr_rst_ni || !rd_rst_ni || wr_clr_i || rd_clr_i;

  a_no_overflow :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    wr_push_i && !wr_clr_i |-> !wr_full_o);
  a_no_underflow :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    rd_pop_i && !rd_clr_i |-> rd_valid_o);
  // Crossing pointers move one code step per source cycle; only a clear jumps.
  a_wr_gray_step :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) !wr_clr_i |=> $onehot0(
      wr_gray_q ^ $past(wr_gray_q)
  ));
  a_rd_gray_step :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) !rd_clr_i |=> $onehot0(
      rd_gray_q ^ $past(rd_gray_q)
  ));
  // First-edge rule: in its first edge out of reset neither side moves its crossing
  // pointer (a reset that lands again right after a release then changes nothing).
  a_wr_first_edge :
  assert property (@(posedge wr_clk_i) $rose(wr_rst_ni) |=> wr_gray_q == '0);
  a_rd_first_edge :
  assert property (@(posedge rd_clk_i) $rose(rd_rst_ni) |=> rd_gray_q == '0);
  a_wr_gray_code :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_gray_q == ptr_t'(gray_from_bin(
      GrayBits'(wr_bin_q)
  )));
  a_rd_gray_code :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_gray_q == ptr_t'(gray_from_bin(
      GrayBits'(rd_bin_q)
  )));
  // No overflow or underflow, and each side's flag never errs the unsafe way.
  a_occupancy :
  assert property (@(posedge wr_clk_i) disable iff (pair_idle) int'(occupancy) <= Depth);
  a_full_safe :
  assert property (@(posedge wr_clk_i) disable iff (pair_idle)
    wr_full_o || int'(occupancy) < Depth);
  a_wr_empty_safe :
  assert property (@(posedge wr_clk_i) disable iff (pair_idle) wr_empty_o |-> occupancy == '0);
  a_valid_safe :
  assert property (@(posedge rd_clk_i) disable iff (pair_idle) rd_valid_o |-> occupancy != '0);
`endif

endmodule
