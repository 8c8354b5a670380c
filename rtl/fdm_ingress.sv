// Per-channel AXI4-Stream ingress: raw-bus monitor, registered skid on TREADY, token
// claim with drop/stall policy, truncation, runt and idle-gap close, byte packing.
module fdm_ingress
  import fdm_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    localparam int unsigned OffBits = $clog2(Cfg.DataBits / 8)
) (
    input  logic                      s_clk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input  logic                      s_frm_rst_ni,     // monitor, skid and framing
    input  logic                      s_blk_rst_ni,     // counters; discards the open packet
    /* verilator lint_on SYNCASYNCNET */
    // AXI4-Stream slave
    input  logic       [        31:0] s_axis_tdata_i,
    input  logic       [         3:0] s_axis_tkeep_i,
    input  logic                      s_axis_tlast_i,
    input  logic                      s_axis_tvalid_i,
    output logic                      s_axis_tready_o,
    input  logic       [  TsBits-1:0] ts_i,
    // channel control snapshot
    input  logic                      run_i,
    input  logic                      stall_i,
    input  logic                      posted_i,         // TAIL ahead of the tokens sent
    input  logic       [RuntBits-1:0] runt_min_i,
    input  logic       [ GapBits-1:0] idle_gap_i,
    input  logic                      flush_i,
    // token FIFO head
    input  logic                      tok_valid_i,
    input  logic       [ LenBits-1:0] tok_len_i,
    input  logic       [ OffBits-1:0] tok_off_i,
    output logic                      tok_pop_o,
    // beats to the packer
    output logic                      pk_valid_o,
    input  logic                      pk_ready_i,
    output logic                      pk_first_o,
    output logic                      pk_last_o,
    output logic                      pk_commit_o,
    output logic                      pk_runt_o,
    output logic       [        31:0] pk_data_o,
    output logic       [         2:0] pk_nbytes_o,
    output logic       [ OffBits-1:0] pk_off_o,
    output logic       [ LenBits-1:0] pk_bytes_o,
    output fdm_flags_t                pk_flags_o,
    output logic       [  TsBits-1:0] pk_ts_o,
    output fdm_cnt_t                  cnt_o
);

  localparam int unsigned StreamBytes = 4;  // 32-bit TDATA
  localparam int unsigned NbBits = 3;  // 0..4 bytes per beat

  // Skid entry. An idle close of the open packet travels alone (beat = 0) when TVALID
  // is low, or ahead of the beat the source handed over while the close waited for room.
  typedef struct packed {
    logic                     close;        // close the open packet with NO_TLAST first
    logic                     close_proto;  // PROTO seen on that packet before the close
    logic                     beat;         // a source beat is present
    logic                     first;        // raw framing: the beat starts a packet
    logic                     last;
    logic                     proto;
    logic                     keep_err;
    logic [NbBits-1:0]        nbytes;
    logic [8*StreamBytes-1:0] data;         // kept bytes packed to the low end
    logic [TsBits-1:0]        ts;           // ts_i at this beat's handshake
  } ing_entry_t;

  // ---------------------------------------------------------------------------
  // Raw-bus monitor, idle-gap close and byte packing (before the skid)
  // ---------------------------------------------------------------------------
  logic                     tready;
  logic                     raw_hs;
  logic                     proto;  // PROTO for the beat handed over or the close
  logic                     keep_err;
  logic                     raw_open_q;  // a beat without TLAST was accepted
  logic       [GapBits-1:0] gap_q;  // IDLE_GAP latched at the first beat
  logic       [GapBits-1:0] idle_left_q;  // TVALID-low cycles left before the close
  logic                     idle_fire;
  logic                     close_pend_q;  // close decided, waiting for skid room
  logic                     close_proto_q;
  logic       [       31:0] pack_data;
  logic       [ NbBits-1:0] pack_nbytes;
  logic                     skid_in_valid;
  ing_entry_t               skid_in;

  assign raw_hs = s_axis_tvalid_i && tready;

  fdm_ingress_mon u_mon (
      .clk_i     (s_clk_i),
      .rst_ni    (s_frm_rst_ni),
      .tdata_i   (s_axis_tdata_i),
      .tkeep_i   (s_axis_tkeep_i),
      .tlast_i   (s_axis_tlast_i),
      .tvalid_i  (s_axis_tvalid_i),
      .tready_i  (tready),
      .close_i   (idle_fire),
      .proto_o   (proto),
      .keep_err_o(keep_err)
  );

  // Only TVALID-low cycles of an open packet count; the check is off at IDLE_GAP = 0.
  assign idle_fire = raw_open_q && !s_axis_tvalid_i && (gap_q != '0) &&
                     (idle_left_q == GapBits'(1));

  always_comb begin
    pack_data   = '0;
    pack_nbytes = '0;
    for (int i = 0; i < StreamBytes; i++) begin
      if (s_axis_tkeep_i[i]) begin
        pack_data[8*pack_nbytes[1:0]+:8] = s_axis_tdata_i[8*i+:8];
        pack_nbytes                      = pack_nbytes + 1'b1;
      end
    end
  end

  always_comb begin
    skid_in          = '0;
    skid_in.beat     = s_axis_tvalid_i;
    skid_in.first    = !raw_open_q;
    skid_in.last     = s_axis_tlast_i;
    skid_in.proto    = proto;
    skid_in.keep_err = keep_err;
    skid_in.nbytes   = pack_nbytes;
    skid_in.data     = pack_data;
    skid_in.ts       = ts_i;
    if (idle_fire) begin  // TVALID is low: the close goes alone
      skid_in.close       = 1'b1;
      skid_in.close_proto = proto;
    end else if (close_pend_q) begin
      skid_in.close       = 1'b1;
      skid_in.close_proto = close_proto_q;
    end
  end

  assign skid_in_valid = s_axis_tvalid_i || idle_fire || close_pend_q;

  always_ff @(posedge s_clk_i or negedge s_frm_rst_ni) begin
    if (!s_frm_rst_ni) begin
      raw_open_q    <= 1'b0;
      gap_q         <= '0;
      idle_left_q   <= '0;
      close_pend_q  <= 1'b0;
      close_proto_q <= 1'b0;
    end else begin
      if (raw_hs) begin
        raw_open_q <= !s_axis_tlast_i;
      end else if (idle_fire) begin
        raw_open_q <= 1'b0;
      end
      if (raw_hs && !raw_open_q) begin
        gap_q <= idle_gap_i;
      end
      if (s_axis_tvalid_i) begin
        idle_left_q <= (raw_hs && !raw_open_q) ? idle_gap_i : gap_q;
      end else if (raw_open_q && (idle_left_q != '0)) begin
        idle_left_q <= idle_left_q - 1'b1;
      end
      if (idle_fire && !tready) begin
        close_pend_q  <= 1'b1;
        close_proto_q <= proto;
      end else if (tready) begin
        close_pend_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registered skid: TREADY is its in_ready flop
  // ---------------------------------------------------------------------------
  logic       head_valid;
  logic       head_pop;
  ing_entry_t head;

  fdm_skid #(
      .Width($bits(ing_entry_t))
  ) u_skid (
      .clk_i      (s_clk_i),
      .rst_ni     (s_frm_rst_ni),
      .in_valid_i (skid_in_valid),
      .in_ready_o (tready),
      .in_data_i  (skid_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head)
  );

  assign s_axis_tready_o = tready;

  // ---------------------------------------------------------------------------
  // Claim, policy, truncation and commit (skid output side)
  // ---------------------------------------------------------------------------
  // The stage works straight off the skid's output flops and the token head: the head
  // shows the next token only the cycle after tok_pop, so a registered stage here would
  // cost a cycle per packet and TREADY would fall on back-to-back packets.
  logic                      close_done_q;  // close part of a merged entry already sent
  logic                      acc_q;  // open packet holds a token
  logic                      behind_q;  // open packet dropped with descriptors posted
  logic                      disc_q;  // open packet discarded (flush or block reset)
  logic                      commit_q;
  logic       [ LenBits-1:0] room_q;  // buffer bytes left
  logic       [ LenBits-1:0] bytes_q;  // bytes written
  logic       [RuntBits-1:0] to_commit_q;  // stream bytes left to the commit point
  fdm_flags_t                flags_q;
  logic       [  TsBits-1:0] ts_q;
  logic                      offer_q;  // pk beat offered and not taken last cycle
  logic       [RuntBits-1:0] runt_hold_q;  // RUNT_MIN as sampled when the first beat was offered

  logic                      op_close;
  logic                      op_first;
  logic                      op_last;
  logic       [  NbBits-1:0] op_nbytes;
  fdm_flags_t                op_flags;
  logic                      accept_now;
  logic                      acc;
  logic                      behind;
  logic                      fwd;
  logic                      proceed;
  logic                      op_done;
  logic       [RuntBits-1:0] runt_sel;
  logic       [RuntBits-1:0] runt_one;
  logic       [RuntBits-1:0] to_commit;
  logic       [ LenBits-1:0] room;
  logic                      fits;
  logic       [  NbBits-1:0] take;
  logic                      commit_now;
  logic       [ LenBits-1:0] bytes_next;
  fdm_flags_t                flags_now;
  logic                      discarded;

  // The current operation: the close of a merged entry first, then its beat.
  assign op_close  = head.close && !close_done_q;
  assign op_first  = !op_close && head.first;
  assign op_last   = op_close || head.last;
  assign op_nbytes = op_close ? '0 : head.nbytes;

  always_comb begin
    op_flags = '0;
    if (op_close) begin
      op_flags.no_tlast = 1'b1;
      op_flags.proto    = head.close_proto;
    end else begin
      op_flags.proto = head.proto;
      op_flags.keep  = head.keep_err;
    end
  end

  // A first beat already offered keeps its decision; run_i may fall meanwhile.
  assign accept_now = (offer_q || run_i) && tok_valid_i && !flush_i;
  assign acc = op_first ? accept_now : acc_q;
  // Running without a token while software has posted more: the core is behind.
  assign behind = op_first ? (run_i && !tok_valid_i && posted_i) : behind_q;
  assign discarded = op_first ? flush_i : (disc_q || flush_i);
  assign fwd = acc && !discarded;

  // Stall policy holds a first beat without a token; dropped and discarded beats
  // drain without the packer.
  assign proceed = fwd ? pk_ready_i : (!op_first || !stall_i);
  assign op_done = head_valid && proceed;
  assign head_pop = op_done && !(op_close && head.beat);

  // Commit point: RUNT_MIN kept bytes received on the stream, those cut by truncation
  // included, so a buffer shorter than RUNT_MIN still commits a long packet (it then
  // holds at most RUNT_MIN bytes of speculative rows); never at zero bytes.
  assign runt_sel = offer_q ? runt_hold_q : runt_min_i;
  assign runt_one = (runt_sel == '0) ? RuntBits'(1) : runt_sel;
  assign to_commit = op_first ? runt_one : to_commit_q;

  // Truncation: take no more than the buffer bytes left.
  assign room = op_first ? tok_len_i : room_q;
  assign fits = (room[LenBits-1:NbBits] != '0) || (room[NbBits-1:0] >= op_nbytes);
  assign take = fits ? op_nbytes : room[NbBits-1:0];

  assign commit_now = (!op_first && commit_q) ||
                      ((op_nbytes != '0) && (to_commit <= RuntBits'(op_nbytes)));
  assign bytes_next = (op_first ? '0 : bytes_q) + LenBits'(take);

  always_comb begin
    flags_now       = (op_first ? '0 : flags_q) | op_flags;
    flags_now.trunc = flags_now.trunc || (acc && !fits);
  end

  assign pk_valid_o  = head_valid && fwd;
  assign pk_first_o  = op_first;
  assign pk_last_o   = op_last;
  assign pk_commit_o = commit_now;
  assign pk_runt_o   = op_last && !commit_now;
  assign pk_data_o   = head.data;
  assign pk_nbytes_o = take;
  assign pk_off_o    = tok_off_i;
  assign pk_bytes_o  = bytes_next;
  assign pk_flags_o  = flags_now;
  assign pk_ts_o     = op_first ? head.ts : ts_q;
  assign tok_pop_o   = pk_valid_o && pk_ready_i && op_last && commit_now;

  always_ff @(posedge s_clk_i or negedge s_frm_rst_ni) begin
    if (!s_frm_rst_ni) begin
      close_done_q <= 1'b0;
      acc_q        <= 1'b0;
      behind_q     <= 1'b0;
      commit_q     <= 1'b0;
      room_q       <= '0;
      bytes_q      <= '0;
      to_commit_q  <= '0;
      flags_q      <= '0;
      ts_q         <= '0;
      offer_q      <= 1'b0;
      runt_hold_q  <= '0;
    end else begin
      offer_q     <= pk_valid_o && !pk_ready_i;
      runt_hold_q <= runt_sel;
      if (op_done) begin
        close_done_q <= op_close && head.beat;
        acc_q        <= acc;
        behind_q     <= behind;
        commit_q     <= commit_now;
        room_q       <= room - LenBits'(take);
        bytes_q      <= bytes_next;
        to_commit_q  <= to_commit - RuntBits'(op_nbytes);
        flags_q      <= flags_now;
        if (op_first) begin
          ts_q <= head.ts;
        end
      end
    end
  end

  // The block reset restarts the FIFO write half: whatever packet is open goes.
  always_ff @(posedge s_clk_i or negedge s_blk_rst_ni) begin
    if (!s_blk_rst_ni) begin
      disc_q <= 1'b1;
    end else if (op_done && op_first) begin
      disc_q <= flush_i;
    end else if (flush_i) begin
      disc_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters: packets that end, discarded ones excluded
  // ---------------------------------------------------------------------------
  logic     pkt_end;
  logic     ev_proto_q;
  logic     ev_keep_q;
  logic     ev_trunc_q;
  logic     ev_no_tlast_q;
  logic     ev_nodesc_q;
  logic     ev_behind_q;
  logic     ev_runt_q;
  fdm_cnt_t cnt_q;

  assign pkt_end = op_done && op_last && !discarded;

  always_ff @(posedge s_clk_i or negedge s_blk_rst_ni) begin
    if (!s_blk_rst_ni) begin
      ev_proto_q    <= 1'b0;
      ev_keep_q     <= 1'b0;
      ev_trunc_q    <= 1'b0;
      ev_no_tlast_q <= 1'b0;
      ev_nodesc_q   <= 1'b0;
      ev_behind_q   <= 1'b0;
      ev_runt_q     <= 1'b0;
      cnt_q         <= '0;
    end else begin
      ev_proto_q    <= pkt_end && flags_now.proto;
      ev_keep_q     <= pkt_end && flags_now.keep;
      ev_trunc_q    <= pkt_end && flags_now.trunc;
      ev_no_tlast_q <= pkt_end && flags_now.no_tlast;
      ev_nodesc_q   <= pkt_end && !acc && !behind;
      ev_behind_q   <= pkt_end && !acc && behind;
      ev_runt_q     <= pkt_end && acc && !commit_now;
      if (ev_proto_q) cnt_q.proto <= cnt_q.proto + 1'b1;
      if (ev_keep_q) cnt_q.keep <= cnt_q.keep + 1'b1;
      if (ev_trunc_q) cnt_q.trunc <= cnt_q.trunc + 1'b1;
      if (ev_no_tlast_q) cnt_q.no_tlast <= cnt_q.no_tlast + 1'b1;
      if (ev_nodesc_q) cnt_q.drop_nodesc <= cnt_q.drop_nodesc + 1'b1;
      if (ev_runt_q) cnt_q.drop_runt <= cnt_q.drop_runt + 1'b1;
      if (ev_behind_q) cnt_q.drop_behind <= cnt_q.drop_behind + 1'b1;
    end
  end

  assign cnt_o = cnt_q;

`ifndef SYNTHESIS
  localparam int unsigned PayloadBits = 4 + 32 + NbBits + OffBits + LenBits + FlagBits + TsBits;

  // Output-side framing, for checks only.
  logic out_open_q;
  logic pk_committed_q;
  logic [PayloadBits-1:0] pk_payload;
  logic [LenBits+OffBits-1:0] tok_head;
  logic [PayloadBits-1:0] pk_payload_q;
  logic [LenBits+OffBits-1:0] tok_head_q;

  assign pk_payload = {
    pk_first_o,
    pk_last_o,
    pk_commit_o,
    pk_runt_o,
    pk_data_o,
    pk_nbytes_o,
    pk_first_o ? pk_off_o : '0,
    pk_bytes_o,
    pk_flags_o,
    pk_ts_o
  };
  assign tok_head = {tok_len_i, tok_off_i};

  // Last cycle's values, for the hold checks.
  always_ff @(posedge s_clk_i) begin
    pk_payload_q <= pk_payload;
    tok_head_q   <= tok_head;
  end

  always_ff @(posedge s_clk_i or negedge s_frm_rst_ni) begin
    if (!s_frm_rst_ni) begin
      out_open_q     <= 1'b0;
      pk_committed_q <= 1'b0;
    end else begin
      if (op_done) out_open_q <= !op_last;
      if (pk_valid_o && pk_ready_i) pk_committed_q <= pk_commit_o && !pk_last_o;
    end
  end

  default clocking @(posedge s_clk_i);
  endclocking
  default disable iff (!s_frm_rst_ni || !s_blk_rst_ni);

  // pk_*: valid and payload hold until pk_ready; only a flush withdraws a beat.
  property hold_until_ready_p;
    pk_valid_o && !pk_ready_i && !flush_i |=> flush_i || (pk_valid_o && pk_payload == pk_payload_q);
  endproperty
  a_pk_hold :
  assert property (hold_until_ready_p);
  a_pk_nbytes :
  assert property (pk_valid_o |-> pk_nbytes_o <= 3'(StreamBytes));
  a_pk_first_tok :
  assert property (pk_valid_o && pk_first_o |-> tok_valid_i);
  a_pk_runt :
  assert property (pk_valid_o && pk_runt_o |-> pk_last_o && !pk_commit_o);
  a_pk_commit_holds :
  assert property (pk_valid_o && !pk_first_o && pk_committed_q |-> pk_commit_o);
  a_pk_in_buffer :
  assert property (pk_valid_o |-> pk_bytes_o <= tok_len_i);
  a_pk_trunc_full :
  assert property (pk_valid_o && pk_last_o && pk_flags_o.trunc |-> pk_bytes_o == tok_len_i);
  a_pk_no_flush :
  assert property (flush_i |-> !pk_valid_o);

  a_tok_pop_valid :
  assert property (tok_pop_o |-> tok_valid_i);
  a_tok_pop_last :
  assert property (tok_pop_o |-> pk_valid_o && pk_ready_i && pk_last_o && !pk_runt_o);

  // Token FIFO head holds until popped (flush aside): the claim relies on it.
  property tok_head_stable_p;
    tok_valid_i && !tok_pop_o && !flush_i |=> flush_i || (tok_valid_i && tok_head == tok_head_q);
  endproperty
  a_tok_head_stable :
  assert property (tok_head_stable_p);

  // Raw and output framing agree; a close always has a packet to close.
  a_close_open :
  assert property (head_valid && op_close |-> out_open_q);
  a_beat_framing :
  assert property (head_valid && !op_close |-> head.beat && (head.first == !out_open_q));
  a_close_single :
  assert property (!(idle_fire && close_pend_q));
  a_idle_fire_low :
  assert property (idle_fire |-> !s_axis_tvalid_i && !raw_hs);
  a_idle_bound :
  assert property (raw_open_q |-> idle_left_q <= gap_q);
  a_ev_exclusive :
  assert property (!(ev_nodesc_q && ev_runt_q));
  // A drop counts in exactly one of DROP_NODESC and DROP_BEHIND, never with a runt.
  a_drop_one_counter :
  assert property (!(ev_behind_q && (ev_nodesc_q || ev_runt_q)));
  a_behind_no_token :
  assert property (head_valid && op_first && behind |-> !acc && run_i);

  c_merged_close :
  cover property (head_valid && head.close && head.beat && op_done);
  c_trunc_end :
  cover property (pkt_end && flags_now.trunc);
  c_runt_end :
  cover property (pkt_end && acc && !commit_now);
  c_stall_hold :
  cover property (head_valid && op_first && !fwd && stall_i);
  c_drop_behind :
  cover property (ev_behind_q);
  c_flush_mid :
  cover property (flush_i && out_open_q && acc_q);
`endif

endmodule
