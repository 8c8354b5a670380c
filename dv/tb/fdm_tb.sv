// Testbench top: flattens fdm_top's struct ports into plain signals for cocotb.
// Eight stream port sets always exist; those past the configuration's channel count
// are not connected (TREADY low). FDM_CFG_MIN selects robot-min.
`ifdef FDM_CFG_MIN
`define FDM_TB_DATAW 64
`else
`define FDM_TB_DATAW 128
`endif
// One stream port set, named s<i>_* for cocotbext-axi, and its mapping onto the arrays.
`define FDM_TB_STREAM_PORTS(i) \
  input  logic        s``i``_clk, \
  input  logic        s``i``_rstn, \
  input  logic [31:0] s``i``_axis_tdata, \
  input  logic [3:0]  s``i``_axis_tkeep, \
  input  logic        s``i``_axis_tlast, \
  input  logic        s``i``_axis_tvalid, \
  output logic        s``i``_axis_tready, \
  output logic [63:0] s``i``_ts,

`define FDM_TB_STREAM_MAP(i) \
  assign ch_clk[i]    = s``i``_clk; \
  assign ch_rstn[i]   = s``i``_rstn; \
  assign ch_tdata[i]  = s``i``_axis_tdata; \
  assign ch_tkeep[i]  = s``i``_axis_tkeep; \
  assign ch_tlast[i]  = s``i``_axis_tlast; \
  assign ch_tvalid[i] = s``i``_axis_tvalid; \
  assign s``i``_axis_tready = ch_tready[i]; \
  assign s``i``_ts = ch_ts[i];

module fdm_tb
  import fdm_pkg::*;
(
  input  logic         aclk,
  input  logic         aresetn,
  // AXI4 master, cocotbext-axi names
  output logic [7:0]   m_axi_awid,
  output logic [63:0]  m_axi_awaddr,
  output logic [7:0]   m_axi_awlen,
  output logic [2:0]   m_axi_awsize,
  output logic [1:0]   m_axi_awburst,
  output logic         m_axi_awlock,
  output logic [3:0]   m_axi_awcache,
  output logic [2:0]   m_axi_awprot,
  output logic [3:0]   m_axi_awqos,
  output logic         m_axi_awvalid,
  input  logic         m_axi_awready,
  output logic [`FDM_TB_DATAW-1:0] m_axi_wdata,
  output logic [`FDM_TB_DATAW/8-1:0] m_axi_wstrb,
  output logic         m_axi_wlast,
  output logic         m_axi_wvalid,
  input  logic         m_axi_wready,
  input  logic [7:0]   m_axi_bid,
  input  logic [1:0]   m_axi_bresp,
  input  logic         m_axi_bvalid,
  output logic         m_axi_bready,
  output logic [7:0]   m_axi_arid,
  output logic [63:0]  m_axi_araddr,
  output logic [7:0]   m_axi_arlen,
  output logic [2:0]   m_axi_arsize,
  output logic [1:0]   m_axi_arburst,
  output logic         m_axi_arlock,
  output logic [3:0]   m_axi_arcache,
  output logic [2:0]   m_axi_arprot,
  output logic [3:0]   m_axi_arqos,
  output logic         m_axi_arvalid,
  input  logic         m_axi_arready,
  input  logic [7:0]   m_axi_rid,
  input  logic [`FDM_TB_DATAW-1:0] m_axi_rdata,
  input  logic [1:0]   m_axi_rresp,
  input  logic         m_axi_rlast,
  input  logic         m_axi_rvalid,
  output logic         m_axi_rready,
  // AXI4-Stream slaves; s<i>_ts is the time base the testbench drives into s_ts
  `FDM_TB_STREAM_PORTS(0)
  `FDM_TB_STREAM_PORTS(1)
  `FDM_TB_STREAM_PORTS(2)
  `FDM_TB_STREAM_PORTS(3)
  `FDM_TB_STREAM_PORTS(4)
  `FDM_TB_STREAM_PORTS(5)
  `FDM_TB_STREAM_PORTS(6)
  `FDM_TB_STREAM_PORTS(7)
  // Wishbone B4 pipelined
  input  logic         wb_clk,
  input  logic         wb_rstn,
  input  logic         wb_cyc,
  input  logic         wb_stb,
  input  logic         wb_we,
  input  logic [11:0]  wb_adr,
  input  logic [31:0]  wb_dat_w,
  input  logic [3:0]   wb_sel,
  output logic [31:0]  wb_dat_r,
  output logic         wb_ack,
  output logic         wb_err,
  output logic         wb_stall,
  output logic         irq
);

`ifdef FDM_CFG_MIN
  localparam fdm_cfg_t Cfg = CfgMin;
  typedef min_aw_chan_t aw_chan_t;
  typedef min_w_chan_t  w_chan_t;
  typedef min_b_chan_t  b_chan_t;
  typedef min_ar_chan_t ar_chan_t;
  typedef min_r_chan_t  r_chan_t;
  typedef min_axi_req_t axi_req_t;
  typedef min_axi_rsp_t axi_rsp_t;
`else
  localparam fdm_cfg_t Cfg = CfgMain;
  typedef main_aw_chan_t aw_chan_t;
  typedef main_w_chan_t  w_chan_t;
  typedef main_b_chan_t  b_chan_t;
  typedef main_ar_chan_t ar_chan_t;
  typedef main_r_chan_t  r_chan_t;
  typedef main_axi_req_t axi_req_t;
  typedef main_axi_rsp_t axi_rsp_t;
`endif

  localparam int unsigned NumCh = Cfg.NumCh;

  // Flops start from random values; hold the RTL assertions off until the block reset
  // has been applied and released once.
  initial $assertoff;
  // A random initial 1 on aresetn reads as an edge at time 0: skip that one.
  always @(posedge aresetn) if ($time > 0) $asserton;
  // A backdoor deposit (the wrap tests) jumps over the invariants that it breaks: the
  // test raises this around the deposit.
  logic tb_assert_off = 1'b0;
  always @(posedge tb_assert_off) $assertoff;
  always @(negedge tb_assert_off) $asserton;

  logic [7:0]        ch_clk;
  logic [7:0]        ch_rstn;
  logic [7:0][31:0]  ch_tdata;
  logic [7:0][3:0]   ch_tkeep;
  logic [7:0]        ch_tlast;
  logic [7:0]        ch_tvalid;
  logic [7:0]        ch_tready;
  logic [7:0][63:0]  ch_ts;

  `FDM_TB_STREAM_MAP(0)
  `FDM_TB_STREAM_MAP(1)
  `FDM_TB_STREAM_MAP(2)
  `FDM_TB_STREAM_MAP(3)
  `FDM_TB_STREAM_MAP(4)
  `FDM_TB_STREAM_MAP(5)
  `FDM_TB_STREAM_MAP(6)
  `FDM_TB_STREAM_MAP(7)

  // Free-running time base per stream clock, the source of every time stamp.
  for (genvar i = 0; i < 8; i++) begin : gen_ts
    logic [63:0] ts_q = 64'h0000_1000_0000_0000 * (i + 1);
    always_ff @(posedge ch_clk[i]) ts_q <= ts_q + 1;
    assign ch_ts[i] = ts_q;
  end

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  assign m_axi_awid    = 8'(axi_req.aw.id);
  assign m_axi_awaddr  = 64'(axi_req.aw.addr);
  assign m_axi_awlen   = axi_req.aw.len;
  assign m_axi_awsize  = axi_req.aw.size;
  assign m_axi_awburst = axi_req.aw.burst;
  assign m_axi_awlock  = axi_req.aw.lock;
  assign m_axi_awcache = axi_req.aw.cache;
  assign m_axi_awprot  = axi_req.aw.prot;
  assign m_axi_awqos   = axi_req.aw.qos;
  assign m_axi_awvalid = axi_req.aw_valid;
  assign m_axi_wdata   = axi_req.w.data;
  assign m_axi_wstrb   = axi_req.w.strb;
  assign m_axi_wlast   = axi_req.w.last;
  assign m_axi_wvalid  = axi_req.w_valid;
  assign m_axi_bready  = axi_req.b_ready;
  assign m_axi_arid    = 8'(axi_req.ar.id);
  assign m_axi_araddr  = 64'(axi_req.ar.addr);
  assign m_axi_arlen   = axi_req.ar.len;
  assign m_axi_arsize  = axi_req.ar.size;
  assign m_axi_arburst = axi_req.ar.burst;
  assign m_axi_arlock  = axi_req.ar.lock;
  assign m_axi_arcache = axi_req.ar.cache;
  assign m_axi_arprot  = axi_req.ar.prot;
  assign m_axi_arqos   = axi_req.ar.qos;
  assign m_axi_arvalid = axi_req.ar_valid;
  assign m_axi_rready  = axi_req.r_ready;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = m_axi_awready;
    axi_rsp.w_ready  = m_axi_wready;
    axi_rsp.b.id     = $bits(axi_rsp.b.id)'(m_axi_bid);
    axi_rsp.b.resp   = m_axi_bresp;
    axi_rsp.b_valid  = m_axi_bvalid;
    axi_rsp.ar_ready = m_axi_arready;
    axi_rsp.r.id     = $bits(axi_rsp.r.id)'(m_axi_rid);
    axi_rsp.r.data   = m_axi_rdata;
    axi_rsp.r.resp   = m_axi_rresp;
    axi_rsp.r.last   = m_axi_rlast;
    axi_rsp.r_valid  = m_axi_rvalid;
  end


  fdm_top #(
    .Cfg      (Cfg),
    .aw_chan_t(aw_chan_t),
    .w_chan_t (w_chan_t),
    .b_chan_t (b_chan_t),
    .ar_chan_t(ar_chan_t),
    .r_chan_t (r_chan_t),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_dut (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .m_axi_req    (axi_req),
    .m_axi_rsp    (axi_rsp),
    .s_clk        (ch_clk[NumCh-1:0]),
    .s_rstn       (ch_rstn[NumCh-1:0]),
    .s_axis_tdata (ch_tdata[NumCh-1:0]),
    .s_axis_tkeep (ch_tkeep[NumCh-1:0]),
    .s_axis_tlast (ch_tlast[NumCh-1:0]),
    .s_axis_tvalid(ch_tvalid[NumCh-1:0]),
    .s_axis_tready(ch_tready[NumCh-1:0]),
    .s_ts         (ch_ts[NumCh-1:0]),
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

  if (NumCh < 8) begin : gen_unused
    assign ch_tready[7:NumCh] = '0;
  end

endmodule
