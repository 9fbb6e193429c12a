// One-port RAM wrapper

`include "trm_assert.svh"

module trm_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 cs_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] storage_q[Depth];
  logic [Width-1:0] rdata_q;

  // Write on a selected write
  always_ff @(posedge clk_i) begin
    if (cs_i && we_i) begin
      storage_q[addr_i] <= wdata_i;
    end
  end

  // Read on a selected read and hold otherwise
  always_ff @(posedge clk_i) begin
    if (cs_i && !we_i) begin
      rdata_q <= storage_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  // Checks
  `TRM_ASSERT_CLK(AddrInRange_A, cs_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
