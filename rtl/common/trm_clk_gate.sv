// Clock gate

module trm_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifndef TRM_ASAP7_CELLS

  logic enable_latched;

  // Hold the enable while the clock is high to avoid glitches
  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latched;

`else

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`endif

endmodule
