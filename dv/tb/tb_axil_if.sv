// AXI4-Lite master signals of one engine's host

interface tb_axil_if
  import trm_pkg::*;
(
    input logic clk_i
);
  logic                rst_n;
  logic [RegAddrW-1:0] awaddr;
  logic                awvalid;
  logic                awready;
  logic [RegDataW-1:0] wdata;
  logic [         3:0] wstrb;
  logic                wvalid;
  logic                wready;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [RegAddrW-1:0] araddr;
  logic                arvalid;
  logic                arready;
  logic [RegDataW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rvalid;
  logic                rready;
endinterface
