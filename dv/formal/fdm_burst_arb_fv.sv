// Formal harness of fdm_burst_arb: grants one-hot to requesters, a bounded wait for a
// watched channel that keeps requesting, and WEIGHT-long turns in order while all request.
module fdm_burst_arb_fv #(
    parameter  int unsigned NumCh      = 4,
    parameter  bit          CheckWait  = 1'b1,  // the bounded-wait property (deep)
    localparam int unsigned WeightBits = 4,
    localparam int unsigned ChBits     = (NumCh > 1) ? $clog2(NumCh) : 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             en_i,
    input logic [NumCh-1:0]                 req_i,
    input logic [NumCh-1:0][WeightBits-1:0] weight_i,
    input logic [ChBits-1:0]                watch_i    // the channel whose wait is bounded
);

  logic [ NumCh-1:0] gnt;
  logic [ChBits-1:0] gnt_ch;
  logic              gnt_valid;

  fdm_burst_arb #(
      .NumCh     (NumCh),
      .WeightBits(WeightBits)
  ) u_dut (
      .aclk_i     (clk_i),
      .a_rst_ni   (rst_ni),
      .en_i       (en_i),
      .req_i      (req_i),
      .weight_i   (weight_i),
      .gnt_o      (gnt),
      .gnt_ch_o   (gnt_ch),
      .gnt_valid_o(gnt_valid)
  );

  // Weights and the watched channel are constant (register settings); one reset at start.
  logic                             init_q = 1'b1;
  logic [NumCh-1:0][WeightBits-1:0] weight_q;
  logic [ChBits-1:0]                watch_q;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      weight_q <= weight_i;
      watch_q  <= watch_i;
    end
  end
  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni && weight_i == weight_q && watch_i == watch_q);
    assume (int'(watch_i) < NumCh);
  end

  // Sums of weights fit in 8 bits (at most 7 x 15 + 6); narrow words keep the solver fast.
  typedef logic [7:0] count_t;

  // Weight 0 counts as 1.
  function automatic count_t eff_weight(logic [ChBits-1:0] ch);
    return (weight_i[ch] == '0) ? count_t'(1) : count_t'(weight_i[ch]);
  endfunction

  // Bound: every other channel's turn once, plus the fill grants ahead of the watched
  // channel in the fill rotation (at most NumCh - 2).
  count_t wait_bound;
  always_comb begin
    wait_bound = count_t'(NumCh - 2);
    for (int j = 0; j < NumCh; j++) if (j != int'(watch_i)) wait_bound += eff_weight(ChBits'(j));
  end

  // Induction invariant for the wait: while the watched channel waits, every grant goes to
  // another channel and uses up one unit of what the others may still take before it:
  // the owner's rest of turn and the full turns of the channels between it and the
  // watched one, plus the fill rotation's channels ahead of it other than the owner.
  // NumCh is a power of two here, so channel arithmetic wraps in ChBits.
  function automatic logic [ChBits-1:0] steps(logic [ChBits-1:0] from, logic [ChBits-1:0] to);
    return to - from;
  endfunction

  count_t turn_left;
  count_t fill_left;
  always_comb begin
    turn_left = eff_weight(u_dut.turn_q) - count_t'(u_dut.done_q);
    for (int k = 1; k < NumCh; k++) begin
      if (ChBits'(k) < steps(u_dut.turn_q, watch_i)) begin
        turn_left += eff_weight(ChBits'(u_dut.turn_q + ChBits'(k)));
      end
    end
    fill_left = count_t'(steps(u_dut.fill_q, watch_i));
    if (steps(u_dut.fill_q, u_dut.turn_q) < steps(u_dut.fill_q, watch_i)) fill_left -= 1'b1;
  end

  // The watched channel keeps its request until granted.
  logic watch_req;
  logic watch_gnt;
  logic watch_req_q;
  assign watch_req = req_i[watch_i];
  assign watch_gnt = gnt[watch_i];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) watch_req_q <= 1'b0;
    else watch_req_q <= watch_req && !watch_gnt;
  end
  always_comb if (watch_req_q) assume (watch_req);

  // Enabled cycles the watched channel has waited without a grant.
  count_t wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (!watch_req || watch_gnt) wait_q <= '0;
    else if (en_i) wait_q <= wait_q + 1'b1;
  end

  // Grant runs while every channel requests: a run is clean if it began a fresh turn
  // (nothing granted in it yet) and every channel has requested since.
  logic              all_req;
  logic [ChBits-1:0] run_ch_q;
  logic [       4:0] run_len_q;
  logic              run_clean_q;
  logic              run_change;
  assign all_req    = (req_i == '1);
  assign run_change = gnt_valid && (gnt_ch != run_ch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_ch_q    <= '0;
      run_len_q   <= '0;
      run_clean_q <= 1'b0;
    end else if (run_change) begin
      run_ch_q    <= gnt_ch;
      run_len_q   <= 5'd1;
      run_clean_q <= all_req && (u_dut.done_q == '0);
    end else begin
      if (gnt_valid) run_len_q <= run_len_q + 1'b1;
      if (!all_req) run_clean_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      // Matches a_gnt_onehot, a_gnt_req, a_gnt_en.
      a_gnt_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      a_gnt_req : assert ((gnt & ~req_i) == '0);
      a_gnt_en : assert (!gnt_valid || en_i);
      a_gnt_any : assert (gnt_valid == (en_i && req_i != '0));
      // Matches a_wait_bound: granted within wait_bound + 1 enabled cycles.
      if (CheckWait) begin
        a_wait_bound : assert (wait_q <= wait_bound);
        a_wait_budget : assert (!watch_req || u_dut.turn_q == watch_i ||
                                9'(wait_q) + 9'(turn_left) + 9'(fill_left) <= 9'(wait_bound));
      end
      // Matches a_turn_weight and a_turn_order: a saturated turn lasts WEIGHT grants and
      // passes to the next channel.
      // Induction invariants: a turn never overruns its weight; a clean run is the turn.
      a_done_range : assert (count_t'(u_dut.done_q) < eff_weight(u_dut.turn_q));
      a_run_is_turn : assert (!run_clean_q ||
                              (run_ch_q == u_dut.turn_q && run_len_q == 5'(u_dut.done_q)) ||
                              (u_dut.done_q == '0 && count_t'(run_len_q) == eff_weight(run_ch_q) &&
                               u_dut.turn_q == ((run_ch_q == ChBits'(NumCh - 1)) ? '0 : run_ch_q + 1'b1)));
      if (run_clean_q && all_req && run_change) begin
        a_turn_weight : assert (count_t'(run_len_q) == eff_weight(run_ch_q));
        a_turn_order : assert (gnt_ch == ((run_ch_q == ChBits'(NumCh - 1)) ? '0 : run_ch_q + 1'b1));
      end
    end
  end

endmodule
