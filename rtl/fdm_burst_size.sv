// Burst engine, one channel: buffer cursor, rows granted, next-burst sizing and the
// HALTED discard. The request is two registered stages behind the state it sizes.
module fdm_burst_size
  import fdm_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    localparam int unsigned BeatBytes = Cfg.DataBits / 8,
    localparam int unsigned OffBits = $clog2(BeatBytes),
    localparam int unsigned RowBits = $clog2(Cfg.FifoBytes / BeatBytes),
    localparam int unsigned PtrBits = RowBits + 1,
    localparam int unsigned BeatAddrBits = Cfg.AddrBits - OffBits
) (
    input  logic                          aclk_i,
    input  logic                          a_rst_ni,
    // Channel control
    input  fdm_state_e                    state_i,
    input  logic                          active_i,      // RUNNING or PAUSED, registered
    input  logic                          flush_i,
    input  logic       [   BeatsBits-1:0] max_beats_i,
    // Head descriptor
    input  logic                          hd_valid_i,
    input  logic       [Cfg.AddrBits-1:0] hd_addr_i,
    input  logic       [     LenBits-1:0] hd_len_i,
    output logic                          hd_pop_o,
    // Packet FIFO core side
    input  logic       [     PtrBits-1:0] pub_ptr_i,
    input  logic                          st_valid_i,
    input  logic       [     PtrBits-1:0] st_end_i,
    input  logic       [     LenBits-1:0] st_bytes_i,
    output logic                          st_pop_o,
    input  logic                          w_read_i,      // W pipeline read one of our rows
    output logic                          free_en_o,
    // Arbiter: request and the burst it would get
    output logic                          req_o,
    input  logic                          grant_i,
    output logic       [BeatAddrBits-1:0] beat_addr_o,
    output logic       [   BeatsBits-1:0] beats_o,
    output logic       [     RowBits-1:0] row_o,
    output logic       [   BeatBytes-1:0] strb_first_o,
    output logic       [   BeatBytes-1:0] strb_last_o,
    output logic                          last_o         // last burst of the packet
);

  localparam int unsigned PageBits = 12 - OffBits;  // beat index inside a 4 KiB page
  localparam int unsigned PageBeats = 1 << PageBits;
  localparam int unsigned Rows = 1 << RowBits;
  localparam int unsigned AxiMaxBeats = 256;  // AWLEN is 8 bits
  localparam int unsigned PageOrRows = (PageBeats > Rows) ? PageBeats : Rows;
  localparam int unsigned LimitMax = (PageOrRows > AxiMaxBeats) ? PageOrRows : AxiMaxBeats;
  localparam int unsigned LimitBits = $clog2(LimitMax + 1);
  localparam int unsigned BufRowBits = LenBits + 1 - OffBits;
  localparam int unsigned PageNumBits = BeatAddrBits - PageBits;  // 4 KiB page number
  localparam int unsigned BufHiBits = BufRowBits - LimitBits;

  typedef logic [LimitBits-1:0] limit_t;
  localparam limit_t NoLimit = '1;  // "no limit": above every real limit

  // Bytes at and above the start offset.
  function automatic logic [BeatBytes-1:0] strb_from(logic [OffBits-1:0] off);
    return {BeatBytes{1'b1}} << off;
  endfunction

  // Bytes below the end offset; 0 means the whole beat.
  function automatic logic [BeatBytes-1:0] strb_below(logic [OffBits-1:0] end_off);
    return (end_off == '0) ? '1 : ~({BeatBytes{1'b1}} << end_off);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  logic                    buf_loaded_q;  // a buffer is loaded
  logic                    first_q;  // next burst is the packet's first
  logic [BeatAddrBits-1:0] cursor_q;  // beat address of the next burst
  logic [  BufRowBits-1:0] buf_left_q;  // buffer rows not yet granted
  logic [     OffBits-1:0] off_q;  // start offset of the buffer and packet
  logic [   BeatBytes-1:0] buf_strb_q;  // mask of the buffer's last beat
  logic [     PtrBits-1:0] granted_q;  // rows granted
  logic [     PtrBits-1:0] freed_q;  // rows freed
  logic [     PtrBits-1:0] published_q;  // published rows, registered locally
  logic                    hd_pop_q;
  logic                    st_pop_q;
  logic                    discard_free_q;
  logic                    round_pend_q;  // buffer rows still lack the rounding
  logic [             1:0] round_rows_q;  // partial rows at the buffer's ends, 0..2

  logic                    may_grant;
  logic                    halted;
  logic                    st_visible;
  logic                    load;
  logic                    discard_pop;
  logic                    discard_step;
  logic                    change;

  // A flop, so no state decode sits in front of the arbiter.
  assign may_grant = active_i;
  assign halted = (state_i == StHalted);
  // A popped entry is gone from the cycle after the pulse; mask it for the pulse cycle.
  assign st_visible = st_valid_i && !st_pop_q;
  // The descriptor unit shows the next slot from the cycle after the pop at the earliest.
  assign load = may_grant && !buf_loaded_q && hd_valid_i && !hd_pop_q;
  // HALTED: once W has read every granted row, drop published rows and status entries.
  assign discard_pop = halted && st_visible && (granted_q == st_end_i);
  assign discard_step = halted && !discard_pop && (freed_q == granted_q) &&
      (published_q != granted_q);
  // Anything that moves the sized state restarts the sizing pipeline.
  assign change = grant_i || load || round_pend_q || discard_step || flush_i;

  assign free_en_o = w_read_i || discard_free_q;
  assign hd_pop_o = hd_pop_q;
  assign st_pop_o = st_pop_q;

  // Buffer rows ceil((off + len) / B): the whole rows of len at the claim, plus 0..2 for
  // the partial rows at its ends one cycle later, so no wide add follows the slot mux.
  logic [        1:0] round_rows_c;
  logic [OffBits-1:0] buf_end_off;

  assign round_rows_c = 2'(((OffBits + 2)'(hd_addr_i[OffBits-1:0]) +
      (OffBits + 2)'(hd_len_i[OffBits-1:0]) + (OffBits + 2)'(BeatBytes - 1)) >> OffBits);
  assign buf_end_off = hd_addr_i[OffBits-1:0] + hd_len_i[OffBits-1:0];

  // Sizing outputs, registered in stage 2 below.
  logic                    req_q;
  logic [   BeatsBits-1:0] beats_q;
  logic                    last_q;
  logic                    buf_last_q;
  logic [   BeatBytes-1:0] strb_first_q;
  logic [   BeatBytes-1:0] strb_last_q;
  logic [   BeatBytes-1:0] data_strb_q;
  // State after the sized burst, registered beside beats_q so that the grant only selects it.
  // The sizing pipeline restarts on every change, so these are current while req_q is high.
  logic [BeatAddrBits-1:0] cursor_next_q;
  logic [  BufRowBits-1:0] buf_left_next_q;
  logic [     PtrBits-1:0] granted_next_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      buf_loaded_q   <= 1'b0;
      first_q        <= 1'b0;
      granted_q      <= '0;
      freed_q        <= '0;
      published_q    <= '0;
      hd_pop_q       <= 1'b0;
      st_pop_q       <= 1'b0;
      discard_free_q <= 1'b0;
      round_pend_q   <= 1'b0;
    end else if (flush_i) begin
      buf_loaded_q   <= 1'b0;
      first_q        <= 1'b0;
      granted_q      <= '0;
      freed_q        <= '0;
      published_q    <= '0;
      hd_pop_q       <= 1'b0;
      st_pop_q       <= 1'b0;
      discard_free_q <= 1'b0;
      round_pend_q   <= 1'b0;
    end else begin
      published_q    <= pub_ptr_i;
      hd_pop_q       <= 1'b0;
      st_pop_q       <= discard_pop;
      discard_free_q <= discard_step;
      round_pend_q   <= load;
      if (load) begin
        buf_loaded_q <= 1'b1;
        first_q <= 1'b1;
      end
      if (grant_i) begin
        granted_q <= granted_next_q;
        first_q   <= 1'b0;
        if (last_q) begin
          buf_loaded_q    <= 1'b0;
          hd_pop_q <= 1'b1;
          st_pop_q <= 1'b1;
        end
      end else if (discard_step) begin
        granted_q <= granted_q + 1'b1;
      end
      if (free_en_o) freed_q <= freed_q + 1'b1;
    end
  end

  // Cursor and buffer rows: loaded from the slot without an add, then only selected.
  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      cursor_q     <= '0;
      buf_left_q   <= '0;
      off_q        <= '0;
      buf_strb_q   <= '0;
      round_rows_q <= '0;
    end else if (load) begin
      cursor_q     <= hd_addr_i[Cfg.AddrBits-1:OffBits];
      buf_left_q   <= BufRowBits'(hd_len_i[LenBits-1:OffBits]);
      off_q        <= hd_addr_i[OffBits-1:0];
      buf_strb_q   <= strb_below(buf_end_off);
      round_rows_q <= round_rows_c;
    end else if (round_pend_q) begin
      buf_left_q <= buf_left_q + BufRowBits'(round_rows_q);
    end else if (grant_i) begin
      cursor_q   <= cursor_next_q;
      buf_left_q <= buf_left_next_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: the four limits and the usable rows
  // ---------------------------------------------------------------------------
  logic   [PtrBits-1:0] avail;
  logic   [PtrBits-1:0] avail_less1;
  logic   [PtrBits-1:0] pkt_rows;
  limit_t               max_limit;
  limit_t               page_limit;
  limit_t               buf_limit;
  limit_t               pkt_limit;
  limit_t               usable_c;
  logic                 rows_left_c;

  assign avail = published_q - granted_q;
  assign avail_less1 = published_q + ~granted_q;
  assign pkt_rows = st_end_i - granted_q;

  always_comb begin
    if (max_beats_i == '0) max_limit = limit_t'(1);
    else if (max_beats_i > BeatsBits'(AxiMaxBeats)) max_limit = limit_t'(AxiMaxBeats);
    else max_limit = limit_t'(max_beats_i);
    page_limit = limit_t'(PageBeats) - limit_t'(cursor_q[PageBits-1:0]);
    buf_limit  = (buf_left_q > BufRowBits'(NoLimit)) ? NoLimit : limit_t'(buf_left_q);
    pkt_limit  = st_visible ? limit_t'(pkt_rows) : NoLimit;
    // Without the status only rows followed by another published row are full rows
    // of this packet.
    if (st_visible) usable_c = limit_t'(avail);
    else if (avail == '0) usable_c = '0;
    else usable_c = limit_t'(avail_less1);
    rows_left_c = (buf_left_q != '0) && (!st_visible || (pkt_rows != '0));
  end

  logic                   s1_valid_q;
  logic                   s1_visible_q;
  logic                   s1_rows_left_q;
  limit_t                 s1_max_q;
  limit_t                 s1_page_q;
  limit_t                 s1_buf_q;
  limit_t                 s1_pkt_q;
  limit_t                 s1_usable_q;
  logic   [BeatBytes-1:0] s1_pkt_strb_q;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= !change;
  end

  always_ff @(posedge aclk_i) begin
    s1_visible_q   <= st_visible;
    s1_rows_left_q <= rows_left_c;
    s1_max_q       <= max_limit;
    s1_page_q      <= page_limit;
    s1_buf_q       <= buf_limit;
    s1_pkt_q       <= pkt_limit;
    s1_usable_q    <= usable_c;
    s1_pkt_strb_q  <= strb_below(off_q + st_bytes_i[OffBits-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: n = min of the limits; requests when n fits the usable rows
  // ---------------------------------------------------------------------------
  limit_t                    min_page;
  limit_t                    min_rows;
  limit_t                    beats_c;
  logic                      fits;
  logic                      pkt_last_c;
  logic                      buf_last_c;
  logic                      req_c;

  // A burst never crosses 4 KiB, so the cursor add is page-wide, and the burst reaches the
  // page end exactly when the page limit is the min: then the page number, incremented
  // beside the min, is taken. Buffer rows: a narrow subtract whose borrow picks the
  // decremented upper part.
  logic                      page_end_c;
  logic   [    PageBits-1:0] page_sum;
  logic   [ PageNumBits-1:0] page_num_inc;
  logic   [     LimitBits:0] buf_lo_diff;
  logic   [   BufHiBits-1:0] buf_hi_dec;
  logic   [BeatAddrBits-1:0] cursor_next_c;
  logic   [  BufRowBits-1:0] buf_left_next_c;

  always_comb begin
    min_page = (s1_max_q < s1_page_q) ? s1_max_q : s1_page_q;
    min_rows = (s1_buf_q < s1_pkt_q) ? s1_buf_q : s1_pkt_q;
    beats_c = (min_page < min_rows) ? min_page : min_rows;
    // min(...) <= usable, as four compares side by side
    fits = (s1_max_q <= s1_usable_q) || (s1_page_q <= s1_usable_q) || (s1_buf_q <= s1_usable_q) ||
        (s1_pkt_q <= s1_usable_q);
    pkt_last_c = s1_visible_q && (s1_pkt_q <= s1_max_q) && (s1_pkt_q <= s1_page_q) &&
        (s1_pkt_q <= s1_buf_q);
    buf_last_c = (s1_buf_q <= s1_max_q) && (s1_buf_q <= s1_page_q) && (s1_buf_q <= s1_pkt_q);
    req_c = s1_valid_q && !change && buf_loaded_q && s1_rows_left_q && fits;

    page_end_c = (s1_page_q <= s1_max_q) && (s1_page_q <= s1_buf_q) && (s1_page_q <= s1_pkt_q);
    page_sum = cursor_q[PageBits-1:0] + PageBits'(beats_c);
    page_num_inc = cursor_q[BeatAddrBits-1:PageBits] + 1'b1;
    cursor_next_c = page_end_c ? {page_num_inc, PageBits'(0)} :
        {cursor_q[BeatAddrBits-1:PageBits], page_sum};
    buf_lo_diff = {1'b0, buf_left_q[LimitBits-1:0]} - {1'b0, beats_c};
    buf_hi_dec = buf_left_q[BufRowBits-1:LimitBits] - 1'b1;
    buf_left_next_c = {
      buf_lo_diff[LimitBits] ? buf_hi_dec : buf_left_q[BufRowBits-1:LimitBits],
      buf_lo_diff[LimitBits-1:0]
    };
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) req_q <= 1'b0;
    else req_q <= req_c;
  end

  always_ff @(posedge aclk_i) begin
    beats_q         <= BeatsBits'(beats_c);
    cursor_next_q   <= cursor_next_c;
    buf_left_next_q <= buf_left_next_c;
    granted_next_q  <= granted_q + PtrBits'(beats_c);
    last_q          <= pkt_last_c;
    buf_last_q      <= buf_last_c;
    // The packet starts at the buffer's start, so this mask also clamps the buffer start.
    strb_first_q    <= first_q ? strb_from(off_q) : '1;
    data_strb_q     <= pkt_last_c ? s1_pkt_strb_q : '1;
    // Second line of containment: clamp to the buffer's end as well.
    strb_last_q     <= (pkt_last_c ? s1_pkt_strb_q : '1) & (buf_last_c ? buf_strb_q : '1);
  end

  assign req_o        = req_q && may_grant && !flush_i;
  assign beat_addr_o  = cursor_q;
  assign beats_o      = beats_q;
  assign row_o        = granted_q[RowBits-1:0];
  assign strb_first_o = strb_first_q;
  assign strb_last_o  = strb_last_q;
  assign last_o       = last_q;

`ifndef SYNTHESIS
  // Shadow copies of the buffer bounds and the packet's first row, for checks only.
  logic [   PtrBits-1:0] chk_start_q;
  logic [Cfg.AddrBits:0] chk_lo_byte;
  logic [Cfg.AddrBits:0] chk_hi_byte;  // one past the buffer
  logic [   LenBits+1:0] chk_pkt_bytes;
  logic [BufRowBits-1:0] chk_buf_rows_q;  // ceil((off + len) / B)

  assign chk_pkt_bytes = (LenBits + 2)'(off_q) + (LenBits + 2)'(st_bytes_i) +
      (LenBits + 2)'(BeatBytes - 1);

  always_ff @(posedge aclk_i) begin
    if (load) begin
      chk_lo_byte <= {1'b0, hd_addr_i};
      chk_hi_byte <= {1'b0, hd_addr_i} + (Cfg.AddrBits + 1)'(hd_len_i);
      chk_start_q <= granted_q;
      chk_buf_rows_q <= BufRowBits'(({1'b0, hd_len_i} + (LenBits + 1)'(hd_addr_i[OffBits-1:0]) +
          (LenBits + 1)'(BeatBytes - 1)) >> OffBits);
    end
  end

  a_grant_req :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) grant_i |-> req_o);
  a_g_le_pub :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni || flush_i)
    (pub_ptr_i - granted_q) <= PtrBits'(Rows));
  a_fr_le_g :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni || flush_i)
    (granted_q - freed_q) <= PtrBits'(Rows));
  a_free_once :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) !(w_read_i && discard_free_q));
  a_n_nonzero :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i |-> beats_q != '0 && beats_q <= BeatsBits'(AxiMaxBeats));
  // No burst crosses 4 KiB.
  a_no_4k_cross :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i |-> (PageBits + 1)'(cursor_q[PageBits-1:0]) + (PageBits + 1)'(beats_q) <=
        (PageBits + 1)'(PageBeats));
  // Every burst lies inside its buffer, both ends (R10).
  a_in_buffer :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i |-> cursor_q >= BeatAddrBits'(chk_lo_byte >> OffBits) &&
        {1'b0, cursor_q + BeatAddrBits'(beats_q), OffBits'(0)} <=
        chk_hi_byte + (Cfg.AddrBits + 1)'(BeatBytes - 1) &&
        BufRowBits'(beats_q) <= buf_left_q);
  a_strb_in_buffer :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i |-> (data_strb_q & ~(buf_last_q ? buf_strb_q : '1)) == '0);
  // The buffer never runs out before the packet does.
  a_buf_end_pkt_end :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) grant_i && buf_last_q |-> last_q);
  // The status end row matches its byte count: ceil((off + bytes) / B) rows.
  a_pkt_end :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i && last_q |-> st_visible && granted_q + PtrBits'(beats_q) == st_end_i &&
        st_end_i == chk_start_q + PtrBits'(chk_pkt_bytes >> OffBits));
  a_n_fits :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    req_c |-> beats_c <= limit_t'(AxiMaxBeats));
  // The registered sums match the state the grant advances.
  a_next_state :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i |-> cursor_next_q == cursor_q + BeatAddrBits'(beats_q) &&
        buf_left_next_q == buf_left_q - BufRowBits'(beats_q) &&
        granted_next_q == granted_q + PtrBits'(beats_q));
  a_buf_rows :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni || flush_i)
    round_pend_q |=> buf_left_q == chk_buf_rows_q);
  a_hd_pop_valid :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i |-> buf_loaded_q && hd_valid_i);

  // The page limit alone set n: below MAX_BURST, buffer rows and packet rows.
  c_page_split :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) grant_i && $past(
      (s1_page_q < s1_max_q) && (s1_page_q < s1_buf_q) && (s1_page_q < s1_pkt_q)
  ));
  c_one_beat_masks :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i && (beats_q == BeatsBits'(1)) && (strb_first_q != '1) && (strb_last_q != '1));
  // The packet filled its buffer, so the buffer's end bounds the last burst.
  c_buf_end_clamp :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    grant_i && buf_last_q && (st_bytes_i == hd_len_i));
  c_halt_discard :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) discard_step || discard_pop);
`endif

endmodule
