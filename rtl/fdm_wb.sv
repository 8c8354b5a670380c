// Control plane: Wishbone B4 pipelined 32-bit slave, global registers, per-channel
// pages with their snapshots to and from the core, interrupt status and irq.
module fdm_wb
  import fdm_pkg::*;
  import fdm_regs_pkg::*;
#(
    parameter fdm_cfg_t Cfg = CfgMain
) (
    // Wishbone, control domain
    input  logic                          wb_clk_i,
    /* verilator lint_off SYNCASYNCNET */  // synchronous use is only in disable iff
    input  logic                          wb_rst_ni,
    input  logic                          port_rst_ni,   // wb_rstn at once: port and irq
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          wb_cyc_i,
    input  logic                          wb_stb_i,
    input  logic                          wb_we_i,
    input  logic         [WbAddrBits-1:0] wb_adr_i,
    input  logic         [          31:0] wb_dat_i,
    input  logic         [           3:0] wb_sel_i,
    output logic         [          31:0] wb_dat_o,
    output logic                          wb_ack_o,
    output logic                          wb_err_o,
    output logic                          wb_stall_o,
    output logic                          irq_o,
    /* verilator lint_off SYNCASYNCNET */  // also the core-down level of the pages
    input  logic                          blk_rst_ni,    // block reset: snapshot ends
    /* verilator lint_on SYNCASYNCNET */
    input  logic         [ Cfg.NumCh-1:0] cnt_rst_ni,    // block reset: counter ends
    input  logic         [ Cfg.NumCh-1:0] s_up_i,        // 0 while stream i is in reset
    // Core domain
    input  logic                          aclk_i,
    /* verilator lint_off SYNCASYNCNET */  // synchronous use is only in disable iff
    input  logic                          a_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output fdm_ch_ctl_t  [ Cfg.NumCh-1:0] ctl_o,
    input  fdm_ch_sts_t  [ Cfg.NumCh-1:0] sts_i,
    input  fdm_glb_sts_t                  glb_i,
    // Stream domains
    input  logic         [ Cfg.NumCh-1:0] s_clk_i,
    input  logic         [ Cfg.NumCh-1:0] s_blk_rst_ni,
    input  fdm_cnt_t     [ Cfg.NumCh-1:0] cnt_i
);

  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned ChBits = (NumCh > 1) ? $clog2(NumCh) : 1;
  localparam int unsigned BeatBytes = Cfg.DataBits / 8;
  localparam int unsigned GlbOffBits = 8;  // 0x100 bytes of global page
  localparam int unsigned ChOffBits = 7;  // 0x80 bytes per channel page
  localparam int unsigned PageBits = WbAddrBits - ChOffBits;
  localparam int unsigned FirstChPage = 32'(ChBase) >> ChOffBits;
  localparam int unsigned IrqErrLsb = 16;  // IRQ_STATUS [16+i]: error of channel i
  localparam int unsigned TimePreBits = 16;
  localparam int unsigned GlbBits = $bits(fdm_glb_sts_t);

  localparam logic [31:0] ChMask = 32'((64'd1 << NumCh) - 1);
  localparam logic [31:0] IrqMask = (ChMask << IrqErrLsb) | ChMask;
  localparam logic [31:0] Caps0 = {8'(Cfg.WrSlots), 8'(Cfg.AddrBits), 8'(BeatBytes), 8'(NumCh)};
  localparam logic [31:0] Caps1 = {
    16'(runt_min_limit(Cfg.DataBits, Cfg.FifoBytes)),
    16'(max_burst_limit(Cfg.DataBits, Cfg.FifoBytes))
  };

  // ---------------------------------------------------------------------------
  // Request decode. Every accepted request is answered in the next cycle, and the
  // master takes every response, so nothing ever waits: STALL is high only while
  // this domain is in reset (and the first cycle after it).
  // ---------------------------------------------------------------------------
  // The port flops take wb_rstn at once (initialized by the next edge); the register
  // file takes it on an edge two cycles later, as the control snapshots sample it. The
  // register side has its own STALL copy, so no asynchronous reset reaches its write
  // enables; a request it takes while the port is already in reset gets no response and
  // is undone by the reset.
  logic                      stall_q;  // port
  logic                      reg_stall_q;  // register side
  logic                      ack_q;
  logic                      err_q;
  logic [        31:0]       rdata_q;

  logic                      port_acc;  // accepted by the port: answered
  logic                      acc;  // accepted by the register file
  logic                      aligned;
  logic                      glb_page;
  logic [PageBits-1:0]       ch_num;
  logic                      ch_valid;
  logic [  ChBits-1:0]       ch_idx;
  logic [        31:0]       wmask;
  logic [        31:0]       glb_rdata;
  logic                      glb_err;
  logic [        31:0]       glb_merged;
  logic [        31:0]       rdata;
  logic                      err;

  logic [   NumCh-1:0][31:0] ch_rdata;
  logic [   NumCh-1:0]       ch_err;
  logic [   NumCh-1:0]       ch_acc;
  logic [   NumCh-1:0]       ch_cpl_irq;
  logic [   NumCh-1:0]       ch_err_irq;

  assign port_acc = wb_cyc_i && wb_stb_i && !stall_q;
  assign acc      = wb_cyc_i && wb_stb_i && !reg_stall_q;
  assign aligned  = (wb_adr_i[1:0] == 2'b00);
  assign glb_page = (wb_adr_i < ChBase);
  assign ch_num   = wb_adr_i[WbAddrBits-1:ChOffBits] - PageBits'(FirstChPage);
  assign ch_valid = !glb_page && (ch_num < PageBits'(NumCh));
  assign ch_idx   = ch_num[ChBits-1:0];

  for (genvar b = 0; b < 4; b++) begin : gen_wmask
    assign wmask[8*b+:8] = {8{wb_sel_i[b]}};
  end

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  logic         [           31:0] irq_status_q;
  logic         [           31:0] irq_enable_q;
  logic         [TimePreBits-1:0] time_pre_q;
  logic         [TimePreBits-1:0] pre_count_q;
  logic                           tick_q;
  logic                           irq_q;  // port
  fdm_glb_sts_t                   glb_sts;

  logic         [           31:0] irq_set;
  logic         [           31:0] irq_clear;
  logic         [           31:0] irq_status_d;
  logic         [           31:0] irq_enable_d;

  always_comb begin
    glb_rdata = '0;
    glb_err   = 1'b0;
    unique case (wb_adr_i[GlbOffBits-1:0])
      RegId[GlbOffBits-1:0]:        glb_rdata = FdmIdValue;
      RegVersion[GlbOffBits-1:0]:   glb_rdata = FdmVersion;
      RegCaps0[GlbOffBits-1:0]:     glb_rdata = Caps0;
      RegCaps1[GlbOffBits-1:0]:     glb_rdata = Caps1;
      RegIrqStatus[GlbOffBits-1:0]: glb_rdata = irq_status_q;
      RegIrqEnable[GlbOffBits-1:0]: glb_rdata = irq_enable_q;
      RegTimePre[GlbOffBits-1:0]:   glb_rdata = 32'(time_pre_q);
      RegGlbErr[GlbOffBits-1:0]:    glb_rdata = 32'(glb_sts);
      default:                      glb_err = 1'b1;
    endcase
    // Writes to read-only registers are ignored and acknowledged.
    glb_merged = (glb_rdata & ~wmask) | (wb_dat_i & wmask);
  end

  assign rdata = glb_page ? glb_rdata : ch_valid ? ch_rdata[ch_idx] : '0;
  assign err   = !aligned || (glb_page ? glb_err : (!ch_valid || ch_err[ch_idx]));

  logic glb_wr;

  assign glb_wr = acc && wb_we_i && glb_page && aligned && !glb_err;

  if (NumCh > IrqErrLsb) begin : gen_num_ch_check
    $error("IRQ_STATUS holds at most 16 channels");
  end

  // A new event in the same cycle as its W1C wins, so no event is lost.
  for (genvar i = 0; i < NumCh; i++) begin : gen_irq_set
    assign irq_set[i]           = ch_cpl_irq[i];
    assign irq_set[IrqErrLsb+i] = ch_err_irq[i];
  end
  for (genvar i = NumCh; i < IrqErrLsb; i++) begin : gen_irq_unused
    assign irq_set[i]           = 1'b0;
    assign irq_set[IrqErrLsb+i] = 1'b0;
  end

  assign irq_clear = (glb_wr && (wb_adr_i[GlbOffBits-1:0] == RegIrqStatus[GlbOffBits-1:0])) ?
      (wb_dat_i & wmask) : '0;
  assign irq_status_d = ((irq_status_q & ~irq_clear) | irq_set) & IrqMask;
  assign irq_enable_d = (glb_wr && (wb_adr_i[GlbOffBits-1:0] == RegIrqEnable[GlbOffBits-1:0])) ?
      (glb_merged & IrqMask) : irq_enable_q;

  always_ff @(posedge wb_clk_i or negedge wb_rst_ni) begin
    if (!wb_rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      time_pre_q   <= '0;
      pre_count_q  <= '0;
      tick_q       <= 1'b0;
      reg_stall_q  <= 1'b1;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      reg_stall_q  <= 1'b0;
      if (glb_wr && (wb_adr_i[GlbOffBits-1:0] == RegTimePre[GlbOffBits-1:0])) begin
        time_pre_q <= glb_merged[TimePreBits-1:0];
      end
      // One tick every TIME_PRE + 1 cycles; >= so a smaller new value takes at once.
      if (pre_count_q >= time_pre_q) begin
        pre_count_q <= '0;
        tick_q      <= 1'b1;
      end else begin
        pre_count_q <= pre_count_q + 1'b1;
        tick_q      <= 1'b0;
      end
    end
  end

  assign irq_o = irq_q;

  fdm_hs_sync #(
      .Width (GlbBits),
      .RstVal('0)
  ) u_glb_sync (
      .src_clk_i   (aclk_i),
      .src_rst_ni  (a_rst_ni),
      .src_data_i  (glb_i),
      .dst_clk_i   (wb_clk_i),
      .dst_rst_ni  (blk_rst_ni),
      .dst_data_o  (glb_sts),
      /* verilator lint_off PINCONNECTEMPTY */  // sticky levels, the pulse is not needed
      .dst_update_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Channel pages
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < NumCh; i++) begin : gen_ch
    assign ch_acc[i] = acc && aligned && ch_valid && (ch_idx == ChBits'(i));

    fdm_wb_ch #(
        .Cfg(Cfg)
    ) u_ch (
        .wb_clk_i    (wb_clk_i),
        .wb_rst_ni   (wb_rst_ni),
        .blk_rst_ni  (blk_rst_ni),
        .cnt_rst_ni  (cnt_rst_ni[i]),
        .s_up_i      (s_up_i[i]),
        .acc_i       (ch_acc[i]),
        .we_i        (wb_we_i),
        .off_i       (wb_adr_i[ChOffBits-1:0]),
        .wdata_i     (wb_dat_i),
        .wmask_i     (wmask),
        .rdata_o     (ch_rdata[i]),
        .err_o       (ch_err[i]),
        .tick_i      (tick_q),
        .cpl_irq_o   (ch_cpl_irq[i]),
        .err_irq_o   (ch_err_irq[i]),
        .aclk_i      (aclk_i),
        .a_rst_ni    (a_rst_ni),
        .ctl_o       (ctl_o[i]),
        .sts_i       (sts_i[i]),
        .s_clk_i     (s_clk_i[i]),
        .s_blk_rst_ni(s_blk_rst_ni[i]),
        .cnt_i       (cnt_i[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Response: registered, one per accepted request
  // ---------------------------------------------------------------------------
  // STALL falls in the same edge as the register side's copy: wb_rst_ni is a flop of
  // this clock here, not an asynchronous input.
  always_ff @(posedge wb_clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      stall_q <= 1'b1;
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      stall_q <= !wb_rst_ni;
      ack_q   <= port_acc && !err;
      err_q   <= port_acc && err;
      rdata_q <= (port_acc && !wb_we_i && !err) ? rdata : '0;
      irq_q   <= |(irq_status_d & irq_enable_d);
    end
  end

  assign wb_stall_o = stall_q;
  assign wb_ack_o   = ack_q;
  assign wb_err_o   = err_q;
  assign wb_dat_o   = rdata_q;

`ifndef SYNTHESIS
  a_ack_err_excl :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) !(wb_ack_o && wb_err_o));
  a_rsp_per_req :
  assert property (@(posedge wb_clk_i) disable iff (!port_rst_ni)
    port_acc |=> (wb_ack_o || wb_err_o));
  a_no_rsp_without_req :
  assert property (@(posedge wb_clk_i) disable iff (!port_rst_ni)
    !port_acc |=> !(wb_ack_o || wb_err_o));
  // Out of reset the register file accepts exactly what the port accepts.
  a_no_accept_in_stall :
  assert property (@(posedge wb_clk_i) disable iff (!port_rst_ni || !wb_rst_ni)
    wb_stall_o |-> !acc);
  a_stall_copies :
  assert property (@(posedge wb_clk_i) disable iff (!port_rst_ni || !wb_rst_ni)
    stall_q == reg_stall_q);
  a_port_first :
  assert property (@(posedge wb_clk_i) !port_rst_ni |-> wb_stall_o && !wb_ack_o && !wb_err_o);
  a_irq_enabled :
  assert property (@(posedge wb_clk_i) disable iff (!port_rst_ni || !wb_rst_ni)
    irq_o == |(irq_status_q & irq_enable_q));
  a_irq_bits_valid :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni)
    ((irq_status_q | irq_enable_q) & ~IrqMask) == '0);
  a_one_channel :
  assert property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) $onehot0(ch_acc));

  c_w1c_meets_set :
  cover property (@(posedge wb_clk_i) disable iff (!wb_rst_ni) (irq_clear & irq_set) != '0);
`endif

endmodule
