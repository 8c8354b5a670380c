// Fafnir-DMA shared definitions: configuration, AXI types, channel types and encodings.
`include "fdm_axi_typedef.svh"

package fdm_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int unsigned NumCh;        // channels (stream ports)
    int unsigned DataBits;     // AXI data width = packet FIFO row width
    int unsigned AddrBits;     // AXI address width
    int unsigned FifoBytes;    // packet FIFO per channel
    int unsigned WrSlots;      // writes in flight, data and completion together
    int unsigned Prefetch;     // descriptor slots per channel
    int unsigned IdBits;       // AXI ID width (ID = channel)
    // Data is granted only while fewer W beats than this are granted and not yet sent,
    // so few AWs queue ahead of a record's; at least 8 keeps W streaming.
    int unsigned WAheadBeats;
  } fdm_cfg_t;

  localparam fdm_cfg_t CfgMain = '{
      NumCh: 8,
      DataBits: 128,
      AddrBits: 40,
      FifoBytes: 4096,
      WrSlots: 16,
      Prefetch: 4,
      IdBits: 3,
      WAheadBeats: 16
  };

  localparam fdm_cfg_t CfgMin = '{
      NumCh: 2,
      DataBits: 64,
      AddrBits: 32,
      FifoBytes: 1024,
      WrSlots: 4,
      Prefetch: 4,
      IdBits: 1,
      WAheadBeats: 16
  };

  // Units derive their sizes from Cfg as localparams:
  //   BeatBytes = DataBits / 8, OffBits = $clog2(BeatBytes), Rows = FifoBytes / BeatBytes,
  //   RowBits = $clog2(Rows), ChBits = NumCh > 1 ? $clog2(NumCh) : 1.

  // Register clamp limits (also reported in CAPS1).
  // MAX_BURST: [one beat, min(4 KiB, 256 beats, FIFO / 2)] bytes.
  function automatic int unsigned max_burst_limit(int unsigned data_bits, int unsigned fifo_bytes);
    int unsigned lim;
    lim = 4096;
    if (256 * (data_bits / 8) < lim) lim = 256 * (data_bits / 8);
    if (fifo_bytes / 2 < lim) lim = fifo_bytes / 2;
    return lim;
  endfunction

  // RUNT_MIN: [1, FIFO bytes - 2 rows].
  function automatic int unsigned runt_min_limit(int unsigned data_bits, int unsigned fifo_bytes);
    return fifo_bytes - 2 * (data_bits / 8);
  endfunction

  // Gray code of crossing pointers, up to GrayBits wide; narrower pointers are
  // zero-extended, which leaves their low bits' code unchanged.
  localparam int unsigned GrayBits = 16;

  function automatic logic [GrayBits-1:0] gray_from_bin(logic [GrayBits-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [GrayBits-1:0] bin_from_gray(logic [GrayBits-1:0] gray);
    logic [GrayBits-1:0] bin;
    bin[GrayBits-1] = gray[GrayBits-1];
    for (int i = GrayBits - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI types of both shipped configurations
  // ---------------------------------------------------------------------------
  // Widths come from the configurations; fdm_top checks them against its Cfg.
  `FDM_AXI_TYPEDEF(main, CfgMain.IdBits, CfgMain.AddrBits, CfgMain.DataBits)
  `FDM_AXI_TYPEDEF(min, CfgMin.IdBits, CfgMin.AddrBits, CfgMin.DataBits)

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // ---------------------------------------------------------------------------
  // Fixed field widths
  // ---------------------------------------------------------------------------
  localparam int unsigned TsBits = 64;  // time stamp
  localparam int unsigned LenBits = 32;  // descriptor length, packet bytes
  localparam int unsigned IdxBits = 16;  // ring indices run modulo 2^16
  localparam int unsigned BaseBits = 64;  // RING_BASE_HI:LO as software sees it
  localparam int unsigned CntBits = 32;  // wrapping event counters
  localparam int unsigned GapBits = 16;  // IDLE_GAP, stream cycles
  localparam int unsigned RuntBits = 16;  // RUNT_MIN, bytes
  localparam int unsigned BeatsBits = 9;  // burst length in beats, 1..256
  localparam int unsigned WeightBits = 4;  // WRR weight, 1..15
  localparam int unsigned Log2Bits = 4;  // RING_LOG2, 1..15
  localparam int unsigned RecBits = 128;  // completion record
  localparam int unsigned MaxRingLog2 = 15;

  // Ingress error flags; they travel with the packet to its completion record.
  typedef struct packed {
    logic no_tlast;  // closed after IDLE_GAP cycles without TLAST
    logic trunc;     // longer than the posted buffer; tail discarded
    logic keep;      // empty or non-contiguous TKEEP
    logic proto;     // TVALID withdrawn or payload changed before the handshake
  } fdm_flags_t;

  localparam int unsigned FlagBits = $bits(fdm_flags_t);

  // Channel state in the core.
  typedef enum logic [2:0] {
    StDisabled = 3'd0,
    StRunning  = 3'd1,
    StPaused   = 3'd2,
    StHalted   = 3'd3,
    StDraining = 3'd4
  } fdm_state_e;

  // Halt cause; the first one sticks.
  typedef enum logic [3:0] {
    CauseNone        = 4'd0,
    CauseDataSlverr  = 4'd1,
    CauseDataDecerr  = 4'd2,
    CauseRecSlverr   = 4'd3,
    CauseRecDecerr   = 4'd4,
    CauseRdSlverr    = 4'd5,   // descriptor read returned SLVERR
    CauseRdDecerr    = 4'd6,   // descriptor read returned DECERR
    CauseRdLast      = 4'd7,   // descriptor read with RLAST on the wrong beat
    CauseDescUnowned = 4'd8,
    CauseDescZeroLen = 4'd9,
    CauseDescAlign   = 4'd10,  // address or length not 4-byte aligned
    CauseDescRange   = 4'd11,  // buffer passes the top of the address space
    CauseRingOverrun = 4'd12   // TAIL - HEAD > ring size
  } fdm_cause_e;

  // ---------------------------------------------------------------------------
  // Crossing bundles (each crosses whole through fdm_hs_sync)
  // ---------------------------------------------------------------------------
  // Channel control, control domain -> core. Values are already saturated.
  typedef struct packed {
    logic                  valid;      // 1 in snapshots sent; 0 in the core until one it trusts
    logic                  enable;
    logic                  stall;      // 1: stall policy, 0: drop policy
    logic                  sr_req;     // soft-reset request toggle
    logic [WeightBits-1:0] weight;
    logic [BaseBits-1:0]   ring_base;  // only the low AddrBits are used
    logic [Log2Bits-1:0]   ring_log2;
    logic [IdxBits-1:0]    tail;
    logic [RuntBits-1:0]   runt_min;
    logic [GapBits-1:0]    idle_gap;   // 0: missing-TLAST check off
    logic [BeatsBits-1:0]  max_beats;  // MAX_BURST in beats
  } fdm_ch_ctl_t;

  // Soft-reset ends as a gray count: a drain lasts at least 9 aclk cycles (18 ns) and
  // status captures are at most 3 wb_clk + 3 aclk cycles (about 38 ns) apart, so at most
  // 3 drains end between two captures and the count never returns to the value last seen.
  localparam int unsigned RstDoneBits = 2;

  // Channel status, core -> control domain.
  typedef struct packed {
    fdm_state_e             state;
    fdm_cause_e             cause;
    logic [IdxBits-1:0]     err_index;
    logic [IdxBits-1:0]     head;
    logic                   sr_echo;    // equals sr_req once that soft reset is done
    logic [RstDoneBits-1:0] rst_done;   // steps at the end of every soft reset, any source
    logic                   halt_evt;   // toggles on every entry to HALTED
  } fdm_ch_sts_t;

  // Block-wide status, core -> control domain (sticky until the block reset).
  typedef struct packed {
    logic unexp_r;  // R beat on an ID with no read outstanding
    logic unexp_b;  // B on an ID with no write outstanding
  } fdm_glb_sts_t;

  // Per-channel event counters, stream domain -> control domain.
  typedef struct packed {
    logic [CntBits-1:0] proto;
    logic [CntBits-1:0] keep;
    logic [CntBits-1:0] trunc;
    logic [CntBits-1:0] no_tlast;
    logic [CntBits-1:0] drop_nodesc;
    logic [CntBits-1:0] drop_runt;
    logic [CntBits-1:0] drop_behind;  // no token while descriptors were posted
  } fdm_cnt_t;

  // Completion record as it is written: bytes 0-7 time stamp, 8-11 bytes written,
  // 12-15 status word (bit 31 OWN = 0, bit 30 DONE = 1, bits 3:0 ingress flags).
  localparam int unsigned DescOwnBit = 31;
  localparam int unsigned RecDoneBit = 30;

  // Wishbone byte address width; the register map itself is in fdm_regs_pkg, generated
  // from regs/fdm.rdl.
  localparam int unsigned WbAddrBits = 12;

endpackage
