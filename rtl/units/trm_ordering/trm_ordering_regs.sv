// Ordering unit register window

`include "trm_assert.svh"

module trm_ordering_regs
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    input logic [                     SlotW:0] parked_i,
    input logic [$clog2(NumTriggered + 1)-1:0] trigger_free_i,

    output logic busy_o
);

  logic rsp_valid_q;
  trm_reg_rsp_t rsp_q;
  logic reg_accept;
  logic running_q;

  // Take no request until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign reg_req_ready_o = clk_en_i && running_q && !rsp_valid_q;
  assign reg_accept = reg_req_valid_i && reg_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= reg_accept;
    end
  end

  // Parked operations and free trigger slots, both read-only
  always_ff @(posedge clk_i) begin
    if (reg_accept) begin
      rsp_q.error <= (reg_req_i.addr != OrdRegParked) && (reg_req_i.addr != OrdRegTriggerFree);
      if (reg_req_i.write) begin
        rsp_q.rdata <= '0;
      end else if (reg_req_i.addr == OrdRegParked) begin
        rsp_q.rdata <= RegDataW'(parked_i);
      end else if (reg_req_i.addr == OrdRegTriggerFree) begin
        rsp_q.rdata <= RegDataW'(trigger_free_i);
      end else begin
        rsp_q.rdata <= '0;
      end
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q && clk_en_i;
  assign reg_rsp_o = rsp_q;

  assign busy_o = rsp_valid_q;

  // The control unit decodes the window, and both registers are read-only
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.window, reg_req_i.wdata, reg_req_i.wstrb};
  // verilator lint_on UNUSEDSIGNAL

  `TRM_ASSERT(OneResponse_A, reg_rsp_valid_o |=> !reg_rsp_valid_o)

endmodule
