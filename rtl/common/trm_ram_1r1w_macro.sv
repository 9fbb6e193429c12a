// Two-port register file macro tile

module trm_ram_1r1w_macro #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [     Bits-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [     Bits-1:0] rdata_o
);

  // Write whole words
  localparam logic [Bits-1:0] FullMask = '1;

  // Pick the macro of this shape
  if (Words == 128 && Bits == 64) begin : gen_128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (FullMask),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o)
    );
  end else if (Words == 64 && Bits == 64) begin : gen_64x64
    fakeregfile_64x64 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (FullMask),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o)
    );
  end else if (Words == 32 && Bits == 46) begin : gen_32x46
    fakeregfile_32x46 u_macro (
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (FullMask),
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o)
    );
  end else begin : gen_no_macro
    $error("no register file macro of %0d words by %0d bits", Words, Bits);
  end

endmodule
