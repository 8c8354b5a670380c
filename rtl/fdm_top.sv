// Fafnir-DMA top level: N-channel AXI4-Stream to AXI4 write DMA with descriptor rings.
// Wiring, reset synchronizers and level synchronizers only; all logic is in the units.
module fdm_top
  import fdm_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain,
    parameter type aw_chan_t = main_aw_chan_t,
    parameter type w_chan_t = main_w_chan_t,
    parameter type b_chan_t = main_b_chan_t,
    parameter type ar_chan_t = main_ar_chan_t,
    parameter type r_chan_t = main_r_chan_t,
    parameter type axi_req_t = main_axi_req_t,
    parameter type axi_rsp_t = main_axi_rsp_t
) (
    // AXI4 master, core clock
    input  logic                                  aclk,
    input  logic                                  aresetn,
    output axi_req_t                              m_axi_req,
    input  axi_rsp_t                              m_axi_rsp,
    // AXI4-Stream slaves, one clock and reset per channel
    input  logic     [ Cfg.NumCh-1:0]             s_clk,
    input  logic     [ Cfg.NumCh-1:0]             s_rstn,
    input  logic     [ Cfg.NumCh-1:0][      31:0] s_axis_tdata,
    input  logic     [ Cfg.NumCh-1:0][       3:0] s_axis_tkeep,
    input  logic     [ Cfg.NumCh-1:0]             s_axis_tlast,
    input  logic     [ Cfg.NumCh-1:0]             s_axis_tvalid,
    output logic     [ Cfg.NumCh-1:0]             s_axis_tready,
    input  logic     [ Cfg.NumCh-1:0][TsBits-1:0] s_ts,
    // Wishbone B4 pipelined slave, control clock
    input  logic                                  wb_clk,
    input  logic                                  wb_rstn,
    input  logic                                  wb_cyc,
    input  logic                                  wb_stb,
    input  logic                                  wb_we,
    input  logic     [WbAddrBits-1:0]             wb_adr,
    input  logic     [          31:0]             wb_dat_w,
    input  logic     [           3:0]             wb_sel,
    output logic     [          31:0]             wb_dat_r,
    output logic                                  wb_ack,
    output logic                                  wb_err,
    output logic                                  wb_stall,
    output logic                                  irq
);

  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned DataBits = Cfg.DataBits;
  localparam int unsigned AddrBits = Cfg.AddrBits;
  localparam int unsigned OffBits = $clog2(Cfg.DataBits / 8);
  localparam int unsigned RowBits = $clog2(Cfg.FifoBytes / (Cfg.DataBits / 8));
  localparam int unsigned ChBits = (Cfg.NumCh > 1) ? $clog2(Cfg.NumCh) : 1;
  localparam int unsigned SlotBits = $clog2(Cfg.WrSlots + 1);

  // The AXI types are parameters of their own: every width must agree with Cfg, and the
  // ID must carry the channel number.
  localparam aw_chan_t AwProbe = '0;
  localparam w_chan_t WProbe = '0;
  localparam b_chan_t BProbe = '0;
  localparam ar_chan_t ArProbe = '0;
  localparam r_chan_t RProbe = '0;
  localparam int unsigned WStrbBits = $bits(WProbe.strb);
  localparam int unsigned WDataBits = $bits(WProbe.data);
  localparam int unsigned ReqBits = $bits(aw_chan_t) + $bits(w_chan_t) + $bits(ar_chan_t) + 5;
  localparam int unsigned RspBits = $bits(b_chan_t) + $bits(r_chan_t) + 5;

  if ($bits(AwProbe.id) != Cfg.IdBits || $bits(AwProbe.addr) != Cfg.AddrBits) begin : gen_aw_check
    $error("fdm_top: AW ID or address width disagrees with Cfg");
  end
  if (WDataBits != Cfg.DataBits || WStrbBits != Cfg.DataBits / 8) begin : gen_w_check
    $error("fdm_top: W data or strobe width disagrees with Cfg");
  end
  if ($bits(BProbe.id) != Cfg.IdBits) begin : gen_b_check
    $error("fdm_top: B ID width disagrees with Cfg");
  end
  if ($bits(ArProbe.id) != Cfg.IdBits || $bits(ArProbe.addr) != Cfg.AddrBits) begin : gen_ar_check
    $error("fdm_top: AR ID or address width disagrees with Cfg");
  end
  if ($bits(RProbe.id) != Cfg.IdBits || $bits(RProbe.data) != Cfg.DataBits) begin : gen_r_check
    $error("fdm_top: R ID or data width disagrees with Cfg");
  end
  if ($bits(axi_req_t) != ReqBits || $bits(axi_rsp_t) != RspBits) begin : gen_bundle_check
    $error("fdm_top: AXI request or response bundle is not built from the channel types");
  end
  if (Cfg.IdBits < ChBits) begin : gen_id_check
    $error("fdm_top: AXI ID narrower than the channel number");
  end

  // ---------------------------------------------------------------------------
  // Resets. aresetn is a closed loop (fdm_rst_seq): every domain's block-reset group is
  // seen in reset before the core leaves it. The other resets reach other domains as levels.
  // ---------------------------------------------------------------------------
  logic             a_rst_n;  // core; request to the control domain's block-reset group
  logic [NumCh-1:0] a_ch_rst_n;  // channel i: core FIFO half; request to stream i and counters
  logic             w_rst_n;  // control: registers, irq, Wishbone responses
  logic             w_port_rst_n;  // control: Wishbone port and irq (wb_rstn at once)
  logic             w_blk_rst_n;  // control: snapshot ends (block reset)
  logic [NumCh-1:0] w_cnt_rst_n;  // control: counter end of channel i (block reset)
  logic [NumCh-1:0] s_blk_rst_n;  // stream i: crossing ends and counters (block reset)
  logic [NumCh-1:0] s_frm_rst_n;  // stream i: monitor, skid, packer framing
  logic [NumCh-1:0] s_frm_taken_n;  // stream i: 0 from s_rstn[i] until framing reset released
  logic             wb_up;  // core view: control domain out of reset
  logic [NumCh-1:0] s_up;  // core view: stream i framing out of reset
  logic [NumCh-1:0] ch_up;  // core view: stream i framing up and channel i out of reset
  logic [NumCh-1:0] s_up_wb;  // control view: stream i has taken its framing reset

  fdm_rst_seq #(
      .NumCh(NumCh)
  ) u_rst_seq (
      .clk_i       (aclk),
      .rst_ni      (aresetn),
      .s_blk_rst_ni(s_blk_rst_n),
      .w_blk_rst_ni(w_blk_rst_n),
      .core_rst_no (a_rst_n),
      .ch_rst_no   (a_ch_rst_n)
  );

  // The Wishbone port is initialized at the first edge after wb_rstn. The register file
  // and the snapshot ends assert on a wb_clk edge: the snapshot ends sample the registers
  // and the registers sample the snapshots (reset-domain crossing both ways).
  fdm_rst_sync u_w_port_rst_sync (
      .clk_i (wb_clk),
      .rst_ni(wb_rstn),
      .rst_no(w_port_rst_n)
  );

  fdm_rst_sync #(
      .SyncAssert(1'b1)
  ) u_w_rst_sync (
      .clk_i (wb_clk),
      .rst_ni(w_port_rst_n),
      .rst_no(w_rst_n)
  );

  // wb_rstn leaves the snapshot ends alone, so reads after it return the last delivered
  // core and stream state rather than reset values.
  fdm_rst_sync #(
      .SyncAssert(1'b1)
  ) u_w_blk_rst_sync (
      .clk_i (wb_clk),
      .rst_ni(a_rst_n),
      .rst_no(w_blk_rst_n)
  );

  // Levels come from the source domain's synchronized reset, not the pin, so one
  // synchronizer decides whether a runt pulse happened and every domain agrees.
  fdm_rst_level u_wb_up (
      .clk_i     (aclk),
      .rst_ni    (a_rst_n),
      .src_rst_ni(w_rst_n),
      .up_o      (wb_up)
  );

  for (genvar i = 0; i < NumCh; i++) begin : gen_s_rst
    // Both stream reset groups assert on an s_clk edge: the other group keeps running
    // and samples their flops (reset-domain crossing), and TREADY is one of them.
    fdm_rst_sync #(
        .SyncAssert(1'b1)
    ) u_blk_rst_sync (
        .clk_i (s_clk[i]),
        .rst_ni(a_ch_rst_n[i]),
        .rst_no(s_blk_rst_n[i])
    );

    // The counter end resets with its source, from the same request.
    fdm_rst_sync #(
        .SyncAssert(1'b1)
    ) u_w_cnt_rst_sync (
        .clk_i (wb_clk),
        .rst_ni(a_ch_rst_n[i]),
        .rst_no(w_cnt_rst_n[i])
    );

    fdm_rst_taken u_frm_rst_sync (
        .clk_i   (s_clk[i]),
        .rst_ni  (s_rstn[i]),
        .rst_no  (s_frm_rst_n[i]),
        .taken_no(s_frm_taken_n[i])
    );

    // The core drains and flushes for the framing reset the stream side really took.
    fdm_rst_level u_s_up (
        .clk_i     (aclk),
        .rst_ni    (a_rst_n),
        .src_rst_ni(s_frm_rst_n[i]),
        .up_o      (s_up[i])
    );

    // A channel whose stream clock did not run through the block reset is still in it:
    // to the core that is a framing reset (soft reset, enable refused).
    assign ch_up[i] = s_up[i] && a_ch_rst_n[i];

    // The control domain takes the stream side's taken level: low with the pin, high
    // only once the framing reset has been taken and released, so the core has started
    // that drain before the control domain counts fresh status.
    fdm_rst_level u_s_up_wb (
        .clk_i     (wb_clk),
        .rst_ni    (w_rst_n),
        .src_rst_ni(s_frm_taken_n[i]),
        .up_o      (s_up_wb[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Inter-unit signals
  // ---------------------------------------------------------------------------
  // Control snapshots (core domain) and status
  fdm_ch_ctl_t  [   NumCh-1:0]                 ctl;
  fdm_ch_sts_t  [   NumCh-1:0]                 sts;
  fdm_glb_sts_t                                glb_sts;
  fdm_cnt_t     [   NumCh-1:0]                 cnt;  // stream domain i

  // Channel state from fdm_cpl
  fdm_state_e   [   NumCh-1:0]                 ch_state;
  logic         [   NumCh-1:0]                 ch_run;
  logic         [   NumCh-1:0]                 ch_active;
  logic         [   NumCh-1:0]                 ch_start;
  logic         [   NumCh-1:0]                 ch_flush;
  logic         [   NumCh-1:0]                 flush_done;
  logic         [   NumCh-1:0]                 flush_ack;
  logic         [   NumCh-1:0][   IdxBits-1:0] head;

  // Ring control fields, split out of ctl for the units that take them
  logic         [   NumCh-1:0][  BaseBits-1:0] ring_base;
  logic         [   NumCh-1:0][  Log2Bits-1:0] ring_log2;
  logic         [   NumCh-1:0][   IdxBits-1:0] tail;
  logic         [   NumCh-1:0][WeightBits-1:0] weight;
  logic         [   NumCh-1:0][ BeatsBits-1:0] max_beats;

  // Tokens, fdm_desc -> fdm_pktfifo (core side)
  logic         [   NumCh-1:0]                 tok_push;
  logic         [   NumCh-1:0][   LenBits-1:0] tok_push_len;
  logic         [   NumCh-1:0][   OffBits-1:0] tok_push_off;
  logic         [   NumCh-1:0]                 posted;

  // Head descriptor, fdm_desc -> fdm_burst
  logic         [   NumCh-1:0]                 hd_valid;
  logic         [   NumCh-1:0][  AddrBits-1:0] hd_addr;
  logic         [   NumCh-1:0][   LenBits-1:0] hd_len;
  logic         [   NumCh-1:0][  AddrBits-1:0] hd_rec_addr;
  logic         [   NumCh-1:0]                 hd_pop;

  // fdm_desc -> fdm_cpl
  logic         [   NumCh-1:0]                 poison_valid;
  logic         [   NumCh-1:0][   IdxBits-1:0] poison_idx;
  fdm_cause_e   [   NumCh-1:0]                 poison_cause;
  logic         [   NumCh-1:0]                 overrun;
  logic         [   NumCh-1:0]                 rd_busy;
  logic                                        unexp_r;

  // Packet FIFO core side <-> fdm_burst
  logic         [   NumCh-1:0][     RowBits:0] pub_ptr;
  logic         [   NumCh-1:0]                 st_valid;
  logic         [   NumCh-1:0][     RowBits:0] st_end;
  logic         [   NumCh-1:0][   LenBits-1:0] st_bytes;
  fdm_flags_t   [   NumCh-1:0]                 st_flags;
  logic         [   NumCh-1:0][    TsBits-1:0] st_ts;
  logic         [   NumCh-1:0]                 st_pop;
  logic         [   NumCh-1:0]                 rd_en;
  logic         [   NumCh-1:0][   RowBits-1:0] rd_addr;
  logic         [   NumCh-1:0][  DataBits-1:0] rd_data;
  logic         [   NumCh-1:0]                 free_en;

  // fdm_burst <-> fdm_cpl
  logic                                        rec_valid;
  logic                                        rec_ready;
  logic         [  ChBits-1:0]                 rec_ch;
  logic         [AddrBits-1:0]                 rec_addr;
  logic         [ RecBits-1:0]                 rec_data;
  logic                                        tag_valid;
  logic         [  ChBits-1:0]                 tag_ch;
  logic                                        tag_rec;
  logic                                        tag_last;
  logic         [AddrBits-1:0]                 tag_rec_addr;
  logic         [ LenBits-1:0]                 tag_bytes;
  fdm_flags_t                                  tag_flags;
  logic         [  TsBits-1:0]                 tag_ts;
  logic                                        slot_free;
  logic                                        slot_hand;
  logic         [SlotBits-1:0]                 slot_release;

  // AXI channels
  aw_chan_t                                    axi_aw;
  logic                                        axi_aw_valid;
  w_chan_t                                     axi_w;
  logic                                        axi_w_valid;
  logic         [  ChBits-1:0]                 axi_w_ch;
  logic                                        axi_b_ready;
  ar_chan_t                                    axi_ar;
  logic                                        axi_ar_valid;
  logic                                        axi_r_ready;

  always_comb begin
    m_axi_req          = '0;
    m_axi_req.aw       = axi_aw;
    m_axi_req.aw_valid = axi_aw_valid;
    m_axi_req.w        = axi_w;
    m_axi_req.w_valid  = axi_w_valid;
    m_axi_req.b_ready  = axi_b_ready;
    m_axi_req.ar       = axi_ar;
    m_axi_req.ar_valid = axi_ar_valid;
    m_axi_req.r_ready  = axi_r_ready;
  end

  for (genvar i = 0; i < NumCh; i++) begin : gen_ctl_split
    assign ring_base[i] = ctl[i].ring_base;
    assign ring_log2[i] = ctl[i].ring_log2;
    assign tail[i]      = ctl[i].tail;
    assign weight[i]    = ctl[i].weight;
    assign max_beats[i] = ctl[i].max_beats;
  end

  // ---------------------------------------------------------------------------
  // Per-channel packet path: ingress (stream) and packet FIFO (stream + core)
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NumCh; i++) begin : gen_ch
    // ingress <-> packet FIFO, stream domain
    logic                      s_run;
    logic                      s_stall;
    logic                      s_posted;
    logic       [RuntBits-1:0] s_runt_min;
    logic       [ GapBits-1:0] s_idle_gap;
    logic                      s_flush;
    logic                      tok_valid;
    logic       [ LenBits-1:0] tok_len;
    logic       [ OffBits-1:0] tok_off;
    logic                      tok_pop;
    logic                      pk_valid;
    logic                      pk_ready;
    logic                      pk_first;
    logic                      pk_last;
    logic                      pk_commit;
    logic                      pk_runt;
    logic       [        31:0] pk_data;
    logic       [         2:0] pk_nbytes;
    logic       [ OffBits-1:0] pk_off;
    logic       [ LenBits-1:0] pk_bytes;
    fdm_flags_t                pk_flags;
    logic       [  TsBits-1:0] pk_ts;

    fdm_ingress #(
        .Cfg(Cfg)
    ) u_ingress (
        .s_clk_i        (s_clk[i]),
        .s_frm_rst_ni   (s_frm_rst_n[i]),
        .s_blk_rst_ni   (s_blk_rst_n[i]),
        .s_axis_tdata_i (s_axis_tdata[i]),
        .s_axis_tkeep_i (s_axis_tkeep[i]),
        .s_axis_tlast_i (s_axis_tlast[i]),
        .s_axis_tvalid_i(s_axis_tvalid[i]),
        .s_axis_tready_o(s_axis_tready[i]),
        .ts_i           (s_ts[i]),
        .run_i          (s_run),
        .stall_i        (s_stall),
        .posted_i       (s_posted),
        .runt_min_i     (s_runt_min),
        .idle_gap_i     (s_idle_gap),
        .flush_i        (s_flush),
        .tok_valid_i    (tok_valid),
        .tok_len_i      (tok_len),
        .tok_off_i      (tok_off),
        .tok_pop_o      (tok_pop),
        .pk_valid_o     (pk_valid),
        .pk_ready_i     (pk_ready),
        .pk_first_o     (pk_first),
        .pk_last_o      (pk_last),
        .pk_commit_o    (pk_commit),
        .pk_runt_o      (pk_runt),
        .pk_data_o      (pk_data),
        .pk_nbytes_o    (pk_nbytes),
        .pk_off_o       (pk_off),
        .pk_bytes_o     (pk_bytes),
        .pk_flags_o     (pk_flags),
        .pk_ts_o        (pk_ts),
        .cnt_o          (cnt[i])
    );

    fdm_pktfifo #(
        .Cfg(Cfg)
    ) u_pktfifo (
        .s_clk_i       (s_clk[i]),
        .s_blk_rst_ni  (s_blk_rst_n[i]),
        .s_frm_rst_ni  (s_frm_rst_n[i]),
        .pk_valid_i    (pk_valid),
        .pk_ready_o    (pk_ready),
        .pk_first_i    (pk_first),
        .pk_last_i     (pk_last),
        .pk_commit_i   (pk_commit),
        .pk_runt_i     (pk_runt),
        .pk_data_i     (pk_data),
        .pk_nbytes_i   (pk_nbytes),
        .pk_off_i      (pk_off),
        .pk_bytes_i    (pk_bytes),
        .pk_flags_i    (pk_flags),
        .pk_ts_i       (pk_ts),
        .tok_valid_o   (tok_valid),
        .tok_len_o     (tok_len),
        .tok_off_o     (tok_off),
        .tok_pop_i     (tok_pop),
        .s_run_o       (s_run),
        .s_stall_o     (s_stall),
        .s_posted_o    (s_posted),
        .s_runt_min_o  (s_runt_min),
        .s_idle_gap_o  (s_idle_gap),
        .s_flush_o     (s_flush),
        .aclk_i        (aclk),
        .a_rst_ni      (a_ch_rst_n[i]),
        .ctl_run_i     (ch_run[i]),
        .ctl_stall_i   (ctl[i].stall),
        .ctl_posted_i  (posted[i]),
        .ctl_runt_min_i(ctl[i].runt_min),
        .ctl_idle_gap_i(ctl[i].idle_gap),
        .tok_push_i    (tok_push[i]),
        .tok_push_len_i(tok_push_len[i]),
        .tok_push_off_i(tok_push_off[i]),
        .pub_ptr_o     (pub_ptr[i]),
        .st_valid_o    (st_valid[i]),
        .st_end_o      (st_end[i]),
        .st_bytes_o    (st_bytes[i]),
        .st_flags_o    (st_flags[i]),
        .st_ts_o       (st_ts[i]),
        .st_pop_i      (st_pop[i]),
        .rd_en_i       (rd_en[i]),
        .rd_addr_i     (rd_addr[i]),
        .rd_data_o     (rd_data[i]),
        .free_en_i     (free_en[i]),
        .flush_req_i   (ch_flush[i]),
        .flush_done_o  (flush_done[i]),
        .flush_ack_o   (flush_ack[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Core: descriptors, bursts, completion
  // ---------------------------------------------------------------------------
  fdm_desc #(
      .Cfg      (Cfg),
      .ar_chan_t(ar_chan_t),
      .r_chan_t (r_chan_t)
  ) u_desc (
      .aclk_i        (aclk),
      .a_rst_ni      (a_rst_n),
      .ar_o          (axi_ar),
      .ar_valid_o    (axi_ar_valid),
      .ar_ready_i    (m_axi_rsp.ar_ready),
      .r_i           (m_axi_rsp.r),
      .r_valid_i     (m_axi_rsp.r_valid),
      .r_ready_o     (axi_r_ready),
      .ch_state_i    (ch_state),
      .ch_start_i    (ch_start),
      .ch_flush_i    (ch_flush),
      .ring_base_i   (ring_base),
      .ring_log2_i   (ring_log2),
      .tail_i        (tail),
      .head_i        (head),
      .tok_push_o    (tok_push),
      .tok_len_o     (tok_push_len),
      .tok_off_o     (tok_push_off),
      .posted_o      (posted),
      .hd_valid_o    (hd_valid),
      .hd_addr_o     (hd_addr),
      .hd_len_o      (hd_len),
      .hd_rec_addr_o (hd_rec_addr),
      .hd_pop_i      (hd_pop),
      .poison_valid_o(poison_valid),
      .poison_idx_o  (poison_idx),
      .poison_cause_o(poison_cause),
      .overrun_o     (overrun),
      .rd_busy_o     (rd_busy),
      .unexp_r_o     (unexp_r)
  );

  fdm_burst #(
      .Cfg      (Cfg),
      .aw_chan_t(aw_chan_t),
      .w_chan_t (w_chan_t)
  ) u_burst (
      .aclk_i        (aclk),
      .a_rst_ni      (a_rst_n),
      .aw_o          (axi_aw),
      .aw_valid_o    (axi_aw_valid),
      .aw_ready_i    (m_axi_rsp.aw_ready),
      .w_o           (axi_w),
      .w_valid_o     (axi_w_valid),
      .w_ready_i     (m_axi_rsp.w_ready),
      .w_ch_o        (axi_w_ch),
      .ch_state_i    (ch_state),
      .ch_active_i   (ch_active),
      .ch_flush_i    (ch_flush),
      .weight_i      (weight),
      .max_beats_i   (max_beats),
      .hd_valid_i    (hd_valid),
      .hd_addr_i     (hd_addr),
      .hd_len_i      (hd_len),
      .hd_rec_addr_i (hd_rec_addr),
      .hd_pop_o      (hd_pop),
      .pub_ptr_i     (pub_ptr),
      .st_valid_i    (st_valid),
      .st_end_i      (st_end),
      .st_bytes_i    (st_bytes),
      .st_flags_i    (st_flags),
      .st_ts_i       (st_ts),
      .st_pop_o      (st_pop),
      .rd_en_o       (rd_en),
      .rd_addr_o     (rd_addr),
      .rd_data_i     (rd_data),
      .free_en_o     (free_en),
      .rec_valid_i   (rec_valid),
      .rec_ready_o   (rec_ready),
      .rec_ch_i      (rec_ch),
      .rec_addr_i    (rec_addr),
      .rec_data_i    (rec_data),
      .tag_valid_o   (tag_valid),
      .tag_ch_o      (tag_ch),
      .tag_rec_o     (tag_rec),
      .tag_last_o    (tag_last),
      .tag_rec_addr_o(tag_rec_addr),
      .tag_bytes_o   (tag_bytes),
      .tag_flags_o   (tag_flags),
      .tag_ts_o      (tag_ts),
      .slot_free_i   (slot_free),
      .slot_hand_i   (slot_hand),
      .slot_release_i(slot_release)
  );

  fdm_cpl #(
      .Cfg     (Cfg),
      .b_chan_t(b_chan_t)
  ) u_cpl (
      .aclk_i        (aclk),
      .a_rst_ni      (a_rst_n),
      .b_i           (m_axi_rsp.b),
      .b_valid_i     (m_axi_rsp.b_valid),
      .b_ready_o     (axi_b_ready),
      .aw_done_i     (axi_aw_valid && m_axi_rsp.aw_ready),
      .aw_id_i       (axi_aw.id),
      .wlast_done_i  (axi_w_valid && m_axi_rsp.w_ready && axi_w.last),
      .wlast_ch_i    (axi_w_ch),
      .tag_valid_i   (tag_valid),
      .tag_ch_i      (tag_ch),
      .tag_rec_i     (tag_rec),
      .tag_last_i    (tag_last),
      .tag_rec_addr_i(tag_rec_addr),
      .tag_bytes_i   (tag_bytes),
      .tag_flags_i   (tag_flags),
      .tag_ts_i      (tag_ts),
      .slot_free_o   (slot_free),
      .slot_hand_o   (slot_hand),
      .slot_release_o(slot_release),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .rec_ch_o      (rec_ch),
      .rec_addr_o    (rec_addr),
      .rec_data_o    (rec_data),
      .ctl_i         (ctl),
      .wb_up_i       (wb_up),
      .s_up_i        (ch_up),
      .poison_valid_i(poison_valid),
      .poison_idx_i  (poison_idx),
      .poison_cause_i(poison_cause),
      .overrun_i     (overrun),
      .rd_busy_i     (rd_busy),
      .unexp_r_i     (unexp_r),
      .flush_done_i  (flush_done),
      .flush_ack_i   (flush_ack),
      .ch_state_o    (ch_state),
      .ch_run_o      (ch_run),
      .ch_active_o   (ch_active),
      .ch_start_o    (ch_start),
      .ch_flush_o    (ch_flush),
      .head_o        (head),
      .sts_o         (sts),
      .glb_o         (glb_sts)
  );

  // ---------------------------------------------------------------------------
  // Control: Wishbone registers, snapshots, counters, interrupts
  // ---------------------------------------------------------------------------
  fdm_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .wb_clk_i    (wb_clk),
      .wb_rst_ni   (w_rst_n),
      .port_rst_ni (w_port_rst_n),
      .wb_cyc_i    (wb_cyc),
      .wb_stb_i    (wb_stb),
      .wb_we_i     (wb_we),
      .wb_adr_i    (wb_adr),
      .wb_dat_i    (wb_dat_w),
      .wb_sel_i    (wb_sel),
      .wb_dat_o    (wb_dat_r),
      .wb_ack_o    (wb_ack),
      .wb_err_o    (wb_err),
      .wb_stall_o  (wb_stall),
      .irq_o       (irq),
      .blk_rst_ni  (w_blk_rst_n),
      .cnt_rst_ni  (w_cnt_rst_n),
      .s_up_i      (s_up_wb),
      .aclk_i      (aclk),
      .a_rst_ni    (a_rst_n),
      .ctl_o       (ctl),
      .sts_i       (sts),
      .glb_i       (glb_sts),
      .s_clk_i     (s_clk),
      .s_blk_rst_ni(s_blk_rst_n),
      .cnt_i       (cnt)
  );

endmodule
