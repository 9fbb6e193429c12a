// Four-engine testbench

module tb_trm_rma;
  import trm_pkg::*;
  import tb_trm_pkg::*;

  logic clk;
  logic [NumEngines-1:0] rst_n;

  // Fabric side of every engine
  logic req_tx_valid[NumEngines];
  logic req_tx_ready[NumEngines];
  logic [DataW-1:0] req_tx_data[NumEngines];
  logic [KeepW-1:0] req_tx_keep[NumEngines];
  logic req_tx_last[NumEngines];
  logic [NodeW-1:0] req_tx_dest[NumEngines];
  logic req_tx_poison[NumEngines];
  logic req_rx_valid[NumEngines];
  logic req_rx_ready[NumEngines];
  logic [DataW-1:0] req_rx_data[NumEngines];
  logic [KeepW-1:0] req_rx_keep[NumEngines];
  logic req_rx_last[NumEngines];
  logic [NodeW-1:0] req_rx_dest[NumEngines];
  logic req_rx_poison[NumEngines];
  logic rsp_tx_valid[NumEngines];
  logic rsp_tx_ready[NumEngines];
  logic [DataW-1:0] rsp_tx_data[NumEngines];
  logic [KeepW-1:0] rsp_tx_keep[NumEngines];
  logic rsp_tx_last[NumEngines];
  logic [NodeW-1:0] rsp_tx_dest[NumEngines];
  logic rsp_tx_poison[NumEngines];
  logic rsp_rx_valid[NumEngines];
  logic rsp_rx_ready[NumEngines];
  logic [DataW-1:0] rsp_rx_data[NumEngines];
  logic [KeepW-1:0] rsp_rx_keep[NumEngines];
  logic rsp_rx_last[NumEngines];
  logic [NodeW-1:0] rsp_rx_dest[NumEngines];
  logic rsp_rx_poison[NumEngines];
  logic fail_valid[NumEngines];
  logic fail_ready[NumEngines];
  logic [NodeW-1:0] fail_node[NumEngines];

  tb_ctrl_if #(.Engines(NumEngines)) u_ctrl (.clk_i(clk));

  // Clock edges of each reset before the outputs must read low. A test whose registers start
  // from random values takes 2. Its registers that hold the internal reset can start deasserted
  // and then fall without an edge, so the simulator applies the asynchronous resets only at the
  // first clock edges, which real flops would not wait for.
  int unsigned reset_check_delay = 1;

  initial void'($value$plusargs("reset_check_delay=%d", reset_check_delay));

  assign rst_n = u_ctrl.rst_n;

  // Clock, with its first rising edge after the power-on reset has fallen
  initial begin
    clk = 1'b0;
    #1;
    forever #1 clk = ~clk;
  end

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_engine
    logic [AxiIdW-1:0] awid;
    logic [AddrW-1:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awvalid;
    logic awready;
    logic [DataW-1:0] wdata;
    logic [KeepW-1:0] wstrb;
    logic wlast;
    logic wvalid;
    logic wready;
    logic [AxiIdW-1:0] bid;
    logic [1:0] bresp;
    logic bvalid;
    logic bready;
    logic [AxiIdW-1:0] arid;
    logic [AddrW-1:0] araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arvalid;
    logic arready;
    logic [AxiIdW-1:0] rid;
    logic [DataW-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic rvalid;
    logic rready;
    logic [NumEventQueues-1:0] irq;
    logic [NumGatedUnits-1:0] clk_en;

    tb_axil_if u_axil (.clk_i(clk));

    assign u_axil.rst_n = rst_n[engine];

    trm_rma u_dut (
        .clk_i              (clk),
        .rst_ni             (rst_n[engine]),
        .node_id_i          (NodeW'(node_of(engine))),
        .s_axil_awaddr_i    (u_axil.awaddr),
        .s_axil_awvalid_i   (u_axil.awvalid),
        .s_axil_awready_o   (u_axil.awready),
        .s_axil_wdata_i     (u_axil.wdata),
        .s_axil_wstrb_i     (u_axil.wstrb),
        .s_axil_wvalid_i    (u_axil.wvalid),
        .s_axil_wready_o    (u_axil.wready),
        .s_axil_bresp_o     (u_axil.bresp),
        .s_axil_bvalid_o    (u_axil.bvalid),
        .s_axil_bready_i    (u_axil.bready),
        .s_axil_araddr_i    (u_axil.araddr),
        .s_axil_arvalid_i   (u_axil.arvalid),
        .s_axil_arready_o   (u_axil.arready),
        .s_axil_rdata_o     (u_axil.rdata),
        .s_axil_rresp_o     (u_axil.rresp),
        .s_axil_rvalid_o    (u_axil.rvalid),
        .s_axil_rready_i    (u_axil.rready),
        .m_axi_awid_o       (awid),
        .m_axi_awaddr_o     (awaddr),
        .m_axi_awlen_o      (awlen),
        .m_axi_awsize_o     (awsize),
        .m_axi_awburst_o    (awburst),
        .m_axi_awvalid_o    (awvalid),
        .m_axi_awready_i    (awready),
        .m_axi_wdata_o      (wdata),
        .m_axi_wstrb_o      (wstrb),
        .m_axi_wlast_o      (wlast),
        .m_axi_wvalid_o     (wvalid),
        .m_axi_wready_i     (wready),
        .m_axi_bid_i        (bid),
        .m_axi_bresp_i      (bresp),
        .m_axi_bvalid_i     (bvalid),
        .m_axi_bready_o     (bready),
        .m_axi_arid_o       (arid),
        .m_axi_araddr_o     (araddr),
        .m_axi_arlen_o      (arlen),
        .m_axi_arsize_o     (arsize),
        .m_axi_arburst_o    (arburst),
        .m_axi_arvalid_o    (arvalid),
        .m_axi_arready_i    (arready),
        .m_axi_rid_i        (rid),
        .m_axi_rdata_i      (rdata),
        .m_axi_rresp_i      (rresp),
        .m_axi_rlast_i      (rlast),
        .m_axi_rvalid_i     (rvalid),
        .m_axi_rready_o     (rready),
        .m_axis_req_tvalid_o(req_tx_valid[engine]),
        .m_axis_req_tready_i(req_tx_ready[engine]),
        .m_axis_req_tdata_o (req_tx_data[engine]),
        .m_axis_req_tkeep_o (req_tx_keep[engine]),
        .m_axis_req_tlast_o (req_tx_last[engine]),
        .m_axis_req_tdest_o (req_tx_dest[engine]),
        .m_axis_req_tuser_o (req_tx_poison[engine]),
        .s_axis_req_tvalid_i(req_rx_valid[engine]),
        .s_axis_req_tready_o(req_rx_ready[engine]),
        .s_axis_req_tdata_i (req_rx_data[engine]),
        .s_axis_req_tkeep_i (req_rx_keep[engine]),
        .s_axis_req_tlast_i (req_rx_last[engine]),
        .s_axis_req_tdest_i (req_rx_dest[engine]),
        .s_axis_req_tuser_i (req_rx_poison[engine]),
        .m_axis_rsp_tvalid_o(rsp_tx_valid[engine]),
        .m_axis_rsp_tready_i(rsp_tx_ready[engine]),
        .m_axis_rsp_tdata_o (rsp_tx_data[engine]),
        .m_axis_rsp_tkeep_o (rsp_tx_keep[engine]),
        .m_axis_rsp_tlast_o (rsp_tx_last[engine]),
        .m_axis_rsp_tdest_o (rsp_tx_dest[engine]),
        .m_axis_rsp_tuser_o (rsp_tx_poison[engine]),
        .s_axis_rsp_tvalid_i(rsp_rx_valid[engine]),
        .s_axis_rsp_tready_o(rsp_rx_ready[engine]),
        .s_axis_rsp_tdata_i (rsp_rx_data[engine]),
        .s_axis_rsp_tkeep_i (rsp_rx_keep[engine]),
        .s_axis_rsp_tlast_i (rsp_rx_last[engine]),
        .s_axis_rsp_tdest_i (rsp_rx_dest[engine]),
        .s_axis_rsp_tuser_i (rsp_rx_poison[engine]),
        .fail_valid_i       (fail_valid[engine]),
        .fail_ready_o       (fail_ready[engine]),
        .fail_node_i        (fail_node[engine]),
        .irq_o              (irq),
        .clk_en_o           (clk_en)
    );

    tb_host_mem #(
        .Engine(engine)
    ) u_host (
        .clk_i    (clk),
        .rst_ni   (rst_n[engine]),
        .awid_i   (awid),
        .awaddr_i (awaddr),
        .awlen_i  (awlen),
        .awsize_i (awsize),
        .awburst_i(awburst),
        .awvalid_i(awvalid),
        .awready_o(awready),
        .wdata_i  (wdata),
        .wstrb_i  (wstrb),
        .wlast_i  (wlast),
        .wvalid_i (wvalid),
        .wready_o (wready),
        .bid_o    (bid),
        .bresp_o  (bresp),
        .bvalid_o (bvalid),
        .bready_i (bready),
        .arid_i   (arid),
        .araddr_i (araddr),
        .arlen_i  (arlen),
        .arsize_i (arsize),
        .arburst_i(arburst),
        .arvalid_i(arvalid),
        .arready_o(arready),
        .rid_o    (rid),
        .rdata_o  (rdata),
        .rresp_o  (rresp),
        .rlast_o  (rlast),
        .rvalid_o (rvalid),
        .rready_i (rready)
    );

    tb_hold_monitor #(
        .Engine(engine)
    ) u_hold (
        .clk_i       (clk),
        .rst_ni      (rst_n[engine]),
        .req_valid_i (req_tx_valid[engine]),
        .req_data_i  (req_tx_data[engine]),
        .req_keep_i  (req_tx_keep[engine]),
        .req_last_i  (req_tx_last[engine]),
        .req_dest_i  (req_tx_dest[engine]),
        .req_poison_i(req_tx_poison[engine]),
        .rsp_valid_i (rsp_tx_valid[engine]),
        .rsp_data_i  (rsp_tx_data[engine]),
        .rsp_keep_i  (rsp_tx_keep[engine]),
        .rsp_last_i  (rsp_tx_last[engine]),
        .rsp_dest_i  (rsp_tx_dest[engine]),
        .rsp_poison_i(rsp_tx_poison[engine]),
        .awvalid_i   (awvalid),
        .awid_i      (awid),
        .awaddr_i    (awaddr),
        .awlen_i     (awlen),
        .awsize_i    (awsize),
        .awburst_i   (awburst),
        .wvalid_i    (wvalid),
        .wdata_i     (wdata),
        .wstrb_i     (wstrb),
        .wlast_i     (wlast),
        .arvalid_i   (arvalid),
        .arid_i      (arid),
        .araddr_i    (araddr),
        .arlen_i     (arlen),
        .arsize_i    (arsize),
        .arburst_i   (arburst),
        .bvalid_i    (u_axil.bvalid),
        .bresp_i     (u_axil.bresp),
        .rvalid_i    (u_axil.rvalid),
        .rdata_i     (u_axil.rdata),
        .rresp_i     (u_axil.rresp)
    );

    // MSI-X model: count interrupt pulses
    always @(posedge clk) begin
      if (rst_n[engine]) begin
        for (int event_queue = 0; event_queue < NumEventQueues; event_queue++) begin
          if (irq[event_queue] === 1'b1) begin
            irq_count[engine][event_queue]++;
            irq_last_cycle[engine][event_queue] = cycle;
          end
        end
      end
      clock_enables[engine] = clk_en;
    end

    // Slave side of the AXI4-Lite port, sampled at the clock edge
    logic axil_awready;
    logic axil_wready;
    logic axil_bvalid;
    logic axil_bready;
    logic [1:0] axil_bresp;
    logic axil_arready;
    logic axil_rvalid;
    logic axil_rready;
    logic [RegDataW+1:0] axil_read_beat;
    logic axil_write_waiting;
    logic axil_read_waiting;
    logic [1:0] axil_held_bresp;
    logic [RegDataW+1:0] axil_held_read;
    logic [14:0] handshakes;
    int unsigned reset_edges;
    bit reset_fault_reported;

    always @(posedge clk) begin
      axil_awready = u_axil.awready;
      axil_wready = u_axil.wready;
      axil_bvalid = u_axil.bvalid;
      axil_bready = u_axil.bready;
      axil_bresp = u_axil.bresp;
      axil_arready = u_axil.arready;
      axil_rvalid = u_axil.rvalid;
      axil_rready = u_axil.rready;
      axil_read_beat = {u_axil.rdata, u_axil.rresp};

      // Responses hold until accepted, and no handshake is unknown
      if (rst_n[engine] && axil_write_waiting &&
          !(axil_bvalid === 1'b1 && axil_bresp === axil_held_bresp)) begin
        tb_error($sformatf(
                 "node%0d: AXI4-Lite write response changed before bready", node_of(engine)));
      end
      if (rst_n[engine] && axil_read_waiting &&
          !(axil_rvalid === 1'b1 && axil_read_beat === axil_held_read)) begin
        tb_error($sformatf("node%0d: AXI4-Lite read data changed before rready", node_of(engine)));
      end
      if (rst_n[engine] && $isunknown(
              {axil_awready, axil_wready, axil_bvalid, axil_arready,
                                       axil_rvalid, fail_ready[engine], irq}
          )) begin
        tb_error($sformatf(
                 "node%0d: AXI4-Lite handshake, fail_ready or irq is unknown", node_of(engine)));
      end

      // No valid or ready output is high while the engine is in reset
      handshakes = {
        axil_awready,
        axil_wready,
        axil_bvalid,
        axil_arready,
        axil_rvalid,
        awvalid,
        wvalid,
        bready,
        arvalid,
        rready,
        req_tx_valid[engine],
        req_rx_ready[engine],
        rsp_tx_valid[engine],
        rsp_rx_ready[engine],
        fail_ready[engine]
      };
      if (!rst_n[engine]) reset_edges++;
      else reset_edges = 0;
      if (reset_edges > reset_check_delay && handshakes !== '0 && !reset_fault_reported) begin
        tb_error($sformatf(
                 {
                   "node%0d: valid or ready outputs %b while in reset (awready wready ",
                   "bvalid arready rvalid awvalid wvalid bready arvalid rready ",
                   "req_tvalid req_tready rsp_tvalid rsp_tready fail_ready)"
                 },
                 node_of(
                     engine
                 ),
                 handshakes
                 ));
        reset_fault_reported = 1'b1;
      end
      if (rst_n[engine]) reset_fault_reported = 1'b0;

      axil_write_waiting = rst_n[engine] && axil_bvalid && !axil_bready;
      axil_read_waiting = rst_n[engine] && axil_rvalid && !axil_rready;
      axil_held_bresp = axil_bresp;
      axil_held_read = axil_read_beat;
    end
  end

  tb_fabric u_fabric (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_tx_valid_i (req_tx_valid),
      .req_tx_ready_o (req_tx_ready),
      .req_tx_data_i  (req_tx_data),
      .req_tx_keep_i  (req_tx_keep),
      .req_tx_last_i  (req_tx_last),
      .req_tx_dest_i  (req_tx_dest),
      .req_tx_poison_i(req_tx_poison),
      .req_rx_valid_o (req_rx_valid),
      .req_rx_ready_i (req_rx_ready),
      .req_rx_data_o  (req_rx_data),
      .req_rx_keep_o  (req_rx_keep),
      .req_rx_last_o  (req_rx_last),
      .req_rx_dest_o  (req_rx_dest),
      .req_rx_poison_o(req_rx_poison),
      .rsp_tx_valid_i (rsp_tx_valid),
      .rsp_tx_ready_o (rsp_tx_ready),
      .rsp_tx_data_i  (rsp_tx_data),
      .rsp_tx_keep_i  (rsp_tx_keep),
      .rsp_tx_last_i  (rsp_tx_last),
      .rsp_tx_dest_i  (rsp_tx_dest),
      .rsp_tx_poison_i(rsp_tx_poison),
      .rsp_rx_valid_o (rsp_rx_valid),
      .rsp_rx_ready_i (rsp_rx_ready),
      .rsp_rx_data_o  (rsp_rx_data),
      .rsp_rx_keep_o  (rsp_rx_keep),
      .rsp_rx_last_o  (rsp_rx_last),
      .rsp_rx_dest_o  (rsp_rx_dest),
      .rsp_rx_poison_o(rsp_rx_poison),
      .fail_valid_o   (fail_valid),
      .fail_ready_i   (fail_ready),
      .fail_node_o    (fail_node)
  );

  // Cycle count and watchdog
  bit watchdog_armed;

  always @(posedge clk) begin
    cycle++;
    if (watchdog_armed && cycle - progress_cycle > knobs.watchdog_cycles) begin
      $display("FAIL %s watchdog: no progress for %0d cycles", test_name, knobs.watchdog_cycles);
      report_outstanding();
      $fatal(1, "watchdog");
    end
    if (watchdog_armed && cycle > knobs.max_cycles) begin
      $display("FAIL %s ran past %0d cycles", test_name, knobs.max_cycles);
      report_outstanding();
      $fatal(1, "cycle limit");
    end
  end

  function automatic void report_outstanding();
    $display("Outstanding at cycle %0d:", cycle);
    if (model != null) model.report_open(20);
    if (monitor != null) monitor.report_open(10);
    $display("  fabric: %0d packets queued", fabric_queued);
    for (int engine = 0; engine < NumEngines; engine++) begin
      $display("  node%0d host memory: %0d writes and %0d reads open, %0d events seen", node_of(
               engine), host_open_writes[engine], host_open_reads[engine],
               (model != null) ? model.events_seen[engine] : 0);
    end
  endfunction

  `include "tb_replay_test.svh"
  `include "tb_target_test.svh"
  `include "tb_mixed_test.svh"
  `include "tb_directed_test.svh"
  `include "tb_verify_test.svh"
  `include "tb_full_test.svh"
  `include "tb_wait_test.svh"
  `include "tb_post_path_test.svh"
  `include "tb_post_cases_test.svh"
  `include "tb_fault_test.svh"
  `include "tb_hold_test.svh"
  `include "tb_wrsp_test.svh"
  `include "tb_backlog_test.svh"

  // Test
  initial begin
    tb_backlog_test test;

    // Power-on reset: high at time zero and low before the first clock edge, so that the
    // asynchronous resets see an edge even from a random start
    u_ctrl.rst_n = '1;
    set_default_knobs();
    create_memories();
    model = new();
    test = new(u_ctrl, model);
    test.sw[0] = new(0, gen_engine[0].u_axil, model);
    test.sw[1] = new(1, gen_engine[1].u_axil, model);
    test.sw[2] = new(2, gen_engine[2].u_axil, model);
    test.sw[3] = new(3, gen_engine[3].u_axil, model);
`ifdef TB_FIVE_ENGINES
    test.sw[4] = new(4, gen_engine[4].u_axil, model);
`endif
    for (int engine = 0; engine < NumEngines; engine++) test.sw[engine].bus_idle();
    progress_cycle = 0;
    watchdog_armed = 1'b1;
    #1 u_ctrl.rst_n = '0;
    test.run();
  end
endmodule
