// Tahiti-RMA top level

`include "trm_assert.svh"

module trm_rma
  import trm_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // strap
  input  logic [NodeW-1:0]           node_id_i,

  // AXI4-Lite slave
  input  logic [RegAddrW-1:0]        s_axil_awaddr_i,
  input  logic                       s_axil_awvalid_i,
  output logic                       s_axil_awready_o,
  input  logic [RegDataW-1:0]        s_axil_wdata_i,
  input  logic [3:0]                 s_axil_wstrb_i,
  input  logic                       s_axil_wvalid_i,
  output logic                       s_axil_wready_o,
  output logic [1:0]                 s_axil_bresp_o,
  output logic                       s_axil_bvalid_o,
  input  logic                       s_axil_bready_i,
  input  logic [RegAddrW-1:0]        s_axil_araddr_i,
  input  logic                       s_axil_arvalid_i,
  output logic                       s_axil_arready_o,
  output logic [RegDataW-1:0]        s_axil_rdata_o,
  output logic [1:0]                 s_axil_rresp_o,
  output logic                       s_axil_rvalid_o,
  input  logic                       s_axil_rready_i,

  // AXI4 master to host memory
  output logic [AxiIdW-1:0]          m_axi_awid_o,
  output logic [AddrW-1:0]           m_axi_awaddr_o,
  output logic [7:0]                 m_axi_awlen_o,
  output logic [2:0]                 m_axi_awsize_o,
  output logic [1:0]                 m_axi_awburst_o,
  output logic                       m_axi_awvalid_o,
  input  logic                       m_axi_awready_i,
  output logic [DataW-1:0]           m_axi_wdata_o,
  output logic [KeepW-1:0]           m_axi_wstrb_o,
  output logic                       m_axi_wlast_o,
  output logic                       m_axi_wvalid_o,
  input  logic                       m_axi_wready_i,
  input  logic [AxiIdW-1:0]          m_axi_bid_i,
  input  logic [1:0]                 m_axi_bresp_i,
  input  logic                       m_axi_bvalid_i,
  output logic                       m_axi_bready_o,
  output logic [AxiIdW-1:0]          m_axi_arid_o,
  output logic [AddrW-1:0]           m_axi_araddr_o,
  output logic [7:0]                 m_axi_arlen_o,
  output logic [2:0]                 m_axi_arsize_o,
  output logic [1:0]                 m_axi_arburst_o,
  output logic                       m_axi_arvalid_o,
  input  logic                       m_axi_arready_i,
  input  logic [AxiIdW-1:0]          m_axi_rid_i,
  input  logic [DataW-1:0]           m_axi_rdata_i,
  input  logic [1:0]                 m_axi_rresp_i,
  input  logic                       m_axi_rlast_i,
  input  logic                       m_axi_rvalid_i,
  output logic                       m_axi_rready_o,

  // request class, transmit
  output logic                       m_axis_req_tvalid_o,
  input  logic                       m_axis_req_tready_i,
  output logic [DataW-1:0]           m_axis_req_tdata_o,
  output logic [KeepW-1:0]           m_axis_req_tkeep_o,
  output logic                       m_axis_req_tlast_o,
  output logic [NodeW-1:0]           m_axis_req_tdest_o,
  output logic                       m_axis_req_tuser_o,

  // request class, receive
  input  logic                       s_axis_req_tvalid_i,
  output logic                       s_axis_req_tready_o,
  input  logic [DataW-1:0]           s_axis_req_tdata_i,
  input  logic [KeepW-1:0]           s_axis_req_tkeep_i,
  input  logic                       s_axis_req_tlast_i,
  input  logic [NodeW-1:0]           s_axis_req_tdest_i,
  input  logic                       s_axis_req_tuser_i,

  // response class, transmit
  output logic                       m_axis_rsp_tvalid_o,
  input  logic                       m_axis_rsp_tready_i,
  output logic [DataW-1:0]           m_axis_rsp_tdata_o,
  output logic [KeepW-1:0]           m_axis_rsp_tkeep_o,
  output logic                       m_axis_rsp_tlast_o,
  output logic [NodeW-1:0]           m_axis_rsp_tdest_o,
  output logic                       m_axis_rsp_tuser_o,

  // response class, receive
  input  logic                       s_axis_rsp_tvalid_i,
  output logic                       s_axis_rsp_tready_o,
  input  logic [DataW-1:0]           s_axis_rsp_tdata_i,
  input  logic [KeepW-1:0]           s_axis_rsp_tkeep_i,
  input  logic                       s_axis_rsp_tlast_i,
  input  logic [NodeW-1:0]           s_axis_rsp_tdest_i,
  input  logic                       s_axis_rsp_tuser_i,

  // destination failure notice
  input  logic                       fail_valid_i,
  output logic                       fail_ready_o,
  input  logic [NodeW-1:0]           fail_node_i,

  // interrupts and clock enables
  output logic [NumEventQueues-1:0]  irq_o,
  output logic [NumGatedUnits-1:0]   clk_en_o
);

  // ---------------------------------------------------------------------------
  // Reset and clocks
  // ---------------------------------------------------------------------------

  logic rst_n;
  logic [NumGatedUnits-1:0] clk_en;
  logic [NumGatedUnits-1:0] unit_clk;
  logic [NumGatedUnits-1:0] unit_idle;
  logic [NumGatedUnits-1:0] unit_wake;
  trm_err_t [NumGatedUnits-1:0] unit_err;

  trm_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // gate every unit but control
  for (genvar unit = 0; unit < NumGatedUnits; unit++) begin : g_gate
    trm_clk_gate u_clk_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en[unit]),
      .test_en_i(1'b0),
      .clk_o    (unit_clk[unit])
    );
  end

  assign clk_en_o = clk_en;

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------

  logic [NumGatedUnits-1:0] reg_req_valid;
  logic [NumGatedUnits-1:0] reg_req_ready;
  trm_reg_req_t             reg_req;
  logic [NumGatedUnits-1:0] reg_rsp_valid;
  trm_reg_rsp_t [NumGatedUnits-1:0] reg_rsp;

  // the initiator has no register window
  assign reg_req_ready[UNIT_INITIATOR] = 1'b0;
  assign reg_rsp_valid[UNIT_INITIATOR] = 1'b0;
  assign reg_rsp[UNIT_INITIATOR] = '0;

  // ---------------------------------------------------------------------------
  // Inter-unit streams
  // ---------------------------------------------------------------------------

  // front end and ordering
  logic op_valid;
  logic op_ready;
  trm_op_t op;
  logic rel_valid;
  logic rel_ready;
  trm_op_t rel_op;
  logic ord_report_valid;
  trm_ord_report_t ord_report;
  logic [ResumeWays-1:0] resume_valid;
  logic [ResumeWays-1:0][QueueW-1:0] resume_queue;

  // counter commands, post credits and releases
  logic ctr_cmd_valid;
  logic ctr_cmd_ready;
  trm_ctr_cmd_t ctr_cmd;
  logic post_answer_valid;
  trm_post_answer_t post_answer;
  logic release_valid;
  logic release_ready;
  trm_release_t release_op;
  logic [NumQueues-1:0] rel_open;
  logic slot_return_valid;
  trm_slot_return_t slot_return;
  logic sweep_valid;
  logic sweep_ready;
  logic [QueueW-1:0] sweep_queue;
  logic sweep_done_valid;
  logic [QueueW-1:0] sweep_done_queue;

  // tags, issue, work
  logic tag_valid;
  logic tag_ready;
  trm_tag_t tag;
  logic issue_valid;
  logic issue_ready;
  trm_issue_t issue;
  logic work_valid;
  logic work_ready;
  trm_work_t work;
  logic park_busy;

  // read-ahead notices and drops
  logic notice_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic notice_ready;
  // verilator lint_on UNUSEDSIGNAL
  trm_issue_t notice;
  logic drop_valid;
  logic drop_ready;
  trm_tag_t drop;

  // retirements and completions
  logic trk_retire_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic trk_retire_ready;
  // verilator lint_on UNUSEDSIGNAL
  trm_retire_t trk_retire;
  logic trk_cpl_valid;
  logic trk_cpl_ready;
  trm_cpl_t trk_cpl;
  logic ctr_cpl_valid;
  logic ctr_cpl_ready;
  trm_cpl_t ctr_cpl;
  logic evt_cpl_valid;
  logic evt_cpl_ready;
  trm_cpl_t evt_cpl;

  // fabric streams
  logic req_tx_valid;
  logic req_tx_ready;
  trm_axis_t req_tx;
  logic req_rx_valid;
  logic req_rx_ready;
  trm_axis_t req_rx;
  logic rsp_tx_valid;
  logic rsp_tx_ready;
  trm_axis_t rsp_tx;
  logic rsp_rx_valid;
  logic rsp_rx_ready;
  trm_axis_t rsp_rx;

  // target path
  logic slot_valid;
  logic slot_ready;
  logic [RspSlotW-1:0] slot;
  logic treq_valid;
  logic treq_ready;
  trm_treq_t treq;
  logic beat_valid;
  logic beat_ready;
  trm_beat_t beat;
  logic areq_valid;
  logic areq_ready;
  trm_areq_t areq;
  logic arsp_valid;
  logic arsp_ready;
  trm_arsp_t arsp;

  // coherence interlock, target memory engine and tracker
  logic tm_lock_req_valid;
  logic tm_lock_req_ready;
  trm_lock_req_t tm_lock_req;
  logic tm_lock_gnt_valid;
  logic tm_lock_gnt_ready;
  logic [LockIdW-1:0] tm_lock_gnt_id;
  logic tm_lock_rel_valid;
  logic tm_lock_rel_ready;
  logic [LockIdW-1:0] tm_lock_rel_id;
  logic trk_lock_req_valid;
  logic trk_lock_req_ready;
  trm_lock_req_t trk_lock_req;
  logic trk_lock_gnt_valid;
  logic trk_lock_gnt_ready;
  logic [LockIdW-1:0] trk_lock_gnt_id;
  logic trk_lock_rel_valid;
  logic trk_lock_rel_ready;
  logic [LockIdW-1:0] trk_lock_rel_id;

  // host memory port clients
  logic [NumRdClients-1:0] rd_req_valid;
  logic [NumRdClients-1:0] rd_req_ready;
  trm_rd_req_t [NumRdClients-1:0] rd_req;
  logic [NumRdClients-1:0] rd_data_valid;
  logic [NumRdClients-1:0] rd_data_ready;
  trm_rd_data_t [NumRdClients-1:0] rd_data;
  logic [NumWrClients-1:0] wr_req_valid;
  logic [NumWrClients-1:0] wr_req_ready;
  trm_wr_req_t [NumWrClients-1:0] wr_req;
  logic [NumWrClients-1:0] wr_data_valid;
  logic [NumWrClients-1:0] wr_data_ready;
  trm_wr_data_t [NumWrClients-1:0] wr_data;
  logic [NumWrClients-1:0] wr_rsp_valid;
  logic [NumWrClients-1:0] wr_rsp_ready;
  trm_wr_rsp_t [NumWrClients-1:0] wr_rsp;

  // ---------------------------------------------------------------------------
  // Fabric ports
  // ---------------------------------------------------------------------------

  assign m_axis_req_tvalid_o = req_tx_valid;
  assign req_tx_ready        = m_axis_req_tready_i;
  assign m_axis_req_tdata_o  = req_tx.data;
  assign m_axis_req_tkeep_o  = req_tx.keep;
  assign m_axis_req_tlast_o  = req_tx.last;
  assign m_axis_req_tdest_o  = req_tx.dest;
  assign m_axis_req_tuser_o  = req_tx.poison;

  assign req_rx_valid        = s_axis_req_tvalid_i;
  assign s_axis_req_tready_o = req_rx_ready;
  assign req_rx.data         = s_axis_req_tdata_i;
  assign req_rx.keep         = s_axis_req_tkeep_i;
  assign req_rx.last         = s_axis_req_tlast_i;
  assign req_rx.dest         = s_axis_req_tdest_i;
  assign req_rx.poison       = s_axis_req_tuser_i;

  assign m_axis_rsp_tvalid_o = rsp_tx_valid;
  assign rsp_tx_ready        = m_axis_rsp_tready_i;
  assign m_axis_rsp_tdata_o  = rsp_tx.data;
  assign m_axis_rsp_tkeep_o  = rsp_tx.keep;
  assign m_axis_rsp_tlast_o  = rsp_tx.last;
  assign m_axis_rsp_tdest_o  = rsp_tx.dest;
  assign m_axis_rsp_tuser_o  = rsp_tx.poison;

  assign rsp_rx_valid        = s_axis_rsp_tvalid_i;
  assign s_axis_rsp_tready_o = rsp_rx_ready;
  assign rsp_rx.data         = s_axis_rsp_tdata_i;
  assign rsp_rx.keep         = s_axis_rsp_tkeep_i;
  assign rsp_rx.last         = s_axis_rsp_tlast_i;
  assign rsp_rx.dest         = s_axis_rsp_tdest_i;
  assign rsp_rx.poison       = s_axis_rsp_tuser_i;

  // ---------------------------------------------------------------------------
  // Wake-up on held input valids
  // ---------------------------------------------------------------------------

  // Free tags and free response slots are offered while their owner is idle,
  // so they wake nobody. An operation reaching the ordering unit wakes the
  // tracker for its tag, and a request reaching the target front end wakes the
  // target memory engine for its slot.

  assign unit_wake[UNIT_FRONTEND]        = rd_data_valid[RdFetch] | release_valid
                                           | ord_report_valid | (|resume_valid);
  assign unit_wake[UNIT_ORDERING]        = op_valid | rel_valid | trk_retire_valid | trk_cpl_valid
                                           | post_answer_valid | sweep_done_valid;
  assign unit_wake[UNIT_TRACKER]         = op_valid | issue_valid | rsp_rx_valid | fail_valid_i
                                           | wr_rsp_valid[WrLocal] | trk_lock_gnt_valid;
  assign unit_wake[UNIT_INITIATOR]       = work_valid | rd_data_valid[RdPutData] | park_busy
                                           | notice_valid | drop_valid;
  assign unit_wake[UNIT_TARGET_FRONTEND] = req_rx_valid;
  assign unit_wake[UNIT_TARGET_MEMORY]   = req_rx_valid | treq_valid | beat_valid | arsp_valid
                                           | rd_data_valid[RdGetData] | wr_rsp_valid[WrTarget]
                                           | tm_lock_gnt_valid;
  assign unit_wake[UNIT_ATOMIC]          = areq_valid | rd_data_valid[RdFill]
                                           | wr_rsp_valid[WrAtomic] | tm_lock_req_valid
                                           | tm_lock_rel_valid | trk_lock_req_valid
                                           | trk_lock_rel_valid;
  assign unit_wake[UNIT_COUNTER]         = ctr_cpl_valid | ctr_cmd_valid | slot_return_valid
                                           | sweep_valid;
  assign unit_wake[UNIT_EVENT]           = evt_cpl_valid | wr_rsp_valid[WrEvent];
  assign unit_wake[UNIT_HOST_PORT]       = (|rd_req_valid) | (|wr_req_valid) | m_axi_rvalid_i
                                           | m_axi_bvalid_i;

  // ---------------------------------------------------------------------------
  // Control and power
  // ---------------------------------------------------------------------------

  trm_ctrl u_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .node_id_i       (node_id_i),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .reg_req_valid_o (reg_req_valid),
    .reg_req_ready_i (reg_req_ready),
    .reg_req_o       (reg_req),
    .reg_rsp_valid_i (reg_rsp_valid),
    .reg_rsp_i       (reg_rsp),
    .unit_idle_i     (unit_idle),
    .unit_wake_i     (unit_wake),
    .unit_err_i      (unit_err),
    .clk_en_o        (clk_en)
  );

  // ---------------------------------------------------------------------------
  // Command front end
  // ---------------------------------------------------------------------------

  trm_frontend u_frontend (
    .clk_i                (unit_clk[UNIT_FRONTEND]),
    .rst_ni               (rst_n),
    .clk_en_i             (clk_en[UNIT_FRONTEND]),
    .idle_o               (unit_idle[UNIT_FRONTEND]),
    .err_o                (unit_err[UNIT_FRONTEND]),
    .reg_req_valid_i      (reg_req_valid[UNIT_FRONTEND]),
    .reg_req_ready_o      (reg_req_ready[UNIT_FRONTEND]),
    .reg_req_i            (reg_req),
    .reg_rsp_valid_o      (reg_rsp_valid[UNIT_FRONTEND]),
    .reg_rsp_o            (reg_rsp[UNIT_FRONTEND]),
    .fetch_req_valid_o    (rd_req_valid[RdFetch]),
    .fetch_req_ready_i    (rd_req_ready[RdFetch]),
    .fetch_req_o          (rd_req[RdFetch]),
    .fetch_data_valid_i   (rd_data_valid[RdFetch]),
    .fetch_data_ready_o   (rd_data_ready[RdFetch]),
    .fetch_data_i         (rd_data[RdFetch]),
    .op_valid_o           (op_valid),
    .op_ready_i           (op_ready),
    .op_o                 (op),
    .release_valid_i      (release_valid),
    .release_ready_o      (release_ready),
    .release_i            (release_op),
    .rel_valid_o          (rel_valid),
    .rel_ready_i          (rel_ready),
    .rel_o                (rel_op),
    .report_valid_i       (ord_report_valid),
    .report_i             (ord_report),
    .resume_valid_i       (resume_valid),
    .resume_queue_i       (resume_queue)
  );

  // ---------------------------------------------------------------------------
  // Ordering unit
  // ---------------------------------------------------------------------------

  // Temporary tie-off of the retirement stream, until the tracker's
  // cpl_retire ports are connected. The ordering unit lowers no count
  // without it, so the top-level tests cannot pass before then.
  assign trk_retire_valid = 1'b0;
  assign trk_retire = '0;

  trm_ordering u_ordering (
    .clk_i            (unit_clk[UNIT_ORDERING]),
    .rst_ni           (rst_n),
    .clk_en_i         (clk_en[UNIT_ORDERING]),
    .idle_o           (unit_idle[UNIT_ORDERING]),
    .err_o            (unit_err[UNIT_ORDERING]),
    .reg_req_valid_i  (reg_req_valid[UNIT_ORDERING]),
    .reg_req_ready_o  (reg_req_ready[UNIT_ORDERING]),
    .reg_req_i        (reg_req),
    .reg_rsp_valid_o  (reg_rsp_valid[UNIT_ORDERING]),
    .reg_rsp_o        (reg_rsp[UNIT_ORDERING]),
    .op_valid_i       (op_valid),
    .op_ready_o       (op_ready),
    .op_i             (op),
    .rel_valid_i      (rel_valid),
    .rel_ready_o      (rel_ready),
    .rel_i            (rel_op),
    .report_valid_o   (ord_report_valid),
    .report_o         (ord_report),
    .resume_valid_o   (resume_valid),
    .resume_queue_o   (resume_queue),
    .tag_valid_i      (tag_valid),
    .tag_ready_o      (tag_ready),
    .tag_i            (tag),
    .issue_valid_o    (issue_valid),
    .issue_ready_i    (issue_ready),
    .issue_o          (issue),
    .trk_retire_valid_i (trk_retire_valid),
    .trk_retire_ready_o (trk_retire_ready),
    .trk_retire_i       (trk_retire),
    .trk_cpl_valid_i  (trk_cpl_valid),
    .trk_cpl_ready_o  (trk_cpl_ready),
    .trk_cpl_i        (trk_cpl),
    .ctr_cpl_valid_o  (ctr_cpl_valid),
    .ctr_cpl_ready_i  (ctr_cpl_ready),
    .ctr_cpl_o        (ctr_cpl),
    .evt_cpl_valid_o  (evt_cpl_valid),
    .evt_cpl_ready_i  (evt_cpl_ready),
    .evt_cpl_o        (evt_cpl),
    .prefetch_valid_o (notice_valid),
    .prefetch_ready_i (notice_ready),
    .prefetch_o       (notice),
    .ctr_cmd_valid_o  (ctr_cmd_valid),
    .ctr_cmd_ready_i  (ctr_cmd_ready),
    .ctr_cmd_o        (ctr_cmd),
    .post_answer_valid_i (post_answer_valid),
    .post_answer_i       (post_answer),
    .rel_open_o          (rel_open),
    .slot_return_valid_o (slot_return_valid),
    .slot_return_o       (slot_return),
    .sweep_valid_o       (sweep_valid),
    .sweep_ready_i       (sweep_ready),
    .sweep_queue_o       (sweep_queue),
    .sweep_done_valid_i  (sweep_done_valid),
    .sweep_done_queue_i  (sweep_done_queue),
    .park_busy_o         (park_busy)
  );

  // ---------------------------------------------------------------------------
  // Request tracker
  // ---------------------------------------------------------------------------

  trm_tracker u_tracker (
    .clk_i              (unit_clk[UNIT_TRACKER]),
    .rst_ni             (rst_n),
    .clk_en_i           (clk_en[UNIT_TRACKER]),
    .idle_o             (unit_idle[UNIT_TRACKER]),
    .err_o              (unit_err[UNIT_TRACKER]),
    .node_id_i          (node_id_i),
    .reg_req_valid_i    (reg_req_valid[UNIT_TRACKER]),
    .reg_req_ready_o    (reg_req_ready[UNIT_TRACKER]),
    .reg_req_i          (reg_req),
    .reg_rsp_valid_o    (reg_rsp_valid[UNIT_TRACKER]),
    .reg_rsp_o          (reg_rsp[UNIT_TRACKER]),
    .tag_valid_o        (tag_valid),
    .tag_ready_i        (tag_ready),
    .tag_o              (tag),
    .issue_valid_i      (issue_valid),
    .issue_ready_o      (issue_ready),
    .issue_i            (issue),
    .work_valid_o       (work_valid),
    .work_ready_i       (work_ready),
    .work_o             (work),
    .drop_valid_o       (drop_valid),
    .drop_ready_i       (drop_ready),
    .drop_o             (drop),
    .cpl_valid_o        (trk_cpl_valid),
    .cpl_ready_i        (trk_cpl_ready),
    .cpl_o              (trk_cpl),
    .rsp_valid_i        (rsp_rx_valid),
    .rsp_ready_o        (rsp_rx_ready),
    .rsp_i              (rsp_rx),
    .fail_valid_i       (fail_valid_i),
    .fail_ready_o       (fail_ready_o),
    .fail_node_i        (fail_node_i),
    .lw_req_valid_o     (wr_req_valid[WrLocal]),
    .lw_req_ready_i     (wr_req_ready[WrLocal]),
    .lw_req_o           (wr_req[WrLocal]),
    .lw_data_valid_o    (wr_data_valid[WrLocal]),
    .lw_data_ready_i    (wr_data_ready[WrLocal]),
    .lw_data_o          (wr_data[WrLocal]),
    .lw_rsp_valid_i     (wr_rsp_valid[WrLocal]),
    .lw_rsp_ready_o     (wr_rsp_ready[WrLocal]),
    .lw_rsp_i           (wr_rsp[WrLocal]),
    .lock_req_valid_o   (trk_lock_req_valid),
    .lock_req_ready_i   (trk_lock_req_ready),
    .lock_req_o         (trk_lock_req),
    .lock_gnt_valid_i   (trk_lock_gnt_valid),
    .lock_gnt_ready_o   (trk_lock_gnt_ready),
    .lock_gnt_id_i      (trk_lock_gnt_id),
    .lock_rel_valid_o   (trk_lock_rel_valid),
    .lock_rel_ready_i   (trk_lock_rel_ready),
    .lock_rel_id_o      (trk_lock_rel_id)
  );

  // ---------------------------------------------------------------------------
  // Initiator engine
  // ---------------------------------------------------------------------------

  trm_initiator u_initiator (
    .clk_i           (unit_clk[UNIT_INITIATOR]),
    .rst_ni          (rst_n),
    .clk_en_i        (clk_en[UNIT_INITIATOR]),
    .idle_o          (unit_idle[UNIT_INITIATOR]),
    .err_o           (unit_err[UNIT_INITIATOR]),
    .node_id_i       (node_id_i),
    .work_valid_i    (work_valid),
    .work_ready_o    (work_ready),
    .work_i          (work),
    .notice_valid_i  (notice_valid),
    .notice_ready_o  (notice_ready),
    .notice_i        (notice),
    .drop_valid_i    (drop_valid),
    .drop_ready_o    (drop_ready),
    .drop_i          (drop),
    .src_req_valid_o (rd_req_valid[RdPutData]),
    .src_req_ready_i (rd_req_ready[RdPutData]),
    .src_req_o       (rd_req[RdPutData]),
    .src_data_valid_i(rd_data_valid[RdPutData]),
    .src_data_ready_o(rd_data_ready[RdPutData]),
    .src_data_i      (rd_data[RdPutData]),
    .req_tx_valid_o  (req_tx_valid),
    .req_tx_ready_i  (req_tx_ready),
    .req_tx_o        (req_tx)
  );

  // ---------------------------------------------------------------------------
  // Target front end
  // ---------------------------------------------------------------------------

  trm_target_frontend u_target_frontend (
    .clk_i          (unit_clk[UNIT_TARGET_FRONTEND]),
    .rst_ni         (rst_n),
    .clk_en_i       (clk_en[UNIT_TARGET_FRONTEND]),
    .idle_o         (unit_idle[UNIT_TARGET_FRONTEND]),
    .err_o          (unit_err[UNIT_TARGET_FRONTEND]),
    .node_id_i      (node_id_i),
    .reg_req_valid_i(reg_req_valid[UNIT_TARGET_FRONTEND]),
    .reg_req_ready_o(reg_req_ready[UNIT_TARGET_FRONTEND]),
    .reg_req_i      (reg_req),
    .reg_rsp_valid_o(reg_rsp_valid[UNIT_TARGET_FRONTEND]),
    .reg_rsp_o      (reg_rsp[UNIT_TARGET_FRONTEND]),
    .req_rx_valid_i (req_rx_valid),
    .req_rx_ready_o (req_rx_ready),
    .req_rx_i       (req_rx),
    .slot_valid_i   (slot_valid),
    .slot_ready_o   (slot_ready),
    .slot_i         (slot),
    .treq_valid_o   (treq_valid),
    .treq_ready_i   (treq_ready),
    .treq_o         (treq),
    .beat_valid_o   (beat_valid),
    .beat_ready_i   (beat_ready),
    .beat_o         (beat)
  );

  // ---------------------------------------------------------------------------
  // Target memory engine
  // ---------------------------------------------------------------------------

  trm_target_memory u_target_memory (
    .clk_i           (unit_clk[UNIT_TARGET_MEMORY]),
    .rst_ni          (rst_n),
    .clk_en_i        (clk_en[UNIT_TARGET_MEMORY]),
    .idle_o          (unit_idle[UNIT_TARGET_MEMORY]),
    .err_o           (unit_err[UNIT_TARGET_MEMORY]),
    .node_id_i       (node_id_i),
    .reg_req_valid_i (reg_req_valid[UNIT_TARGET_MEMORY]),
    .reg_req_ready_o (reg_req_ready[UNIT_TARGET_MEMORY]),
    .reg_req_i       (reg_req),
    .reg_rsp_valid_o (reg_rsp_valid[UNIT_TARGET_MEMORY]),
    .reg_rsp_o       (reg_rsp[UNIT_TARGET_MEMORY]),
    .slot_valid_o    (slot_valid),
    .slot_ready_i    (slot_ready),
    .slot_o          (slot),
    .treq_valid_i    (treq_valid),
    .treq_ready_o    (treq_ready),
    .treq_i          (treq),
    .beat_valid_i    (beat_valid),
    .beat_ready_o    (beat_ready),
    .beat_i          (beat),
    .wr_req_valid_o  (wr_req_valid[WrTarget]),
    .wr_req_ready_i  (wr_req_ready[WrTarget]),
    .wr_req_o        (wr_req[WrTarget]),
    .wr_data_valid_o (wr_data_valid[WrTarget]),
    .wr_data_ready_i (wr_data_ready[WrTarget]),
    .wr_data_o       (wr_data[WrTarget]),
    .wr_rsp_valid_i  (wr_rsp_valid[WrTarget]),
    .wr_rsp_ready_o  (wr_rsp_ready[WrTarget]),
    .wr_rsp_i        (wr_rsp[WrTarget]),
    .rd_req_valid_o  (rd_req_valid[RdGetData]),
    .rd_req_ready_i  (rd_req_ready[RdGetData]),
    .rd_req_o        (rd_req[RdGetData]),
    .rd_data_valid_i (rd_data_valid[RdGetData]),
    .rd_data_ready_o (rd_data_ready[RdGetData]),
    .rd_data_i       (rd_data[RdGetData]),
    .areq_valid_o    (areq_valid),
    .areq_ready_i    (areq_ready),
    .areq_o          (areq),
    .arsp_valid_i    (arsp_valid),
    .arsp_ready_o    (arsp_ready),
    .arsp_i          (arsp),
    .lock_req_valid_o(tm_lock_req_valid),
    .lock_req_ready_i(tm_lock_req_ready),
    .lock_req_o      (tm_lock_req),
    .lock_gnt_valid_i(tm_lock_gnt_valid),
    .lock_gnt_ready_o(tm_lock_gnt_ready),
    .lock_gnt_id_i   (tm_lock_gnt_id),
    .lock_rel_valid_o(tm_lock_rel_valid),
    .lock_rel_ready_i(tm_lock_rel_ready),
    .lock_rel_id_o   (tm_lock_rel_id),
    .rsp_tx_valid_o  (rsp_tx_valid),
    .rsp_tx_ready_i  (rsp_tx_ready),
    .rsp_tx_o        (rsp_tx)
  );

  // ---------------------------------------------------------------------------
  // Atomic unit
  // ---------------------------------------------------------------------------

  trm_atomic u_atomic (
    .clk_i               (unit_clk[UNIT_ATOMIC]),
    .rst_ni              (rst_n),
    .clk_en_i            (clk_en[UNIT_ATOMIC]),
    .idle_o              (unit_idle[UNIT_ATOMIC]),
    .err_o               (unit_err[UNIT_ATOMIC]),
    .reg_req_valid_i     (reg_req_valid[UNIT_ATOMIC]),
    .reg_req_ready_o     (reg_req_ready[UNIT_ATOMIC]),
    .reg_req_i           (reg_req),
    .reg_rsp_valid_o     (reg_rsp_valid[UNIT_ATOMIC]),
    .reg_rsp_o           (reg_rsp[UNIT_ATOMIC]),
    .areq_valid_i        (areq_valid),
    .areq_ready_o        (areq_ready),
    .areq_i              (areq),
    .arsp_valid_o        (arsp_valid),
    .arsp_ready_i        (arsp_ready),
    .arsp_o              (arsp),
    .fill_req_valid_o    (rd_req_valid[RdFill]),
    .fill_req_ready_i    (rd_req_ready[RdFill]),
    .fill_req_o          (rd_req[RdFill]),
    .fill_data_valid_i   (rd_data_valid[RdFill]),
    .fill_data_ready_o   (rd_data_ready[RdFill]),
    .fill_data_i         (rd_data[RdFill]),
    .wt_req_valid_o      (wr_req_valid[WrAtomic]),
    .wt_req_ready_i      (wr_req_ready[WrAtomic]),
    .wt_req_o            (wr_req[WrAtomic]),
    .wt_data_valid_o     (wr_data_valid[WrAtomic]),
    .wt_data_ready_i     (wr_data_ready[WrAtomic]),
    .wt_data_o           (wr_data[WrAtomic]),
    .wt_rsp_valid_i      (wr_rsp_valid[WrAtomic]),
    .wt_rsp_ready_o      (wr_rsp_ready[WrAtomic]),
    .wt_rsp_i            (wr_rsp[WrAtomic]),
    .tm_lock_req_valid_i (tm_lock_req_valid),
    .tm_lock_req_ready_o (tm_lock_req_ready),
    .tm_lock_req_i       (tm_lock_req),
    .tm_lock_gnt_valid_o (tm_lock_gnt_valid),
    .tm_lock_gnt_ready_i (tm_lock_gnt_ready),
    .tm_lock_gnt_id_o    (tm_lock_gnt_id),
    .tm_lock_rel_valid_i (tm_lock_rel_valid),
    .tm_lock_rel_ready_o (tm_lock_rel_ready),
    .tm_lock_rel_id_i    (tm_lock_rel_id),
    .trk_lock_req_valid_i(trk_lock_req_valid),
    .trk_lock_req_ready_o(trk_lock_req_ready),
    .trk_lock_req_i      (trk_lock_req),
    .trk_lock_gnt_valid_o(trk_lock_gnt_valid),
    .trk_lock_gnt_ready_i(trk_lock_gnt_ready),
    .trk_lock_gnt_id_o   (trk_lock_gnt_id),
    .trk_lock_rel_valid_i(trk_lock_rel_valid),
    .trk_lock_rel_ready_o(trk_lock_rel_ready),
    .trk_lock_rel_id_i   (trk_lock_rel_id)
  );

  // ---------------------------------------------------------------------------
  // Counter unit
  // ---------------------------------------------------------------------------

  trm_counter u_counter (
    .clk_i            (unit_clk[UNIT_COUNTER]),
    .rst_ni           (rst_n),
    .clk_en_i         (clk_en[UNIT_COUNTER]),
    .idle_o           (unit_idle[UNIT_COUNTER]),
    .err_o            (unit_err[UNIT_COUNTER]),
    .reg_req_valid_i  (reg_req_valid[UNIT_COUNTER]),
    .reg_req_ready_o  (reg_req_ready[UNIT_COUNTER]),
    .reg_req_i        (reg_req),
    .reg_rsp_valid_o  (reg_rsp_valid[UNIT_COUNTER]),
    .reg_rsp_o        (reg_rsp[UNIT_COUNTER]),
    .cpl_valid_i      (ctr_cpl_valid),
    .cpl_ready_o      (ctr_cpl_ready),
    .cpl_i            (ctr_cpl),
    .ctr_cmd_valid_i  (ctr_cmd_valid),
    .ctr_cmd_ready_o  (ctr_cmd_ready),
    .ctr_cmd_i        (ctr_cmd),
    .post_answer_valid_o (post_answer_valid),
    .post_answer_o       (post_answer),
    .release_valid_o     (release_valid),
    .release_ready_i     (release_ready),
    .release_o           (release_op),
    .rel_open_i          (rel_open),
    .slot_return_valid_i (slot_return_valid),
    .slot_return_i       (slot_return),
    .sweep_valid_i       (sweep_valid),
    .sweep_ready_o       (sweep_ready),
    .sweep_queue_i       (sweep_queue),
    .sweep_done_valid_o  (sweep_done_valid),
    .sweep_done_queue_o  (sweep_done_queue)
  );

  // ---------------------------------------------------------------------------
  // Event unit
  // ---------------------------------------------------------------------------

  trm_event u_event (
    .clk_i          (unit_clk[UNIT_EVENT]),
    .rst_ni         (rst_n),
    .clk_en_i       (clk_en[UNIT_EVENT]),
    .idle_o         (unit_idle[UNIT_EVENT]),
    .err_o          (unit_err[UNIT_EVENT]),
    .reg_req_valid_i(reg_req_valid[UNIT_EVENT]),
    .reg_req_ready_o(reg_req_ready[UNIT_EVENT]),
    .reg_req_i      (reg_req),
    .reg_rsp_valid_o(reg_rsp_valid[UNIT_EVENT]),
    .reg_rsp_o      (reg_rsp[UNIT_EVENT]),
    .cpl_valid_i    (evt_cpl_valid),
    .cpl_ready_o    (evt_cpl_ready),
    .cpl_i          (evt_cpl),
    .ev_req_valid_o (wr_req_valid[WrEvent]),
    .ev_req_ready_i (wr_req_ready[WrEvent]),
    .ev_req_o       (wr_req[WrEvent]),
    .ev_data_valid_o(wr_data_valid[WrEvent]),
    .ev_data_ready_i(wr_data_ready[WrEvent]),
    .ev_data_o      (wr_data[WrEvent]),
    .ev_rsp_valid_i (wr_rsp_valid[WrEvent]),
    .ev_rsp_ready_o (wr_rsp_ready[WrEvent]),
    .ev_rsp_i       (wr_rsp[WrEvent]),
    .irq_o          (irq_o)
  );

  // ---------------------------------------------------------------------------
  // Host memory port
  // ---------------------------------------------------------------------------

  trm_host_port u_host_port (
    .clk_i          (unit_clk[UNIT_HOST_PORT]),
    .rst_ni         (rst_n),
    .clk_en_i       (clk_en[UNIT_HOST_PORT]),
    .idle_o         (unit_idle[UNIT_HOST_PORT]),
    .err_o          (unit_err[UNIT_HOST_PORT]),
    .reg_req_valid_i(reg_req_valid[UNIT_HOST_PORT]),
    .reg_req_ready_o(reg_req_ready[UNIT_HOST_PORT]),
    .reg_req_i      (reg_req),
    .reg_rsp_valid_o(reg_rsp_valid[UNIT_HOST_PORT]),
    .reg_rsp_o      (reg_rsp[UNIT_HOST_PORT]),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_data_valid_o(rd_data_valid),
    .rd_data_ready_i(rd_data_ready),
    .rd_data_o      (rd_data),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_ready_o(wr_data_ready),
    .wr_data_i      (wr_data),
    .wr_rsp_valid_o (wr_rsp_valid),
    .wr_rsp_ready_i (wr_rsp_ready),
    .wr_rsp_o       (wr_rsp),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // the initiator has no register window
  `TRM_ASSERT(a_no_initiator_window, !reg_req_valid[UNIT_INITIATOR])

  // a gated unit offers and accepts nothing
  `TRM_ASSERT(a_answers_awake, (post_answer_valid | sweep_done_valid) |-> clk_en[UNIT_ORDERING])
  `TRM_ASSERT(a_returns_awake, slot_return_valid |-> clk_en[UNIT_COUNTER])

`ifndef SYNTHESIS
  // Every release sent to the front end comes back once on the slot return lane
  logic [NumTriggered-1:0] slot_out_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_out_q <= '0;
    end else begin
      if (release_valid && release_ready) begin
        slot_out_q[release_op.slot] <= 1'b1;
      end
      if (slot_return_valid) begin
        slot_out_q[slot_return.slot] <= 1'b0;
      end
    end
  end

  `TRM_ASSERT(a_release_sent_once, (release_valid && release_ready) |-> !slot_out_q[release_op.slot])
  `TRM_ASSERT(a_slot_returned_once, slot_return_valid |-> slot_out_q[slot_return.slot])
`endif
  `TRM_ASSERT(a_idle_before_gate, $fell(clk_en[UNIT_TRACKER]) |-> $past(unit_idle[UNIT_TRACKER]))
  `TRM_ASSERT(a_fail_stable, fail_valid_i && !fail_ready_o |=> fail_valid_i && $stable(fail_node_i))

endmodule
