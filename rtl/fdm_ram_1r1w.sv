// Dual-clock 1R1W RAM wrapper, one-cycle registered read. With FDM_ASAP7_MACROS defined
// (synthesis), arrays over 4,096 bits are tiled from ASAP7 fakeregfile_128x64 macros;
// otherwise the array is this wrapper's own behavioural model.
module fdm_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                wclk_i,
    input  logic                wrst_ni,  // write-domain reset, for the simulation checks
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i,
    input  logic                rclk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o
);

  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam bit UseMacro = (Depth * Width > 4096) && (Depth % TileDepth == 0) &&
                            (Width % TileWidth == 0);

`ifdef FDM_ASAP7_MACROS
  localparam bit MacroEn = 1'b1;
`else
  localparam bit MacroEn = 1'b0;
`endif

  if (MacroEn && UseMacro) begin : gen_macro
`ifdef FDM_ASAP7_MACROS
    localparam int unsigned TilesDeep = Depth / TileDepth;
    localparam int unsigned TilesWide = Width / TileWidth;
    localparam int unsigned SelBits = (TilesDeep > 1) ? $clog2(TilesDeep) : 1;

    logic [TilesDeep-1:0][Width-1:0] tile_rdata;
    logic [  SelBits-1:0]            rsel_q;

    for (genvar d = 0; d < TilesDeep; d++) begin : gen_deep
      logic tile_we;
      logic tile_re;
      if (TilesDeep > 1) begin : gen_dec
        assign tile_we = we_i && (waddr_i[AddrBits-1-:SelBits] == SelBits'(d));
        assign tile_re = re_i && (raddr_i[AddrBits-1-:SelBits] == SelBits'(d));
      end else begin : gen_one
        assign tile_we = we_i;
        assign tile_re = re_i;
      end
      for (genvar w = 0; w < TilesWide; w++) begin : gen_wide
        fakeregfile_128x64 u_rf (
            .wclk     (wclk_i),
            .wen_in   (tile_we),
            .waddr_in (waddr_i[6:0]),
            .wdata_in (wdata_i[w*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}}),
            .rclk     (rclk_i),
            .ren_in   (tile_re),
            .raddr_in (raddr_i[6:0]),
            .rdata_out(tile_rdata[d][w*TileWidth+:TileWidth])
        );
      end
    end

    if (TilesDeep > 1) begin : gen_rsel
      always_ff @(posedge rclk_i) begin
        if (re_i) rsel_q <= raddr_i[AddrBits-1-:SelBits];
      end
    end else begin : gen_rsel_none
      assign rsel_q = '0;
    end

    assign rdata_o = tile_rdata[rsel_q];
`endif
  end else begin : gen_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge wclk_i) begin
      if (we_i) mem[waddr_i] <= wdata_i;
    end

    always_ff @(posedge rclk_i) begin
      if (re_i) rdata_q <= mem[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // A read hits only a row written since reset, and not one whose write clock edge falls
  // in the read clock cycle ending at the read edge (t_prev < t_write <= t_read): the
  // macro does not order such a write before the read. Each port's block checks the
  // other's record, so the order of equal-time edges does not matter.
  /* verilator lint_off BLKSEQ */  // records must be visible to the other port's block at once
  logic    [   Depth-1:0] written_q;
  realtime                wr_time                          [Depth];
  realtime                rd_time;  // last read clock edge
  logic                   rd_seen;
  logic    [AddrBits-1:0] rd_addr;

  initial begin
    rd_seen = 1'b0;
    rd_time = 0.0;
  end

  always @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      written_q <= '0;
    end else if (we_i) begin
      written_q[waddr_i] <= 1'b1;
      wr_time[waddr_i] = $realtime;
      a_write_during_read :
      assert (!(rd_seen && rd_time == $realtime && rd_addr == waddr_i))
      else $error("fdm_ram_1r1w: row %0d written at the edge it is read", waddr_i);
    end
  end

  always @(posedge rclk_i) begin
    if (re_i && wrst_ni) begin
      a_read_written :
      assert (written_q[raddr_i])
      else $error("fdm_ram_1r1w: row %0d read before it was written since reset", raddr_i);
      a_read_during_write :
      assert (!(written_q[raddr_i] && wr_time[raddr_i] > rd_time))
      else $error("fdm_ram_1r1w: row %0d read in the read cycle of its write", raddr_i);
    end
    rd_seen = re_i;
    rd_addr = raddr_i;
    rd_time = $realtime;
  end
  /* verilator lint_on BLKSEQ */
`endif

endmodule
