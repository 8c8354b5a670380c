// Gate-level testbench top for Icarus: the synthesized fdm_top_min netlist behind the same
// flat cocotb ports as dv/tb/fdm_tb.sv (robot-min). Icarus does not take fdm_pkg's named
// assignment patterns, so the AXI structs come from the RTL's typedef macro directly.
`include "fdm_axi_typedef.svh"

module fdm_gl_tb (
    input  logic        aclk,
    input  logic        aresetn,
    // AXI4 master, cocotbext-axi names
    output logic [ 7:0] m_axi_awid,
    output logic [63:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic        m_axi_awlock,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic [ 3:0] m_axi_awqos,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 7:0] m_axi_bid,
    input  logic [ 1:0] m_axi_bresp,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    output logic [ 7:0] m_axi_arid,
    output logic [63:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic        m_axi_arlock,
    output logic [ 3:0] m_axi_arcache,
    output logic [ 2:0] m_axi_arprot,
    output logic [ 3:0] m_axi_arqos,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [ 7:0] m_axi_rid,
    input  logic [63:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready,
    // AXI4-Stream slaves of the two channels
    input  logic        s0_clk,
    input  logic        s0_rstn,
    input  logic [31:0] s0_axis_tdata,
    input  logic [ 3:0] s0_axis_tkeep,
    input  logic        s0_axis_tlast,
    input  logic        s0_axis_tvalid,
    output logic        s0_axis_tready,
    output logic [63:0] s0_ts,
    input  logic        s1_clk,
    input  logic        s1_rstn,
    input  logic [31:0] s1_axis_tdata,
    input  logic [ 3:0] s1_axis_tkeep,
    input  logic        s1_axis_tlast,
    input  logic        s1_axis_tvalid,
    output logic        s1_axis_tready,
    output logic [63:0] s1_ts,
    // Inputs of channels 2..7, which FdmEnv ties off; robot-min has none, so they go nowhere
    input  logic        s2_clk,
    input  logic        s2_rstn,
    input  logic        s2_axis_tvalid,
    input  logic        s3_clk,
    input  logic        s3_rstn,
    input  logic        s3_axis_tvalid,
    input  logic        s4_clk,
    input  logic        s4_rstn,
    input  logic        s4_axis_tvalid,
    input  logic        s5_clk,
    input  logic        s5_rstn,
    input  logic        s5_axis_tvalid,
    input  logic        s6_clk,
    input  logic        s6_rstn,
    input  logic        s6_axis_tvalid,
    input  logic        s7_clk,
    input  logic        s7_rstn,
    input  logic        s7_axis_tvalid,
    // Wishbone B4 pipelined
    input  logic        wb_clk,
    input  logic        wb_rstn,
    input  logic        wb_cyc,
    input  logic        wb_stb,
    input  logic        wb_we,
    input  logic [11:0] wb_adr,
    input  logic [31:0] wb_dat_w,
    input  logic [ 3:0] wb_sel,
    output logic [31:0] wb_dat_r,
    output logic        wb_ack,
    output logic        wb_err,
    output logic        wb_stall,
    output logic        irq
);

  `FDM_AXI_TYPEDEF(min, 1, 32, 64)

  min_axi_req_t axi_req;
  min_axi_rsp_t axi_rsp;

  // Free-running time base per stream clock, as in fdm_tb.
  logic [63:0] ts0_q = 64'h0000_1000_0000_0000;
  logic [63:0] ts1_q = 64'h0000_2000_0000_0000;
  always @(posedge s0_clk) ts0_q <= ts0_q + 1;
  always @(posedge s1_clk) ts1_q <= ts1_q + 1;
  assign s0_ts            = ts0_q;
  assign s1_ts            = ts1_q;

  assign m_axi_awid       = {7'd0, axi_req.aw.id};
  assign m_axi_awaddr     = {32'd0, axi_req.aw.addr};
  assign m_axi_awlen      = axi_req.aw.len;
  assign m_axi_awsize     = axi_req.aw.size;
  assign m_axi_awburst    = axi_req.aw.burst;
  assign m_axi_awlock     = axi_req.aw.lock;
  assign m_axi_awcache    = axi_req.aw.cache;
  assign m_axi_awprot     = axi_req.aw.prot;
  assign m_axi_awqos      = axi_req.aw.qos;
  assign m_axi_awvalid    = axi_req.aw_valid;
  assign m_axi_wdata      = axi_req.w.data;
  assign m_axi_wstrb      = axi_req.w.strb;
  assign m_axi_wlast      = axi_req.w.last;
  assign m_axi_wvalid     = axi_req.w_valid;
  assign m_axi_bready     = axi_req.b_ready;
  assign m_axi_arid       = {7'd0, axi_req.ar.id};
  assign m_axi_araddr     = {32'd0, axi_req.ar.addr};
  assign m_axi_arlen      = axi_req.ar.len;
  assign m_axi_arsize     = axi_req.ar.size;
  assign m_axi_arburst    = axi_req.ar.burst;
  assign m_axi_arlock     = axi_req.ar.lock;
  assign m_axi_arcache    = axi_req.ar.cache;
  assign m_axi_arprot     = axi_req.ar.prot;
  assign m_axi_arqos      = axi_req.ar.qos;
  assign m_axi_arvalid    = axi_req.ar_valid;
  assign m_axi_rready     = axi_req.r_ready;

  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready  = m_axi_wready;
  assign axi_rsp.b.id     = m_axi_bid[0];
  assign axi_rsp.b.resp   = m_axi_bresp;
  assign axi_rsp.b_valid  = m_axi_bvalid;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r.id     = m_axi_rid[0];
  assign axi_rsp.r.data   = m_axi_rdata;
  assign axi_rsp.r.resp   = m_axi_rresp;
  assign axi_rsp.r.last   = m_axi_rlast;
  assign axi_rsp.r_valid  = m_axi_rvalid;

  fdm_top_min u_dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_req    (axi_req),
      .m_axi_rsp    (axi_rsp),
      .s_clk        ({s1_clk, s0_clk}),
      .s_rstn       ({s1_rstn, s0_rstn}),
      .s_axis_tdata ({s1_axis_tdata, s0_axis_tdata}),
      .s_axis_tkeep ({s1_axis_tkeep, s0_axis_tkeep}),
      .s_axis_tlast ({s1_axis_tlast, s0_axis_tlast}),
      .s_axis_tvalid({s1_axis_tvalid, s0_axis_tvalid}),
      .s_axis_tready({s1_axis_tready, s0_axis_tready}),
      .s_ts         ({s1_ts, s0_ts}),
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
