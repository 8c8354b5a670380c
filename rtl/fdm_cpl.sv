// Completion unit: per-channel B tag FIFOs, packet info, completion record requests,
// global error bits, and one fdm_chctl (state, cause, HEAD, drain) per channel.
module fdm_cpl
  import fdm_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    parameter type b_chan_t = main_b_chan_t,
    localparam int unsigned ChBits = (Cfg.NumCh > 1) ? $clog2(Cfg.NumCh) : 1,
    localparam int unsigned IdBits = Cfg.IdBits,
    localparam int unsigned SlotBits = $clog2(Cfg.WrSlots + 1)
) (
    input  logic                                         aclk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic                                         a_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI B
    input  b_chan_t                                      b_i,
    input  logic                                         b_valid_i,
    output logic                                         b_ready_o,
    // AW and WLAST handshakes on the bus, for the B count per ID
    input  logic                                         aw_done_i,
    input  logic         [      IdBits-1:0]              aw_id_i,
    input  logic                                         wlast_done_i,
    input  logic         [      ChBits-1:0]              wlast_ch_i,
    // Tags from fdm_burst, one per grant in AW order
    input  logic                                         tag_valid_i,
    input  logic         [      ChBits-1:0]              tag_ch_i,
    input  logic                                         tag_rec_i,
    input  logic                                         tag_last_i,
    /* verilator lint_off UNUSEDSIGNAL */  // records are 16-byte aligned: low bits not kept
    input  logic         [Cfg.AddrBits-1:0]              tag_rec_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [     LenBits-1:0]              tag_bytes_i,
    input  fdm_flags_t                                   tag_flags_i,
    input  logic         [      TsBits-1:0]              tag_ts_i,
    // Write slots: freed by a B, handed to a record by a packet's last B, or released
    // when a handed slot's record is dropped
    output logic                                         slot_free_o,
    output logic                                         slot_hand_o,
    output logic         [    SlotBits-1:0]              slot_release_o,
    // Completion record requests to fdm_burst; the handshake is the grant
    output logic                                         rec_valid_o,
    input  logic                                         rec_ready_i,
    output logic         [      ChBits-1:0]              rec_ch_o,
    output logic         [Cfg.AddrBits-1:0]              rec_addr_o,
    output logic         [     RecBits-1:0]              rec_data_o,
    // Control snapshots and domain levels
    /* verilator lint_off UNUSEDSIGNAL */  // only enable and the soft-reset toggle act here
    input  fdm_ch_ctl_t  [   Cfg.NumCh-1:0]              ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         wb_up_i,
    input  logic         [   Cfg.NumCh-1:0]              s_up_i,
    // fdm_desc
    input  logic         [   Cfg.NumCh-1:0]              poison_valid_i,
    input  logic         [   Cfg.NumCh-1:0][IdxBits-1:0] poison_idx_i,
    input  fdm_cause_e   [   Cfg.NumCh-1:0]              poison_cause_i,
    input  logic         [   Cfg.NumCh-1:0]              overrun_i,
    input  logic         [   Cfg.NumCh-1:0]              rd_busy_i,
    input  logic                                         unexp_r_i,
    // fdm_pktfifo
    input  logic         [   Cfg.NumCh-1:0]              flush_done_i,
    input  logic         [   Cfg.NumCh-1:0]              flush_ack_i,
    // Channel state
    output fdm_state_e   [   Cfg.NumCh-1:0]              ch_state_o,
    output logic         [   Cfg.NumCh-1:0]              ch_run_o,
    output logic         [   Cfg.NumCh-1:0]              ch_active_o,
    output logic         [   Cfg.NumCh-1:0]              ch_start_o,
    output logic         [   Cfg.NumCh-1:0]              ch_flush_o,
    output logic         [   Cfg.NumCh-1:0][IdxBits-1:0] head_o,
    output fdm_ch_sts_t  [   Cfg.NumCh-1:0]              sts_o,
    output fdm_glb_sts_t                                 glb_o
);

  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned AddrBits = Cfg.AddrBits;
  localparam int unsigned TagDepth = Cfg.WrSlots;  // one tag per write in flight
  // Packets waiting for their last B or for their record to be read. While the channel
  // runs each holds a write slot (its last burst's, then the one handed to its record);
  // after a halt unread packets hold none. Twice the slots, asserted.
  localparam int unsigned PktDepth = 1 << $clog2(2 * Cfg.WrSlots);
  localparam int unsigned PktPtrBits = $clog2(PktDepth);
  localparam int unsigned RecAlign = 4;  // records are 16 bytes, 16-byte aligned

  typedef struct packed {
    logic rec;   // completion record
    logic last;  // last data burst of a packet
  } tag_t;

  typedef struct packed {
    logic [TsBits-1:0]            ts;
    fdm_flags_t                   flags;
    logic [LenBits-1:0]           bytes;
    logic [AddrBits-RecAlign-1:0] addr;   // record address / 16
  } pkt_info_t;

  localparam int unsigned InfoBits = $bits(pkt_info_t);
  localparam int unsigned RamDepth = (1 << ChBits) * PktDepth;  // {channel, pointer}
  localparam int unsigned RamAddrBits = ChBits + PktPtrBits;
  // Past the flop limit the wrapper tiles 64-bit-wide macros: pad to whole tiles.
  localparam int unsigned RamBits = (RamDepth * InfoBits > 4096) ?
                                    ((InfoBits + 63) / 64) * 64 : InfoBits;

  // ---------------------------------------------------------------------------
  // Input registers: B from the bus, tags from fdm_burst
  // ---------------------------------------------------------------------------
  logic                   b_ready_q;
  logic                   aw_done_q;
  logic      [IdBits-1:0] aw_id_q;
  logic                   wlast_done_q;
  logic      [ChBits-1:0] wlast_ch_q;
  logic                   b_valid_q;
  logic      [IdBits-1:0] b_id_q;
  logic      [       1:0] b_resp_q;
  logic                   tag_valid_q;
  logic      [ChBits-1:0] tag_ch_q;
  tag_t                   tag_q;
  pkt_info_t              tag_info_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      b_ready_q    <= 1'b0;
      aw_done_q    <= 1'b0;
      aw_id_q      <= '0;
      wlast_done_q <= 1'b0;
      wlast_ch_q   <= '0;
      b_valid_q    <= 1'b0;
      tag_valid_q  <= 1'b0;
    end else begin
      b_ready_q    <= 1'b1;  // BREADY always high: a B never waits
      aw_done_q    <= aw_done_i;
      aw_id_q      <= aw_id_i;
      wlast_done_q <= wlast_done_i;
      wlast_ch_q   <= wlast_ch_i;
      b_valid_q    <= b_valid_i && b_ready_q;
      tag_valid_q  <= tag_valid_i;
    end
  end

  always_ff @(posedge aclk_i) begin
    if (b_valid_i && b_ready_q) begin
      b_id_q   <= b_i.id;
      b_resp_q <= b_i.resp;
    end
    if (tag_valid_i) begin
      tag_ch_q         <= tag_ch_i;
      tag_q.rec        <= tag_rec_i;
      tag_q.last       <= tag_last_i && !tag_rec_i;
      tag_info_q.ts    <= tag_ts_i;
      tag_info_q.flags <= tag_flags_i;
      tag_info_q.bytes <= tag_bytes_i;
      tag_info_q.addr  <= tag_rec_addr_i[AddrBits-1:RecAlign];
    end
  end

  assign b_ready_o = b_ready_q;

  // ---------------------------------------------------------------------------
  // Per-channel tag FIFOs: a channel's writes share its AWID, so its Bs pop in order. A
  // tag enters at the grant, before its AW and W go out, so a B is taken only while the
  // ID has more AW handshakes and more WLAST handshakes than Bs (aw_out_q, wlast_out_q),
  // as a slave may answer only then; any other B is stray. A B taken early would free a
  // slot whose write still sits in the AW or W order queue, and those would overflow.
  // ---------------------------------------------------------------------------
  logic [NumCh-1:0] flush;
  logic [NumCh-1:0] tag_push;
  logic [NumCh-1:0] tag_full;
  logic [NumCh-1:0] tags_empty;
  tag_t [NumCh-1:0] tag_head;
  logic [NumCh-1:0] b_pop;

  localparam int unsigned TagCntBits = $clog2(TagDepth + 1);
  logic [NumCh-1:0][TagCntBits-1:0] tag_count;
  logic [NumCh-1:0][  SlotBits-1:0] aw_out_q;  // AW handshakes minus Bs taken, per ID
  logic [NumCh-1:0][  SlotBits-1:0] wlast_out_q;  // WLAST handshakes minus Bs taken
  logic [NumCh-1:0]                 aw_out_inc;
  logic [NumCh-1:0]                 wlast_out_inc;

  for (genvar i = 0; i < NumCh; i++) begin : gen_tags
    assign tag_push[i] = tag_valid_q && (tag_ch_q == ChBits'(i));
    assign aw_out_inc[i] = aw_done_q && (aw_id_q == IdBits'(i));
    assign wlast_out_inc[i] = wlast_done_q && (wlast_ch_q == ChBits'(i));
    assign b_pop[i] = b_valid_q && (b_id_q == IdBits'(i)) && (aw_out_q[i] != '0) &&
        (wlast_out_q[i] != '0);

    always_ff @(posedge aclk_i or negedge a_rst_ni) begin
      if (!a_rst_ni) begin
        aw_out_q[i]    <= '0;
        wlast_out_q[i] <= '0;
      end else begin
        aw_out_q[i]    <= aw_out_q[i] + SlotBits'(aw_out_inc[i]) - SlotBits'(b_pop[i]);
        wlast_out_q[i] <= wlast_out_q[i] + SlotBits'(wlast_out_inc[i]) - SlotBits'(b_pop[i]);
      end
    end

    fdm_fifo #(
        .Width($bits(tag_t)),
        .Depth(TagDepth)
    ) u_tag_fifo (
        .clk_i  (aclk_i),
        .rst_ni (a_rst_ni),
        .clr_i  (flush[i]),
        .push_i (tag_push[i]),
        .data_i (tag_q),
        .pop_i  (b_pop[i]),
        .data_o (tag_head[i]),
        .empty_o(tags_empty[i]),
        .full_o (tag_full[i]),
        .count_o(tag_count[i])
    );
  end

  // Unexpected B (no write on its ID past AW and WLAST and unanswered): dropped, frees
  // nothing, sticky error bit.
  logic b_unexp;
  assign b_unexp = b_valid_q && !(|b_pop);

  // ---------------------------------------------------------------------------
  // Channel state machines
  // ---------------------------------------------------------------------------
  logic [NumCh-1:0] pkt_ok;
  logic [NumCh-1:0] rec_drop;
  logic [NumCh-1:0] rec_busy;

  for (genvar i = 0; i < NumCh; i++) begin : gen_ch
    fdm_chctl u_chctl (
        .aclk_i        (aclk_i),
        .a_rst_ni      (a_rst_ni),
        .ctl_valid_i   (ctl_i[i].valid),
        .enable_i      (ctl_i[i].enable),
        .sr_req_i      (ctl_i[i].sr_req),
        .wb_up_i       (wb_up_i),
        .s_up_i        (s_up_i[i]),
        .b_pop_i       (b_pop[i]),
        .b_rec_i       (tag_head[i].rec),
        .b_last_i      (tag_head[i].last),
        .b_resp_i      (b_resp_q),
        .poison_valid_i(poison_valid_i[i]),
        .poison_idx_i  (poison_idx_i[i]),
        .poison_cause_i(poison_cause_i[i]),
        .overrun_i     (overrun_i[i]),
        .rd_busy_i     (rd_busy_i[i]),
        .tags_empty_i  (tags_empty[i]),
        .rec_busy_i    (rec_busy[i]),
        .flush_done_i  (flush_done_i[i]),
        .flush_ack_i   (flush_ack_i[i]),
        .pkt_ok_o      (pkt_ok[i]),
        .rec_drop_o    (rec_drop[i]),
        .state_o       (ch_state_o[i]),
        .run_o         (ch_run_o[i]),
        .active_o      (ch_active_o[i]),
        .start_o       (ch_start_o[i]),
        .flush_o       (flush[i]),
        .head_o        (head_o[i]),
        .sts_o         (sts_o[i])
    );
  end

  assign ch_flush_o = flush;

  // ---------------------------------------------------------------------------
  // Packet info: one shared 1R1W RAM, a {channel, pointer} region per channel. Written
  // at the tag of a packet's last burst, read in ring order when its record is due.
  // ---------------------------------------------------------------------------
  logic [      NumCh-1:0][PktPtrBits:0] pkt_wr_q;  // pointers with a wrap bit
  logic [      NumCh-1:0][PktPtrBits:0] pkt_rd_q;
  logic [      NumCh-1:0][PktPtrBits:0] done_q;  // packets complete and OKAY, record not read
  logic [      NumCh-1:0]               pkt_push;
  logic [      NumCh-1:0]               draining;
  logic [      NumCh-1:0]               rd_issue_ch;

  logic                                 ram_we;
  logic [RamAddrBits-1:0]               ram_waddr;
  logic [    RamBits-1:0]               ram_wdata;
  logic                                 ram_re;
  logic [RamAddrBits-1:0]               ram_raddr;
  /* verilator lint_off UNUSEDSIGNAL */  // tile padding above the packet info
  logic [    RamBits-1:0]               ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < NumCh; i++) begin : gen_pkt_push
    assign pkt_push[i] = tag_push[i] && tag_q.last && !flush[i];
    assign draining[i] = (ch_state_o[i] == StDraining);
  end

  assign ram_we    = |pkt_push;
  assign ram_waddr = {tag_ch_q, pkt_wr_q[tag_ch_q][PktPtrBits-1:0]};
  assign ram_wdata = RamBits'(tag_info_q);

  fdm_ram_1r1w #(
      .Depth(RamDepth),
      .Width(RamBits)
  ) u_pkt_ram (
      .wclk_i (aclk_i),
      .wrst_ni(a_rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .rclk_i (aclk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      pkt_wr_q <= '0;
      pkt_rd_q <= '0;
      done_q   <= '0;
    end else begin
      for (int i = 0; i < NumCh; i++) begin
        if (flush[i]) begin
          pkt_wr_q[i] <= '0;
          pkt_rd_q[i] <= '0;
        end else begin
          if (pkt_push[i]) pkt_wr_q[i] <= pkt_wr_q[i] + 1'b1;
          if (rd_issue_ch[i]) pkt_rd_q[i] <= pkt_rd_q[i] + 1'b1;
        end
        // A draining channel's due records are dropped in its first DRAINING cycle, their
        // slots released; nothing is added while it drains (pkt_ok needs RUNNING or PAUSED).
        if (draining[i]) begin
          done_q[i] <= '0;
        end else begin
          done_q[i] <= done_q[i] + (PktPtrBits + 1)'(pkt_ok[i]) - (PktPtrBits + 1)'(rd_issue_ch[i]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record requests: round-robin pick of a channel with a record due, RAM read, then one
  // request register. fdm_burst grants a record in the cycle it is offered (rec_ready is
  // high, asserted), so the register empties every cycle and records leave one per cycle
  // when several are due.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ChBits-1:0]   ch;
    logic [AddrBits-1:0] addr;
    logic [RecBits-1:0]  data;
  } rec_ent_t;

  logic     [ NumCh-1:0] rec_due;
  logic                  pick_valid;
  logic     [ChBits-1:0] pick_ch;
  logic     [ChBits-1:0] rr_last_q;
  logic                  rd_issue;
  logic                  rd_valid_q;
  logic     [ChBits-1:0] rd_ch_q;
  logic                  req_valid_q;
  rec_ent_t              req_q;
  logic                  rec_grant;

  for (genvar i = 0; i < NumCh; i++) begin : gen_rec_due
    // Registered state only: a read issued as the channel starts draining is dropped.
    assign rec_due[i] = (done_q[i] != '0) && !draining[i] && !flush[i];
    assign rd_issue_ch[i] = rd_issue && (pick_ch == ChBits'(i));
    assign rec_busy[i]    = (rd_valid_q && (rd_ch_q == ChBits'(i))) ||
                            (req_valid_q && (req_q.ch == ChBits'(i)));
  end

  // Lowest channel with a record due after the last one served, else the lowest overall.
  always_comb begin
    pick_valid = |rec_due;
    pick_ch    = '0;
    for (int i = NumCh - 1; i >= 0; i--) begin
      if (rec_due[i]) pick_ch = ChBits'(i);
    end
    for (int i = NumCh - 1; i >= 0; i--) begin
      if (rec_due[i] && (ChBits'(i) > rr_last_q)) pick_ch = ChBits'(i);
    end
  end

  assign rec_grant = req_valid_q && rec_ready_i;
  assign rd_issue  = pick_valid;
  assign ram_re    = rd_issue;
  assign ram_raddr = {pick_ch, pkt_rd_q[pick_ch][PktPtrBits-1:0]};

  pkt_info_t        rd_info;
  logic      [31:0] rec_status;
  rec_ent_t         rd_ent;
  logic             land;  // the read lands in the request register

  assign rd_info = pkt_info_t'(ram_rdata[InfoBits-1:0]);

  always_comb begin
    rec_status               = '0;  // OWN (bit 31) = 0: the slot goes back to software
    rec_status[RecDoneBit]   = 1'b1;
    rec_status[FlagBits-1:0] = rd_info.flags;
    rd_ent.ch                = rd_ch_q;
    rd_ent.addr              = {rd_info.addr, RecAlign'(0)};
    rd_ent.data              = {rec_status, rd_info.bytes, rd_info.ts};
  end

  // A read whose channel starts draining is dropped as it lands.
  assign land = rd_valid_q && !rec_drop[rd_ch_q];

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      rr_last_q   <= '0;
      rd_valid_q  <= 1'b0;
      rd_ch_q     <= '0;
      req_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_issue;
      if (rd_issue) begin
        rr_last_q <= pick_ch;
        rd_ch_q   <= pick_ch;
      end
      req_valid_q <= land;
    end
  end

  always_ff @(posedge aclk_i) begin
    if (land) req_q <= rd_ent;
  end

  assign rec_valid_o = req_valid_q;
  assign rec_ch_o    = req_q.ch;
  assign rec_addr_o  = req_q.addr;
  assign rec_data_o  = req_q.data;

  // ---------------------------------------------------------------------------
  // Slot return and global status. A packet's last data B that makes its record due
  // hands its slot to the record instead of freeing it, so a record never waits for a
  // slot whatever the data bursts took meanwhile; the record's own B frees it. A handed
  // slot whose record is dropped (its channel starts draining while the record is due or
  // read) is released. Several go at once when several channels start draining
  // (wb_rstn), so the release is a count, summed here and registered. A read dropped as it
  // lands follows the state's next value, so it takes a register of its own first:
  // nothing but flops feeds the sum.
  // ---------------------------------------------------------------------------
  logic                        drop_land;  // read of a draining channel landing
  logic                        drop_land_q;
  logic         [SlotBits-1:0] done_rel;  // due records of channels entering DRAINING
  logic         [SlotBits-1:0] release_d;
  logic         [SlotBits-1:0] release_q;
  logic                        slot_free_q;
  logic                        slot_hand_q;
  fdm_glb_sts_t                glb_q;

  assign drop_land = rd_valid_q && rec_drop[rd_ch_q];

  // done_q of a draining channel is non-zero only in its first DRAINING cycle.
  always_comb begin
    done_rel = '0;
    for (int i = 0; i < NumCh; i++) begin
      if (draining[i]) done_rel = done_rel + SlotBits'(done_q[i]);
    end
  end

  assign release_d = done_rel + SlotBits'(drop_land_q);

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      drop_land_q <= 1'b0;
      release_q   <= '0;
      slot_free_q <= 1'b0;
      slot_hand_q <= 1'b0;
      glb_q       <= '0;
    end else begin
      drop_land_q <= drop_land;
      release_q   <= release_d;
      slot_free_q <= |(b_pop & ~pkt_ok);
      slot_hand_q <= |pkt_ok;
      if (b_unexp) glb_q.unexp_b <= 1'b1;
      if (unexp_r_i) glb_q.unexp_r <= 1'b1;
    end
  end

  assign slot_free_o    = slot_free_q;
  assign slot_hand_o    = slot_hand_q;
  assign slot_release_o = release_q;
  assign glb_o          = glb_q;

`ifndef SYNTHESIS
  logic [NumCh-1:0][PktPtrBits:0] pkt_count;
  for (genvar i = 0; i < NumCh; i++) begin : gen_pkt_count
    assign pkt_count[i] = pkt_wr_q[i] - pkt_rd_q[i];
  end

  a_b_ready :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) b_ready_q |=> b_ready_q);
  a_tag_no_overflow :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) (tag_push & tag_full & ~flush) == '0);
  a_slot_free_on_pop :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) slot_free_q |-> $past(|b_pop));
  a_slot_hand_or_free :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) !(slot_free_q && slot_hand_q));

  // Handed slots pending here: records due, read in flight and offered. Each holds a slot
  // that fdm_burst counts as used; hand_mirror_q follows fdm_burst's view of them (+hand,
  // -record grant, -release), so the two must agree with the pulses in flight.
  int unsigned hand_pend;
  int unsigned done_sum;
  int unsigned hand_mirror_q;

  always_comb begin
    done_sum = 0;
    for (int i = 0; i < NumCh; i++) done_sum += int'(done_q[i]);
    hand_pend = done_sum + int'(rd_valid_q) + int'(req_valid_q);
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) hand_mirror_q <= 0;
    else hand_mirror_q <= hand_mirror_q + int'(slot_hand_q) - int'(rec_grant) - int'(release_q);
  end

  a_hand_count :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    hand_mirror_q + int'(slot_hand_q) == hand_pend + int'(release_q) + int'(drop_land_q));
  a_hand_le_slots :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) hand_pend <= Cfg.WrSlots);
  // A release never exceeds the handed slots it returns.
  a_release_le_pend :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) int'(release_q) <= hand_mirror_q);
  a_release_sum :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    int'(done_rel) + int'(drop_land) <= hand_pend);
  a_one_pop :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) $onehot0(b_pop));
  // The request register is one stage: fdm_burst takes every request as it is offered.
  a_rec_taken :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) req_valid_q |-> rec_ready_i);
  a_no_rec_in_draining :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    req_valid_q |-> ch_state_o[req_q.ch] != StDraining);
  // A stray B frees nothing: a B is taken only against an AW handshake on its ID.
  a_unexp_b_no_pop :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) b_unexp |-> b_pop == '0);

  for (genvar i = 0; i < NumCh; i++) begin : gen_pkt_asserts
    a_pkt_no_overflow :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      pkt_push[i] |-> pkt_count[i] < (PktPtrBits + 1)'(PktDepth));
    // A record is due only for a packet whose info is stored and not yet read.
    a_done_le_count :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) done_q[i] <= pkt_count[i]);
    a_pkt_ok_has_info :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      pkt_ok[i] |-> done_q[i] < pkt_count[i]);
    a_tag_count :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      tag_count[i] <= TagCntBits'(TagDepth));
    // Every AW and WLAST handshake has its tag, entered at the grant; a B taken pops one.
    a_aw_out_le_tags :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      int'(aw_out_q[i]) <= int'(tag_count[i]));
    a_wlast_out_le_tags :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      int'(wlast_out_q[i]) <= int'(tag_count[i]));
    a_aw_out_le_slots :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      int'(aw_out_q[i]) <= Cfg.WrSlots && int'(wlast_out_q[i]) <= Cfg.WrSlots);
    a_b_pop_has_tag :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) b_pop[i] |-> !tags_empty[i]);
    a_flush_no_aw :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      flush[i] |-> aw_out_q[i] == '0 && !aw_out_inc[i] && wlast_out_q[i] == '0 &&
        !wlast_out_inc[i]);
    a_flush_quiet :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      flush[i] |-> !tag_push[i] && !rd_issue_ch[i]);
    // done_q is cleared while draining: nothing may add to it or read from it then.
    a_drain_done_quiet :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      draining[i] |-> !pkt_ok[i] && !rd_issue_ch[i]);
  end

  // A record read of a draining channel dropped as it lands.
  c_rec_drop :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) drop_land);
  c_all_rec_due :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) &rec_due);
  c_unexp_b :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) b_unexp);
  // A B on an ID whose write is granted (tag in) but not yet past AW and WLAST.
  c_b_before_aw :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    b_unexp && !tags_empty[b_id_q[ChBits-1:0]]);
  c_release_many :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) release_q > SlotBits'(1));
`endif

endmodule
