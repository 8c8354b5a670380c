// Simulation model of the ASAP7 fakeregfile_128x64 macro, written from its Liberty view:
// 128 x 64 1R1W, write port on wclk with a bit mask, registered read on rclk (zero delay
// here; the view gives 218 ps clock to rdata_out). No initial block: unwritten rows read X.
module fakeregfile_128x64 (
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem[0:127];
  integer row;

  // An unknown enable or address corrupts what it might have written.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (row = 0; row < 128; row = row + 1) mem[row] <= {64{1'bx}};
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
      end
    end
  end

  // rdata_out holds while ren_in is low, as the RTL wrapper's own model does.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= (^raddr_in === 1'bx) ? {64{1'bx}} : mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
