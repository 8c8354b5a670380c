// robot-min configuration of Fafnir-DMA: two channels, 64-bit data, 32-bit addresses,
// 1 KiB FIFOs, four writes in flight. Same ports as fdm_top with the min_* AXI types.
module fdm_top_min
  import fdm_pkg::*;
(
    input  logic                                        aclk,
    input  logic                                        aresetn,
    output min_axi_req_t                                m_axi_req,
    input  min_axi_rsp_t                                m_axi_rsp,
    input  logic         [CfgMin.NumCh-1:0]             s_clk,
    input  logic         [CfgMin.NumCh-1:0]             s_rstn,
    input  logic         [CfgMin.NumCh-1:0][      31:0] s_axis_tdata,
    input  logic         [CfgMin.NumCh-1:0][       3:0] s_axis_tkeep,
    input  logic         [CfgMin.NumCh-1:0]             s_axis_tlast,
    input  logic         [CfgMin.NumCh-1:0]             s_axis_tvalid,
    output logic         [CfgMin.NumCh-1:0]             s_axis_tready,
    input  logic         [CfgMin.NumCh-1:0][TsBits-1:0] s_ts,
    input  logic                                        wb_clk,
    input  logic                                        wb_rstn,
    input  logic                                        wb_cyc,
    input  logic                                        wb_stb,
    input  logic                                        wb_we,
    input  logic         [  WbAddrBits-1:0]             wb_adr,
    input  logic         [            31:0]             wb_dat_w,
    input  logic         [             3:0]             wb_sel,
    output logic         [            31:0]             wb_dat_r,
    output logic                                        wb_ack,
    output logic                                        wb_err,
    output logic                                        wb_stall,
    output logic                                        irq
);

  fdm_top #(
      .Cfg      (CfgMin),
      .aw_chan_t(min_aw_chan_t),
      .w_chan_t (min_w_chan_t),
      .b_chan_t (min_b_chan_t),
      .ar_chan_t(min_ar_chan_t),
      .r_chan_t (min_r_chan_t),
      .axi_req_t(min_axi_req_t),
      .axi_rsp_t(min_axi_rsp_t)
  ) u_top (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .s_clk        (s_clk),
      .s_rstn       (s_rstn),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_ts         (s_ts),
      .wb_clk       (wb_clk),
      .wb_rstn      (wb_rstn),
      .wb_cyc       (wb_cyc),
      .wb_stb       (wb_stb),
      .wb_we        (wb_we),
      .wb_adr       (wb_adr),
      .wb_dat_w     (wb_dat_w),
      .wb_sel       (wb_sel),
      .wb_dat_r     (wb_dat_r),
      .wb_ack       (wb_ack),
      .wb_err       (wb_err),
      .wb_stall     (wb_stall),
      .irq          (irq)
  );

endmodule
