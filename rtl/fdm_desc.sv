// Descriptor rings: per-channel fetch over AXI4 AR/R, descriptor validation and the
// prefetch slots that feed tokens to the packet FIFO and head descriptors to fdm_burst.
module fdm_desc
  import fdm_pkg::*;
  import fdm_regs_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    parameter type ar_chan_t = main_ar_chan_t,
    parameter type r_chan_t = main_r_chan_t
) (
    input  logic                                                   aclk_i,
    input  logic                                                   a_rst_ni,
    // AXI4 read address and data
    output ar_chan_t                                               ar_o,
    output logic                                                   ar_valid_o,
    input  logic                                                   ar_ready_i,
    input  r_chan_t                                                r_i,
    input  logic                                                   r_valid_i,
    output logic                                                   r_ready_o,
    // Channel state and ring control
    input  fdm_state_e [Cfg.NumCh-1:0]                             ch_state_i,
    input  logic       [Cfg.NumCh-1:0]                             ch_start_i,
    input  logic       [Cfg.NumCh-1:0]                             ch_flush_i,
    input  logic       [Cfg.NumCh-1:0][              BaseBits-1:0] ring_base_i,
    input  logic       [Cfg.NumCh-1:0][              Log2Bits-1:0] ring_log2_i,
    input  logic       [Cfg.NumCh-1:0][               IdxBits-1:0] tail_i,
    input  logic       [Cfg.NumCh-1:0][               IdxBits-1:0] head_i,
    // Tokens to the packet FIFO
    output logic       [Cfg.NumCh-1:0]                             tok_push_o,
    output logic       [Cfg.NumCh-1:0][               LenBits-1:0] tok_len_o,
    output logic       [Cfg.NumCh-1:0][$clog2(Cfg.DataBits/8)-1:0] tok_off_o,
    // TAIL differs from the next token's index (for DROP_BEHIND)
    output logic       [Cfg.NumCh-1:0]                             posted_o,
    // Head descriptor to fdm_burst
    output logic       [Cfg.NumCh-1:0]                             hd_valid_o,
    output logic       [Cfg.NumCh-1:0][          Cfg.AddrBits-1:0] hd_addr_o,
    output logic       [Cfg.NumCh-1:0][               LenBits-1:0] hd_len_o,
    output logic       [Cfg.NumCh-1:0][          Cfg.AddrBits-1:0] hd_rec_addr_o,
    input  logic       [Cfg.NumCh-1:0]                             hd_pop_i,
    // Poison slot, overrun and drain status to fdm_cpl
    output logic       [Cfg.NumCh-1:0]                             poison_valid_o,
    output logic       [Cfg.NumCh-1:0][               IdxBits-1:0] poison_idx_o,
    output fdm_cause_e [Cfg.NumCh-1:0]                             poison_cause_o,
    output logic       [Cfg.NumCh-1:0]                             overrun_o,
    output logic       [Cfg.NumCh-1:0]                             rd_busy_o,
    output logic                                                   unexp_r_o
);

  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned AddrBits = Cfg.AddrBits;
  localparam int unsigned IdBits = Cfg.IdBits;
  localparam int unsigned Prefetch = Cfg.Prefetch;
  localparam int unsigned BeatBytes = Cfg.DataBits / 8;
  localparam int unsigned OffBits = $clog2(BeatBytes);
  localparam int unsigned ChBits = (NumCh > 1) ? $clog2(NumCh) : 1;
  localparam int unsigned DescBytes = 16;
  localparam int unsigned DescOffBits = 4;  // log2(DescBytes)
  localparam int unsigned BeatsPerDesc = DescBytes / BeatBytes;
  localparam int unsigned SlotBits = MaxRingLog2;
  localparam int unsigned BaseHiBits = AddrBits - DescOffBits;  // ring base above 16-byte
  localparam int unsigned SlotCntBits = $clog2(Prefetch + 1);
  localparam int unsigned DescAddrBits = 64;

  // One prefetch slot, in ring order. Poison slots carry only idx and cause.
  typedef struct packed {
    logic                poison;
    fdm_cause_e          cause;
    logic [IdxBits-1:0]  idx;
    logic [AddrBits-1:0] rec_addr;
    logic [AddrBits-1:0] addr;
    logic [LenBits-1:0]  len;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Per-channel ring state
  // ---------------------------------------------------------------------------
  logic [BaseHiBits-1:0] base_q[NumCh];  // ring base latched at start
  logic [IdxBits-1:0] size_q[NumCh];  // 2^RING_LOG2
  logic [SlotBits-1:0] mask_q[NumCh];  // 2^RING_LOG2 - 1
  logic [IdxBits-1:0] fetch_q[NumCh];  // next index to fetch
  logic [IdxBits-1:0] fill_idx_q[NumCh];  // index of the oldest read still due
  logic [SlotCntBits-1:0] pending_q[NumCh];  // slots decided, not yet entered
  logic [SlotCntBits-1:0] out_q[NumCh];  // ARs issued, read not yet retired
  logic [SlotCntBits-1:0] slot_cnt[NumCh];  // slots entered, not yet popped
  logic stop_q[NumCh];  // a poison slot entered: fetch no more
  logic elig_q[NumCh];  // may fetch (from last cycle's state)
  logic [NumCh-1:0] overrun_q;

  logic [NumCh-1:0] dec_grant;  // AR decided for the channel this cycle
  logic [NumCh-1:0] ar_fire_ch;  // AR handshake for the channel
  logic [NumCh-1:0] a_hit;  // R beat for a read outstanding on the channel
  logic [NumCh-1:0] c_push;  // slot entered for the channel
  logic a_final;  // the beat in stage A retires its read

  // ---------------------------------------------------------------------------
  // AR path: decide (round-robin) -> s1 (address add) -> AR register
  // ---------------------------------------------------------------------------
  logic s1_valid_q;
  logic [ChBits-1:0] s1_ch_q;
  logic [BaseHiBits-1:0] s1_base_q;
  logic [SlotBits-1:0] s1_slot_q;
  ar_chan_t ar_q;
  logic ar_valid_q;
  logic [NumCh-1:0] rr_mask_q;  // channels after the last grant

  logic [NumCh-1:0] dec_req;
  logic [NumCh-1:0] dec_req_hi;
  logic dec_space;
  logic dec_any;
  logic [ChBits-1:0] dec_ch;
  logic [BaseHiBits-1:0] dec_base;
  logic [SlotBits-1:0] dec_slot;
  logic ar_fire;
  logic s1_move;
  ar_chan_t ar_d;

  // Decide from flops only, so ARREADY never reaches the arbiter: a new AR is decided
  // while s1 and the AR register are not both full.
  assign dec_space = !(s1_valid_q && ar_valid_q);

  for (genvar c = 0; c < NumCh; c++) begin : gen_req
    assign dec_req[c] = elig_q[c] && dec_space && (ch_state_i[c] == StRunning) &&
                        !ch_flush_i[c] && !stop_q[c] && !overrun_q[c];
  end

  assign dec_req_hi = dec_req & rr_mask_q;
  assign dec_grant  = (dec_req_hi != '0) ? (dec_req_hi & (~dec_req_hi + 1'b1))
                                         : (dec_req & (~dec_req + 1'b1));
  assign dec_any = (dec_req != '0);

  always_comb begin
    dec_ch   = '0;
    dec_base = '0;
    dec_slot = '0;
    for (int c = 0; c < NumCh; c++) begin
      if (dec_grant[c]) begin
        dec_ch   = ChBits'(c);
        dec_base = base_q[c];
        dec_slot = fetch_q[c][SlotBits-1:0] & mask_q[c];
      end
    end
  end

  assign ar_fire = ar_valid_q && ar_ready_i;
  assign s1_move = s1_valid_q && (!ar_valid_q || ar_ready_i);

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      rr_mask_q  <= '0;
      s1_valid_q <= 1'b0;
      s1_ch_q    <= '0;
      s1_base_q  <= '0;
      s1_slot_q  <= '0;
    end else begin
      if (dec_any) begin
        rr_mask_q <= ~(dec_grant | (dec_grant - 1'b1));  // channels above the grant
        s1_ch_q   <= dec_ch;
        s1_base_q <= dec_base;
        s1_slot_q <= dec_slot;
      end
      s1_valid_q <= dec_any || (s1_valid_q && !s1_move);
    end
  end

  // 16-byte descriptor at base + 16 x slot; the base add is this stage's only logic.
  always_comb begin
    ar_d       = '0;
    ar_d.id    = IdBits'(s1_ch_q);
    ar_d.addr  = {s1_base_q + BaseHiBits'(s1_slot_q), DescOffBits'(0)};
    ar_d.len   = 8'(BeatsPerDesc - 1);
    ar_d.size  = 3'(OffBits);
    ar_d.burst = AxiBurstIncr;
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      ar_q       <= '0;
      ar_valid_q <= 1'b0;
    end else if (s1_move) begin
      ar_q       <= ar_d;
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_o       = ar_q;
  assign ar_valid_o = ar_valid_q;

  for (genvar c = 0; c < NumCh; c++) begin : gen_ar_fire
    assign ar_fire_ch[c] = ar_fire && (ar_q.id == IdBits'(c));
  end

  // ---------------------------------------------------------------------------
  // R path: R register -> A (beat count, decode) -> B (adds) -> C (checks, slot write)
  // ---------------------------------------------------------------------------
  r_chan_t r_q;
  logic    r_valid_q;
  logic    r_ready_q;
  logic    unexp_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      r_valid_q <= 1'b0;
      r_ready_q <= 1'b0;
      unexp_q   <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_q;
      r_ready_q <= 1'b1;  // R space is reserved before the AR is decided
      unexp_q   <= r_valid_q && (a_hit == '0);
    end
  end

  always_ff @(posedge aclk_i) begin
    if (r_valid_i) r_q <= r_i;
  end

  assign r_ready_o = r_ready_q;
  assign unexp_r_o = unexp_q;

  for (genvar c = 0; c < NumCh; c++) begin : gen_hit
    assign a_hit[c] = r_valid_q && (r_q.id == IdBits'(c)) && (out_q[c] != '0);
  end

  // Stage A: the hit channel's ring fields and the descriptor words.
  logic       [      ChBits-1:0] a_ch;
  logic       [     IdxBits-1:0] a_idx;
  logic       [    SlotBits-1:0] a_slot;
  logic       [  BaseHiBits-1:0] a_base;
  logic                          a_exp_last;  // this beat is the read's last by count
  fdm_cause_e                    a_hold_cause;
  fdm_cause_e                    a_beat_cause;
  fdm_cause_e                    a_cause;
  logic       [DescAddrBits-1:0] a_daddr;
  logic       [     LenBits-1:0] a_len;
  logic       [            31:0] a_flags;

  always_comb begin
    a_ch   = '0;
    a_idx  = '0;
    a_slot = '0;
    a_base = '0;
    for (int c = 0; c < NumCh; c++) begin
      if (a_hit[c]) begin
        a_ch   = ChBits'(c);
        a_idx  = fill_idx_q[c];
        a_slot = fill_idx_q[c][SlotBits-1:0] & mask_q[c];
        a_base = base_q[c];
      end
    end
  end

  if (BeatsPerDesc == 1) begin : gen_one_beat
    // Whole descriptor in one beat: bytes 0-7 address, 8-11 length, 12-15 flags.
    assign a_exp_last   = 1'b1;
    assign a_hold_cause = CauseNone;
    assign a_daddr      = r_q.data[63:0];
    assign a_len        = r_q.data[95:64];
    assign a_flags      = r_q.data[127:96];
  end else begin : gen_two_beat
    // Beat 0 = address, beat 1 = {flags, length}; R interleaves, so state per channel.
    logic                          beat_q      [NumCh];
    logic       [DescAddrBits-1:0] hold_addr_q [NumCh];
    fdm_cause_e                    hold_cause_q[NumCh];
    logic       [DescAddrBits-1:0] sel_addr;

    always_comb begin
      a_exp_last   = 1'b0;
      a_hold_cause = CauseNone;
      sel_addr     = '0;
      for (int c = 0; c < NumCh; c++) begin
        if (a_hit[c]) begin
          a_exp_last   = beat_q[c];
          a_hold_cause = hold_cause_q[c];
          sel_addr     = hold_addr_q[c];
        end
      end
    end

    for (genvar c = 0; c < NumCh; c++) begin : gen_beat
      always_ff @(posedge aclk_i or negedge a_rst_ni) begin
        if (!a_rst_ni) begin
          beat_q[c]       <= 1'b0;
          hold_cause_q[c] <= CauseNone;
        end else if (ch_flush_i[c]) begin
          beat_q[c]       <= 1'b0;
          hold_cause_q[c] <= CauseNone;
        end else if (a_hit[c]) begin
          beat_q[c]       <= !a_final;
          hold_cause_q[c] <= a_final ? CauseNone : a_cause;
        end
      end

      always_ff @(posedge aclk_i) begin
        if (a_hit[c] && !beat_q[c]) hold_addr_q[c] <= r_q.data[63:0];
      end
    end

    assign a_daddr = sel_addr;
    assign a_len   = r_q.data[31:0];
    assign a_flags = r_q.data[63:32];
  end

  // R error: the first bad beat of a read wins; within a beat, RRESP before RLAST.
  always_comb begin
    if (r_q.resp == AxiRespDecerr) a_beat_cause = CauseRdDecerr;
    else if (r_q.resp == AxiRespSlverr) a_beat_cause = CauseRdSlverr;
    else if (r_q.last != a_exp_last) a_beat_cause = CauseRdLast;
    else a_beat_cause = CauseNone;
  end

  assign a_cause = (a_hold_cause != CauseNone) ? a_hold_cause : a_beat_cause;
  // Reads retire by beat count, whatever RLAST says (R13): every beat on an ID with a
  // read outstanding belongs to that read, so an early RLAST is an error, not an end.
  assign a_final = a_exp_last;

  // Stage B: the two wide adds, each in its own stage.
  logic                          b_valid_q;
  logic       [      ChBits-1:0] b_ch_q;
  logic       [     IdxBits-1:0] b_idx_q;
  logic       [    SlotBits-1:0] b_slot_q;
  logic       [  BaseHiBits-1:0] b_base_q;
  logic       [DescAddrBits-1:0] b_daddr_q;
  logic       [     LenBits-1:0] b_len_q;
  logic                          b_own_q;
  fdm_cause_e                    b_rd_cause_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= (a_hit != '0) && a_final;
    end
  end

  always_ff @(posedge aclk_i) begin
    if ((a_hit != '0) && a_final) begin
      b_ch_q       <= a_ch;
      b_idx_q      <= a_idx;
      b_slot_q     <= a_slot;
      b_base_q     <= a_base;
      b_daddr_q    <= a_daddr;
      b_len_q      <= a_len;
      b_own_q      <= a_flags[DescOwnBit];
      b_rd_cause_q <= a_cause;
    end
  end

  // Stage C: compare and cause select, then the slot write and token.
  logic                      c_valid_q;
  logic       [  ChBits-1:0] c_ch_q;
  logic       [ IdxBits-1:0] c_idx_q;
  logic       [AddrBits-1:0] c_rec_addr_q;
  logic       [AddrBits-1:0] c_addr_q;
  logic       [ LenBits-1:0] c_len_q;
  logic       [  AddrBits:0] c_end_q;  // address + length, one carry bit
  logic                      c_high_q;  // address bits at or above AddrBits set
  logic                      c_unowned_q;
  logic                      c_zero_q;
  logic                      c_align_q;
  fdm_cause_e                c_rd_cause_q;
  fdm_cause_e                c_cause;
  logic                      c_poison;
  slot_t                     c_slot;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge aclk_i) begin
    if (b_valid_q) begin
      c_ch_q       <= b_ch_q;
      c_idx_q      <= b_idx_q;
      c_rec_addr_q <= {b_base_q + BaseHiBits'(b_slot_q), DescOffBits'(0)};
      c_addr_q     <= b_daddr_q[AddrBits-1:0];
      c_len_q      <= b_len_q;
      c_end_q      <= {1'b0, b_daddr_q[AddrBits-1:0]} + (AddrBits + 1)'(b_len_q);
      c_high_q     <= (b_daddr_q[DescAddrBits-1:AddrBits] != '0);
      c_unowned_q  <= !b_own_q;
      c_zero_q     <= (b_len_q == '0);
      c_align_q    <= (b_daddr_q[1:0] != 2'b00) || (b_len_q[1:0] != 2'b00);
      c_rd_cause_q <= b_rd_cause_q;
    end
  end

  // One cause per entry: R error, then OWN clear, zero length, alignment, range.
  // The end may equal 2^AddrBits (buffer up to the last byte) but not pass it.
  always_comb begin
    if (c_rd_cause_q != CauseNone) c_cause = c_rd_cause_q;
    else if (c_unowned_q) c_cause = CauseDescUnowned;
    else if (c_zero_q) c_cause = CauseDescZeroLen;
    else if (c_align_q) c_cause = CauseDescAlign;
    else if (c_high_q || (c_end_q[AddrBits] && (c_end_q[AddrBits-1:0] != '0))) begin
      c_cause = CauseDescRange;
    end else c_cause = CauseNone;
  end

  // Entries behind a poison slot were fetched before it was seen; they enter as poison
  // too, so no token is sent for a slot that will never be used.
  always_comb begin
    c_poison        = (c_cause != CauseNone) || stop_q[c_ch_q];
    c_slot.poison   = c_poison;
    c_slot.cause    = c_cause;
    c_slot.idx      = c_idx_q;
    c_slot.rec_addr = c_rec_addr_q;
    c_slot.addr     = c_addr_q;
    c_slot.len      = c_len_q;
  end

  for (genvar c = 0; c < NumCh; c++) begin : gen_push
    assign c_push[c] = c_valid_q && (c_ch_q == ChBits'(c));
  end

  // Tokens: one push per cycle at most, so length and offset are shared.
  logic [  NumCh-1:0] tok_push_q;
  logic [LenBits-1:0] tok_len_q;
  logic [OffBits-1:0] tok_off_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      tok_push_q <= '0;
      tok_len_q  <= '0;
      tok_off_q  <= '0;
    end else begin
      tok_push_q <= c_push & ~ch_flush_i & {NumCh{!c_poison}};
      if (c_valid_q && !c_poison) begin
        tok_len_q <= c_len_q;
        tok_off_q <= c_addr_q[OffBits-1:0];
      end
    end
  end

  assign tok_push_o = tok_push_q;
  for (genvar c = 0; c < NumCh; c++) begin : gen_tok
    assign tok_len_o[c] = tok_len_q;
    assign tok_off_o[c] = tok_off_q;
  end

  // Ring index of the next token to send, and whether software has posted past it. The
  // ingress counts a drop for want of a token as DROP_BEHIND while this is set. After a
  // poison slot no token follows, whatever TAIL says, so the block is not behind.
  logic [NumCh-1:0][IdxBits-1:0] tok_idx_q;
  logic [NumCh-1:0]              posted_q;

  for (genvar c = 0; c < NumCh; c++) begin : gen_posted
    always_ff @(posedge aclk_i or negedge a_rst_ni) begin
      if (!a_rst_ni) begin
        tok_idx_q[c] <= '0;
        posted_q[c]  <= 1'b0;
      end else if (ch_flush_i[c]) begin
        tok_idx_q[c] <= '0;
        posted_q[c]  <= 1'b0;
      end else begin
        tok_idx_q[c] <= tok_idx_q[c] + IdxBits'(tok_push_q[c]);
        posted_q[c]  <= (tail_i[c] != tok_idx_q[c]) && !stop_q[c];
      end
    end
  end

  assign posted_o = posted_q;

  // ---------------------------------------------------------------------------
  // Per-channel counters, ring latch, eligibility and slots
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NumCh; c++) begin : gen_ch
    logic  [  IdxBits-1:0] fetch_dist;  // fetch - HEAD
    logic  [  IdxBits-1:0] tail_dist;  // TAIL - HEAD
    logic  [SlotCntBits:0] slots_used;
    logic                  run_or_pause;
    logic                  elig_d;
    logic                  retire;
    slot_t                 head_slot;
    logic                  slot_empty;
    logic                  slot_full;

    assign fetch_dist = fetch_q[c] - head_i[c];
    assign tail_dist = tail_i[c] - head_i[c];
    assign slots_used = (SlotCntBits + 1)'(pending_q[c]) + (SlotCntBits + 1)'(slot_cnt[c]);
    assign run_or_pause = (ch_state_i[c] == StRunning) || (ch_state_i[c] == StPaused);
    assign retire = a_hit[c] && a_final;

    // Registered for timing; a granted channel sits out the next cycle so the stale
    // value never sees a fetch index or slot count from before its own grant.
    assign elig_d = (ch_state_i[c] == StRunning) && !ch_start_i[c] && !ch_flush_i[c] &&
                    !stop_q[c] && !dec_grant[c] && (fetch_dist < tail_dist) &&
                    (fetch_dist < size_q[c]) && (slots_used < (SlotCntBits + 1)'(Prefetch));

    always_ff @(posedge aclk_i or negedge a_rst_ni) begin
      if (!a_rst_ni) begin
        base_q[c]     <= '0;
        size_q[c]     <= IdxBits'(1) << DefRingLog2;
        mask_q[c]     <= SlotBits'((1 << DefRingLog2) - 1);
        fetch_q[c]    <= '0;
        fill_idx_q[c] <= '0;
        pending_q[c]  <= '0;
        out_q[c]      <= '0;
        stop_q[c]     <= 1'b0;
        elig_q[c]     <= 1'b0;
        overrun_q[c]  <= 1'b0;
      end else if (ch_flush_i[c]) begin
        base_q[c]     <= '0;
        size_q[c]     <= IdxBits'(1) << DefRingLog2;
        mask_q[c]     <= SlotBits'((1 << DefRingLog2) - 1);
        fetch_q[c]    <= '0;
        fill_idx_q[c] <= '0;
        pending_q[c]  <= '0;
        out_q[c]      <= '0;
        stop_q[c]     <= 1'b0;
        elig_q[c]     <= 1'b0;
        overrun_q[c]  <= 1'b0;
      end else begin
        if (ch_start_i[c]) begin
          base_q[c] <= ring_base_i[c][AddrBits-1:DescOffBits];
          // RING_LOG2 arrives saturated to 1..15; 0 is still read as 1.
          if (ring_log2_i[c] == '0) begin
            size_q[c] <= IdxBits'(2);
            mask_q[c] <= SlotBits'(1);
          end else begin
            size_q[c] <= IdxBits'(1) << ring_log2_i[c];
            mask_q[c] <= SlotBits'((IdxBits'(1) << ring_log2_i[c]) - 1'b1);
          end
        end
        if (dec_grant[c]) fetch_q[c] <= fetch_q[c] + 1'b1;
        if (retire) fill_idx_q[c] <= fill_idx_q[c] + 1'b1;
        pending_q[c] <= pending_q[c] + SlotCntBits'(dec_grant[c]) - SlotCntBits'(c_push[c]);
        out_q[c]     <= out_q[c] + SlotCntBits'(ar_fire_ch[c]) - SlotCntBits'(retire);
        if (c_push[c] && c_poison) stop_q[c] <= 1'b1;
        elig_q[c] <= elig_d;
        // The ring size is latched with ch_start, so the cycle of the start is skipped.
        overrun_q[c] <= run_or_pause && !ch_start_i[c] && (tail_dist > size_q[c]);
      end
    end

    fdm_fifo #(
        .Width($bits(slot_t)),
        .Depth(Prefetch)
    ) u_slots (
        .clk_i  (aclk_i),
        .rst_ni (a_rst_ni),
        .clr_i  (ch_flush_i[c]),
        .push_i (c_push[c]),
        .data_i (c_slot),
        .pop_i  (hd_pop_i[c]),
        .data_o (head_slot),
        .empty_o(slot_empty),
        .full_o (slot_full),
        .count_o(slot_cnt[c])
    );

    assign hd_valid_o[c]     = !slot_empty && !head_slot.poison;
    assign hd_addr_o[c]      = head_slot.addr;
    assign hd_len_o[c]       = head_slot.len;
    assign hd_rec_addr_o[c]  = head_slot.rec_addr;
    assign poison_valid_o[c] = !slot_empty && head_slot.poison;
    assign poison_idx_o[c]   = head_slot.idx;
    assign poison_cause_o[c] = head_slot.cause;
    assign overrun_o[c]      = overrun_q[c];
    assign rd_busy_o[c]      = (pending_q[c] != '0);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Assertions sample the reset synchronously in disable iff; no hardware.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (BeatsPerDesc == 1 || BeatsPerDesc == 2)
    else $fatal(1, "fdm_desc: DataBits must be 64 or 128");
    assert (IdBits >= ChBits)
    else $fatal(1, "fdm_desc: IdBits too small for ID = channel");
    assert ($bits(ar_o.addr) == AddrBits)
    else $fatal(1, "fdm_desc: ar_chan_t address width differs from Cfg.AddrBits");
  end

  a_ar_stable :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    ar_valid_q && !ar_ready_i |=> ar_valid_q && $stable(
      ar_q
  ));
  a_one_grant :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) $onehot0(dec_grant));
  a_rready_high :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) ##1 r_ready_q);

  for (genvar c = 0; c < NumCh; c++) begin : gen_sva
    // Slots fetched or in use never exceed the prefetch depth.
    a_slots_max :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      gen_ch[c].slots_used <= (SlotCntBits + 1)'(Prefetch));
    // No read or slot count goes below zero.
    a_out_no_underflow :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) gen_ch[c].retire |-> out_q[c] != '0);
    a_pending_no_underflow :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) c_push[c] |-> pending_q[c] != '0);
    a_out_le_pending :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) out_q[c] <= pending_q[c]);
    // The fetch index never passes HEAD + ring size (R7).
    a_fetch_window :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      gen_ch[c].run_or_pause && !ch_start_i[c] |-> gen_ch[c].fetch_dist <= size_q[c]);
    a_no_fetch_stopped :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      dec_grant[c] |-> ch_state_i[c] == StRunning && !stop_q[c] && !overrun_q[c]);
    // Tokens never run ahead of the entries fetched for them.
    a_tok_idx_behind_fetch :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      IdxBits'(fetch_q[c] - tok_idx_q[c]) <= IdxBits'(Prefetch));
    // One token per valid slot entered, none for poison.
    a_tok_per_valid_slot :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) ##1 tok_push_q[c] == $past(
        c_push[c] && !c_poison && !ch_flush_i[c]
    ));
    // A slot is reserved at the AR decision, so the slot FIFO has room at entry.
    a_slot_room :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      c_push[c] && !ch_flush_i[c] |-> !gen_ch[c].slot_full);
    a_hd_pop_valid :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) hd_pop_i[c] |-> hd_valid_o[c]);
    a_poison_cause :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      poison_valid_o[c] |-> poison_cause_o[c] != CauseNone);
    // The flush comes only after every read of the channel has retired.
    a_flush_idle :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
      ch_flush_i[c] |-> pending_q[c] == '0 && out_q[c] == '0);
    // TAIL past a full window is an overrun; fetch must stop at the window (R7).
    c_fetch_window_full :
    cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
      gen_ch[c].run_or_pause && (gen_ch[c].fetch_dist == size_q[c]) &&
        (gen_ch[c].tail_dist > gen_ch[c].fetch_dist));
  end

  c_poison_enter :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) c_valid_q && (c_cause != CauseNone));
  c_behind_poison :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    c_valid_q && (c_cause == CauseNone) && stop_q[c_ch_q]);

  if (BeatsPerDesc == 2) begin : gen_two_beat_cov
    c_early_rlast :
    cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
      (a_hit != '0) && !a_exp_last && r_q.last);
    for (genvar c = 0; c < NumCh; c++) begin : gen_ch_cov
      // A beat of another ID lands between beats 0 and 1 of channel c's read.
      c_r_interleaved :
      cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
        (a_hit != '0) && !a_hit[c] && gen_two_beat.beat_q[c]);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
