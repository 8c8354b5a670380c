// One channel's control in the core: state machine, halt cause and ERR_INDEX, HEAD,
// soft-reset drain and flush handshake, ring indices of the packet and record in B.
module fdm_chctl
  import fdm_pkg::*;
(
    input logic aclk_i,
    /* verilator lint_off SYNCASYNCNET */  // also sampled by the assertions' disable iff
    input logic a_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Control snapshot and domain levels
    input logic ctl_valid_i,  // the snapshot was captured after the core's last reset
    input logic enable_i,
    input logic sr_req_i,
    input logic wb_up_i,
    input logic s_up_i,
    // A B of this channel that popped a tag: the tag's kind and the response
    input logic b_pop_i,
    input logic b_rec_i,
    input logic b_last_i,
    input logic [1:0] b_resp_i,
    // Descriptor side
    input logic poison_valid_i,
    input logic [IdxBits-1:0] poison_idx_i,
    input fdm_cause_e poison_cause_i,
    input logic overrun_i,
    input logic rd_busy_i,
    // Drain conditions from the completion datapath
    input logic tags_empty_i,
    input logic rec_busy_i,
    input logic flush_done_i,
    input logic flush_ack_i,  // the stream side's flush acknowledge, in this domain
    // To the completion datapath (combinational, inside fdm_cpl)
    output logic pkt_ok_o,  // last data B of a packet, all OKAY: record due
    output logic rec_drop_o,  // DRAINING now or from the next cycle
    // Channel state, registered
    output fdm_state_e state_o,
    output logic run_o,
    output logic active_o,  // RUNNING or PAUSED, from a flop for the burst arbiter
    output logic start_o,
    output logic flush_o,
    output logic [IdxBits-1:0] head_o,
    output fdm_ch_sts_t sts_o
);

  localparam int unsigned DrainWait = 4;  // cycles for the other units to see DRAINING
  localparam int unsigned WaitBits = $clog2(DrainWait + 1);

  fdm_state_e                   state_q;
  fdm_state_e                   state_d;
  fdm_cause_e                   cause_q;
  fdm_cause_e                   cause_d;
  logic       [    IdxBits-1:0] err_idx_q;
  logic       [    IdxBits-1:0] err_idx_d;
  logic       [    IdxBits-1:0] head_q;
  logic       [    IdxBits-1:0] pkt_idx_q;  // ring index of the packet whose data Bs are due
  logic       [    IdxBits-1:0] rec_idx_q;  // ring index of the record whose B is due
  logic                         sr_seen_q;  // last soft-reset request taken
  logic                         sr_seen_d;
  logic                         sr_echo_q;
  logic                         sr_echo_d;
  logic       [RstDoneBits-1:0] rst_done_q;  // gray count of soft-reset ends
  logic       [RstDoneBits-1:0] rst_done_d;
  logic                         halt_evt_q;  // toggles on every entry to HALTED
  logic                         need_low_q;  // enable must be seen low before a start
  logic                         need_low_d;
  logic       [   WaitBits-1:0] wait_q;
  logic       [   WaitBits-1:0] wait_d;
  logic                         flush_q;
  logic                         flush_d;
  logic                         run_q;
  logic                         active_q;
  logic                         start_q;
  // Descriptor-side errors, registered at the unit boundary
  logic                         poison_hit_q;
  fdm_cause_e                   poison_cause_q;
  logic       [    IdxBits-1:0] poison_idx_q;
  logic                         overrun_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic                         active;
  logic                         enabled;
  logic                         b_err;
  logic                         data_err;
  logic                         data_last;
  logic                         rec_b;
  logic                         rec_err;
  logic                         head_adv;
  logic                         sr_new;
  logic                         soft_reset;
  logic                         drained;
  logic                         flush_end;

  assign active = (state_q == StRunning) || (state_q == StPaused);
  assign b_err = b_resp_i[1];  // SLVERR or DECERR; OKAY and EXOKAY are fine
  assign data_err = b_pop_i && !b_rec_i && b_err;
  assign data_last = b_pop_i && !b_rec_i && b_last_i;
  assign rec_b = b_pop_i && b_rec_i;
  assign rec_err = rec_b && b_err;
  // Records return in ring order, so the record in B has index rec_idx_q (R12).
  assign head_adv = rec_b && !b_err && (rec_idx_q == head_q);
  // Any halt ends record-keeping: later packets get no record.
  assign pkt_ok_o = data_last && !b_err && active;

  // Until a snapshot captured after the core's reset arrives, enable and the request
  // toggle may be stale (aresetn): neither acts.
  assign enabled = ctl_valid_i && enable_i;
  assign sr_new = ctl_valid_i && (sr_req_i != sr_seen_q);
  assign soft_reset = sr_new || !wb_up_i || !s_up_i;
  // Four-phase: the last flush's acknowledge has fallen, so this flush ends on its own.
  assign drained    = tags_empty_i && !rec_busy_i && !rd_busy_i && wb_up_i && s_up_i &&
                      !flush_done_i && !flush_ack_i;
  assign flush_end = (state_q == StDraining) && flush_q && flush_done_i;

  // First error of the cycle; B errors count in any state, descriptor ones while active.
  logic                     err_valid;
  fdm_cause_e               err_cause;
  logic       [IdxBits-1:0] err_idx;

  always_comb begin
    err_valid = 1'b0;
    err_cause = CauseNone;
    err_idx   = head_q;
    if (data_err) begin
      err_valid = 1'b1;
      err_cause = b_resp_i[0] ? CauseDataDecerr : CauseDataSlverr;
      err_idx   = pkt_idx_q;
    end else if (rec_err) begin
      err_valid = 1'b1;
      err_cause = b_resp_i[0] ? CauseRecDecerr : CauseRecSlverr;
      err_idx   = rec_idx_q;
    end else if (poison_hit_q && active) begin
      err_valid = 1'b1;
      err_cause = poison_cause_q;
      err_idx   = poison_idx_q;
    end else if (overrun_q && active) begin
      err_valid = 1'b1;
      err_cause = CauseRingOverrun;
      err_idx   = head_q;
    end
  end

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d   = state_q;
    cause_d   = cause_q;
    err_idx_d = err_idx_q;
    sr_seen_d = sr_seen_q;
    sr_echo_d = sr_echo_q;
    rst_done_d = rst_done_q;
    need_low_d = need_low_q && !(ctl_valid_i && !enable_i);
    wait_d    = wait_q;
    flush_d   = flush_q;

    // The first cause and its index stick (R14).
    if (err_valid && (cause_q == CauseNone) && (state_q != StDisabled)) begin
      cause_d   = err_cause;
      err_idx_d = err_idx;
    end

    unique case (state_q)
      StDisabled, StRunning, StPaused, StHalted: begin
        if (soft_reset) begin
          state_d = StDraining;
          if (ctl_valid_i) sr_seen_d = sr_req_i;
          wait_d = '0;
        end else begin
          unique case (state_q)
            StDisabled: begin
              // After a reset the control domain may still hold the old enable and TAIL
              // (resets it did not request), and after aresetn the first snapshots may
              // predate it: wait for a valid snapshot with enable low.
              if (enabled && !need_low_q) begin
                state_d   = StRunning;
                cause_d   = CauseNone;
                err_idx_d = '0;
              end
            end
            StRunning: begin
              if (err_valid) state_d = StHalted;
              else if (!enabled) state_d = StPaused;
            end
            StPaused: begin
              if (err_valid) state_d = StHalted;
              else if (enabled) state_d = StRunning;
            end
            default: ;  // HALTED holds until a soft reset
          endcase
        end
      end
      StDraining: begin
        if (sr_new) sr_seen_d = sr_req_i;  // taken now, echoed at the end
        if (flush_q) begin
          if (flush_done_i) begin
            flush_d = 1'b0;
            state_d = StDisabled;
            sr_echo_d = sr_seen_d;
            rst_done_d = {rst_done_q[0], !rst_done_q[1]};  // next gray code
            need_low_d = 1'b1;
          end
        end else if (wait_q != WaitBits'(DrainWait)) begin
          wait_d = wait_q + 1'b1;
        end else if (drained) begin
          flush_d = 1'b1;
        end
      end
      default: state_d = StDraining;  // unreachable encoding: clean up as a soft reset
    endcase
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      state_q        <= StDisabled;
      cause_q        <= CauseNone;
      err_idx_q      <= '0;
      sr_seen_q      <= 1'b0;
      sr_echo_q      <= 1'b0;
      rst_done_q     <= '0;
      halt_evt_q     <= 1'b0;
      need_low_q     <= 1'b1;  // snapshots are not valid until some arrive after the reset
      wait_q         <= '0;
      flush_q        <= 1'b0;
      run_q          <= 1'b0;
      active_q       <= 1'b0;
      start_q        <= 1'b0;
      poison_hit_q   <= 1'b0;
      poison_cause_q <= CauseNone;
      poison_idx_q   <= '0;
      overrun_q      <= 1'b0;
    end else begin
      state_q    <= state_d;
      cause_q    <= cause_d;
      err_idx_q  <= err_idx_d;
      sr_seen_q  <= sr_seen_d;
      sr_echo_q  <= sr_echo_d;
      rst_done_q <= rst_done_d;
      // A halt may last only a few cycles before a reset drains it; the control domain
      // samples status, so it sees the entry as a toggle, not as a state.
      if ((state_d == StHalted) && (state_q != StHalted)) halt_evt_q <= !halt_evt_q;
      need_low_q     <= need_low_d;
      wait_q         <= wait_d;
      flush_q        <= flush_d;
      run_q          <= (state_d == StRunning);
      active_q       <= (state_d == StRunning) || (state_d == StPaused);
      start_q        <= (state_q == StDisabled) && (state_d == StRunning);
      poison_hit_q   <= poison_valid_i && (poison_idx_i == head_q);
      poison_cause_q <= poison_cause_i;
      poison_idx_q   <= poison_idx_i;
      overrun_q      <= overrun_i;
    end
  end

  // HEAD and the B-side ring indices restart at zero with the flush (R17).
  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      head_q    <= '0;
      pkt_idx_q <= '0;
      rec_idx_q <= '0;
    end else if (flush_end) begin
      head_q    <= '0;
      pkt_idx_q <= '0;
      rec_idx_q <= '0;
    end else begin
      if (head_adv) head_q <= head_q + 1'b1;
      if (data_last) pkt_idx_q <= pkt_idx_q + 1'b1;
      if (rec_b) rec_idx_q <= rec_idx_q + 1'b1;
    end
  end

  assign rec_drop_o = (state_q == StDraining) || (state_d == StDraining);
  assign state_o    = state_q;
  assign run_o      = run_q;
  assign active_o   = active_q;
  assign start_o    = start_q;
  assign flush_o    = flush_q;
  assign head_o     = head_q;

  always_comb begin
    sts_o           = '0;
    sts_o.state     = state_q;
    sts_o.cause     = cause_q;
    sts_o.err_index = err_idx_q;
    sts_o.head      = head_q;
    sts_o.sr_echo   = sr_echo_q;
    sts_o.rst_done  = rst_done_q;
    sts_o.halt_evt  = halt_evt_q;
  end

`ifndef SYNTHESIS
  a_flush_in_draining :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) flush_q |-> state_q == StDraining);
  a_halted_has_cause :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    state_q == StHalted |-> cause_q != CauseNone);
  a_active_reg :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) active_q == active);
  a_active_no_cause :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) active |-> cause_q == CauseNone);
  // The first cause and ERR_INDEX stick until the next start.
  a_cause_sticks :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    cause_q != CauseNone |=> start_q || ($stable(
      cause_q
  ) && $stable(
      err_idx_q
  )));
  // HEAD moves only by one on an OKAY record B, or to zero at the end of a flush.
  a_head_step :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    head_adv && !flush_end |=> head_q == $past(
      head_q
  ) + 1'b1);
  a_head_hold :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) !head_adv && !flush_end |=> $stable(
      head_q
  ));
  a_head_clear :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) flush_end |=> head_q == '0);
  a_start_from_disabled :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    start_q |-> state_q == StRunning && $past(
      state_q
  ) == StDisabled);
  a_drain_exit :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    state_q == StDraining && state_d != StDraining |-> flush_end);
  // The drain waits for every write of the channel before it flushes.
  a_flush_when_idle :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    flush_q |-> tags_empty_i && !rec_busy_i);
  // A flush starts with the last acknowledge low, so only its own ends it.
  a_flush_four_phase :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) $rose(flush_q) |-> !flush_ack_i);
  // rst_done moves one gray step forward, only at the end of a drain.
  logic                   chk_flush_end_q;
  logic [RstDoneBits-1:0] chk_rst_done_q;

  always_ff @(posedge aclk_i) begin
    chk_flush_end_q <= flush_end;
    chk_rst_done_q  <= rst_done_q;
  end

  a_rst_done_step :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    rst_done_q != chk_rst_done_q |->
      chk_flush_end_q && (rst_done_q == {chk_rst_done_q[0], !chk_rst_done_q[1]}));
  a_no_b_in_flush :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) flush_q |-> !b_pop_i);
  // need_low clears only on a valid snapshot with enable low; a start needs it clear.
  a_need_low_holds :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    need_low_q && !(ctl_valid_i && !enable_i) |=> need_low_q);
  a_no_stale_request :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) !ctl_valid_i |=> $stable(sr_seen_q));
  a_start_needs_low_seen :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    (state_q == StDisabled) && (state_d == StRunning) |-> !need_low_q);

  c_err_in_drain :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    (state_q == StDraining) && err_valid && (cause_q == CauseNone));
  c_drain_from_disabled :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    (state_q == StDisabled) && (state_d == StDraining));
  c_drain_from_running :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    (state_q == StRunning) && (state_d == StDraining));
  c_drain_from_paused :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    (state_q == StPaused) && (state_d == StDraining));
  c_drain_from_halted :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni)
    (state_q == StHalted) && (state_d == StDraining));
  c_head_wrap :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) head_adv && (head_q == '1));
`endif

endmodule
