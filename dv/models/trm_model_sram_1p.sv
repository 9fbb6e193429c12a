// One-port SRAM macro model

module trm_model_sram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 64,
    parameter string MacroName = "sram",
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [     Bits-1:0] wd_in,
    output logic [     Bits-1:0] rd_out
);

  logic [Bits-1:0] storage[Words];

  // The output is assumed to hold while the macro is not selected. It is
  // driven unknown after a write so that no user relies on its value then.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      $error("%s: unknown control, ce_in %b we_in %b addr_in %h", MacroName, ce_in, we_in, addr_in);
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= storage[addr_in];
    end
  end

endmodule
