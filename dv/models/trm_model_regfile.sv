// Register file macro model

module trm_model_regfile #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 64,
    parameter string MacroName = "regfile",
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [     Bits-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [     Bits-1:0] rdata_out
);

  logic [Bits-1:0] storage[Words];

  // Write the bits whose mask is set
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%s: unknown write control, wen_in %b waddr_in %h", MacroName, wen_in, waddr_in);
    end else if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the old word on a collision, and hold the output between reads
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%s: unknown read control, ren_in %b raddr_in %h", MacroName, ren_in, raddr_in);
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
