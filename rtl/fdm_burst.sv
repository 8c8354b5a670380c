// Burst engine: per-channel sizing, weighted round-robin with completion records first,
// write-slot accounting, AW queue and the in-order W pipeline.
module fdm_burst
  import fdm_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    parameter type aw_chan_t = main_aw_chan_t,
    parameter type w_chan_t = main_w_chan_t,
    localparam int unsigned NumCh = Cfg.NumCh,
    localparam int unsigned ChBits = (Cfg.NumCh > 1) ? $clog2(Cfg.NumCh) : 1,
    localparam int unsigned DataBits = Cfg.DataBits,
    localparam int unsigned AddrBits = Cfg.AddrBits,
    localparam int unsigned RowBits = $clog2(Cfg.FifoBytes / (Cfg.DataBits / 8)),
    localparam int unsigned SlotBits = $clog2(Cfg.WrSlots + 1)
) (
    input  logic                                      aclk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic                                      a_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // AXI AW and W
    output aw_chan_t                                  aw_o,
    output logic                                      aw_valid_o,
    input  logic                                      aw_ready_i,
    output w_chan_t                                   w_o,
    output logic                                      w_valid_o,
    input  logic                                      w_ready_i,
    output logic       [  ChBits-1:0]                 w_ch_o,          // for the B count
    // Channel control
    input  fdm_state_e [   NumCh-1:0]                 ch_state_i,
    input  logic       [   NumCh-1:0]                 ch_active_i,
    input  logic       [   NumCh-1:0]                 ch_flush_i,
    input  logic       [   NumCh-1:0][WeightBits-1:0] weight_i,
    input  logic       [   NumCh-1:0][ BeatsBits-1:0] max_beats_i,
    // Head descriptors
    input  logic       [   NumCh-1:0]                 hd_valid_i,
    input  logic       [   NumCh-1:0][  AddrBits-1:0] hd_addr_i,
    input  logic       [   NumCh-1:0][   LenBits-1:0] hd_len_i,
    input  logic       [   NumCh-1:0][  AddrBits-1:0] hd_rec_addr_i,
    output logic       [   NumCh-1:0]                 hd_pop_o,
    // Packet FIFOs, core side
    input  logic       [   NumCh-1:0][     RowBits:0] pub_ptr_i,
    input  logic       [   NumCh-1:0]                 st_valid_i,
    input  logic       [   NumCh-1:0][     RowBits:0] st_end_i,
    input  logic       [   NumCh-1:0][   LenBits-1:0] st_bytes_i,
    input  fdm_flags_t [   NumCh-1:0]                 st_flags_i,
    input  logic       [   NumCh-1:0][    TsBits-1:0] st_ts_i,
    output logic       [   NumCh-1:0]                 st_pop_o,
    output logic       [   NumCh-1:0]                 rd_en_o,
    output logic       [   NumCh-1:0][   RowBits-1:0] rd_addr_o,
    input  logic       [   NumCh-1:0][  DataBits-1:0] rd_data_i,
    output logic       [   NumCh-1:0]                 free_en_o,
    // Completion records from fdm_cpl
    input  logic                                      rec_valid_i,
    output logic                                      rec_ready_o,
    input  logic       [  ChBits-1:0]                 rec_ch_i,
    input  logic       [AddrBits-1:0]                 rec_addr_i,
    input  logic       [ RecBits-1:0]                 rec_data_i,
    // Tags to fdm_cpl, one per grant in grant order
    output logic                                      tag_valid_o,
    output logic       [  ChBits-1:0]                 tag_ch_o,
    output logic                                      tag_rec_o,
    output logic                                      tag_last_o,
    output logic       [AddrBits-1:0]                 tag_rec_addr_o,
    output logic       [ LenBits-1:0]                 tag_bytes_o,
    output fdm_flags_t                                tag_flags_o,
    output logic       [  TsBits-1:0]                 tag_ts_o,
    // Write slots from fdm_cpl: freed by a B, handed to a record, released
    input  logic                                      slot_free_i,
    input  logic                                      slot_hand_i,     // for the slot checks
    input  logic       [SlotBits-1:0]                 slot_release_i
);

  localparam int unsigned BeatBytes = DataBits / 8;
  localparam int unsigned OffBits = $clog2(BeatBytes);
  localparam int unsigned BeatAddrBits = AddrBits - OffBits;
  localparam int unsigned IdBits = Cfg.IdBits;
  localparam int unsigned AxiLenBits = 8;
  localparam int unsigned RecBeats = RecBits / DataBits;  // record beats: 1 or 2
  localparam int unsigned PageBeats = 4096 / BeatBytes;

  // ---------------------------------------------------------------------------
  // Per-channel sizing
  // ---------------------------------------------------------------------------
  logic [NumCh-1:0]                   req;
  logic [NumCh-1:0]                   gnt;
  logic [NumCh-1:0][BeatAddrBits-1:0] ch_beat_addr;
  logic [NumCh-1:0][   BeatsBits-1:0] ch_beats;
  logic [NumCh-1:0][     RowBits-1:0] ch_row;
  logic [NumCh-1:0][   BeatBytes-1:0] ch_strb_first;
  logic [NumCh-1:0][   BeatBytes-1:0] ch_strb_last;
  logic [NumCh-1:0]                   ch_last;

  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    fdm_burst_size #(
        .Cfg(Cfg)
    ) u_size (
        .aclk_i      (aclk_i),
        .a_rst_ni    (a_rst_ni),
        .state_i     (ch_state_i[c]),
        .active_i    (ch_active_i[c]),
        .flush_i     (ch_flush_i[c]),
        .max_beats_i (max_beats_i[c]),
        .hd_valid_i  (hd_valid_i[c]),
        .hd_addr_i   (hd_addr_i[c]),
        .hd_len_i    (hd_len_i[c]),
        .hd_pop_o    (hd_pop_o[c]),
        .pub_ptr_i   (pub_ptr_i[c]),
        .st_valid_i  (st_valid_i[c]),
        .st_end_i    (st_end_i[c]),
        .st_bytes_i  (st_bytes_i[c]),
        .st_pop_o    (st_pop_o[c]),
        .w_read_i    (rd_en_o[c]),
        .free_en_o   (free_en_o[c]),
        .req_o       (req[c]),
        .grant_i     (gnt[c]),
        .beat_addr_o (ch_beat_addr[c]),
        .beats_o     (ch_beats[c]),
        .row_o       (ch_row[c]),
        .strb_first_o(ch_strb_first[c]),
        .strb_last_o (ch_strb_last[c]),
        .last_o      (ch_last[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Write slots (R2): a data grant takes one, a B frees it. A packet's last data B hands
  // its slot to the packet's record instead, so records never wait for a slot and the
  // record grant takes none; fdm_cpl releases a handed slot whose record it drops. So no
  // slot is kept back: data takes any free one. The release is a registered count, so no
  // wide sum sits on the grant path.
  // ---------------------------------------------------------------------------
  logic [SlotBits-1:0] used_q;  // data bursts, records and handed slots
  logic [SlotBits-1:0] used_d;
  logic                data_ok_q;  // a slot is free
  logic                slot_dec;
  logic                rec_full;
  logic                rec_grant;
  logic                data_grant;
  logic                any_grant;
  logic [  ChBits-1:0] gnt_ch;

  // Every queued record holds a slot, so the AW, W order and record data queues, all as
  // deep as the slots, always have its entry.
  assign rec_ready_o = 1'b1;
  assign rec_grant = rec_valid_i && rec_ready_o;
  assign any_grant = rec_grant || data_grant;
  assign slot_dec = slot_free_i && (used_q != '0);
  assign used_d = used_q + SlotBits'(data_grant) - SlotBits'(slot_dec) - slot_release_i;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      used_q    <= '0;
      data_ok_q <= 1'b1;
    end else begin
      used_q    <= used_d;
      data_ok_q <= used_d < SlotBits'(Cfg.WrSlots);
    end
  end

  // ---------------------------------------------------------------------------
  // W backlog cap: data is granted only while fewer than WAheadBeats W beats, data and
  // records, are granted and not yet handshaken on W, so the memory never holds more than
  // this backlog's AWs ahead of a record's. The compare is on the owed count alone, not
  // count plus burst, so a long burst is never held off. The count includes the grant of
  // the cycle: a sum per channel from flops beside the arbiter, of which the grant only
  // selects one. The W handshake is registered, keeping w_ready_i off the grant path; the
  // cap sees that beat a cycle late, which only holds data back a cycle longer.
  // ---------------------------------------------------------------------------
  localparam int unsigned WAheadBeats = Cfg.WAheadBeats;
  localparam int unsigned MaxBurstBeats = max_burst_limit(DataBits, Cfg.FifoBytes) / BeatBytes;
  // Under the cap before the last data grant, that burst, records in the other slots.
  localparam int unsigned OwedMax = WAheadBeats - 1 + MaxBurstBeats + (Cfg.WrSlots - 1) * RecBeats;
  localparam int unsigned OwedBits = $clog2(OwedMax + 1);

  logic [OwedBits-1:0]               w_owed_q;  // w_owed before the registered handshake
  logic [OwedBits-1:0]               w_owed;  // W beats granted, not yet handshaken
  logic [OwedBits-1:0]               w_owed_d;
  logic                              w_fire_q;
  logic                              cap_ok_q;  // fewer than WAheadBeats owed
  logic                              cap_ok_d;
  logic [   NumCh-1:0][OwedBits-1:0] owed_if_ch;  // after a grant to channel c
  logic [   NumCh-1:0]               under_if_ch;
  logic [OwedBits-1:0]               owed_if_rec;

  assign w_owed      = w_owed_q - OwedBits'(w_fire_q);
  assign owed_if_rec = w_owed + OwedBits'(RecBeats);

  for (genvar c = 0; c < NumCh; c++) begin : gen_owed
    assign owed_if_ch[c]  = w_owed + OwedBits'(ch_beats[c]);
    assign under_if_ch[c] = owed_if_ch[c] < OwedBits'(WAheadBeats);
  end

  always_comb begin
    if (rec_grant) begin
      w_owed_d = owed_if_rec;
      cap_ok_d = owed_if_rec < OwedBits'(WAheadBeats);
    end else if (data_grant) begin
      w_owed_d = owed_if_ch[gnt_ch];
      cap_ok_d = under_if_ch[gnt_ch];
    end else begin
      w_owed_d = w_owed;
      cap_ok_d = w_owed < OwedBits'(WAheadBeats);
    end
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      w_owed_q <= '0;
      w_fire_q <= 1'b0;
      cap_ok_q <= 1'b1;
    end else begin
      w_owed_q <= w_owed_d;
      w_fire_q <= w_valid_o && w_ready_i;
      cap_ok_q <= cap_ok_d;
    end
  end

  // Records go first; data waits for a cycle without a record grant.
  fdm_burst_arb #(
      .NumCh     (NumCh),
      .WeightBits(WeightBits)
  ) u_arb (
      .aclk_i     (aclk_i),
      .a_rst_ni   (a_rst_ni),
      .en_i       (data_ok_q && cap_ok_q && !rec_grant),
      .req_i      (req),
      .weight_i   (weight_i),
      .gnt_o      (gnt),
      .gnt_ch_o   (gnt_ch),
      .gnt_valid_o(data_grant)
  );

  // ---------------------------------------------------------------------------
  // The granted burst
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ChBits-1:0]       ch;
    logic [BeatAddrBits-1:0] beat_addr;
    logic [AxiLenBits-1:0]   len;
  } aw_ent_t;

  aw_ent_t                 grant_aw;
  logic    [  RowBits-1:0] grant_row;
  logic    [BeatBytes-1:0] grant_strb_first;
  logic    [BeatBytes-1:0] grant_strb_last;

  always_comb begin
    if (rec_grant) begin
      grant_aw.ch        = rec_ch_i;
      grant_aw.beat_addr = rec_addr_i[AddrBits-1:OffBits];
      grant_aw.len       = AxiLenBits'(RecBeats - 1);
      grant_row          = '0;
      grant_strb_first   = '1;
      grant_strb_last    = '1;
    end else begin
      grant_aw.ch        = gnt_ch;
      grant_aw.beat_addr = ch_beat_addr[gnt_ch];
      grant_aw.len       = AxiLenBits'(ch_beats[gnt_ch] - 1'b1);
      grant_row          = ch_row[gnt_ch];
      grant_strb_first   = ch_strb_first[gnt_ch];
      grant_strb_last    = ch_strb_last[gnt_ch];
    end
  end

  // Tag to fdm_cpl, registered: one cycle after the grant.
  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      tag_valid_o    <= 1'b0;
      tag_ch_o       <= '0;
      tag_rec_o      <= 1'b0;
      tag_last_o     <= 1'b0;
      tag_rec_addr_o <= '0;
      tag_bytes_o    <= '0;
      tag_flags_o    <= '0;
      tag_ts_o       <= '0;
    end else begin
      tag_valid_o <= any_grant;
      if (any_grant) begin
        tag_ch_o       <= grant_aw.ch;
        tag_rec_o      <= rec_grant;
        tag_last_o     <= !rec_grant && ch_last[gnt_ch];
        tag_rec_addr_o <= rec_grant ? rec_addr_i : hd_rec_addr_i[gnt_ch];
        tag_bytes_o    <= st_bytes_i[gnt_ch];
        tag_flags_o    <= st_flags_i[gnt_ch];
        tag_ts_o       <= st_ts_i[gnt_ch];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AW queue (entries <= writes in flight) and registered AW
  // ---------------------------------------------------------------------------
  aw_ent_t                 awq_head;
  logic                    awq_empty;
  logic                    awq_full;
  logic                    awq_pop;
  logic     [SlotBits-1:0] awq_count;
  aw_chan_t                aw_next;
  aw_chan_t                aw_q;
  logic                    aw_valid_q;
  logic                    aw_load;

  fdm_fifo #(
      .Width($bits(aw_ent_t)),
      .Depth(Cfg.WrSlots)
  ) u_aw_fifo (
      .clk_i  (aclk_i),
      .rst_ni (a_rst_ni),
      .clr_i  (1'b0),
      .push_i (any_grant),
      .data_i (grant_aw),
      .pop_i  (awq_pop),
      .data_o (awq_head),
      .empty_o(awq_empty),
      .full_o (awq_full),
      .count_o(awq_count)
  );

  assign aw_load = !aw_valid_q || aw_ready_i;
  assign awq_pop = aw_load && !awq_empty;

  always_comb begin
    aw_next       = '0;  // lock, cache, prot and qos stay 0
    aw_next.id    = IdBits'(awq_head.ch);
    aw_next.addr  = {awq_head.beat_addr, OffBits'(0)};
    aw_next.len   = awq_head.len;
    aw_next.size  = 3'(OffBits);
    aw_next.burst = AxiBurstIncr;
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else if (aw_load) begin
      aw_valid_q <= !awq_empty;
      if (!awq_empty) aw_q <= aw_next;
    end
  end

  assign aw_o       = aw_q;
  assign aw_valid_o = aw_valid_q;

  // ---------------------------------------------------------------------------
  // W pipeline
  // ---------------------------------------------------------------------------
  fdm_burst_w #(
      .Cfg     (Cfg),
      .w_chan_t(w_chan_t)
  ) u_w (
      .aclk_i          (aclk_i),
      .a_rst_ni        (a_rst_ni),
      .tag_push_i      (any_grant),
      .tag_rec_i       (rec_grant),
      .tag_ch_i        (grant_aw.ch),
      .tag_row_i       (grant_row),
      .tag_len_i       (grant_aw.len),
      .tag_strb_first_i(grant_strb_first),
      .tag_strb_last_i (grant_strb_last),
      .rec_push_i      (rec_grant),
      .rec_data_i      (rec_data_i),
      .rec_full_o      (rec_full),
      .w_o             (w_o),
      .w_valid_o       (w_valid_o),
      .w_ready_i       (w_ready_i),
      .w_ch_o          (w_ch_o),
      .rd_en_o         (rd_en_o),
      .rd_addr_o       (rd_addr_o),
      .rd_data_i       (rd_data_i)
  );

`ifndef SYNTHESIS
  // Burst lengths and channels in grant order, to check WLAST against AWLEN and the W
  // beat's channel at the W port.
  logic [    ChBits-1:0] chk_ch;
  logic [AxiLenBits-1:0] chk_len;
  logic                  chk_len_empty;
  logic [AxiLenBits-1:0] chk_beat_q;
  logic                  chk_len_full;
  logic [  SlotBits-1:0] chk_len_count;
  logic                  w_fire;

  assign w_fire = w_valid_o && w_ready_i;

  fdm_fifo #(
      .Width(ChBits + AxiLenBits),
      .Depth(Cfg.WrSlots)
  ) u_chk_len_fifo (
      .clk_i  (aclk_i),
      .rst_ni (a_rst_ni),
      .clr_i  (1'b0),
      .push_i (any_grant),
      .data_i ({grant_aw.ch, grant_aw.len}),
      .pop_i  (w_fire && w_o.last),
      .data_o ({chk_ch, chk_len}),
      .empty_o(chk_len_empty),
      .full_o (chk_len_full),
      .count_o(chk_len_count)
  );

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) chk_beat_q <= '0;
    else if (w_fire) chk_beat_q <= w_o.last ? '0 : chk_beat_q + 1'b1;
  end

  a_aw_stable :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  a_w_stable :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  // Writes in flight never exceed the slots (R2).
  a_slots :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) int'(used_q) <= Cfg.WrSlots);
  a_slot_free_known :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) slot_free_i |-> used_q != '0);
  a_data_slot :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    data_grant |-> int'(used_q) < Cfg.WrSlots);
  // A record is never held: it is granted in the cycle it is offered.
  a_rec_not_held :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) rec_valid_i |-> rec_grant);
  a_aw_no_overflow :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) any_grant |-> !awq_full);
  // Records queued for W hold slots, so a record grant always finds a record entry.
  a_rec_room :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) rec_grant |-> !rec_full);
  a_one_grant :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) !(rec_grant && data_grant));
  a_rec_aligned :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) rec_grant |-> rec_addr_i[3:0] == '0);
  a_wlast :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    w_fire |-> !chk_len_empty && (w_o.last == (chk_beat_q == chk_len)));
  a_w_ch :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) w_fire |-> w_ch_o == chk_ch);
  a_aw_4k :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    aw_valid_o |-> int'(aw_o.addr[11:OffBits]) + int'(aw_o.len) < PageBeats);
  a_chk_len_count :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    any_grant |-> !chk_len_full && chk_len_count <= used_q);
  a_awq_count :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    int'(awq_count) + int'(aw_valid_q) <= int'(used_q));

  // Handed slots: +B of a packet's last burst, -record grant, -release.
  logic [SlotBits-1:0] handed_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) handed_q <= '0;
    else handed_q <= handed_q + SlotBits'(slot_hand_i) - SlotBits'(rec_grant) - slot_release_i;
  end

  a_rec_has_slot :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) rec_grant |-> handed_q != '0);
  a_release_le_handed :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    int'(slot_release_i) + int'(rec_grant) <= int'(handed_q));
  a_handed_le_used :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) handed_q <= used_q);
  a_free_no_underflow :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    int'(slot_free_i) + int'(slot_release_i) <= int'(used_q));

  // W backlog cap: the count is exact (granted beats, by AWLEN, minus W handshakes),
  // within its bound, and data is granted only under the cap.
  int unsigned chk_owed_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) chk_owed_q <= 0;
    else chk_owed_q <= chk_owed_q + (any_grant ? int'(grant_aw.len) + 1 : 0) - int'(w_fire);
  end

  a_owed_exact :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) int'(w_owed) == chk_owed_q);
  a_owed_max :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    int'(w_owed_q) <= OwedMax && w_owed_q >= OwedBits'(w_fire_q));
  a_owed_none :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) chk_len_empty |-> chk_owed_q == 0);
  a_data_under_cap :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    data_grant |-> cap_ok_q && chk_owed_q < WAheadBeats);
  a_burst_max :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    data_grant |-> ch_beats[gnt_ch] != '0 && int'(ch_beats[gnt_ch]) <= MaxBurstBeats);

  c_cap_closed_req :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) (req != '0) && data_ok_q && !cap_ok_q);
  c_cap_long_burst :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    data_grant && int'(ch_beats[gnt_ch]) > WAheadBeats);
  c_hand_data_waits :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) slot_hand_i && (req != '0) && !data_ok_q);
  c_full_rec_granted :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) (req != '0) && !data_ok_q && rec_grant);
  c_slots_all_used :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) used_q == SlotBits'(Cfg.WrSlots));
`endif

endmodule
