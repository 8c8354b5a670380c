// One channel's control page: registers with saturation and write rules, the control
// snapshot to the core, status and counter snapshots back, and the interrupt coalescer.
module fdm_wb_ch
  import fdm_pkg::*;
  import fdm_regs_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    localparam int unsigned ChOffBits = 7
) (
    // Control domain
    input  logic                        wb_clk_i,
    input  logic                        wb_rst_ni,
    input  logic                        blk_rst_ni,    // block reset of the snapshot ends
    input  logic                        cnt_rst_ni,    // block reset of the counter end
    input  logic                        s_up_i,        // 0 while the stream domain is in reset
    input  logic                        acc_i,         // accepted request to this page
    input  logic                        we_i,
    input  logic        [ChOffBits-1:0] off_i,
    input  logic        [         31:0] wdata_i,
    input  logic        [         31:0] wmask_i,       // SEL expanded to bits
    output logic        [         31:0] rdata_o,       // register at off_i
    output logic                        err_o,         // the access at off_i is refused
    input  logic                        tick_i,
    output logic                        cpl_irq_o,     // pulse: completion status bit
    output logic                        err_irq_o,     // pulse: error status bit
    // Core domain
    input  logic                        aclk_i,
    input  logic                        a_rst_ni,
    output fdm_ch_ctl_t                 ctl_o,
    input  fdm_ch_sts_t                 sts_i,
    // Stream domain
    input  logic                        s_clk_i,
    input  logic                        s_blk_rst_ni,
    input  fdm_cnt_t                    cnt_i
);

  localparam int unsigned BeatBytes = Cfg.DataBits / 8;
  localparam int unsigned OffBits = $clog2(BeatBytes);
  localparam int unsigned RingAlignBits = 4;  // ring base is 16-byte aligned
  localparam int unsigned RingBaseBits = Cfg.AddrBits - RingAlignBits;
  localparam int unsigned HalfBits = 16;  // TAIL, IDLE_GAP, IRQ_COUNT, IRQ_TIME
  localparam int unsigned MaxBurstLim = max_burst_limit(Cfg.DataBits, Cfg.FifoBytes);
  localparam int unsigned RuntMinLim = runt_min_limit(Cfg.DataBits, Cfg.FifoBytes);
  localparam int unsigned MaxBeatsLim = MaxBurstLim / BeatBytes;
  localparam int unsigned CtlBits = $bits(fdm_ch_ctl_t);
  localparam int unsigned StsBits = $bits(fdm_ch_sts_t);
  localparam int unsigned CntAllBits = $bits(fdm_cnt_t);
  localparam int unsigned FreshCount = 2;  // status transfers until one sampled after a reset
  localparam int unsigned FreshBits = $clog2(FreshCount + 1);
  localparam int unsigned CtlFreshCount = 1;  // control transfers, the same in the core
  localparam int unsigned CtlFreshBits = $clog2(CtlFreshCount + 1);

  localparam fdm_ch_ctl_t CtlRst = '{
      valid: 1'b0,
      enable: 1'b0,
      stall: 1'b0,
      sr_req: 1'b0,
      weight: WeightBits'(DefWeight),
      ring_base: '0,
      ring_log2: Log2Bits'(DefRingLog2),
      tail: '0,
      runt_min: RuntBits'(DefRuntMin),
      idle_gap: GapBits'(DefIdleGap),
      max_beats: BeatsBits'(DefMaxBurstBytes / BeatBytes)
  };

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic                           enable_q;
  logic                           stall_q;
  logic                           sr_req_q;
  logic                           sr_wait_q;  // request differed from the echo last cycle
  logic        [  WeightBits-1:0] weight_q;
  logic                           disabled_q;  // DISABLED as this domain tracks it: ring writable
  logic        [RingBaseBits-1:0] ring_base_q;
  logic        [    Log2Bits-1:0] ring_log2_q;
  logic                           ring_wrap_q;  // base + 16 x 2^RING_LOG2 > 2^AddrBits
  logic        [     IdxBits-1:0] tail_q;
  logic        [    RuntBits-1:0] runt_min_q;
  logic        [     GapBits-1:0] idle_gap_q;
  logic        [   BeatsBits-1:0] max_beats_q;
  logic        [    HalfBits-1:0] irq_count_q;
  logic        [    HalfBits-1:0] irq_time_q;
  logic                           sts_valid_q;  // a status snapshot taken since the core came up
  logic        [   FreshBits-1:0] fresh_q;  // status transfers since the last reset seen here
  logic                           halt_seen_q;  // last halt_evt toggle acted on
  logic                           err_irq_q;

  // Snapshots in this domain
  fdm_ch_sts_t                    sts;
  logic                           sts_update;
  fdm_cnt_t                       cnt;
  fdm_ch_ctl_t                    ctl;
  fdm_ch_ctl_t                    ctl_core;  // ctl as delivered in the core
  logic                           ctl_update;
  logic        [CtlFreshBits-1:0] ctl_loads_q;  // control transfers since the core reset
  logic                           ctl_fresh;

  logic        [    BaseBits-1:0] ring_base_full;
  logic                           sr_differs;
  logic                           sr_pending;
  logic                           sr_echo;
  logic        [ RstDoneBits-1:0] rst_seen_q;  // last rst_done count acted on
  logic                           rst_done;  // a soft reset finished, whatever started it
  logic        [            31:0] merged;
  logic                           wr;
  logic                           sr_request;
  logic                           rebase;
  logic                           fresh;
  logic                           unreq_reset;  // a reset not requested here is not over
  logic        [RingBaseBits-1:0] ring_base_next;
  logic        [    Log2Bits-1:0] ring_log2_next;
  logic        [RingBaseBits-1:0] ring_low_mask;
  logic                           ring_wrap;
  logic                           core_up;

  // The snapshot ends take the block reset on a wb_clk edge, after the core and before it
  // is released: as this domain sees it, the core is in reset while they are.
  assign core_up        = blk_rst_ni;

  // Resets the core starts itself (s_rstn, wb_rstn) have no request; their end shows as
  // a step of the rst_done count, which clears enable and TAIL like an echo does (R17).
  assign rst_done       = core_up && sts_valid_q && (sts.rst_done != rst_seen_q);

  // CTRL.soft_reset reads 1 from the request until the cycle after the echo matches,
  // so enable and TAIL writes are refused until the echo's clears have been applied.
  // Resets this domain did not request (aresetn, wb_rstn, s_rstn) are pending too
  // until a fresh snapshot shows the channel out of DRAINING: writes then would be
  // undone when the drain ends. So is the cycle rst_done is applied, as its clears
  // override a write in the same cycle. s_up_i falls 2-3 cycles after s_rstn (a write
  // accepted before that is ordered before the reset and undone by it, like any write
  // just before a reset) and rises only once the stream domain has taken and released
  // its framing reset, when the core is already draining for it.
  assign fresh          = core_up && s_up_i && (fresh_q == FreshBits'(FreshCount));
  assign unreq_reset    = !fresh || (sts.state == StDraining) || rst_done;
  assign sr_differs     = (sr_req_q != sts.sr_echo);
  assign sr_pending     = sr_differs || sr_wait_q || unreq_reset;
  assign sr_echo        = sr_wait_q && !sr_differs;

  assign ring_base_full = BaseBits'({ring_base_q, RingAlignBits'(0)});

  // ---------------------------------------------------------------------------
  // Read mux and access rules
  // ---------------------------------------------------------------------------
  always_comb begin
    rdata_o = '0;
    err_o   = 1'b0;
    unique case (off_i)
      ChCtrl: begin
        rdata_o[CtrlEnableBit]             = enable_q;
        rdata_o[CtrlStallBit]              = stall_q;
        rdata_o[CtrlSrBit]                 = sr_pending;
        rdata_o[CtrlWeightLsb+:WeightBits] = weight_q;
      end
      ChStatus:        rdata_o = 32'({sts.cause, 5'b0, sts.state});
      ChErrIndex:      rdata_o = 32'(sts.err_index);
      ChRingBaseLo:    rdata_o = ring_base_full[31:0];
      ChRingBaseHi:    rdata_o = ring_base_full[63:32];
      ChRingLog2:      rdata_o = 32'(ring_log2_q);
      ChTail:          rdata_o = 32'(tail_q);
      ChHead:          rdata_o = 32'(sts.head);
      ChRuntMin:       rdata_o = 32'(runt_min_q);
      ChIdleGap:       rdata_o = 32'(idle_gap_q);
      ChMaxBurst:      rdata_o = 32'(max_beats_q) << OffBits;
      ChIrqCount:      rdata_o = 32'(irq_count_q);
      ChIrqTime:       rdata_o = 32'(irq_time_q);
      ChCntProto:      rdata_o = cnt.proto;
      ChCntKeep:       rdata_o = cnt.keep;
      ChCntTrunc:      rdata_o = cnt.trunc;
      ChCntNoTlast:    rdata_o = cnt.no_tlast;
      ChCntDropNodesc: rdata_o = cnt.drop_nodesc;
      ChCntDropRunt:   rdata_o = cnt.drop_runt;
      ChCntDropBehind: rdata_o = cnt.drop_behind;
      default:         err_o = 1'b1;
    endcase

    // SEL: unselected bytes keep their value; saturation applies to the merged word.
    merged = (rdata_o & ~wmask_i) | (wdata_i & wmask_i);

    if (we_i) begin
      unique case (off_i)
        // Ring registers only while DISABLED: records in flight use the latched ring.
        // Only a requested soft reset holds them: after the other resets the ring is
        // latched again at the next start, which needs an enable that waits anyway.
        ChRingBaseLo, ChRingBaseHi, ChRingLog2: err_o = !disabled_q || sr_differs || sr_wait_q;
        // A ring past the top of the address space would wrap to address 0.
        ChCtrl: err_o = merged[CtrlEnableBit] && (sr_pending || (disabled_q && ring_wrap_q));
        ChTail: err_o = sr_pending;
        default: ;
      endcase
    end
  end

  assign wr = acc_i && we_i && !err_o;

  // Ring registers after this cycle's write, and whether that ring passes the top. In
  // units of 16 bytes the ring ends past the top when base > 2^(AddrBits-4) - 2^RING_LOG2:
  // base bits at and above RING_LOG2 all ones, bits below not all zero. No add; the flag
  // is registered, so the CTRL write's ERR takes only a flop.
  always_comb begin
    ring_base_next = ring_base_q;
    ring_log2_next = ring_log2_q;
    if (wr) begin
      unique case (off_i)
        ChRingBaseLo:
        ring_base_next = RingBaseBits'({ring_base_full[63:32], merged} >> RingAlignBits);
        ChRingBaseHi:
        ring_base_next = RingBaseBits'({merged, ring_base_full[31:0]} >> RingAlignBits);
        ChRingLog2: begin
          if (merged == '0) ring_log2_next = Log2Bits'(1);
          else if (merged > 32'(MaxRingLog2)) ring_log2_next = Log2Bits'(MaxRingLog2);
          else ring_log2_next = merged[Log2Bits-1:0];
        end
        default: ;
      endcase
    end
    ring_low_mask = ~(RingBaseBits'('1) << ring_log2_next);
    ring_wrap = (&(ring_base_next | ring_low_mask)) && ((ring_base_next & ring_low_mask) != '0);
  end

  // A request while one is pending is the same request; toggling again would cancel it.
  assign sr_request = wr && (off_i == ChCtrl) && wdata_i[CtrlSrBit] && wmask_i[CtrlSrBit] &&
      !sr_pending && core_up;

  // ---------------------------------------------------------------------------
  // Register updates; core reset and soft-reset echo override the write
  // ---------------------------------------------------------------------------
  always_ff @(posedge wb_clk_i or negedge wb_rst_ni) begin
    if (!wb_rst_ni) begin
      enable_q    <= CtlRst.enable;
      stall_q     <= CtlRst.stall;
      sr_req_q    <= CtlRst.sr_req;
      sr_wait_q   <= 1'b0;
      rst_seen_q  <= '0;
      weight_q    <= CtlRst.weight;
      disabled_q  <= 1'b1;
      ring_base_q <= '0;
      ring_log2_q <= CtlRst.ring_log2;
      ring_wrap_q <= 1'b0;
      tail_q      <= CtlRst.tail;
      runt_min_q  <= CtlRst.runt_min;
      idle_gap_q  <= CtlRst.idle_gap;
      max_beats_q <= CtlRst.max_beats;
      irq_count_q <= '0;
      irq_time_q  <= '0;
    end else begin
      sr_wait_q <= sr_differs;
      if (rst_done) rst_seen_q <= sts.rst_done;
      ring_base_q <= ring_base_next;
      ring_log2_q <= ring_log2_next;
      ring_wrap_q <= ring_wrap;

      if (wr) begin
        unique case (off_i)
          ChCtrl: begin
            stall_q <= merged[CtrlStallBit];
            weight_q <= (merged[CtrlWeightLsb+:WeightBits] == '0) ? WeightBits'(1) :
                merged[CtrlWeightLsb+:WeightBits];
            if (sr_request) begin
              // Enable goes low with the request in one snapshot, so the core cannot
              // restart the channel on a stale TAIL when its drain finishes.
              sr_req_q <= !sr_req_q;
              enable_q <= 1'b0;
            end else begin
              enable_q <= merged[CtrlEnableBit];
              if (merged[CtrlEnableBit]) disabled_q <= 1'b0;
            end
          end
          ChTail: tail_q <= merged[IdxBits-1:0];
          ChRuntMin: begin
            if (merged == '0) runt_min_q <= RuntBits'(1);
            else if (merged > 32'(RuntMinLim)) runt_min_q <= RuntBits'(RuntMinLim);
            else runt_min_q <= merged[RuntBits-1:0];
          end
          ChIdleGap: idle_gap_q <= merged[GapBits-1:0];
          // Bytes, clamped to [one beat, limit] and rounded down to whole beats.
          ChMaxBurst: begin
            if (merged < 32'(BeatBytes)) max_beats_q <= BeatsBits'(1);
            else if (merged > 32'(MaxBurstLim)) max_beats_q <= BeatsBits'(MaxBeatsLim);
            else max_beats_q <= BeatsBits'(merged >> OffBits);
          end
          ChIrqCount: irq_count_q <= merged[HalfBits-1:0];
          ChIrqTime: irq_time_q <= merged[HalfBits-1:0];
          default: ;
        endcase
      end

      // Soft reset done: HEAD is 0 in the core, so TAIL restarts at 0 too.
      if (sr_echo || rst_done) begin
        enable_q   <= 1'b0;
        tail_q     <= '0;
        disabled_q <= 1'b1;
      end

      // Core in reset: it will come up DISABLED with HEAD = 0 and the echo at 0.
      if (!core_up) begin
        enable_q   <= 1'b0;
        sr_req_q   <= 1'b0;
        rst_seen_q <= '0;
        tail_q     <= '0;
        disabled_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control snapshot to the core (resampled continuously, latest wins)
  // ---------------------------------------------------------------------------
  // The source end is in reset while core_up is low, so no snapshot is launched between
  // the core's reset and the clears it causes here.
  always_comb begin
    ctl           = CtlRst;
    ctl.valid     = 1'b1;
    ctl.enable    = enable_q;
    ctl.stall     = stall_q;
    ctl.sr_req    = sr_req_q;
    ctl.weight    = weight_q;
    ctl.ring_base = ring_base_full;
    ctl.ring_log2 = ring_log2_q;
    ctl.tail      = tail_q;
    ctl.runt_min  = runt_min_q;
    ctl.idle_gap  = idle_gap_q;
    ctl.max_beats = max_beats_q;
  end

  fdm_hs_sync #(
      .Width (CtlBits),
      .RstVal(CtlRst)
  ) u_ctl_sync (
      .src_clk_i   (wb_clk_i),
      .src_rst_ni  (blk_rst_ni),
      .src_data_i  (ctl),
      .dst_clk_i   (aclk_i),
      .dst_rst_ni  (a_rst_ni),
      .dst_data_o  (ctl_core),
      .dst_update_o(ctl_update)
  );

  // The source end is reset with the block after the core, and the core leaves reset only
  // once it has been seen in reset; its first launch after that follows the clears, so
  // the first transfer after the core's reset is trusted.
  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      ctl_loads_q <= '0;
    end else if (ctl_update && (ctl_loads_q != CtlFreshBits'(CtlFreshCount))) begin
      ctl_loads_q <= ctl_loads_q + 1'b1;
    end
  end

  assign ctl_fresh = ctl_core.valid && (ctl_loads_q == CtlFreshBits'(CtlFreshCount));

  // The core's channel control acts on enable and the request toggle only while valid.
  always_comb begin
    ctl_o       = ctl_core;
    ctl_o.valid = ctl_fresh;
  end

  // ---------------------------------------------------------------------------
  // Status and counter snapshots from the core and the stream domain
  // ---------------------------------------------------------------------------
  fdm_hs_sync #(
      .Width (StsBits),
      .RstVal('0)
  ) u_sts_sync (
      .src_clk_i   (aclk_i),
      .src_rst_ni  (a_rst_ni),
      .src_data_i  (sts_i),
      .dst_clk_i   (wb_clk_i),
      .dst_rst_ni  (blk_rst_ni),
      .dst_data_o  (sts),
      .dst_update_o(sts_update)
  );

  // The first transfer after a reset may have been captured before it and acknowledged
  // only now; the second was captured after it.
  always_ff @(posedge wb_clk_i or negedge wb_rst_ni) begin
    if (!wb_rst_ni) begin
      fresh_q <= '0;
    end else if (!core_up || !s_up_i) begin
      fresh_q <= '0;
    end else if (sts_update && (fresh_q != FreshBits'(FreshCount))) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  fdm_hs_sync #(
      .Width (CntAllBits),
      .RstVal('0)
  ) u_cnt_sync (
      .src_clk_i   (s_clk_i),
      .src_rst_ni  (s_blk_rst_ni),
      .src_data_i  (cnt_i),
      .dst_clk_i   (wb_clk_i),
      .dst_rst_ni  (cnt_rst_ni),
      .dst_data_o  (cnt),
      /* verilator lint_off PINCONNECTEMPTY */  // values are read as levels
      .dst_update_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Interrupt sources
  // ---------------------------------------------------------------------------
  // After either reset the snapshot may be stale until the first transfer sampled
  // since the core came up; until then the coalescer only follows HEAD.
  always_ff @(posedge wb_clk_i or negedge wb_rst_ni) begin
    if (!wb_rst_ni) begin
      sts_valid_q <= 1'b0;
      halt_seen_q <= 1'b0;
      err_irq_q   <= 1'b0;
    end else begin
      if (!core_up) sts_valid_q <= 1'b0;
      else if (sts_update) sts_valid_q <= 1'b1;
      // Every entry to HALTED flips halt_evt, so a halt shorter than one snapshot still
      // raises the error bit. The first snapshot after a reset only re-baselines.
      err_irq_q <= 1'b0;
      if (!core_up) begin
        halt_seen_q <= 1'b0;
      end else if (sts_update && !sts_valid_q) begin
        halt_seen_q <= sts.halt_evt;
      end else if (sts_valid_q && (sts.halt_evt != halt_seen_q)) begin
        halt_seen_q <= sts.halt_evt;
        err_irq_q   <= 1'b1;
      end
    end
  end

  // HEAD is 0 whenever the core shows DISABLED (power-up or after any soft reset,
  // including those the core starts itself), so those snapshots re-baseline too.
  // Snapshots that are not yet fresh do not: HEAD moves only by completions or to 0
  // with DISABLED, so their differences are real completions (records that retire
  // while s_rstn drains the channel), and a rebase would drop them unsignalled.
  assign rebase = !sts_valid_q || !core_up || sr_echo || rst_done || (sts.state == StDisabled);

  fdm_wb_irq u_irq (
      .clk_i      (wb_clk_i),
      .rst_ni     (wb_rst_ni),
      .rebase_i   (rebase),
      .head_i     (sts.head),
      .count_lim_i(irq_count_q),
      .time_lim_i (irq_time_q),
      .tick_i     (tick_i),
      .fire_o     (cpl_irq_o)
  );

  assign err_irq_o = err_irq_q;

`ifndef SYNTHESIS
  // Snapshot values stay inside the clamp ranges in both domains.
  a_ctl_range :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    (ctl.weight != '0) && (ctl.ring_log2 != '0) &&
    (ctl.runt_min != '0) && (32'(ctl.runt_min) <= RuntMinLim) &&
    (ctl.max_beats != '0) && (32'(ctl.max_beats) <= MaxBeatsLim) &&
    (ctl.ring_base[RingAlignBits-1:0] == '0) && ((ctl.ring_base >> Cfg.AddrBits) == '0));
  a_ctl_o_range :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    (ctl_o.weight != '0) && (ctl_o.ring_log2 != '0) &&
    (ctl_o.runt_min != '0) && (32'(ctl_o.runt_min) <= RuntMinLim) &&
    (ctl_o.max_beats != '0) && (32'(ctl_o.max_beats) <= MaxBeatsLim));
  // No second request toggle while one is outstanding.
  a_sr_one_toggle :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) sr_pending && core_up |=> $stable(
      sr_req_q
  ));
  a_sr_clears_enable :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) sr_request |=> !enable_q);
  a_ring_write_disabled :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) !disabled_q |=> $stable(
      ring_base_q
  ) && $stable(
      ring_log2_q
  ));
  a_core_down_clears :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    !core_up |=> !enable_q && !sr_req_q && (tail_q == '0) && disabled_q);
  // Enable and TAIL writes are refused while a soft reset is pending, and one that is
  // acknowledged is not undone by a clear in the same cycle.
  a_pending_refuses :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    acc_i && we_i && sr_pending &&
      ((off_i == ChTail) || ((off_i == ChCtrl) && merged[CtrlEnableBit])) |-> err_o);
  a_tail_write_kept :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    wr && (off_i == ChTail) |=> tail_q == $past(
      merged[IdxBits-1:0]
  ));
  a_enable_write_kept :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    wr && (off_i == ChCtrl) && merged[CtrlEnableBit] && !sr_request |=> enable_q);
  // Independent of the flag: the wide sum on the registers.
  logic [Cfg.AddrBits:0] chk_ring_end;
  logic                  chk_ring_wrap;
  assign chk_ring_end = (Cfg.AddrBits + 1)'(ring_base_full[Cfg.AddrBits-1:0]) +
      ((Cfg.AddrBits + 1)'(16) << ring_log2_q);
  assign chk_ring_wrap = chk_ring_end > ((Cfg.AddrBits + 1)'(1) << Cfg.AddrBits);

  a_ring_flag :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) ring_wrap_q == chk_ring_wrap);
  a_ring_wrap_refused :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    acc_i && we_i && (off_i == ChCtrl) && merged[CtrlEnableBit] && disabled_q && chk_ring_wrap
      |-> err_o);
  // While the core is in reset the snapshot ends show reset values: nothing compares
  // them with what was seen before.
  a_core_down_rebases :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) !core_up |-> rebase && !rst_done);
  a_core_down_no_err_irq :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) !core_up |=> !err_irq_q);
  a_fresh_max :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) 32'(fresh_q) <= FreshCount);
  a_fresh_clear :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    !core_up || !s_up_i |=> fresh_q == '0);
  a_ctl_fresh_max :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) 32'(ctl_loads_q) <= CtlFreshCount);

  c_ring_wrap_refused :
  cover property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    acc_i && we_i && (off_i == ChCtrl) && merged[CtrlEnableBit] && disabled_q &&
      ring_wrap_q && !sr_pending);
  c_ring_wr_locked :
  cover property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    acc_i && we_i && !disabled_q &&
      ((off_i == ChRingBaseLo) || (off_i == ChRingBaseHi) || (off_i == ChRingLog2)));
`endif

endmodule
