// Weighted round-robin over the channels' burst requests, one grant per cycle. The
// channel whose turn it is keeps it for WEIGHT bursts; while it refills its sizing
// pipeline after a grant, other requesters are served in their own rotation.
module fdm_burst_arb #(
    parameter int unsigned NumCh = 8,
    parameter int unsigned WeightBits = 4,
    localparam int unsigned ChBits = (NumCh > 1) ? $clog2(NumCh) : 1
) (
    input  logic                              aclk_i,
    input  logic                              a_rst_ni,
    input  logic                              en_i,        // a data grant may be made
    input  logic [ NumCh-1:0]                 req_i,
    input  logic [ NumCh-1:0][WeightBits-1:0] weight_i,
    output logic [ NumCh-1:0]                 gnt_o,
    output logic [ChBits-1:0]                 gnt_ch_o,
    output logic                              gnt_valid_o
);

  // Sizing pipeline depth after a grant: the channel cannot request for this long.
  localparam int unsigned RefillCycles = 2;

  function automatic logic [ChBits-1:0] next_ch(logic [ChBits-1:0] ch);
    return (ch == ChBits'(NumCh - 1)) ? '0 : ch + 1'b1;
  endfunction

  // First requester at or after start, wrapping.
  function automatic logic [ChBits-1:0] pick(logic [NumCh-1:0] req, logic [ChBits-1:0] start);
    logic [ChBits-1:0] idx;
    idx = '0;
    for (int i = NumCh - 1; i >= 0; i--) begin
      if (req[i]) idx = ChBits'(i);
    end
    for (int i = NumCh - 1; i >= 0; i--) begin
      if (req[i] && (ChBits'(i) >= start)) idx = ChBits'(i);
    end
    return idx;
  endfunction

  logic [      ChBits-1:0]            turn_q;  // channel whose turn it is
  logic [  WeightBits-1:0]            done_q;  // bursts granted in this turn
  logic [      ChBits-1:0]            fill_q;  // rotation for grants outside the turn
  logic [RefillCycles-1:0][NumCh-1:0] recent_q;  // grants of the last cycles

  logic [       NumCh-1:0]            busy;
  logic [       NumCh-1:0]            turn_mask;
  logic [  WeightBits-1:0]            turn_weight;
  logic [  WeightBits-1:0]            pick_weight;
  logic                               turn_req;
  logic                               turn_busy;
  logic [      ChBits-1:0]            fill_ch;
  logic [      ChBits-1:0]            next_req_ch;
  logic                               any_req;

  always_comb begin
    busy = '0;
    for (int k = 0; k < RefillCycles; k++) busy |= recent_q[k];
  end

  assign turn_mask = NumCh'(1) << turn_q;
  assign turn_req = |(req_i & turn_mask);
  assign turn_busy = |(busy & turn_mask);
  assign any_req = |req_i;
  assign fill_ch = pick(req_i & ~turn_mask, fill_q);
  assign next_req_ch = pick(req_i, turn_q);
  // Weight 0 is treated as 1.
  assign turn_weight = (weight_i[turn_q] == '0) ? WeightBits'(1) : weight_i[turn_q];
  assign pick_weight = (weight_i[next_req_ch] == '0) ? WeightBits'(1) : weight_i[next_req_ch];

  always_comb begin
    gnt_valid_o = en_i && any_req;
    if (turn_req) gnt_ch_o = turn_q;
    else if (turn_busy) gnt_ch_o = fill_ch;
    else gnt_ch_o = next_req_ch;
    gnt_o = gnt_valid_o ? (NumCh'(1) << gnt_ch_o) : '0;
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      turn_q   <= '0;
      done_q   <= '0;
      fill_q   <= '0;
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[RefillCycles-2:0], gnt_o};
      if (gnt_valid_o) begin
        if (turn_req) begin
          // The turn ends after WEIGHT bursts.
          if (done_q + 1'b1 >= turn_weight) begin
            turn_q <= next_ch(turn_q);
            done_q <= '0;
          end else begin
            done_q <= done_q + 1'b1;
          end
        end else if (turn_busy) begin
          fill_q <= next_ch(fill_ch);
        end else begin
          // The turn's owner has no work: the next requester takes the turn.
          if (pick_weight == WeightBits'(1)) begin
            turn_q <= next_ch(next_req_ch);
            done_q <= '0;
          end else begin
            turn_q <= next_req_ch;
            done_q <= WeightBits'(1);
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) $onehot0(gnt_o));
  a_gnt_req :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) (gnt_o & ~req_i) == '0);
  a_gnt_en :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) gnt_valid_o |-> en_i);
  a_turn_range :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    int'(turn_q) < NumCh && int'(fill_q) < NumCh);

  // A turn owner that requests keeps the turn for WEIGHT grants, then passes it on.
  a_turn_weight :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    gnt_valid_o && turn_req && (done_q + 1'b1 < turn_weight) |=> turn_q == $past(
      turn_q
  ));
  a_turn_order :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    gnt_valid_o && turn_req && (done_q + 1'b1 >= turn_weight) |=> turn_q == $past(
      next_ch(turn_q)
  ));

  // Bounded wait: a channel that keeps requesting is granted within the other channels'
  // weights plus NumCh - 1 enabled cycles. A weight change restarts the count.
  logic [NumCh-1:0][WeightBits-1:0] weight_q;
  logic [NumCh-1:0][7:0] wait_q;
  int unsigned wait_bound[NumCh];

  always_comb begin
    for (int c = 0; c < NumCh; c++) begin
      wait_bound[c] = NumCh - 2;
      for (int j = 0; j < NumCh; j++) begin
        if (j != c) wait_bound[c] += (weight_i[j] == '0) ? 1 : int'(weight_i[j]);
      end
    end
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      weight_q <= '0;
      wait_q   <= '0;
    end else begin
      weight_q <= weight_i;
      for (int c = 0; c < NumCh; c++) begin
        if (!req_i[c] || gnt_o[c] || weight_i != weight_q) wait_q[c] <= '0;
        else if (en_i) wait_q[c] <= wait_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumCh; c++) begin : gen_wait_check
    a_wait_bound :
    assert property (@(posedge aclk_i) disable iff (!a_rst_ni) int'(wait_q[c]) <= wait_bound[c]);
  end

  c_fill_grant :
  cover property (@(posedge aclk_i) disable iff (!a_rst_ni) gnt_valid_o && !turn_req && turn_busy);
`endif

endmodule
