// Host memory port

`include "trm_assert.svh"

module trm_host_port
  import trm_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     clk_en_i,
    output logic     idle_o,
    output trm_err_t err_o,

    // Register bus
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    // The window holds only read-only registers, so write data is not used
    // verilator lint_off UNUSEDSIGNAL
    input  trm_reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // Read clients
    input  logic         [NumRdClients-1:0] rd_req_valid_i,
    output logic         [NumRdClients-1:0] rd_req_ready_o,
    input  trm_rd_req_t  [NumRdClients-1:0] rd_req_i,
    output logic         [NumRdClients-1:0] rd_data_valid_o,
    input  logic         [NumRdClients-1:0] rd_data_ready_i,
    output trm_rd_data_t [NumRdClients-1:0] rd_data_o,

    // Write clients
    input  logic         [NumWrClients-1:0] wr_req_valid_i,
    output logic         [NumWrClients-1:0] wr_req_ready_o,
    input  trm_wr_req_t  [NumWrClients-1:0] wr_req_i,
    input  logic         [NumWrClients-1:0] wr_data_valid_i,
    output logic         [NumWrClients-1:0] wr_data_ready_o,
    input  trm_wr_data_t [NumWrClients-1:0] wr_data_i,
    output logic         [NumWrClients-1:0] wr_rsp_valid_o,
    input  logic         [NumWrClients-1:0] wr_rsp_ready_i,
    output trm_wr_rsp_t  [NumWrClients-1:0] wr_rsp_o,

    // AXI4 master
    output logic [AxiIdW-1:0] m_axi_awid_o,
    output logic [ AddrW-1:0] m_axi_awaddr_o,
    output logic [       7:0] m_axi_awlen_o,
    output logic [       2:0] m_axi_awsize_o,
    output logic [       1:0] m_axi_awburst_o,
    output logic              m_axi_awvalid_o,
    input  logic              m_axi_awready_i,
    output logic [ DataW-1:0] m_axi_wdata_o,
    output logic [ KeepW-1:0] m_axi_wstrb_o,
    output logic              m_axi_wlast_o,
    output logic              m_axi_wvalid_o,
    input  logic              m_axi_wready_i,
    input  logic [AxiIdW-1:0] m_axi_bid_i,
    input  logic [       1:0] m_axi_bresp_i,
    input  logic              m_axi_bvalid_i,
    output logic              m_axi_bready_o,
    output logic [AxiIdW-1:0] m_axi_arid_o,
    output logic [ AddrW-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,
    input  logic [AxiIdW-1:0] m_axi_rid_i,
    input  logic [ DataW-1:0] m_axi_rdata_i,
    input  logic [       1:0] m_axi_rresp_i,
    input  logic              m_axi_rlast_i,
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o
);

  // Status registers of the host window
  localparam logic [UnitRegAddrW-1:0] HostRegReadsOutstanding = 20'h00000;
  localparam logic [UnitRegAddrW-1:0] HostRegWritesOutstanding = 20'h00004;
  localparam logic [UnitRegAddrW-1:0] HostRegReadErrors = 20'h00008;
  localparam logic [UnitRegAddrW-1:0] HostRegWriteErrors = 20'h0000C;
  localparam int unsigned RdCountW = $clog2(RdIds + 1);
  localparam int unsigned WrCountW = $clog2(WrIds + 2 ** AxiIdW + 1);

  logic active_q;
  logic read_idle;
  logic write_idle;
  logic [RdCountW-1:0] reads_outstanding;
  logic [WrCountW-1:0] writes_outstanding;
  logic read_error;
  logic write_error;
  logic [RegDataW-1:0] read_errors_q;
  logic [RegDataW-1:0] write_errors_q;
  logic reg_take;
  logic rsp_valid_q;
  trm_reg_rsp_t rsp_d;
  trm_reg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  trm_host_port_read u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clk_en_i           (clk_en_i),
      .idle_o             (read_idle),
      .reads_outstanding_o(reads_outstanding),
      .error_beat_o       (read_error),
      .rd_req_valid_i     (rd_req_valid_i),
      .rd_req_ready_o     (rd_req_ready_o),
      .rd_req_i           (rd_req_i),
      .rd_data_valid_o    (rd_data_valid_o),
      .rd_data_ready_i    (rd_data_ready_i),
      .rd_data_o          (rd_data_o),
      .m_axi_arid_o       (m_axi_arid_o),
      .m_axi_araddr_o     (m_axi_araddr_o),
      .m_axi_arlen_o      (m_axi_arlen_o),
      .m_axi_arsize_o     (m_axi_arsize_o),
      .m_axi_arburst_o    (m_axi_arburst_o),
      .m_axi_arvalid_o    (m_axi_arvalid_o),
      .m_axi_arready_i    (m_axi_arready_i),
      .m_axi_rid_i        (m_axi_rid_i),
      .m_axi_rdata_i      (m_axi_rdata_i),
      .m_axi_rresp_i      (m_axi_rresp_i),
      .m_axi_rlast_i      (m_axi_rlast_i),
      .m_axi_rvalid_i     (m_axi_rvalid_i),
      .m_axi_rready_o     (m_axi_rready_o)
  );

  trm_host_port_write u_write (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clk_en_i            (clk_en_i),
      .idle_o              (write_idle),
      .writes_outstanding_o(writes_outstanding),
      .error_burst_o       (write_error),
      .wr_req_valid_i      (wr_req_valid_i),
      .wr_req_ready_o      (wr_req_ready_o),
      .wr_req_i            (wr_req_i),
      .wr_data_valid_i     (wr_data_valid_i),
      .wr_data_ready_o     (wr_data_ready_o),
      .wr_data_i           (wr_data_i),
      .wr_rsp_valid_o      (wr_rsp_valid_o),
      .wr_rsp_ready_i      (wr_rsp_ready_i),
      .wr_rsp_o            (wr_rsp_o),
      .m_axi_awid_o        (m_axi_awid_o),
      .m_axi_awaddr_o      (m_axi_awaddr_o),
      .m_axi_awlen_o       (m_axi_awlen_o),
      .m_axi_awsize_o      (m_axi_awsize_o),
      .m_axi_awburst_o     (m_axi_awburst_o),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_wdata_o       (m_axi_wdata_o),
      .m_axi_wstrb_o       (m_axi_wstrb_o),
      .m_axi_wlast_o       (m_axi_wlast_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_bid_i         (m_axi_bid_i),
      .m_axi_bresp_i       (m_axi_bresp_i),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o)
  );

  // Count error beats and bursts, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_errors_q  <= '0;
      write_errors_q <= '0;
    end else begin
      if (read_error && (read_errors_q != '1)) begin
        read_errors_q <= read_errors_q + 1'b1;
      end
      if (write_error && (write_errors_q != '1)) begin
        write_errors_q <= write_errors_q + 1'b1;
      end
    end
  end

  // Answer register reads, one at a time
  assign reg_req_ready_o = !rsp_valid_q && active_q && clk_en_i;
  assign reg_take = reg_req_valid_i && reg_req_ready_o;

  always_comb begin
    rsp_d = '0;
    unique case (reg_req_i.addr)
      HostRegReadsOutstanding: rsp_d.rdata = RegDataW'(reads_outstanding);
      HostRegWritesOutstanding: rsp_d.rdata = RegDataW'(writes_outstanding);
      HostRegReadErrors: rsp_d.rdata = read_errors_q;
      HostRegWriteErrors: rsp_d.rdata = write_errors_q;
      default: rsp_d.error = 1'b1;
    endcase
    if (reg_req_i.write) begin
      rsp_d.rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= reg_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_take) begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q && clk_en_i;
  assign reg_rsp_o = rsp_q;

  // The port reports no errors of its own, because every RRESP and BRESP goes
  // back to its client, which reports the failure.
  assign err_o = '0;
  assign idle_o = read_idle && write_idle && !rsp_valid_q;

  // Checks
  `TRM_ASSERT(RegRspOneCycle_A, rsp_valid_q |=> !rsp_valid_q)
  `TRM_ASSERT(OneRegAtATime_A, reg_take |=> !reg_req_ready_o)
  `TRM_ASSERT_KNOWN(RegValidKnown_A, reg_req_valid_i)

endmodule
