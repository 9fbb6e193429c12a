// Netlist reset from unknown state

module tb_gate_reset;
  import trm_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Register bus
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [RegDataW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;

  // Host memory
  logic [AxiIdW-1:0] m_axi_awid;
  logic [AddrW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic [DataW-1:0] m_axi_wdata;
  logic [KeepW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [AxiIdW-1:0] m_axi_arid;
  logic [AddrW-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_rready;

  // Fabric
  logic m_axis_req_tvalid;
  logic [DataW-1:0] m_axis_req_tdata;
  logic [KeepW-1:0] m_axis_req_tkeep;
  logic m_axis_req_tlast;
  logic [NodeW-1:0] m_axis_req_tdest;
  logic m_axis_req_tuser;
  logic s_axis_req_tready;
  logic m_axis_rsp_tvalid;
  logic [DataW-1:0] m_axis_rsp_tdata;
  logic [KeepW-1:0] m_axis_rsp_tkeep;
  logic m_axis_rsp_tlast;
  logic [NodeW-1:0] m_axis_rsp_tdest;
  logic m_axis_rsp_tuser;
  logic s_axis_rsp_tready;

  // Failure notice, interrupts and clock enables
  logic fail_ready;
  logic [NumEventQueues-1:0] irq;
  logic [NumGatedUnits-1:0] clk_en;

  // Every input is held at a known idle value
  trm_rma u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .node_id_i          (NodeW'(1)),
      .s_axil_awaddr_i    ('0),
      .s_axil_awvalid_i   (1'b0),
      .s_axil_awready_o   (s_axil_awready),
      .s_axil_wdata_i     ('0),
      .s_axil_wstrb_i     ('0),
      .s_axil_wvalid_i    (1'b0),
      .s_axil_wready_o    (s_axil_wready),
      .s_axil_bresp_o     (s_axil_bresp),
      .s_axil_bvalid_o    (s_axil_bvalid),
      .s_axil_bready_i    (1'b1),
      .s_axil_araddr_i    ('0),
      .s_axil_arvalid_i   (1'b0),
      .s_axil_arready_o   (s_axil_arready),
      .s_axil_rdata_o     (s_axil_rdata),
      .s_axil_rresp_o     (s_axil_rresp),
      .s_axil_rvalid_o    (s_axil_rvalid),
      .s_axil_rready_i    (1'b1),
      .m_axi_awid_o       (m_axi_awid),
      .m_axi_awaddr_o     (m_axi_awaddr),
      .m_axi_awlen_o      (m_axi_awlen),
      .m_axi_awsize_o     (m_axi_awsize),
      .m_axi_awburst_o    (m_axi_awburst),
      .m_axi_awvalid_o    (m_axi_awvalid),
      .m_axi_awready_i    (1'b1),
      .m_axi_wdata_o      (m_axi_wdata),
      .m_axi_wstrb_o      (m_axi_wstrb),
      .m_axi_wlast_o      (m_axi_wlast),
      .m_axi_wvalid_o     (m_axi_wvalid),
      .m_axi_wready_i     (1'b1),
      .m_axi_bid_i        ('0),
      .m_axi_bresp_i      ('0),
      .m_axi_bvalid_i     (1'b0),
      .m_axi_bready_o     (m_axi_bready),
      .m_axi_arid_o       (m_axi_arid),
      .m_axi_araddr_o     (m_axi_araddr),
      .m_axi_arlen_o      (m_axi_arlen),
      .m_axi_arsize_o     (m_axi_arsize),
      .m_axi_arburst_o    (m_axi_arburst),
      .m_axi_arvalid_o    (m_axi_arvalid),
      .m_axi_arready_i    (1'b1),
      .m_axi_rid_i        ('0),
      .m_axi_rdata_i      ('0),
      .m_axi_rresp_i      ('0),
      .m_axi_rlast_i      (1'b0),
      .m_axi_rvalid_i     (1'b0),
      .m_axi_rready_o     (m_axi_rready),
      .m_axis_req_tvalid_o(m_axis_req_tvalid),
      .m_axis_req_tready_i(1'b1),
      .m_axis_req_tdata_o (m_axis_req_tdata),
      .m_axis_req_tkeep_o (m_axis_req_tkeep),
      .m_axis_req_tlast_o (m_axis_req_tlast),
      .m_axis_req_tdest_o (m_axis_req_tdest),
      .m_axis_req_tuser_o (m_axis_req_tuser),
      .s_axis_req_tvalid_i(1'b0),
      .s_axis_req_tready_o(s_axis_req_tready),
      .s_axis_req_tdata_i ('0),
      .s_axis_req_tkeep_i ('0),
      .s_axis_req_tlast_i (1'b0),
      .s_axis_req_tdest_i ('0),
      .s_axis_req_tuser_i (1'b0),
      .m_axis_rsp_tvalid_o(m_axis_rsp_tvalid),
      .m_axis_rsp_tready_i(1'b1),
      .m_axis_rsp_tdata_o (m_axis_rsp_tdata),
      .m_axis_rsp_tkeep_o (m_axis_rsp_tkeep),
      .m_axis_rsp_tlast_o (m_axis_rsp_tlast),
      .m_axis_rsp_tdest_o (m_axis_rsp_tdest),
      .m_axis_rsp_tuser_o (m_axis_rsp_tuser),
      .s_axis_rsp_tvalid_i(1'b0),
      .s_axis_rsp_tready_o(s_axis_rsp_tready),
      .s_axis_rsp_tdata_i ('0),
      .s_axis_rsp_tkeep_i ('0),
      .s_axis_rsp_tlast_i (1'b0),
      .s_axis_rsp_tdest_i ('0),
      .s_axis_rsp_tuser_i (1'b0),
      .fail_valid_i       (1'b0),
      .fail_ready_o       (fail_ready),
      .fail_node_i        ('0),
      .irq_o              (irq),
      .clk_en_o           (clk_en)
  );

  // Gather the control outputs, one bit each but the vectors
  logic [16:0] handshakes;
  assign handshakes = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axis_req_tvalid,
    s_axis_req_tready,
    m_axis_rsp_tvalid,
    s_axis_rsp_tready,
    fail_ready,
    1'b0,
    1'b0
  };

  localparam string HandshakeNames[15] = '{
      "s_axil_awready_o",
      "s_axil_wready_o",
      "s_axil_bvalid_o",
      "s_axil_arready_o",
      "s_axil_rvalid_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_bready_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "m_axis_req_tvalid_o",
      "s_axis_req_tready_o",
      "m_axis_rsp_tvalid_o",
      "s_axis_rsp_tready_o",
      "fail_ready_o"
  };

  int unsigned errors = 0;
  int unsigned unknown_before = 0;

  // Report every control output that is unknown
  function automatic void check_known(string phase, int unsigned cycle);
    for (int i = 0; i < 15; i++) begin
      if ($isunknown(handshakes[16-i])) begin
        $display("FAIL %s cycle %0d: %s is unknown", phase, cycle, HandshakeNames[i]);
        errors++;
      end
    end
    for (int i = 0; i < NumEventQueues; i++) begin
      if ($isunknown(irq[i])) begin
        $display("FAIL %s cycle %0d: irq_o[%0d] is unknown", phase, cycle, i);
        errors++;
      end
    end
    for (int i = 0; i < NumGatedUnits; i++) begin
      if ($isunknown(clk_en[i])) begin
        $display("FAIL %s cycle %0d: clk_en_o[%0d] is unknown", phase, cycle, i);
        errors++;
      end
    end
  endfunction

  always #1250 clk = ~clk;

  initial begin
    string name;
    if (!$value$plusargs("testname=%s", name)) name = "gate_reset";
    $display("gate reset: netlist starts unknown, reset held for %0d cycles", ResetCycles);

    // Count the unknown outputs before the reset, to show that the run starts
    // from x, and assert the reset before the first clock edge. The macro
    // models stop on a clock edge with unknown controls, which only the reset
    // makes known.
    #1;
    unknown_before = $countbits(handshakes, 'x) + $countbits(clk_en, 'x);
    $display("gate reset: %0d control outputs unknown before reset", unknown_before);
    rst_n = 1'b0;

    repeat (ResetCycles) @(posedge clk);
    #1;
    check_known("in reset", ResetCycles);
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate reset: reset released");

    // Stop at the first cycle with an unknown output, with every such output listed
    for (int unsigned cycle = 0; cycle < CheckCycles && errors == 0; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end

    if (unknown_before == 0) begin
      $display("FAIL %s: no control output was unknown before reset, so the start was not from x",
               name);
      errors++;
    end
    if (errors == 0) begin
      $display("gate reset: every control output known for %0d cycles after reset", CheckCycles);
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %0d unknown control outputs", name, errors);
    end
    $finish;
  end

endmodule
