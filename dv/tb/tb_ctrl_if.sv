// Engine resets, driven by the test

interface tb_ctrl_if #(
    parameter int unsigned Engines = 4
) (
    input logic clk_i
);
  logic [Engines-1:0] rst_n;
endinterface
