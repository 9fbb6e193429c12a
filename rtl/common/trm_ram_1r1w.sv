// Two-port RAM wrapper

`include "trm_assert.svh"

module trm_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // A read of the address written in the same cycle returns the old data.
  // Callers that need the new data must forward it themselves.

  logic [Width-1:0] storage_q[Depth];
  logic [Width-1:0] rdata_q;

  // Write port
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      storage_q[waddr_i] <= wdata_i;
    end
  end

  // Read port, held between reads
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= storage_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Checks
  `TRM_ASSERT_CLK(WriteAddrInRange_A, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `TRM_ASSERT_CLK(ReadAddrInRange_A, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
