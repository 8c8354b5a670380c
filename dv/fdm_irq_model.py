"""Interrupt coalescing model, from the specification's Control section: per channel a
completion bit set by count or by time, an error bit on HALTED, W1C status and a level irq."""

IDX_MASK = 0xFFFF
FIELD_MASK = 0xFFFF  # IRQ_COUNT, IRQ_TIME and TIME_PRE are 16-bit fields
ERR_LSB = 16         # IRQ_STATUS [i] completion, [16+i] error

# Control-domain cycles the test allows between the event on the AXI bus (the record's B
# handshake, or the cause of a halt) and the status bit: HEAD or the state crosses by the
# handshake synchronizer (a busy transfer, then a new one: two round trips of a few cycles
# each), the coalescer compares and the status flop takes it.
CROSSING_CYCLES = 16


class _Coalescer:
    def __init__(self):
        self.count = 0       # IRQ_COUNT, 0: off
        self.time = 0        # IRQ_TIME in ticks, 0: off
        self.last_head = 0   # HEAD as last seen; completions are its differences
        self.pending = 0     # completions since the last completion interrupt
        self.oldest = None   # time the oldest of them was seen, None when there are none

    def rebaseline(self):
        self.last_head = 0
        self.pending = 0
        self.oldest = None


class IrqModel:
    """Coalescing state of every channel, with times in control-domain (wb_clk) cycles.

    Feed completions as HEAD values (head_seen) or as counts (complete); the time
    threshold is evaluated when asked (time_window, or advance(now)). A completion
    interrupt clears the pending count, so completions batched into one HEAD step that
    overshoot IRQ_COUNT do not carry over: they came before the interrupt. The error bit
    is an event on entering HALTED; W1C clears it like any other bit."""

    def __init__(self, num_ch):
        self.num_ch = num_ch
        self.chans = [_Coalescer() for _ in range(num_ch)]
        self.reset()

    def reset(self):
        """wb_rstn: status, enable and prescaler to zero; every channel re-baselines."""
        self.status = 0
        self.enable = 0
        self.time_pre = 0
        for c in self.chans:
            c.count = c.time = 0
            c.rebaseline()

    @property
    def valid_mask(self):
        ch_mask = (1 << self.num_ch) - 1
        return ch_mask | ch_mask << ERR_LSB

    @property
    def irq(self):
        return bool(self.status & self.enable)

    @property
    def tick_cycles(self):
        return self.time_pre + 1

    # ------------------------------------------------------------------ registers

    def write_time_pre(self, value):
        self.time_pre = value & FIELD_MASK
        return self.time_pre

    def write_enable(self, value):
        self.enable = value & self.valid_mask
        return self.enable

    def write_status(self, value):
        """W1C."""
        self.status &= ~value
        return self.status

    def write_count(self, ch, value):
        """A new IRQ_COUNT at or below the completions already pending has been reached:
        the bit sets at once."""
        c = self.chans[ch]
        c.count = value & FIELD_MASK
        if c.count and c.pending >= c.count:
            self._fire(ch)
        return c.count

    def write_time(self, ch, value):
        """A new IRQ_TIME applies to the oldest pending completion's wait so far; one it
        has already waited fires at once (see time_window)."""
        self.chans[ch].time = value & FIELD_MASK
        return self.chans[ch].time

    # ------------------------------------------------------------------ events

    def _fire(self, ch):
        c = self.chans[ch]
        self.status |= 1 << ch
        c.pending = 0
        c.oldest = None

    def complete(self, ch, n=1, now=None):
        """n more completions seen at time now. True if the count threshold fired."""
        c = self.chans[ch]
        if n <= 0:
            return False
        if c.pending == 0:
            c.oldest = now
        c.pending += n
        if c.count and c.pending >= c.count:
            self._fire(ch)
            return True
        return False

    def head_seen(self, ch, head, now=None):
        """The coalescer saw HEAD = head; the difference to the last value counts."""
        c = self.chans[ch]
        diff = (head - c.last_head) & IDX_MASK
        c.last_head = head & IDX_MASK
        return self.complete(ch, diff, now)

    def rebaseline(self, ch):
        """Soft reset's echo: HEAD restarts at 0 and nothing is pending."""
        self.chans[ch].rebaseline()

    def halted(self, ch):
        self.status |= 1 << (ERR_LSB + ch)

    # ------------------------------------------------------------------ time threshold

    def time_window(self, ch):
        """(earliest, latest) cycle at which the time threshold sets the bit, counted
        from the time the oldest pending completion was seen, or None when it cannot.
        The prescaler free-runs with an unknown phase, so the first tick comes anywhere
        in the first tick period: IRQ_TIME ticks take more than IRQ_TIME - 1 periods
        and at most IRQ_TIME periods."""
        c = self.chans[ch]
        if not c.time or not c.pending or c.oldest is None:
            return None
        period = self.tick_cycles
        return c.oldest + (c.time - 1) * period, c.oldest + c.time * period

    def advance(self, ch, now):
        """Fire the time threshold if it is certainly due by now. True if it fired."""
        window = self.time_window(ch)
        if window is not None and now >= window[1]:
            self._fire(ch)
            return True
        return False

    def fired(self, ch):
        """The test saw the completion bit set (by either threshold): re-sync to it."""
        self._fire(ch)
