// Output payload hold monitor

module tb_hold_monitor
  import trm_pkg::*;
  import tb_trm_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Request and response class, transmit
    input logic             req_valid_i,
    input logic [DataW-1:0] req_data_i,
    input logic [KeepW-1:0] req_keep_i,
    input logic             req_last_i,
    input logic [NodeW-1:0] req_dest_i,
    input logic             req_poison_i,
    input logic             rsp_valid_i,
    input logic [DataW-1:0] rsp_data_i,
    input logic [KeepW-1:0] rsp_keep_i,
    input logic             rsp_last_i,
    input logic [NodeW-1:0] rsp_dest_i,
    input logic             rsp_poison_i,

    // AXI4 master, write address, write data and read address
    input logic              awvalid_i,
    input logic [AxiIdW-1:0] awid_i,
    input logic [ AddrW-1:0] awaddr_i,
    input logic [       7:0] awlen_i,
    input logic [       2:0] awsize_i,
    input logic [       1:0] awburst_i,
    input logic              wvalid_i,
    input logic [ DataW-1:0] wdata_i,
    input logic [ KeepW-1:0] wstrb_i,
    input logic              wlast_i,
    input logic              arvalid_i,
    input logic [AxiIdW-1:0] arid_i,
    input logic [ AddrW-1:0] araddr_i,
    input logic [       7:0] arlen_i,
    input logic [       2:0] arsize_i,
    input logic [       1:0] arburst_i,

    // AXI4-Lite slave, write response and read data
    input logic                bvalid_i,
    input logic [         1:0] bresp_i,
    input logic                rvalid_i,
    input logic [RegDataW-1:0] rdata_i,
    input logic [         1:0] rresp_i
);

  // Values of the last clock edge
  bit sampled;
  logic valid_before[NumHoldStreams];
  logic [DataW-1:0] req_data_before;
  logic [KeepW-1:0] req_keep_before;
  logic req_last_before;
  logic [NodeW-1:0] req_dest_before;
  logic req_poison_before;
  logic [DataW-1:0] rsp_data_before;
  logic [KeepW-1:0] rsp_keep_before;
  logic rsp_last_before;
  logic [NodeW-1:0] rsp_dest_before;
  logic rsp_poison_before;
  logic [AxiIdW-1:0] awid_before;
  logic [AddrW-1:0] awaddr_before;
  logic [7:0] awlen_before;
  logic [2:0] awsize_before;
  logic [1:0] awburst_before;
  logic [DataW-1:0] wdata_before;
  logic [KeepW-1:0] wstrb_before;
  logic wlast_before;
  logic [AxiIdW-1:0] arid_before;
  logic [AddrW-1:0] araddr_before;
  logic [7:0] arlen_before;
  logic [2:0] arsize_before;
  logic [1:0] arburst_before;
  logic [1:0] bresp_before;
  logic [RegDataW-1:0] rdata_before;
  logic [1:0] rresp_before;
  int unsigned notes[NumHoldStreams];

  // Count one cycle of a stream whose valid is low, with the fields that changed since the edge before
  function automatic void note_cycle(hold_stream_e stream, logic valid,
                                     logic [MaxHoldFields-1:0] changed);
    bit fall = valid_before[stream] === 1'b1;
    string fields = "";
    if (valid !== 1'b0) return;
    if (fall) hold_falls[Engine][stream]++;
    else hold_idle_cycles[Engine][stream]++;
    if (changed == '0) return;
    if (fall) hold_fall_changes[Engine][stream]++;
    else hold_idle_changes[Engine][stream]++;
    for (int field = 0; field < MaxHoldFields; field++) begin
      if (changed[field]) begin
        hold_field_changes[Engine][stream][field]++;
        fields = {fields, " ", HoldFieldNames[stream][field]};
      end
    end
    if (notes[stream] < HoldNotesPerStream) begin
      notes[stream]++;
      tb_info($sformatf(
              "hold: node%0d %s changed%s with valid low, %s",
              node_of(
                  Engine
              ),
              HoldStreamNames[stream],
              fields,
              fall ? "in the cycle valid fell" : "after a cycle with valid low"
              ));
    end
  endfunction

  // Check from the first edge out of reset, against the payload held through reset. Edges in
  // reset are skipped, because an asynchronous reset may change the payload at any time.
  always @(posedge clk_i) begin
    if (hold_check_enabled && sampled && rst_ni === 1'b1) begin
      note_cycle(HOLD_REQ, req_valid_i, {
                 req_poison_i !== req_poison_before,
                 req_dest_i !== req_dest_before,
                 req_last_i !== req_last_before,
                 req_keep_i !== req_keep_before,
                 req_data_i !== req_data_before
                 });
      note_cycle(HOLD_RSP, rsp_valid_i, {
                 rsp_poison_i !== rsp_poison_before,
                 rsp_dest_i !== rsp_dest_before,
                 rsp_last_i !== rsp_last_before,
                 rsp_keep_i !== rsp_keep_before,
                 rsp_data_i !== rsp_data_before
                 });
      note_cycle(HOLD_AW, awvalid_i, {
                 awburst_i !== awburst_before,
                 awsize_i !== awsize_before,
                 awlen_i !== awlen_before,
                 awaddr_i !== awaddr_before,
                 awid_i !== awid_before
                 });
      note_cycle(HOLD_W, wvalid_i, {
                 2'b00, wlast_i !== wlast_before, wstrb_i !== wstrb_before, wdata_i !== wdata_before
                 });
      note_cycle(HOLD_AR, arvalid_i, {
                 arburst_i !== arburst_before,
                 arsize_i !== arsize_before,
                 arlen_i !== arlen_before,
                 araddr_i !== araddr_before,
                 arid_i !== arid_before
                 });
      note_cycle(HOLD_AXIL_B, bvalid_i, {4'b0000, bresp_i !== bresp_before});
      note_cycle(HOLD_AXIL_R, rvalid_i, {3'b000, rresp_i !== rresp_before, rdata_i !== rdata_before});
    end

    // Keep this edge for the next
    sampled = 1'b1;
    valid_before[HOLD_REQ] = req_valid_i;
    valid_before[HOLD_RSP] = rsp_valid_i;
    valid_before[HOLD_AW] = awvalid_i;
    valid_before[HOLD_W] = wvalid_i;
    valid_before[HOLD_AR] = arvalid_i;
    valid_before[HOLD_AXIL_B] = bvalid_i;
    valid_before[HOLD_AXIL_R] = rvalid_i;
    req_data_before = req_data_i;
    req_keep_before = req_keep_i;
    req_last_before = req_last_i;
    req_dest_before = req_dest_i;
    req_poison_before = req_poison_i;
    rsp_data_before = rsp_data_i;
    rsp_keep_before = rsp_keep_i;
    rsp_last_before = rsp_last_i;
    rsp_dest_before = rsp_dest_i;
    rsp_poison_before = rsp_poison_i;
    awid_before = awid_i;
    awaddr_before = awaddr_i;
    awlen_before = awlen_i;
    awsize_before = awsize_i;
    awburst_before = awburst_i;
    wdata_before = wdata_i;
    wstrb_before = wstrb_i;
    wlast_before = wlast_i;
    arid_before = arid_i;
    araddr_before = araddr_i;
    arlen_before = arlen_i;
    arsize_before = arsize_i;
    arburst_before = arburst_i;
    bresp_before = bresp_i;
    rdata_before = rdata_i;
    rresp_before = rresp_i;
  end
endmodule
