// Burst engine W pipeline: W order queue, row reads two cycles ahead, channel mux into a
// small output FIFO, registered W. Completion records take their data from a queue.
module fdm_burst_w
  import fdm_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    parameter type w_chan_t = main_w_chan_t,
    localparam int unsigned NumCh = Cfg.NumCh,
    localparam int unsigned ChBits = (Cfg.NumCh > 1) ? $clog2(Cfg.NumCh) : 1,
    localparam int unsigned DataBits = Cfg.DataBits,
    localparam int unsigned StrbBits = Cfg.DataBits / 8,
    localparam int unsigned RowBits = $clog2(Cfg.FifoBytes / (Cfg.DataBits / 8)),
    localparam int unsigned AxiLenBits = 8
) (
    input  logic                                   aclk_i,
    input  logic                                   a_rst_ni,
    // W order queue push, one per grant
    input  logic                                   tag_push_i,
    input  logic                                   tag_rec_i,
    input  logic    [    ChBits-1:0]               tag_ch_i,
    input  logic    [   RowBits-1:0]               tag_row_i,
    input  logic    [AxiLenBits-1:0]               tag_len_i,
    input  logic    [  StrbBits-1:0]               tag_strb_first_i,
    input  logic    [  StrbBits-1:0]               tag_strb_last_i,
    // Completion record data, pushed at the record grant
    input  logic                                   rec_push_i,
    input  logic    [   RecBits-1:0]               rec_data_i,
    output logic                                   rec_full_o,
    // AXI W
    output w_chan_t                                w_o,
    output logic                                   w_valid_o,
    input  logic                                   w_ready_i,
    output logic    [    ChBits-1:0]               w_ch_o,            // channel of the W beat
    // Packet FIFO read ports
    output logic    [     NumCh-1:0]               rd_en_o,
    output logic    [     NumCh-1:0][ RowBits-1:0] rd_addr_o,
    input  logic    [     NumCh-1:0][DataBits-1:0] rd_data_i
);

  localparam int unsigned TagDepth = Cfg.WrSlots;  // entries <= writes in flight
  // A record's beat waits behind every W granted before it; one entry per write slot
  // keeps a granted record from ever blocking the next one.
  localparam int unsigned RecDepth = Cfg.WrSlots;
  localparam int unsigned RecBeats = RecBits / DataBits;
  localparam int unsigned RecSelBits = (RecBeats > 1) ? $clog2(RecBeats) : 1;
  // Reads in flight (2) + one beat in the FIFO keeps W streaming at one beat per cycle.
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntBits = $clog2(OutDepth + 1);
  localparam int unsigned TagCntBits = $clog2(TagDepth + 1);
  localparam int unsigned RecCntBits = $clog2(RecDepth + 1);

  // An output FIFO entry: the W beat and its channel, for the B count per ID.
  typedef struct packed {
    logic [ChBits-1:0] ch;
    w_chan_t           w;
  } out_ent_t;

  typedef struct packed {
    logic                  rec;
    logic [ChBits-1:0]     ch;
    logic [RowBits-1:0]    row;
    logic [AxiLenBits-1:0] len;
    logic [StrbBits-1:0]   strb_first;
    logic [StrbBits-1:0]   strb_last;
  } wtag_t;

  // One beat on its way from the read issue to the output FIFO.
  typedef struct packed {
    logic                  rec;
    logic [ChBits-1:0]     ch;
    logic [RecSelBits-1:0] rec_sel;  // which part of the record
    logic [StrbBits-1:0]   strb;
    logic                  last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // W order queue and record data queue
  // ---------------------------------------------------------------------------
  wtag_t                  tag_in;
  wtag_t                  tag_head;
  logic                   tag_empty;
  logic                   tag_full;
  logic                   tag_pop;
  logic  [TagCntBits-1:0] tag_count;

  assign tag_in = '{
          rec: tag_rec_i,
          ch: tag_ch_i,
          row: tag_row_i,
          len: tag_len_i,
          strb_first: tag_strb_first_i,
          strb_last: tag_strb_last_i
      };

  fdm_fifo #(
      .Width($bits(wtag_t)),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk_i  (aclk_i),
      .rst_ni (a_rst_ni),
      .clr_i  (1'b0),
      .push_i (tag_push_i),
      .data_i (tag_in),
      .pop_i  (tag_pop),
      .data_o (tag_head),
      .empty_o(tag_empty),
      .full_o (tag_full),
      .count_o(tag_count)
  );

  logic [   RecBits-1:0] rec_head;
  logic                  rec_empty;
  logic                  rec_pop;
  logic [RecCntBits-1:0] rec_count;

  fdm_fifo #(
      .Width(RecBits),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk_i  (aclk_i),
      .rst_ni (a_rst_ni),
      .clr_i  (1'b0),
      .push_i (rec_push_i),
      .data_i (rec_data_i),
      .pop_i  (rec_pop),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .full_o (rec_full_o),
      .count_o(rec_count)
  );

  // ---------------------------------------------------------------------------
  // Issue: one beat per cycle while the output FIFO has room for every beat in flight
  // ---------------------------------------------------------------------------
  logic  [AxiLenBits-1:0] beat_q;
  logic                   p1_valid_q;
  logic                   p2_valid_q;
  beat_t                  p1_q;
  beat_t                  p2_q;
  logic  [     NumCh-1:0] rd_en_q;
  logic  [   RowBits-1:0] rd_addr_q;
  logic  [OutCntBits-1:0] out_count;
  logic                   credit_ok;
  logic                   issue;
  logic                   seq_first;
  logic                   seq_last;
  beat_t                  seq_beat;

  assign credit_ok = (OutCntBits'(out_count) + OutCntBits'(p1_valid_q) + OutCntBits'(p2_valid_q)) <
      OutCntBits'(OutDepth);
  assign issue = !tag_empty && credit_ok;
  assign seq_first = (beat_q == '0);
  assign seq_last = (beat_q == tag_head.len);
  assign tag_pop = issue && seq_last;

  always_comb begin
    seq_beat.rec = tag_head.rec;
    seq_beat.ch = tag_head.ch;
    seq_beat.rec_sel = RecSelBits'(beat_q);
    // First-beat mask AND last-beat mask: a one-beat burst gets both.
    seq_beat.strb = (seq_first ? tag_head.strb_first : '1) & (seq_last ? tag_head.strb_last : '1);
    seq_beat.last = seq_last;
  end

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      beat_q     <= '0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      rd_en_q    <= '0;
    end else begin
      p1_valid_q <= issue;
      p2_valid_q <= p1_valid_q;
      rd_en_q    <= (issue && !tag_head.rec) ? (NumCh'(1) << tag_head.ch) : '0;
      if (issue) beat_q <= seq_last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge aclk_i) begin
    // Rows of a burst are consecutive in the FIFO and wrap with the row address.
    rd_addr_q <= tag_head.row + RowBits'(beat_q);
    p1_q      <= seq_beat;
    p2_q      <= p1_q;
  end

  assign rd_en_o = rd_en_q;
  for (genvar c = 0; c < NumCh; c++) begin : gen_rd_addr
    assign rd_addr_o[c] = rd_addr_q;
  end

  // ---------------------------------------------------------------------------
  // Channel mux into the output FIFO; the FIFO entry is the mux register
  // ---------------------------------------------------------------------------
  out_ent_t                out_in;
  out_ent_t                out_head;
  logic                    out_empty;
  logic                    out_full;
  logic                    out_pop;
  logic     [DataBits-1:0] rec_word;

  assign rec_word = rec_head[p2_q.rec_sel*DataBits+:DataBits];
  assign rec_pop  = p2_valid_q && p2_q.rec && p2_q.last;

  always_comb begin
    out_in        = '0;
    out_in.ch     = p2_q.ch;
    out_in.w.data = p2_q.rec ? rec_word : rd_data_i[p2_q.ch];
    out_in.w.strb = p2_q.strb;
    out_in.w.last = p2_q.last;
  end

  fdm_fifo #(
      .Width($bits(out_ent_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (aclk_i),
      .rst_ni (a_rst_ni),
      .clr_i  (1'b0),
      .push_i (p2_valid_q),
      .data_i (out_in),
      .pop_i  (out_pop),
      .data_o (out_head),
      .empty_o(out_empty),
      .full_o (out_full),
      .count_o(out_count)
  );

  // ---------------------------------------------------------------------------
  // W output register
  // ---------------------------------------------------------------------------
  w_chan_t              w_q;
  logic    [ChBits-1:0] w_ch_q;
  logic                 w_valid_q;
  logic                 w_load;

  assign w_load  = !w_valid_q || w_ready_i;
  assign out_pop = w_load && !out_empty;

  always_ff @(posedge aclk_i or negedge a_rst_ni) begin
    if (!a_rst_ni) begin
      w_valid_q <= 1'b0;
      w_q       <= '0;
      w_ch_q    <= '0;
    end else if (w_load) begin
      w_valid_q <= !out_empty;
      if (!out_empty) begin
        w_q    <= out_head.w;
        w_ch_q <= out_head.ch;
      end
    end
  end

  assign w_o       = w_q;
  assign w_ch_o    = w_ch_q;
  assign w_valid_o = w_valid_q;

`ifndef SYNTHESIS
  a_w_stable :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  a_tag_no_overflow :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) tag_push_i |-> !tag_full);
  a_rec_no_overflow :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) rec_push_i |-> !rec_full_o);
  a_rec_data_there :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) p2_valid_q && p2_q.rec |-> !rec_empty);
  a_out_no_overflow :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni) p2_valid_q |-> !out_full || out_pop);
  a_rec_len :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    !tag_empty && tag_head.rec |-> tag_head.len == AxiLenBits'(RecBeats - 1));
  a_counts :
  assert property (@(posedge aclk_i) disable iff (!a_rst_ni)
    int'(tag_count) <= TagDepth && int'(rec_count) <= RecDepth);
`endif

endmodule
