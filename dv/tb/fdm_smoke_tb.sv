// Self-checking smoke test of robot-main for a plain Verilator run (the FuseSoC sim target):
// reset, then the identity and capability registers and a channel register over Wishbone.
module fdm_smoke_tb
  import fdm_pkg::*;
;
  // Expected values as the specification's register tables give them.
  localparam logic [31:0] IdFdma = 32'h4644_4d41;
  localparam logic [31:0] Version100 = 32'h0001_0000;
  localparam logic [31:0] Caps0Main = 32'h1028_1008;
  localparam logic [31:0] Caps1Main = 32'h0fe0_0800;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCaps0 = 12'h008;
  localparam logic [11:0] AddrCaps1 = 12'h00c;
  localparam logic [11:0] AddrCh1Tail = 12'h198;
  localparam logic [11:0] AddrUnmapped = 12'h020;
  localparam int unsigned NumCh = CfgMain.NumCh;

  logic                                 aclk = 1'b0;
  logic                                 wb_clk = 1'b0;
  logic          [     NumCh-1:0]       s_clk = '0;
  logic                                 aresetn = 1'b0;
  logic                                 wb_rstn = 1'b0;
  logic          [     NumCh-1:0]       s_rstn = '0;
  main_axi_req_t                        axi_req;
  main_axi_rsp_t                        axi_rsp;
  logic          [     NumCh-1:0]       tready;
  logic          [     NumCh-1:0][63:0] ts = '0;
  logic                                 wb_cyc = 1'b0;
  logic                                 wb_stb = 1'b0;
  logic                                 wb_we = 1'b0;
  logic          [WbAddrBits-1:0]       wb_adr = '0;
  logic          [          31:0]       wb_dat_w = '0;
  logic          [           3:0]       wb_sel = 4'hf;
  logic          [          31:0]       wb_dat_r;
  logic                                 wb_ack;
  logic                                 wb_err;
  logic                                 wb_stall;
  logic                                 irq;
  int unsigned                          failures = 0;

  always #1ns aclk = !aclk;  // 500 MHz
  always #2.5ns s_clk = ~s_clk;  // 200 MHz
  always #5ns wb_clk = !wb_clk;  // 100 MHz

  assign axi_rsp = '0;  // no memory: nothing is enabled, so the block never issues AW or AR

  fdm_top u_dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .m_axi_req    (axi_req),
      .m_axi_rsp    (axi_rsp),
      .s_clk        (s_clk),
      .s_rstn       (s_rstn),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast ('0),
      .s_axis_tvalid('0),
      .s_axis_tready(tready),
      .s_ts         (ts),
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

  // One Wishbone cycle; returns ERR, read data in rdata.
  task automatic wb_access(input logic we, input logic [11:0] adr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output logic err);
    @(posedge wb_clk);
    wb_cyc <= 1'b1;
    wb_stb <= 1'b1;
    wb_we <= we;
    wb_adr <= adr;
    wb_dat_w <= wdata;
    do @(posedge wb_clk); while (wb_stall);
    wb_stb <= 1'b0;
    while (!(wb_ack || wb_err)) @(posedge wb_clk);
    rdata = wb_dat_r;
    err   = wb_err;
    wb_cyc <= 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] adr, input logic [31:0] want);
    logic [31:0] rdata;
    logic        err;
    wb_access(1'b0, adr, '0, rdata, err);
    if (err || rdata !== want) begin
      $display("FAIL read %03h: %08h err=%0d, expected %08h", adr, rdata, err, want);
      failures++;
    end
  endtask

  initial begin
    logic [31:0] rdata;
    logic        err;
    repeat (8) @(posedge wb_clk);
    aresetn = 1'b1;
    wb_rstn = 1'b1;
    s_rstn  = '1;
    repeat (40) @(posedge wb_clk);  // software waits for CTRL.soft_reset = 0; 15 cycles at power-up
    expect_read(AddrId, IdFdma);
    expect_read(AddrVersion, Version100);
    expect_read(AddrCaps0, Caps0Main);
    expect_read(AddrCaps1, Caps1Main);
    wb_access(1'b1, AddrCh1Tail, 32'h0001_2345, rdata, err);
    if (err) begin
      $display("FAIL write TAIL of channel 1: ERR");
      failures++;
    end
    expect_read(AddrCh1Tail, 32'h0000_2345);  // TAIL keeps the low 16 bits
    wb_access(1'b0, AddrUnmapped, '0, rdata, err);
    if (!err) begin
      $display("FAIL read of unmapped %03h: ACK, expected ERR", AddrUnmapped);
      failures++;
    end
    if (axi_req.aw_valid || axi_req.ar_valid || irq) begin
      $display("FAIL the idle block drives AW, AR or irq");
      failures++;
    end
    if (failures != 0) $fatal(1, "fdm_smoke_tb: %0d failures", failures);
    $display("fdm_smoke_tb: 1 passed, 0 failed");
    $finish;
  end

  initial begin
    #100us;
    $fatal(1, "fdm_smoke_tb: time-out");
  end

endmodule
