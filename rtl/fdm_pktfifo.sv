// Per-channel packet FIFO: packer and RAM write port on s_clk, read port on aclk, gray
// publish and free pointers, status and token FIFOs, control snapshot, flush handshake.
module fdm_pktfifo
  import fdm_pkg::*;
  import fdm_regs_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    localparam int unsigned InBytes = 4,  // stream beat
    localparam int unsigned BeatBytes = Cfg.DataBits / 8,
    localparam int unsigned OffBits = $clog2(BeatBytes),
    localparam int unsigned Rows = Cfg.FifoBytes / BeatBytes,
    localparam int unsigned RowBits = $clog2(Rows)
) (
    // Stream domain
    input  logic                          s_clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic                          s_blk_rst_ni,
    input  logic                          s_frm_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          pk_valid_i,
    output logic                          pk_ready_o,
    input  logic                          pk_first_i,
    input  logic                          pk_last_i,
    input  logic                          pk_commit_i,
    input  logic                          pk_runt_i,
    input  logic       [   8*InBytes-1:0] pk_data_i,
    input  logic       [             2:0] pk_nbytes_i,
    input  logic       [     OffBits-1:0] pk_off_i,
    input  logic       [     LenBits-1:0] pk_bytes_i,
    input  fdm_flags_t                    pk_flags_i,
    input  logic       [      TsBits-1:0] pk_ts_i,
    output logic                          tok_valid_o,
    output logic       [     LenBits-1:0] tok_len_o,
    output logic       [     OffBits-1:0] tok_off_o,
    input  logic                          tok_pop_i,
    output logic                          s_run_o,
    output logic                          s_stall_o,
    output logic                          s_posted_o,
    output logic       [    RuntBits-1:0] s_runt_min_o,
    output logic       [     GapBits-1:0] s_idle_gap_o,
    output logic                          s_flush_o,
    // Core domain
    input  logic                          aclk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic                          a_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          ctl_run_i,
    input  logic                          ctl_stall_i,
    input  logic                          ctl_posted_i,
    input  logic       [    RuntBits-1:0] ctl_runt_min_i,
    input  logic       [     GapBits-1:0] ctl_idle_gap_i,
    input  logic                          tok_push_i,
    input  logic       [     LenBits-1:0] tok_push_len_i,
    input  logic       [     OffBits-1:0] tok_push_off_i,
    output logic       [       RowBits:0] pub_ptr_o,
    output logic                          st_valid_o,
    output logic       [       RowBits:0] st_end_o,
    output logic       [     LenBits-1:0] st_bytes_o,
    output fdm_flags_t                    st_flags_o,
    output logic       [      TsBits-1:0] st_ts_o,
    input  logic                          st_pop_i,
    input  logic                          rd_en_i,
    input  logic       [     RowBits-1:0] rd_addr_i,
    output logic       [Cfg.DataBits-1:0] rd_data_o,
    input  logic                          free_en_i,
    input  logic                          flush_req_i,
    output logic                          flush_done_o,
    output logic                          flush_ack_o      // the stream side's acknowledge
);

  localparam int unsigned PtrBits = RowBits + 1;  // row pointer with wrap bit
  localparam int unsigned StDepth = 4;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [BeatBytes-1:0][7:0] row_t;

  typedef struct packed {
    ptr_t               end_ptr;  // one past the packet's last row
    logic [LenBits-1:0] bytes;
    fdm_flags_t         flags;
    logic [TsBits-1:0]  ts;
  } status_t;

  typedef struct packed {
    logic [LenBits-1:0] len;
    logic [OffBits-1:0] off;
  } token_t;

  typedef struct packed {
    logic                run;
    logic                stall;
    logic                posted;    // TAIL ahead of the tokens sent, in the core's view
    logic [RuntBits-1:0] runt_min;
    logic [GapBits-1:0]  idle_gap;
  } snap_t;

  localparam snap_t SnapRst = '{
      run: 1'b0,
      stall: 1'b0,
      posted: 1'b0,
      runt_min: RuntBits'(DefRuntMin),
      idle_gap: GapBits'(DefIdleGap)
  };

  // Crossing registers, named by source domain.
  ptr_t    s_pub_gray_q;  // stream -> core
  ptr_t    a_free_gray_q;  // core -> stream
  logic    a_flush_req_q;  // core -> stream
  logic    s_flush_q;  // stream -> core: flush acknowledge

  // Status and token FIFO ends
  logic    st_push;
  status_t st_push_data;
  logic    st_full;
  logic    st_empty_seen;  // every status entry pushed has been seen popped
  /* verilator lint_off UNUSEDSIGNAL */  // the publish cap needs only the end row
  status_t st_oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    st_valid;
  status_t st_head;
  logic    st_peer_zero;
  logic    tok_valid;
  token_t  tok_head;
  logic    tok_full;
  logic    tok_peer_zero;

  // RAM write port
  logic    ram_we;
  ptr_t    ram_wptr;
  row_t    ram_wdata;

  // Stream pointers
  ptr_t    wr_ptr_q;  // next row to write, speculative rows included
  ptr_t    commit_ptr_q;  // rows that will not be rewound
  ptr_t    s_pub_q;  // published rows

  // Core flush state and pointers
  logic    a_clr;  // hold the core pointers at zero
  ptr_t    s_pub_sync;  // s_pub_gray_q synchronized to aclk_i

  // ===========================================================================
  // Stream domain
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Flush, stream end: hold every stream pointer at zero while acknowledged
  // ---------------------------------------------------------------------------
  logic    s_flush_req;

  fdm_sync u_flush_req_sync (
      .clk_i (s_clk_i),
      .rst_ni(s_blk_rst_ni),
      .d_i   (a_flush_req_q),
      .q_o   (s_flush_req)
  );

  always_ff @(posedge s_clk_i or negedge s_blk_rst_ni) begin
    if (!s_blk_rst_ni) begin
      s_flush_q <= 1'b0;
    end else begin
      s_flush_q <= s_flush_req;
    end
  end

  // After a framing reset (s_rstn) the core soft-resets the channel; until that flush
  // arrives the stream side takes nothing, so no status ever covers the cut packet's rows.
  // A framing reset that overlaps the first cycles after the block reset is power-up,
  // which needs no flush.
  localparam int unsigned UpGuard = 8;  // > skew of the two reset synchronizers
  localparam int unsigned AgeBits = $clog2(UpGuard + 1);

  logic               s_frm_up_q;  // framing out of reset
  logic [AgeBits-1:0] s_blk_age_q;  // cycles since the block reset, saturating
  logic               s_wait_flush_q;  // framing was reset while the block ran
  logic               s_hold;  // take no beat and show no token

  always_ff @(posedge s_clk_i or negedge s_frm_rst_ni) begin
    if (!s_frm_rst_ni) begin
      s_frm_up_q <= 1'b0;
    end else begin
      s_frm_up_q <= 1'b1;
    end
  end

  always_ff @(posedge s_clk_i or negedge s_blk_rst_ni) begin
    if (!s_blk_rst_ni) begin
      s_blk_age_q    <= '0;
      s_wait_flush_q <= 1'b0;
    end else begin
      if (s_blk_age_q != AgeBits'(UpGuard)) s_blk_age_q <= s_blk_age_q + 1'b1;
      if (s_flush_q) s_wait_flush_q <= 1'b0;
      else if (!s_frm_up_q && (s_blk_age_q == AgeBits'(UpGuard))) s_wait_flush_q <= 1'b1;
    end
  end

  assign s_hold    = s_flush_q || s_wait_flush_q;
  assign s_flush_o = s_flush_q;

  // ---------------------------------------------------------------------------
  // Free pointer from the core
  // ---------------------------------------------------------------------------
  ptr_t s_free_gray;
  ptr_t s_free_q;  // binary; one cycle late is conservative
  ptr_t s_used;
  logic s_room;

  fdm_sync #(
      .Width(PtrBits)
  ) u_free_sync (
      .clk_i (s_clk_i),
      .rst_ni(s_blk_rst_ni),
      .d_i   (a_free_gray_q),
      .q_o   (s_free_gray)
  );

  always_ff @(posedge s_clk_i or negedge s_blk_rst_ni) begin
    if (!s_blk_rst_ni) begin
      s_free_q <= '0;
    end else begin
      s_free_q <= ptr_t'(bin_from_gray(GrayBits'(s_free_gray)));
    end
  end

  // Rows from the free pointer up to wr_ptr are taken; the row at wr_ptr is the one
  // being assembled.
  assign s_used = wr_ptr_q - s_free_q;
  assign s_room = !s_used[RowBits];

  // ---------------------------------------------------------------------------
  // Packer: stream bytes into rows, starting at the token's byte offset
  // ---------------------------------------------------------------------------
  logic                      pend_q;  // residue row of a last beat still to write
  logic [  OffBits-1:0]      pos_q;  // next byte lane in the open row
  logic                      dirty_q;  // open row holds bytes of the packet
  row_t                      row_q;  // open row

  logic                      pk_hs;
  logic                      runt_end;
  logic                      pkt_end;
  logic [  OffBits-1:0]      base_pos;
  row_t                      base_row;
  ptr_t                      base_ptr;
  logic [    OffBits:0]      pos_sum;
  logic                      row_full;
  logic [  OffBits-1:0]      next_pos;
  logic                      residue;
  logic                      row_dirty;
  logic                      beat_write;
  logic                      pend_write;
  ptr_t                      beat_ptr;
  ptr_t                      end_ptr;
  logic [  InBytes-1:0][7:0] in_byte;
  logic [BeatBytes-1:0][7:0] lane_byte;
  logic [BeatBytes-1:0]      lane_hit;  // lane takes a byte of this beat
  logic [BeatBytes-1:0]      lane_wrap;  // ... that belongs to the next row
  row_t                      beat_row;  // open row with this beat's bytes
  row_t                      next_row;  // what the open row holds after this beat

  // Only a committed packet's last beat pushes a status entry; a runt's (idle close
  // included) never waits for one. pk_runt comes from the ingress' skid output flops.
  assign pk_ready_o = !s_hold && !pend_q && s_room && (!pk_last_i || pk_runt_i || !st_full);
  assign pk_hs      = pk_valid_i && pk_ready_o;
  assign runt_end   = pk_hs && pk_last_i && pk_runt_i;
  assign pkt_end    = pk_hs && pk_last_i && !pk_runt_i;

  // A first beat starts a clean row at commit_ptr: rows an aborted packet left behind
  // (framing reset mid-packet) are dropped with it.
  assign base_pos   = pk_first_i ? pk_off_i : pos_q;
  assign base_row   = pk_first_i ? '0 : row_q;
  assign base_ptr   = pk_first_i ? commit_ptr_q : wr_ptr_q;

  assign pos_sum    = {1'b0, base_pos} + (OffBits + 1)'(pk_nbytes_i);
  assign row_full   = pos_sum[OffBits];
  assign next_pos   = pos_sum[OffBits-1:0];
  assign residue    = row_full && (next_pos != '0);
  assign row_dirty  = (!pk_first_i && dirty_q) || (pk_nbytes_i != '0);

  assign in_byte    = pk_data_i;

  // Byte k of the beat lands in lane (base_pos + k) mod BeatBytes.
  for (genvar b = 0; b < BeatBytes; b++) begin : gen_lane
    logic [OffBits:0] lane_diff;

    assign lane_diff    = (OffBits + 1)'(b) - {1'b0, base_pos};
    assign lane_byte[b] = in_byte[lane_diff[$clog2(InBytes)-1:0]];
    assign lane_hit[b]  = lane_diff[OffBits-1:0] < OffBits'(pk_nbytes_i);
    assign lane_wrap[b] = lane_diff[OffBits];
    assign beat_row[b]  = (lane_hit[b] && !lane_wrap[b]) ? lane_byte[b] : base_row[b];
    assign next_row[b]  = lane_hit[b] ? lane_byte[b] : base_row[b];
  end

  // A beat writes the row it fills, or at the packet's end the partial row; a residue
  // row left by a last beat is written the next cycle with pk_ready low.
  assign beat_write = pk_hs && !runt_end && (row_full || (pk_last_i && row_dirty));
  assign pend_write = pend_q && s_room;
  assign beat_ptr   = base_ptr + ptr_t'(beat_write);
  assign end_ptr    = beat_ptr + ptr_t'(residue);

  assign ram_we    = beat_write || pend_write;
  assign ram_wptr  = pend_q ? wr_ptr_q : base_ptr;
  assign ram_wdata = pend_q ? row_q : beat_row;

  always_ff @(posedge s_clk_i or negedge s_blk_rst_ni) begin
    if (!s_blk_rst_ni) begin
      wr_ptr_q     <= '0;
      commit_ptr_q <= '0;
      pend_q       <= 1'b0;
    end else if (s_flush_q) begin
      wr_ptr_q     <= '0;
      commit_ptr_q <= '0;
      pend_q       <= 1'b0;
    end else if (pend_write) begin
      wr_ptr_q     <= wr_ptr_q + 1'b1;
      commit_ptr_q <= wr_ptr_q + 1'b1;
      pend_q       <= 1'b0;
    end else if (pk_hs) begin
      // A runt rewinds to commit_ptr; a committed packet's rows follow wr_ptr.
      wr_ptr_q <= runt_end ? commit_ptr_q : beat_ptr;
      if (!runt_end && (pk_commit_i || pk_last_i)) commit_ptr_q <= beat_ptr;
      pend_q <= pkt_end && residue;
    end
  end

  // Framing state
  always_ff @(posedge s_clk_i or negedge s_frm_rst_ni) begin
    if (!s_frm_rst_ni) begin
      pos_q   <= '0;
      dirty_q <= 1'b0;
    end else if (s_flush_q) begin
      pos_q   <= '0;
      dirty_q <= 1'b0;
    end else if (pk_hs) begin
      pos_q   <= next_pos;
      dirty_q <= row_full ? residue : row_dirty;
    end
  end

  // Row data is not reset; the first beat of a packet starts from zero lanes.
  always_ff @(posedge s_clk_i) begin
    if (pk_hs) row_q <= next_row;
  end

  // ---------------------------------------------------------------------------
  // Status push and publish rule
  // ---------------------------------------------------------------------------
  assign st_push = pkt_end;

  always_comb begin
    st_push_data         = '0;
    st_push_data.end_ptr = end_ptr;
    st_push_data.bytes   = pk_bytes_i;
    st_push_data.flags   = pk_flags_i;
    st_push_data.ts      = pk_ts_i;
  end

  // The published pointer steps a row a cycle toward commit_ptr, never past the end of
  // the oldest packet whose status the core may not have popped yet.
  ptr_t s_pub_inc;
  logic pub_step;

  assign s_pub_inc = s_pub_q + 1'b1;
  assign pub_step  = (s_pub_q != commit_ptr_q) && (st_empty_seen || (s_pub_q != st_oldest.end_ptr));

  always_ff @(posedge s_clk_i or negedge s_blk_rst_ni) begin
    if (!s_blk_rst_ni) begin
      s_pub_q      <= '0;
      s_pub_gray_q <= '0;
    end else if (s_flush_q) begin
      s_pub_q      <= '0;
      s_pub_gray_q <= '0;
    end else if (pub_step) begin
      s_pub_q      <= s_pub_inc;
      s_pub_gray_q <= ptr_t'(gray_from_bin(GrayBits'(s_pub_inc)));
    end
  end

  // ---------------------------------------------------------------------------
  // Token FIFO head
  // ---------------------------------------------------------------------------
  assign tok_valid_o = tok_valid && !s_hold;
  assign tok_len_o   = tok_head.len;
  assign tok_off_o   = tok_head.off;

  // ===========================================================================
  // Crossing FIFOs, RAM and control snapshot
  // ===========================================================================
  fdm_cdc_fifo #(
      .Width($bits(status_t)),
      .Depth(StDepth)
  ) u_status_fifo (
      .wr_clk_i      (s_clk_i),
      .wr_rst_ni     (s_blk_rst_ni),
      .wr_clr_i      (s_flush_q),
      .wr_push_i     (st_push),
      .wr_data_i     (st_push_data),
      .wr_full_o     (st_full),
      .wr_empty_o    (st_empty_seen),
      .wr_oldest_o   (st_oldest),
      /* verilator lint_off PINCONNECTEMPTY */  // the core's pointer is not needed here
      .wr_peer_zero_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_clk_i      (aclk_i),
      .rd_rst_ni     (a_rst_ni),
      .rd_clr_i      (a_clr),
      .rd_pop_i      (st_pop_i && !flush_req_i),
      .rd_valid_o    (st_valid),
      .rd_data_o     (st_head),
      .rd_peer_zero_o(st_peer_zero)
  );

  fdm_cdc_fifo #(
      .Width($bits(token_t)),
      .Depth(Cfg.Prefetch)
  ) u_token_fifo (
      .wr_clk_i      (aclk_i),
      .wr_rst_ni     (a_rst_ni),
      .wr_clr_i      (a_clr),
      .wr_push_i     (tok_push_i && !flush_req_i),
      .wr_data_i     ({tok_push_len_i, tok_push_off_i}),
      .wr_full_o     (tok_full),
      /* verilator lint_off PINCONNECTEMPTY */  // the core does not look at queued tokens
      .wr_empty_o    (),
      .wr_oldest_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .wr_peer_zero_o(tok_peer_zero),
      .rd_clk_i      (s_clk_i),
      .rd_rst_ni     (s_blk_rst_ni),
      .rd_clr_i      (s_flush_q),
      .rd_pop_i      (tok_pop_i && !s_flush_q),
      .rd_valid_o    (tok_valid),
      .rd_data_o     (tok_head),
      /* verilator lint_off PINCONNECTEMPTY */  // the stream side needs only the head
      .rd_peer_zero_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fdm_ram_1r1w #(
      .Depth(Rows),
      .Width(Cfg.DataBits)
  ) u_ram (
      .wclk_i (s_clk_i),
      .wrst_ni(s_blk_rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_wptr[RowBits-1:0]),
      .wdata_i(ram_wdata),
      .rclk_i (aclk_i),
      .re_i   (rd_en_i),
      .raddr_i(rd_addr_i),
      .rdata_o(rd_data_o)
  );

  snap_t a_snap;
  snap_t s_snap;

  always_comb begin
    a_snap          = SnapRst;
    a_snap.run      = ctl_run_i;
    a_snap.stall    = ctl_stall_i;
    a_snap.posted   = ctl_posted_i;
    a_snap.runt_min = ctl_runt_min_i;
    a_snap.idle_gap = ctl_idle_gap_i;
  end

  fdm_hs_sync #(
      .Width ($bits(snap_t)),
      .RstVal(SnapRst)
  ) u_ctl_sync (
      .src_clk_i   (aclk_i),
      .src_rst_ni  (a_rst_ni),
      .src_data_i  (a_snap),
      .dst_clk_i   (s_clk_i),
      .dst_rst_ni  (s_blk_rst_ni),
      .dst_data_o  (s_snap),
      /* verilator lint_off PINCONNECTEMPTY */  // levels only; the update strobe is unused
      .dst_update_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Waiting for the flush after s_rstn: packets are dropped (not running, drop policy)
  // whatever the policy, as the rest of a cut packet would otherwise frame as a new one.
  assign s_run_o      = s_snap.run && !s_wait_flush_q;
  assign s_stall_o    = s_snap.stall && !s_wait_flush_q;
  assign s_posted_o   = s_snap.posted;
  assign s_runt_min_o = s_snap.runt_min;
  assign s_idle_gap_o = s_snap.idle_gap;

  // ===========================================================================
  // Core domain
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Flush, core end. The core clears its pointers only once the stream side holds
  // its own at zero, so neither side ever acts on a pointer that jumps.
  // ---------------------------------------------------------------------------
  logic a_flush_ack;
  logic a_clr_q;
  logic a_done_q;

  fdm_sync u_flush_ack_sync (
      .clk_i (aclk_i),
      .rst_ni(a_rst_ni),
      .d_i   (s_flush_q),
      .q_o   (a_flush_ack)
  );

  assign a_clr = flush_req_i && a_flush_ack;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      a_flush_req_q <= 1'b0;
      a_clr_q       <= 1'b0;
      a_done_q      <= 1'b0;
    end else begin
      a_flush_req_q <= flush_req_i;
      a_clr_q       <= a_clr;
      a_done_q      <= a_clr && a_clr_q && (s_pub_sync == '0) && st_peer_zero && tok_peer_zero;
    end
  end

  assign flush_done_o = a_done_q;
  assign flush_ack_o  = a_flush_ack;

  // ---------------------------------------------------------------------------
  // Free pointer
  // ---------------------------------------------------------------------------
  ptr_t a_free_q;
  ptr_t a_free_inc;

  assign a_free_inc = a_free_q + 1'b1;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      a_free_q      <= '0;
      a_free_gray_q <= '0;
    end else if (a_clr) begin
      a_free_q      <= '0;
      a_free_gray_q <= '0;
    end else if (free_en_i && !flush_req_i) begin
      a_free_q      <= a_free_inc;
      a_free_gray_q <= ptr_t'(gray_from_bin(GrayBits'(a_free_inc)));
    end
  end

  // ---------------------------------------------------------------------------
  // Published pointer and status head
  // ---------------------------------------------------------------------------
  ptr_t a_pub_q;

  fdm_sync #(
      .Width(PtrBits)
  ) u_pub_sync (
      .clk_i (aclk_i),
      .rst_ni(a_rst_ni),
      .d_i   (s_pub_gray_q),
      .q_o   (s_pub_sync)
  );

  // Decode registered; reads zero during a flush while the stream pointer jumps.
  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      a_pub_q <= '0;
    end else if (flush_req_i) begin
      a_pub_q <= '0;
    end else begin
      a_pub_q <= ptr_t'(bin_from_gray(GrayBits'(s_pub_sync)));
    end
  end

  assign pub_ptr_o  = a_pub_q;
  assign st_valid_o = st_valid && !flush_req_i;
  assign st_end_o   = st_head.end_ptr;
  assign st_bytes_o = st_head.bytes;
  assign st_flags_o = st_head.flags;
  assign st_ts_o    = st_head.ts;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Stream domain
  // ---------------------------------------------------------------------------
  ptr_t s_pub_gray_prev_q;
  ptr_t s_wr_lead;
  ptr_t s_commit_lead;
  ptr_t s_cap_lead;
  ptr_t s_wr_room;
  logic s_pub_one_step;
  logic s_flush_prev_q;
  logic pk_hold_ok;

  always_ff @(posedge s_clk_i) begin
    s_pub_gray_prev_q <= s_pub_gray_q;
    s_flush_prev_q    <= s_flush_q;
  end

  assign s_pub_one_step = $onehot0(s_pub_gray_q ^ s_pub_gray_prev_q);
  assign s_wr_lead      = wr_ptr_q - commit_ptr_q;
  assign s_commit_lead  = commit_ptr_q - s_pub_q;
  assign s_cap_lead     = st_oldest.end_ptr - s_pub_q;
  assign s_wr_room      = ram_wptr - s_free_q;

  default clocking @(posedge s_clk_i);
  endclocking

  // First-edge rule: the crossing registers hold their reset values through the first
  // edge after the block reset, so a reset landing again right after a release is unseen.
  a_first_edge_quiet :
  assert property (@(posedge s_clk_i) $rose(s_blk_rst_ni) |=> (s_pub_gray_q == '0) && !s_flush_q);
  a_pub_gray_step :
  assert property (disable iff (!s_blk_rst_ni) !s_flush_q |=> s_pub_one_step);
  a_pub_gray_code :
  assert property (disable iff (!s_blk_rst_ni) s_pub_gray_q == ptr_t'(gray_from_bin(
      GrayBits'(s_pub_q)
  )));
  a_commit_le_wr :
  assert property (disable iff (!s_blk_rst_ni) s_wr_lead <= ptr_t'(Rows));
  a_pub_le_commit :
  assert property (disable iff (!s_blk_rst_ni) s_commit_lead <= ptr_t'(Rows));
  a_pub_le_oldest_end :
  assert property (disable iff (!s_blk_rst_ni)
    !s_flush_q && !st_empty_seen |-> s_cap_lead <= ptr_t'(Rows));
  a_occupancy :
  assert property (disable iff (!s_blk_rst_ni)
    !s_flush_q && !s_flush_prev_q |-> s_used <= ptr_t'(Rows));
  a_write_freed_row :
  assert property (disable iff (!s_blk_rst_ni) ram_we |-> s_wr_room < ptr_t'(Rows));
  a_rewind :
  assert property (disable iff (!s_blk_rst_ni) runt_end |=> wr_ptr_q == commit_ptr_q);
  a_status_push :
  assert property (disable iff (!s_blk_rst_ni) st_push |-> !st_full);
  // A runt's last beat waits only for what any beat waits for.
  a_runt_no_status_wait :
  assert property (disable iff (!s_blk_rst_ni)
    pk_valid_i && pk_last_i && pk_runt_i && !s_hold && !pend_q && s_room |-> pk_ready_o);
  a_pend_alone :
  assert property (disable iff (!s_blk_rst_ni) pend_q |-> !pk_hs);

  // Publish would step but is held at the end row of the oldest unpopped status.
  c_pub_capped :
  cover property (disable iff (!s_blk_rst_ni)
    !s_flush_q && (s_pub_q != commit_ptr_q) && !st_empty_seen && (s_pub_q == st_oldest.end_ptr));
  c_rows_full :
  cover property (disable iff (!s_blk_rst_ni) pk_valid_i && !s_hold && !pend_q && !s_room);
  c_residue_row :
  cover property (disable iff (!s_blk_rst_ni) pkt_end && residue);
  c_status_full :
  cover property (disable iff (!s_blk_rst_ni)
    pk_valid_i && pk_last_i && !pk_runt_i && st_full && !s_hold && !pend_q && s_room);
  c_runt_status_full :
  cover property (disable iff (!s_blk_rst_ni) runt_end && st_full);

  // Ingress contract: a beat holds until taken; only a flush withdraws it.
  logic [              8*InBytes+6:0] pk_ctl_prev_q;
  logic                               pk_ctl_same;
  logic                               pk_end_same;
  logic                               pk_off_same;
  logic [              8*InBytes+6:0] pk_ctl_now;
  logic [LenBits+FlagBits+TsBits-1:0] pk_end_now;
  logic [LenBits+FlagBits+TsBits-1:0] pk_end_prev_q;
  logic [                OffBits-1:0] pk_off_prev_q;

  assign pk_ctl_now = {pk_first_i, pk_last_i, pk_commit_i, pk_runt_i, pk_data_i, pk_nbytes_i};
  assign pk_end_now = {pk_bytes_i, pk_flags_i, pk_ts_i};

  always_ff @(posedge s_clk_i) begin
    pk_ctl_prev_q <= pk_ctl_now;
    pk_end_prev_q <= pk_end_now;
    pk_off_prev_q <= pk_off_i;
  end

  assign pk_ctl_same = (pk_ctl_now == pk_ctl_prev_q);
  assign pk_end_same = !pk_last_i || (pk_end_now == pk_end_prev_q);
  assign pk_off_same = !pk_first_i || (pk_off_i == pk_off_prev_q);
  assign pk_hold_ok  = pk_valid_i && pk_ctl_same && pk_end_same && pk_off_same;

  a_pk_stable :
  assert property (disable iff (!s_blk_rst_ni || !s_frm_rst_ni)
    pk_valid_i && !pk_ready_o && !s_flush_q |=> s_flush_q || pk_hold_ok);
  a_pk_nbytes :
  assert property (disable iff (!s_frm_rst_ni) pk_valid_i |-> pk_nbytes_i <= 3'(InBytes));
  a_pk_runt :
  assert property (disable iff (!s_frm_rst_ni)
    pk_valid_i && pk_runt_i |-> pk_last_i && !pk_commit_i);
  a_pk_first_token :
  assert property (disable iff (!s_blk_rst_ni || !s_frm_rst_ni)
    pk_valid_i && pk_first_i |-> tok_valid_o);
  a_pk_no_flush :
  assert property (disable iff (!s_blk_rst_ni) s_flush_q |-> !pk_hs);
  a_tok_pop_end :
  assert property (disable iff (!s_blk_rst_ni || !s_frm_rst_ni) tok_pop_i |-> pkt_end);
  a_end_tok_pop :
  assert property (disable iff (!s_blk_rst_ni || !s_frm_rst_ni) pkt_end |-> tok_pop_i);

  // ---------------------------------------------------------------------------
  // Core domain
  // ---------------------------------------------------------------------------
  ptr_t               a_free_gray_prev_q;
  ptr_t               a_pub_prev_q;
  logic               a_flush_prev_q;
  ptr_t               a_avail;
  ptr_t               a_pub_adv;
  logic [RowBits-1:0] a_rd_dist;
  logic               a_free_one_step;

  always_ff @(posedge aclk_i) begin
    a_free_gray_prev_q <= a_free_gray_q;
    a_pub_prev_q       <= a_pub_q;
    a_flush_prev_q     <= flush_req_i;
  end

  assign a_free_one_step = $onehot0(a_free_gray_q ^ a_free_gray_prev_q);
  assign a_avail         = a_pub_q - a_free_q;
  assign a_pub_adv       = a_pub_q - a_pub_prev_q;
  assign a_rd_dist       = rd_addr_i - a_free_q[RowBits-1:0];

  a_free_gray_step :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) !a_clr |=> a_free_one_step);
  a_free_gray_code :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) a_free_gray_q == ptr_t'(gray_from_bin(
      GrayBits'(a_free_q)
  )));
  a_free_published :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    free_en_i && !flush_req_i |-> a_free_q != a_pub_q);
  a_free_le_pub :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    !flush_req_i |-> a_avail <= ptr_t'(Rows));
  a_pub_forward :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    !flush_req_i && !a_flush_prev_q |-> a_pub_adv <= ptr_t'(Rows));
  a_rd_published :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    rd_en_i && !flush_req_i |-> PtrBits'(a_rd_dist) < a_avail);
  a_st_pop_valid :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    st_pop_i && !flush_req_i |-> st_valid_o);
  a_tok_no_overflow :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    tok_push_i && !flush_req_i |-> !tok_full);
  a_flush_done_req :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) flush_done_o |-> a_flush_prev_q);
`endif

endmodule
