// Unit testbench top: one fdm_ingress and one fdm_pktfifo wired as one channel of fdm_top,
// with the packet FIFO's core-side ports and the counters flattened for cocotb.
// FDM_CFG_MIN selects robot-min.
module fdm_pkt_tb
  import fdm_pkg::*;
#(
`ifdef FDM_CFG_MIN
    localparam fdm_cfg_t Cfg = CfgMin,
`else
    localparam fdm_cfg_t Cfg = CfgMain,
`endif
    localparam int unsigned OffBits = $clog2(Cfg.DataBits / 8),
    localparam int unsigned RowBits = $clog2(Cfg.FifoBytes / (Cfg.DataBits / 8))
) (
    // stream side; s0_ names as fdm_tb so the stream source and monitor fit as they are
    input  logic                    s0_clk,
    input  logic                    s0_rstn,
    input  logic [            31:0] s0_axis_tdata,
    input  logic [             3:0] s0_axis_tkeep,
    input  logic                    s0_axis_tlast,
    input  logic                    s0_axis_tvalid,
    output logic                    s0_axis_tready,
    output logic [      TsBits-1:0] s0_ts,
    output logic [     CntBits-1:0] cnt_proto,
    output logic [     CntBits-1:0] cnt_keep,
    output logic [     CntBits-1:0] cnt_trunc,
    output logic [     CntBits-1:0] cnt_no_tlast,
    output logic [     CntBits-1:0] cnt_drop_nodesc,
    output logic [     CntBits-1:0] cnt_drop_runt,
    output logic [     CntBits-1:0] cnt_drop_behind,
    // core side
    input  logic                    aclk,
    input  logic                    aresetn,
    input  logic                    ctl_run,
    input  logic                    ctl_stall,
    input  logic                    ctl_posted,
    input  logic [    RuntBits-1:0] ctl_runt_min,
    input  logic [     GapBits-1:0] ctl_idle_gap,
    input  logic                    tok_push,
    input  logic [     LenBits-1:0] tok_push_len,
    input  logic [     OffBits-1:0] tok_push_off,
    output logic [       RowBits:0] pub_ptr,
    output logic                    st_valid,
    output logic [       RowBits:0] st_end,
    output logic [     LenBits-1:0] st_bytes,
    output logic [    FlagBits-1:0] st_flags,
    output logic [      TsBits-1:0] st_ts,
    input  logic                    st_pop,
    input  logic                    rd_en,
    input  logic [     RowBits-1:0] rd_addr,
    output logic [Cfg.DataBits-1:0] rd_data,
    input  logic                    free_en,
    input  logic                    flush_req,
    output logic                    flush_done,
    output logic                    flush_ack
);

  // Flops start from random values; hold the RTL assertions off until the block reset
  // has been applied and released once. A random initial 1 on aresetn reads as a rising
  // edge at time zero, so that one does not count.
  initial $assertoff;
  always @(posedge aresetn) if ($time > 0) $asserton;

  // Free-running time base, the source of every time stamp.
  logic [TsBits-1:0] ts_q = 64'h0000_1000_0000_0000;
  always_ff @(posedge s0_clk) ts_q <= ts_q + 1;
  assign s0_ts = ts_q;

  // Resets as fdm_top makes them: the block reset reaches the stream domain too,
  // s0_rstn resets the framing only.
  logic a_rst_n;
  logic s_blk_rst_n;
  logic s_frm_rst_n;

  fdm_rst_sync u_a_rst_sync (
    .clk_i (aclk),
    .rst_ni(aresetn),
    .rst_no(a_rst_n)
  );

  fdm_rst_sync u_blk_rst_sync (
    .clk_i (s0_clk),
    .rst_ni(aresetn),
    .rst_no(s_blk_rst_n)
  );

  fdm_rst_sync u_frm_rst_sync (
    .clk_i (s0_clk),
    .rst_ni(s0_rstn),
    .rst_no(s_frm_rst_n)
  );

  logic                s_run;
  logic                s_stall;
  logic                s_posted;
  logic [RuntBits-1:0] s_runt_min;
  logic [ GapBits-1:0] s_idle_gap;
  logic                s_flush;
  logic                tok_valid;
  logic [ LenBits-1:0] tok_len;
  logic [ OffBits-1:0] tok_off;
  logic                tok_pop;
  logic                pk_valid;
  logic                pk_ready;
  logic                pk_first;
  logic                pk_last;
  logic                pk_commit;
  logic                pk_runt;
  logic [        31:0] pk_data;
  logic [         2:0] pk_nbytes;
  logic [ OffBits-1:0] pk_off;
  logic [ LenBits-1:0] pk_bytes;
  fdm_flags_t          pk_flags;
  logic [  TsBits-1:0] pk_ts;
  fdm_cnt_t            cnt;
  fdm_flags_t          st_flags_s;

  fdm_ingress #(
    .Cfg(Cfg)
  ) u_ingress (
    .s_clk_i        (s0_clk),
    .s_frm_rst_ni   (s_frm_rst_n),
    .s_blk_rst_ni   (s_blk_rst_n),
    .s_axis_tdata_i (s0_axis_tdata),
    .s_axis_tkeep_i (s0_axis_tkeep),
    .s_axis_tlast_i (s0_axis_tlast),
    .s_axis_tvalid_i(s0_axis_tvalid),
    .s_axis_tready_o(s0_axis_tready),
    .ts_i           (s0_ts),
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
    .cnt_o          (cnt)
  );

  fdm_pktfifo #(
    .Cfg(Cfg)
  ) u_pktfifo (
    .s_clk_i       (s0_clk),
    .s_blk_rst_ni  (s_blk_rst_n),
    .s_frm_rst_ni  (s_frm_rst_n),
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
    .a_rst_ni      (a_rst_n),
    .ctl_run_i     (ctl_run),
    .ctl_stall_i   (ctl_stall),
    .ctl_posted_i  (ctl_posted),
    .ctl_runt_min_i(ctl_runt_min),
    .ctl_idle_gap_i(ctl_idle_gap),
    .tok_push_i    (tok_push),
    .tok_push_len_i(tok_push_len),
    .tok_push_off_i(tok_push_off),
    .pub_ptr_o     (pub_ptr),
    .st_valid_o    (st_valid),
    .st_end_o      (st_end),
    .st_bytes_o    (st_bytes),
    .st_flags_o    (st_flags_s),
    .st_ts_o       (st_ts),
    .st_pop_i      (st_pop),
    .rd_en_i       (rd_en),
    .rd_addr_i     (rd_addr),
    .rd_data_o     (rd_data),
    .free_en_i     (free_en),
    .flush_req_i   (flush_req),
    .flush_done_o  (flush_done),
    .flush_ack_o   (flush_ack)
  );

  assign st_flags        = st_flags_s;
  assign cnt_proto       = cnt.proto;
  assign cnt_keep        = cnt.keep;
  assign cnt_trunc       = cnt.trunc;
  assign cnt_no_tlast    = cnt.no_tlast;
  assign cnt_drop_nodesc = cnt.drop_nodesc;
  assign cnt_drop_runt   = cnt.drop_runt;
  assign cnt_drop_behind = cnt.drop_behind;

endmodule
