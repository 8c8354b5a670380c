// Fafnir-DMA register map: the one description from which the C header, the RTL constant
// package, the testbench constants, the register chapter and IP-XACT are generated.

// Saturating fields: a written value outside [clamp_min, clamp_max] stores the nearer bound,
// one inside it is rounded down to a multiple of clamp_step. The value is the whole written
// word (after SEL) for a register with one field, the field's bits otherwise.
property clamp_min { type = longint unsigned; component = field; };
property clamp_max { type = longint unsigned; component = field; };
property clamp_step { type = longint unsigned; component = field; };
// RW*: writable only while the channel is DISABLED and no requested soft reset is pending.
property lock_unless_disabled { type = boolean; component = reg; };

enum fdm_state_e {
    DISABLED = 0 { desc = "Idle; ring registers writable."; };
    RUNNING  = 1 { desc = "Fetching descriptors and writing packets."; };
    PAUSED   = 2 { desc = "Enable cleared: in-flight packets finish, no fetch."; };
    HALTED   = 3 { desc = "Stopped on an error until a soft reset."; };
    DRAINING = 4 { desc = "Soft reset: in-flight writes drain, then the FIFO flushes."; };
};

enum fdm_cause_e {
    NONE          = 0  { desc = "No error."; };
    DATA_SLVERR   = 1  { desc = "Data B SLVERR."; };
    DATA_DECERR   = 2  { desc = "Data B DECERR."; };
    REC_SLVERR    = 3  { desc = "Record B SLVERR."; };
    REC_DECERR    = 4  { desc = "Record B DECERR."; };
    RD_SLVERR     = 5  { desc = "Descriptor read SLVERR."; };
    RD_DECERR     = 6  { desc = "Descriptor read DECERR."; };
    RD_LAST       = 7  { desc = "Descriptor read with RLAST on the wrong beat."; };
    DESC_UNOWNED  = 8  { desc = "Descriptor OWN clear."; };
    DESC_ZERO_LEN = 9  { desc = "Descriptor length 0."; };
    DESC_ALIGN    = 10 { desc = "Descriptor address or length not a multiple of 4."; };
    DESC_RANGE    = 11 { desc = "Buffer passes the top of the address space."; };
    RING_OVERRUN  = 12 { desc = "TAIL - HEAD > ring size."; };
};

// Counter register: 32-bit, wrapping, cleared by aresetn only, kept across soft resets.
reg fdm_cnt_r {
    regwidth = 32;
    field { sw = r; hw = w; counter; } count[31:0] = 0;
};

// Channel page. RING_BASE_HI holds the ring base bits 32..ADDR_BITS-1; robot-min
// (ADDR_BITS = 32) has none and the register reads 0.
regfile fdm_ch_rf #(
    longint unsigned BEAT_BYTES = 16,
    longint unsigned ADDR_BITS = 40,
    longint unsigned FIFO_BYTES = 4096
) {
    reg {
        name = "CTRL";
        desc = "Channel control. A write with enable = 1 gets ERR while a soft reset is
pending, or when the ring would pass the top of the address space (RING_BASE +
16 x 2^RING_LOG2 > 2^ADDR_BITS).";
        field {
            sw = rw; hw = r;
            desc = "1 runs the channel; 0 pauses it.";
        } enable[0:0] = 0;
        field {
            sw = rw; hw = r;
            desc = "Policy when no descriptor is posted: 1 stall, 0 drop.";
        } stall[1:1] = 0;
        field {
            sw = rw; hw = rw;
            desc = "Write 1 to request a soft reset (clears enable in the same write); reads 1
while a soft reset is pending, whatever started it.";
        } soft_reset[2:2] = 0;
        field {
            sw = rw; hw = r;
            clamp_min = 1; clamp_max = 15; clamp_step = 1;
            desc = "WRR weight 1..15; 0 is written as 1.";
        } weight[11:8] = 1;
    } CTRL @ 0x00;

    reg {
        name = "STATUS";
        field { sw = r; hw = w; encode = fdm_state_e; desc = "Channel state."; } state[2:0] = 0;
        field { sw = r; hw = w; encode = fdm_cause_e; desc = "First halt cause since the last start."; } cause[11:8] = 0;
    } STATUS @ 0x04;

    reg {
        name = "ERR_INDEX";
        desc = "Ring index of the halt cause (see the specification's halt-cause table).";
        field { sw = r; hw = w; } index[15:0] = 0;
    } ERR_INDEX @ 0x08;

    reg {
        name = "RING_BASE_LO";
        lock_unless_disabled = true;
        desc = "Ring base bits 31:4; the ring is 16-byte aligned.";
        field { sw = rw; hw = r; } base[31:4] = 0;
    } RING_BASE_LO @ 0x0C;

    reg {
        name = "RING_BASE_HI";
        lock_unless_disabled = true;
        desc = "Ring base bits above 31 up to the address width; other bits read 0.";
        field {
            sw = (ADDR_BITS > 32) ? rw : r; hw = r;
            desc = "Ring base bits ADDR_BITS-1:32 (robot-main 39:32). robot-min has no bits
here: this one reads 0 and writes do not change it.";
        } base[((ADDR_BITS > 32) ? ADDR_BITS - 33 : 0):0] = 0;
    } RING_BASE_HI @ 0x10;

    reg {
        name = "RING_LOG2";
        lock_unless_disabled = true;
        desc = "The ring has 2^RING_LOG2 entries.";
        field { sw = rw; hw = r; clamp_min = 1; clamp_max = 15; clamp_step = 1; } log2[3:0] = 1;
    } RING_LOG2 @ 0x14;

    reg {
        name = "TAIL";
        desc = "Software's ring index, modulo 2^16: the next entry it will post.";
        field { sw = rw; hw = r; } index[15:0] = 0;
    } TAIL @ 0x18;

    reg {
        name = "HEAD";
        desc = "The block's ring index, modulo 2^16: the next record it will write.";
        field { sw = r; hw = w; } index[15:0] = 0;
    } HEAD @ 0x1C;

    reg {
        name = "RUNT_MIN";
        desc = "Packets below this many bytes are runts (rewound, counted, no record).";
        field {
            sw = rw; hw = r;
            clamp_min = 1; clamp_max = FIFO_BYTES - 2 * BEAT_BYTES; clamp_step = 1;
        } bytes[15:0] = 1;
    } RUNT_MIN @ 0x20;

    reg {
        name = "IDLE_GAP";
        desc = "Stream cycles of TVALID low inside a packet before it is closed with NO_TLAST;
0 turns the check off.";
        field { sw = rw; hw = r; } cycles[15:0] = 0;
    } IDLE_GAP @ 0x24;

    reg {
        name = "MAX_BURST";
        desc = "Longest data burst, bytes (the limit is in CAPS1).";
        field {
            sw = rw; hw = r;
            clamp_min = BEAT_BYTES; clamp_step = BEAT_BYTES;
            clamp_max = (4096 < 256 * BEAT_BYTES ? 4096 : 256 * BEAT_BYTES) < FIFO_BYTES / 2
                ? (4096 < 256 * BEAT_BYTES ? 4096 : 256 * BEAT_BYTES) : FIFO_BYTES / 2;
        } bytes[15:0] = 256;
    } MAX_BURST @ 0x28;

    reg {
        name = "IRQ_COUNT";
        desc = "Completions per interrupt; 0 turns counting off.";
        field { sw = rw; hw = r; } count[15:0] = 0;
    } IRQ_COUNT @ 0x2C;

    reg {
        name = "IRQ_TIME";
        desc = "Ticks the oldest uncounted completion waits before an interrupt; 0 turns
the timer off.";
        field { sw = rw; hw = r; } ticks[15:0] = 0;
    } IRQ_TIME @ 0x30;

    fdm_cnt_r CNT_PROTO @ 0x34;
    CNT_PROTO -> desc = "Packets with PROTO.";
    fdm_cnt_r CNT_KEEP @ 0x38;
    CNT_KEEP -> desc = "Packets with KEEP.";
    fdm_cnt_r CNT_TRUNC @ 0x3C;
    CNT_TRUNC -> desc = "Packets with TRUNC.";
    fdm_cnt_r CNT_NO_TLAST @ 0x40;
    CNT_NO_TLAST -> desc = "Packets with NO_TLAST.";
    fdm_cnt_r CNT_DROP_NODESC @ 0x44;
    CNT_DROP_NODESC -> desc = "Packets dropped with no descriptor or the channel not running.";
    fdm_cnt_r CNT_DROP_RUNT @ 0x48;
    CNT_DROP_RUNT -> desc = "Runts dropped.";
    fdm_cnt_r CNT_DROP_BEHIND @ 0x4C;
    CNT_DROP_BEHIND -> desc = "Packets dropped for want of a token while descriptors were
posted but not yet available to the ingress.";
};

addrmap fdm #(
    longint unsigned NUM_CH = 8,
    longint unsigned BEAT_BYTES = 16,
    longint unsigned ADDR_BITS = 40,
    longint unsigned WR_SLOTS = 16,
    longint unsigned FIFO_BYTES = 4096
) {
    name = "Fafnir-DMA";
    desc = "32-bit Wishbone B4 pipelined slave, byte addresses. Every accepted access gets
one ACK or ERR; unmapped or misaligned addresses get ERR. Writes to read-only registers
are acknowledged and ignored. Defaults are robot-main; robot-min has NUM_CH = 2,
BEAT_BYTES = 8, ADDR_BITS = 32, WR_SLOTS = 4, FIFO_BYTES = 1024.";
    default regwidth = 32;
    default accesswidth = 32;

    reg {
        name = "ID";
        field { sw = r; hw = na; desc = "\"FDMA\""; } id[31:0] = 0x46444D41;
    } ID @ 0x000;

    reg {
        name = "VERSION";
        desc = "Release major.minor.patch.";
        field { sw = r; hw = na; } patch[7:0] = 0;
        field { sw = r; hw = na; } minor[15:8] = 0;
        field { sw = r; hw = na; } major[31:16] = 1;
    } VERSION @ 0x004;

    reg {
        name = "CAPS0";
        field { sw = r; hw = na; } channels[7:0] = NUM_CH;
        field { sw = r; hw = na; } beat_bytes[15:8] = BEAT_BYTES;
        field { sw = r; hw = na; } addr_bits[23:16] = ADDR_BITS;
        field { sw = r; hw = na; } wr_slots[31:24] = WR_SLOTS;
    } CAPS0 @ 0x008;

    reg {
        name = "CAPS1";
        desc = "Saturation limits of MAX_BURST and RUNT_MIN, bytes.";
        field {
            sw = r; hw = na;
            desc = "min(4096, 256 beats, FIFO / 2).";
        } max_burst_lim[15:0] = (4096 < 256 * BEAT_BYTES ? 4096 : 256 * BEAT_BYTES)
            < FIFO_BYTES / 2 ? (4096 < 256 * BEAT_BYTES ? 4096 : 256 * BEAT_BYTES)
            : FIFO_BYTES / 2;
        field {
            sw = r; hw = na;
            desc = "FIFO bytes - 2 beats.";
        } runt_min_lim[31:16] = FIFO_BYTES - 2 * BEAT_BYTES;
    } CAPS1 @ 0x00C;

    reg {
        name = "IRQ_STATUS";
        desc = "A new event in the cycle of its clear wins. Bits of absent channels read 0.";
        field {
            sw = rw; onwrite = woclr; hw = w; hwset;
            desc = "Completion interrupt of channel i (coalesced by IRQ_COUNT and IRQ_TIME).";
        } cpl[NUM_CH - 1:0] = 0;
        field {
            sw = rw; onwrite = woclr; hw = w; hwset;
            desc = "Error interrupt of channel i: set on every entry to HALTED.";
        } err[16 + NUM_CH - 1:16] = 0;
    } IRQ_STATUS @ 0x010;

    reg {
        name = "IRQ_ENABLE";
        desc = "irq = OR of IRQ_STATUS AND IRQ_ENABLE, registered, a level on wb_clk.";
        field { sw = rw; hw = r; } cpl[NUM_CH - 1:0] = 0;
        field { sw = rw; hw = r; } err[16 + NUM_CH - 1:16] = 0;
    } IRQ_ENABLE @ 0x014;

    reg {
        name = "TIME_PRE";
        desc = "One coalescing tick every TIME_PRE + 1 wb_clk cycles.";
        field { sw = rw; hw = r; } pre[15:0] = 0;
    } TIME_PRE @ 0x018;

    reg {
        name = "GLB_ERR";
        desc = "Sticky until aresetn.";
        field { sw = r; hw = w; desc = "B on an ID with no write outstanding."; } unexp_b[0:0] = 0;
        field { sw = r; hw = w; desc = "R on an ID with no read outstanding."; } unexp_r[1:1] = 0;
    } GLB_ERR @ 0x01C;

    fdm_ch_rf #(.BEAT_BYTES(BEAT_BYTES), .ADDR_BITS(ADDR_BITS), .FIFO_BYTES(FIFO_BYTES))
        CH[NUM_CH] @ 0x100 += 0x80;
};
