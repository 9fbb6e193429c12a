// Measurement testbench

module tb_perf;
  import trm_pkg::*;
  import tb_trm_pkg::*;
  import tb_perf_pkg::*;

  // Targets of the requirements
  localparam real InlinePutRateTarget = 0.48;
  localparam real BeatFillTarget = 0.95;
  localparam int unsigned FenceLatencyTarget = 6;
  localparam real FetchAddIntervalTarget = 2.0;
  localparam real FloatAddIntervalTarget = 6.0;

  // Conditions of the measurements
  localparam int unsigned HostLatency = 400;
  localparam int unsigned RoundTrip = 2000;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned CompletionCounter = 0;
  localparam int unsigned ErrorEventQueue = 0;
  localparam int unsigned SuccessEventQueue = 1;
  localparam int unsigned EventRingLog2 = 8;
  localparam int unsigned MaxEventRingLog2 = 14;
  localparam int unsigned SourceBuffers = 16;
  localparam int unsigned AtomicRegion = 1;

  // Address plan of the host memory
  localparam addr_t RingArea = 64'h0000_0001_0000_0000;
  localparam addr_t EventArea = 64'h0000_0002_0000_0000;
  localparam addr_t SourceArea = 64'h0000_0010_0000_0000;
  localparam addr_t TargetArea = 64'h0000_0020_0000_0000;
  localparam addr_t AtomicArea = 64'h0000_0030_0000_0000;
  localparam addr_t AreaStride = 64'h0000_0000_0010_0000;

  logic clk;
  logic rst_n;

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

  logic req_tx_valid;
  logic req_tx_ready;
  logic [DataW-1:0] req_tx_data;
  logic [KeepW-1:0] req_tx_keep;
  logic req_tx_last;
  logic [NodeW-1:0] req_tx_dest;
  logic req_tx_poison;
  logic req_rx_valid;
  logic req_rx_ready;
  logic [DataW-1:0] req_rx_data;
  logic [KeepW-1:0] req_rx_keep;
  logic req_rx_last;
  logic [NodeW-1:0] req_rx_dest;
  logic req_rx_poison;
  logic rsp_tx_valid;
  logic rsp_tx_ready;
  logic [DataW-1:0] rsp_tx_data;
  logic [KeepW-1:0] rsp_tx_keep;
  logic rsp_tx_last;
  logic [NodeW-1:0] rsp_tx_dest;
  logic rsp_tx_poison;
  logic rsp_rx_valid;
  logic rsp_rx_ready;
  logic [DataW-1:0] rsp_rx_data;
  logic [KeepW-1:0] rsp_rx_keep;
  logic rsp_rx_last;
  logic [NodeW-1:0] rsp_rx_dest;
  logic rsp_rx_poison;
  logic fail_ready;
  logic [NumEventQueues-1:0] irq;
  logic [NumGatedUnits-1:0] clk_en;

  tb_axil_if u_axil (.clk_i(clk));

  assign u_axil.rst_n = rst_n;

  trm_rma u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .node_id_i          (NodeW'(EngineNode)),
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
      .m_axis_req_tvalid_o(req_tx_valid),
      .m_axis_req_tready_i(req_tx_ready),
      .m_axis_req_tdata_o (req_tx_data),
      .m_axis_req_tkeep_o (req_tx_keep),
      .m_axis_req_tlast_o (req_tx_last),
      .m_axis_req_tdest_o (req_tx_dest),
      .m_axis_req_tuser_o (req_tx_poison),
      .s_axis_req_tvalid_i(req_rx_valid),
      .s_axis_req_tready_o(req_rx_ready),
      .s_axis_req_tdata_i (req_rx_data),
      .s_axis_req_tkeep_i (req_rx_keep),
      .s_axis_req_tlast_i (req_rx_last),
      .s_axis_req_tdest_i (req_rx_dest),
      .s_axis_req_tuser_i (req_rx_poison),
      .m_axis_rsp_tvalid_o(rsp_tx_valid),
      .m_axis_rsp_tready_i(rsp_tx_ready),
      .m_axis_rsp_tdata_o (rsp_tx_data),
      .m_axis_rsp_tkeep_o (rsp_tx_keep),
      .m_axis_rsp_tlast_o (rsp_tx_last),
      .m_axis_rsp_tdest_o (rsp_tx_dest),
      .m_axis_rsp_tuser_o (rsp_tx_poison),
      .s_axis_rsp_tvalid_i(rsp_rx_valid),
      .s_axis_rsp_tready_o(rsp_rx_ready),
      .s_axis_rsp_tdata_i (rsp_rx_data),
      .s_axis_rsp_tkeep_i (rsp_rx_keep),
      .s_axis_rsp_tlast_i (rsp_rx_last),
      .s_axis_rsp_tdest_i (rsp_rx_dest),
      .s_axis_rsp_tuser_i (rsp_rx_poison),
      .fail_valid_i       (1'b0),
      .fail_ready_o       (fail_ready),
      .fail_node_i        ('0),
      .irq_o              (irq),
      .clk_en_o           (clk_en)
  );

  tb_host_mem #(
      .Engine(0)
  ) u_host (
      .clk_i    (clk),
      .rst_ni   (rst_n),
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

  tb_perf_fabric u_fabric (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_tx_valid_i (req_tx_valid),
      .req_tx_ready_o (req_tx_ready),
      .req_tx_data_i  (req_tx_data),
      .req_tx_keep_i  (req_tx_keep),
      .req_tx_last_i  (req_tx_last),
      .req_tx_dest_i  (req_tx_dest),
      .req_tx_poison_i(req_tx_poison),
      .rsp_rx_valid_o (rsp_rx_valid),
      .rsp_rx_ready_i (rsp_rx_ready),
      .rsp_rx_data_o  (rsp_rx_data),
      .rsp_rx_keep_o  (rsp_rx_keep),
      .rsp_rx_last_o  (rsp_rx_last),
      .rsp_rx_dest_o  (rsp_rx_dest),
      .rsp_rx_poison_o(rsp_rx_poison),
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
      .rsp_tx_poison_i(rsp_tx_poison)
  );

  // Clock, with its first rising edge after the power-on reset has fallen
  initial begin
    clk = 1'b0;
    #1;
    forever #1 clk = ~clk;
  end

  // Cycle count for the host model, and the watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle - progress_cycle > knobs.watchdog_cycles) begin
      $display("FAIL %s watchdog: no transfer at the ports for %0d cycles", test_name,
               knobs.watchdog_cycles);
      $display("  %0d puts expected but not sent, %0d in flight, %0d atomics open, %0d answered",
               expected_requests.size(), requests_in_flight(), atomic_open.size(),
               atomic_responses);
      $fatal(1, "watchdog");
    end
  end

  // Write-throughs of the watched line, and clock enables around acknowledgements
  addr_t watched_line;
  bit watching;
  longint unsigned write_through_cycles[$];
  logic [NumGatedUnits-1:0] gated_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (watching && awvalid && awready && (awaddr >> LineShift) == watched_line) begin
        write_through_cycles.push_back(cycle);
      end
      gated_seen |= ~clk_en;
    end
  end

  // Transfers and enables cycle by cycle, to show where fence latency goes
  typedef struct {
    longint unsigned cycle;
    bit acknowledgement;
    bit request;
    logic [NumGatedUnits-1:0] enables;
  } trace_t;

  trace_t trace[$];
  bit tracing;

  always @(posedge clk) begin
    if (rst_n && tracing) begin
      trace.push_back('{cycle: cycle, acknowledgement: rsp_rx_valid && rsp_rx_ready,
                      request: req_tx_valid && req_tx_ready, enables: clk_en});
    end
  end

  tb_software sw;
  string scenario;

  // Counter field of every put that asked for a success event, by remote address
  trm_ctr_ref_t success_event_counter[addr_t];
  bit [15:0] producer[NumQueues];
  addr_t next_remote;
  int unsigned total_posted;

  // Power-on reset: high at time zero, then low before the first clock edge
  task automatic power_on_reset();
    rst_n = 1'b1;
    sw.bus_idle();
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_cycle(longint unsigned when);
    while (perf_cycle < when) @(posedge clk);
  endtask

  // Rings, counter and error event queue of the engine
  task automatic setup_engine(int unsigned queues, int unsigned ring_log2);
    sw.check_identity();
    sw.set_counter(CompletionCounter, 0, 0);
    sw.setup_event_queue(ErrorEventQueue, EventArea, EventRingLog2, 1, 0, 1'b0);
    for (int unsigned queue = 0; queue < queues; queue++) begin
      sw.setup_queue(queue, RingArea + queue * AreaStride, ring_log2, ErrorEventQueue);
      producer[queue] = 0;
    end
    next_remote  = TargetArea;
    total_posted = 0;
  endtask

  function automatic void post(int unsigned queue, trm_cmd_t cmd);
    int unsigned size = 1 << sw.ring_log2[queue];
    addr_t slot = sw.ring_base[queue] + addr_t'(producer[queue] % size) * LineBytes;
    if (producer[queue] >= size) begin
      tb_error($sformatf("perf: ring of queue %0d is too small for the commands", queue));
    end
    host_memory[0].write_line(slot, line_t'(cmd), '1);
    producer[queue]++;
    if (cmd.counter.enable) total_posted++;
  endfunction

  task automatic ring(int unsigned queue);
    sw.write_reg(sw.window_addr(WIN_DOORBELL, queue * PageBytes), {16'd0, producer[queue]});
  endtask

  function automatic trm_rkey_t rkey_of(int unsigned node);
    trm_rkey_t key;
    key.index = 12'(node);
    key.check = 20'(node * 32'h1111);
    return key;
  endfunction

  function automatic trm_cmd_t base_command(trm_opcode_e opcode, int unsigned dest);
    trm_cmd_t cmd = '0;
    cmd.opcode = opcode;
    cmd.dest = 16'(dest);
    cmd.event_queue = 8'(ErrorEventQueue);
    cmd.counter.enable = 1'b1;
    cmd.counter.index = 11'(CompletionCounter);
    cmd.rkey = rkey_of(dest);
    return cmd;
  endfunction

  // Inline put of a few random bytes at a fresh remote address, counted, with a success event,
  // or both
  function automatic addr_t post_inline_put(int unsigned queue, int unsigned dest,
                                            int unsigned length, bit success_event = 1'b0,
                                            bit counted_event = 1'b0);
    trm_cmd_t cmd = base_command(OP_PUT_INLINE, dest);
    perf_request_t request;
    if (success_event) begin
      if (!counted_event) cmd.counter = '0;
      cmd.flags.event_on_success = 1'b1;
      cmd.event_queue = 8'(SuccessEventQueue);
    end
    cmd.length = length;
    cmd.remote_addr = next_remote + random_range(0, LineBytes - length);
    next_remote += PageBytes;
    for (int unsigned k = 0; k < length; k++) cmd.payload[8*k+:8] = 8'($urandom);
    request = '{
        queue: queue,
        dest: dest,
        rkey: cmd.rkey,
        length: length,
        inline_data: 1'b1,
        local_addr: 0,
        payload: cmd.payload
    };
    expect_request(cmd.remote_addr, request);
    if (success_event) success_event_counter[cmd.remote_addr] = cmd.counter;
    post(queue, cmd);
    return cmd.remote_addr;
  endfunction

  // Ordinary put of one page or less from a source buffer to a fresh remote page
  function automatic addr_t post_put(int unsigned queue, int unsigned dest, int unsigned length,
                                     addr_t source);
    trm_cmd_t cmd = base_command(OP_PUT, dest);
    perf_request_t request;
    cmd.length = length;
    cmd.local_addr = source;
    cmd.remote_addr = next_remote;
    next_remote += PageBytes;
    request = '{
        queue: queue,
        dest: dest,
        rkey: cmd.rkey,
        length: length,
        inline_data: 1'b0,
        local_addr: source,
        payload: '0
    };
    expect_request(cmd.remote_addr, request);
    post(queue, cmd);
    return cmd.remote_addr;
  endfunction

  function automatic void fill_sources();
    for (int unsigned buffer = 0; buffer < SourceBuffers; buffer++) begin
      for (int unsigned line = 0; line < PageBytes / LineBytes; line++) begin
        line_t data;
        for (int unsigned word = 0; word < DataW / 32; word++) data[32*word+:32] = $urandom;
        host_memory[0].write_line(SourceArea + buffer * PageBytes + line * LineBytes, data, '1);
      end
    end
  endfunction

  task automatic read_success(output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    sw.read_reg(sw.counter_reg(CompletionCounter, CtrRegSuccessLo), low);
    sw.read_reg(sw.counter_reg(CompletionCounter, CtrRegSuccessHi), high);
    value = {high, low};
  endtask

  task automatic read_failure(output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    sw.read_reg(sw.counter_reg(CompletionCounter, CtrRegFailureLo), low);
    sw.read_reg(sw.counter_reg(CompletionCounter, CtrRegFailureHi), high);
    value = {high, low};
  endtask

  // Every posted command sent, acknowledged and counted once, with no error event
  task automatic drain_and_check(longint unsigned limit);
    longint unsigned success;
    longint unsigned failure;
    longint unsigned started = perf_cycle;
    trm_event_t entry;
    tb_info($sformatf("waiting for %0d puts to complete", total_posted));
    while (!(expected_requests.size() == 0 && acks_accepted == requests_seen) &&
           perf_cycle - started < limit) begin
      wait_cycles(100);
    end
    wait_cycles(200);
    read_success(success);
    read_failure(failure);
    if (expected_requests.size() != 0) begin
      tb_error($sformatf("%0d posted puts were never sent", expected_requests.size()));
    end
    if (success != total_posted || failure != 0) begin
      tb_error($sformatf(
               "counter reads %0d successes and %0d failures, expected %0d and 0",
               success,
               failure,
               total_posted
               ));
    end
    sw.expect_reg(sw.window_addr(WIN_TRACKER, TrkRegActive), 0, "tracker ACTIVE at the end");
    entry = trm_event_t'(host_memory[0].read_line(EventArea));
    if (entry.phase) begin
      tb_error($sformatf(
               "an error event was written: status %s for queue %0d index %0d",
               entry.status.name(),
               entry.queue,
               entry.ring_index
               ));
    end
    tb_info(
        $sformatf(
        "%0d puts completed, round trip %0d to %0d cycles", success, round_trip_min, round_trip_max
        ));
  endtask

  // Every queue must still hold unsent work, or the load ran out in the window
  function automatic void check_load(int unsigned queues, string what);
    for (int unsigned queue = 0; queue < queues; queue++) begin
      if (unsent[queue] == 0) begin
        tb_error($sformatf(
                 "%s: queue %0d ran out of work inside the window, so the %s",
                 what,
                 queue,
                 "window does not measure steady state"
                 ));
      end
    end
  endfunction

  // Eight-byte inline puts from many queues to eight destinations
  task automatic inline_put_rate();
    int unsigned queues = 16;
    int unsigned per_queue = 1024;
    int unsigned warmup = 4000;
    int unsigned window = 20000;
    int unsigned step = 2000;
    longint unsigned first_count;
    longint unsigned first_cycle;
    longint unsigned last_count;
    longint unsigned last_cycle;
    real rate;
    void'($value$plusargs("queues=%d", queues));
    void'($value$plusargs("per_queue=%d", per_queue));
    void'($value$plusargs("window=%d", window));
    setup_engine(queues, $clog2(per_queue + 1));

    // Post every command before the first doorbell
    for (int unsigned index = 0; index < per_queue; index++) begin
      for (int unsigned queue = 0; queue < queues; queue++) begin
        void'(post_inline_put(queue, FirstRemoteNode + (index + queue) % RemoteNodes, 8));
      end
    end
    tb_info($sformatf(
            "posted %0d inline puts on %0d queues to %0d destinations",
            total_posted,
            queues,
            RemoteNodes
            ));
    for (int unsigned queue = 0; queue < queues; queue++) ring(queue);

    // Completions counted in steps after the warm-up
    wait_until_cycle(perf_cycle + warmup);
    read_success(first_count);
    first_cycle = perf_cycle;
    last_count  = first_count;
    last_cycle  = first_cycle;
    while (last_cycle < first_cycle + window) begin
      longint unsigned count;
      longint unsigned beats = request_beats;
      longint unsigned idle = request_idle_cycles;
      longint unsigned stalls = ack_stall_cycles;
      longint unsigned in_flight = in_flight_sum;
      longint unsigned start = last_cycle;
      bit [31:0] active;
      wait_until_cycle(start + step);
      read_success(count);
      sw.read_reg(sw.window_addr(WIN_TRACKER, TrkRegActive), active);
      tb_info($sformatf(
              {
                "%0.3f completions per cycle, %0.3f request beats per cycle, ",
                "%0.1f requests in flight, %0d cycles with no request, ",
                "%0d acknowledgement stall cycles, ACTIVE %0d, %0d host reads open"
              },
              real'(count - last_count) / real'(perf_cycle - start),
              real'(request_beats - beats) / real'(perf_cycle - start),
              real'(in_flight_sum - in_flight) / real'(perf_cycle - start),
              request_idle_cycles - idle,
              ack_stall_cycles - stalls,
              active,
              host_open_reads[0]
              ));
      last_count = count;
      last_cycle = perf_cycle;
    end
    check_load(queues, "inline-put rate");
    rate = real'(last_count - first_count) / real'(last_cycle - first_cycle);
    tb_info($sformatf(
            {
              "inline-put rate: %0.4f operations per cycle over %0d cycles, ",
              "target at least %0.2f"
            },
            rate,
            last_cycle - first_cycle,
            InlinePutRateTarget
            ));
    if (rate < InlinePutRateTarget) begin
      tb_error($sformatf(
               "inline-put rate %0.4f is below the target of %0.2f", rate, InlinePutRateTarget));
    end
    drain_and_check(100000);
  endtask

  // 4 KB puts with slow host reads: request beats per cycle
  task automatic put_beat_fill();
    int unsigned queues = 16;
    int unsigned per_queue = 40;
    int unsigned warmup = 3000;
    int unsigned window = 20000;
    int unsigned step = 2000;
    longint unsigned first_beats;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    real fill;
    void'($value$plusargs("queues=%d", queues));
    void'($value$plusargs("per_queue=%d", per_queue));
    void'($value$plusargs("window=%d", window));
    setup_engine(queues, $clog2(per_queue + 1));
    fill_sources();
    for (int unsigned index = 0; index < per_queue; index++) begin
      for (int unsigned queue = 0; queue < queues; queue++) begin
        void'(post_put(
            queue,
            FirstRemoteNode + (index + queue) % RemoteNodes,
            PageBytes,
            SourceArea + ((index + queue) % SourceBuffers) * PageBytes
        ));
      end
    end
    tb_info($sformatf("posted %0d puts of 4 KB on %0d queues", total_posted, queues));
    for (int unsigned queue = 0; queue < queues; queue++) ring(queue);

    wait_until_cycle(perf_cycle + warmup);
    first_beats = request_beats;
    first_cycle = perf_cycle;
    last_cycle  = first_cycle;
    while (last_cycle < first_cycle + window) begin
      longint unsigned beats = request_beats;
      longint unsigned idle = request_idle_cycles;
      longint unsigned start = last_cycle;
      wait_until_cycle(start + step);
      tb_info($sformatf(
              "%0.4f request beats per cycle, %0d cycles with no beat, %0d host reads open",
              real'(request_beats - beats) / real'(perf_cycle - start),
              request_idle_cycles - idle,
              host_open_reads[0]
              ));
      last_cycle = perf_cycle;
    end
    check_load(queues, "put beat fill");
    fill = real'(request_beats - first_beats) / real'(last_cycle - first_cycle);
    tb_info($sformatf(
            "put beat fill: %0.2f%% of cycles carry a request beat over %0d cycles, %s",
            100.0 * fill,
            last_cycle - first_cycle,
            $sformatf(
                "target at least %0.0f%%", 100.0 * BeatFillTarget
            )
            ));
    if (fill < BeatFillTarget) begin
      tb_error($sformatf(
               "put beat fill %0.2f%% is below the target of %0.0f%%",
               100.0 * fill,
               100.0 * BeatFillTarget
               ));
    end
    drain_and_check(100000);
  endtask

  // Enables from the last pre-fence acknowledgement to the post-fence header
  function automatic void show_fence_trace(int unsigned pre_fence);
    localparam int unsigned Shown = 12;
    int first = -1;
    int last = -1;
    int unsigned acks_seen = 0;
    foreach (trace[k]) begin
      if (first < 0 && trace[k].acknowledgement && ++acks_seen == pre_fence) first = k;
      else if (first >= 0 && trace[k].request) begin
        last = k;
        break;
      end
    end
    if (first < 0 || last < 0) return;
    for (int k = first; k <= last; k++) begin
      if (k - first < Shown || last - k < 2) begin
        tb_info($sformatf(
                "  cycle +%0d:%s%s enables %b",
                k - first,
                trace[k].acknowledgement ? " acknowledgement accepted," : "",
                trace[k].request ? " request beat accepted," : "",
                trace[k].enables
                ));
      end
    end
  endfunction

  // Put, fence, put on one queue to one destination, with clock gating on
  task automatic fence_latency();
    localparam int unsigned Dest = FirstRemoteNode;
    int unsigned rounds = 6;
    int unsigned post_bytes = 0;
    int unsigned worst = 0;
    int unsigned gate_control = 1;
    int unsigned inline_pre_fence = 0;
    bit counted_events = $test$plusargs("counted_events");
    bit success_events = $test$plusargs("success_events") || counted_events;
    int unsigned events_expected = 0;
    int unsigned ring_log2;
    int unsigned event_ring_log2 = EventRingLog2;
    int unsigned rounds_over = 0;
    bit [31:0] value;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("post_put_bytes=%d", post_bytes));
    void'($value$plusargs("gate_control=%d", gate_control));
    void'($value$plusargs("inline_pre_fence=%d", inline_pre_fence));

    // Size the ring for every round, since the commands are never overwritten
    ring_log2 = $clog2(rounds * (((inline_pre_fence != 0) ? inline_pre_fence : 3) + 2));
    if (ring_log2 < 6) ring_log2 = 6;
    if (ring_log2 > 15) begin
      tb_error($sformatf("%0d rounds of %0d puts do not fit a ring", rounds, inline_pre_fence));
      ring_log2 = 15;
    end
    setup_engine(1, ring_log2);
    fill_sources();

    // Size the event ring for every success event, so that none is dropped
    if (success_events) begin
      while ((1 << event_ring_log2) < rounds * inline_pre_fence) event_ring_log2++;
      if (event_ring_log2 > MaxEventRingLog2) begin
        tb_error($sformatf(
                 "%0d success events do not fit the event ring area", rounds * inline_pre_fence));
        event_ring_log2 = MaxEventRingLog2;
      end
      sw.setup_event_queue(SuccessEventQueue, EventArea + AreaStride, event_ring_log2, 1, 0, 1'b0);
      tb_info($sformatf(
              "pre-fence puts ask for an event on success and %s, event ring of %0d",
              counted_events ? "count on the counter" : "use no counter",
              1 << event_ring_log2
              ));
    end
    sw.read_reg(sw.window_addr(WIN_GLOBAL, RegGateControl), value);
    if (value[0] != 1'b1) tb_error("GATE_CONTROL does not allow clock gating after reset");

    // Gating can be turned off to tell wake-up cycles from the rest
    if (gate_control == 0) begin
      sw.write_reg(sw.window_addr(WIN_GLOBAL, RegGateControl), 32'd0);
      tb_info("clock gating off for diagnosis, the target applies with gating on");
    end
    sw.read_reg(sw.window_addr(WIN_GLOBAL, RegIdleLimit), value);
    tb_info($sformatf("IDLE_LIMIT %0d", value));

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned pre_fence = (inline_pre_fence != 0) ? inline_pre_fence : 1 + round % 3;
      addr_t earlier[$];
      addr_t later;
      longint unsigned last_ack = 0;
      longint unsigned held_cycles = 0;
      longint unsigned last_held = 0;
      trm_cmd_t cmd;
      int latency;

      // Idle long enough for the units to drop their enables
      wait_cycles(300);
      gated_seen = '0;
      trace.delete();
      tracing = 1'b1;
      for (int unsigned k = 0; k < pre_fence; k++) begin
        if (inline_pre_fence != 0) begin
          earlier.push_back(post_inline_put(0, Dest, 8, success_events, counted_events));
          if (success_events) events_expected++;
        end else if ((round + k) % 2 == 0) begin
          earlier.push_back(post_inline_put(0, Dest, 8));
        end else begin
          earlier.push_back(post_put(0, Dest, 256, SourceArea + k * PageBytes + 64));
        end
      end
      cmd = base_command(OP_FENCE, 0);
      cmd.counter = '0;
      cmd.rkey = '0;
      post(0, cmd);
      if (post_bytes == 0) later = post_inline_put(0, Dest, 8);
      else later = post_put(0, Dest, post_bytes, SourceArea + 3 * PageBytes);
      ring(0);

      while (!ack_cycle.exists(later)) wait_cycles(10);
      tracing = 1'b0;
      foreach (earlier[k]) begin
        if (!ack_cycle.exists(earlier[k])) begin
          tb_error($sformatf(
                   "round %0d: pre-fence put to 0x%0h was not acknowledged", round, earlier[k]));
        end else begin
          held_cycles += ack_cycle[earlier[k]] - ack_offer_cycle[earlier[k]];
          if (ack_cycle[earlier[k]] > last_ack) begin
            last_ack  = ack_cycle[earlier[k]];
            last_held = ack_cycle[earlier[k]] - ack_offer_cycle[earlier[k]];
          end
        end
      end
      latency = int'(header_cycle[later]) - int'(last_ack);

      // Report how long the engine held the acknowledgements, which the definition leaves out
      tb_info($sformatf(
              {
                "round %0d: %0d puts before the fence, last acknowledgement in cycle %0d, ",
                "post-fence header in cycle %0d, latency %0d cycles, margin %0d, ",
                "acknowledgements held %0d cycles in all and the last one %0d, ",
                "enables dropped in the round %b"
              },
              round,
              pre_fence,
              last_ack,
              header_cycle[later],
              latency,
              int'(FenceLatencyTarget) - latency,
              held_cycles,
              last_held,
              gated_seen
              ));
      if (latency <= 0) begin
        tb_error($sformatf(
                 "round %0d: the post-fence put left before the last pre-fence %s",
                 round,
                 "acknowledgement"
                 ));
      end
      if (gated_seen == '0 && gate_control != 0) begin
        tb_error($sformatf(
                 "round %0d: no unit dropped its enable, so gating was not exercised", round));
      end
      if (latency > int'(FenceLatencyTarget)) begin
        tb_error($sformatf(
                 "round %0d: fence latency %0d cycles is above the target of %0d",
                 round,
                 latency,
                 FenceLatencyTarget
                 ));
        rounds_over++;
      end
      if (latency > int'(worst)) worst = latency;
      show_fence_trace(pre_fence);
    end
    tb_info($sformatf(
            {
              "fence latency: at most %0d cycles over %0d rounds, %0d rounds above the ",
              "target of at most %0d, margin %0d cycles"
            },
            worst,
            rounds,
            rounds_over,
            FenceLatencyTarget,
            int'(FenceLatencyTarget) - int'(worst)
            ));
    drain_and_check(20000);
    if (success_events) check_success_events(events_expected, event_ring_log2);
  endtask

  // One completion event with status OK for every put that asked for one, and none dropped
  task automatic check_success_events(int unsigned expected, int unsigned ring_log2);
    int unsigned found = 0;
    int unsigned seen[addr_t];
    bit [31:0] value;
    for (int unsigned slot = 0; slot < (1 << ring_log2); slot++) begin
      trm_event_t entry = trm_event_t'(host_memory[0].read_line(
          EventArea + AreaStride + slot * LineBytes
      ));
      if (!entry.phase) break;
      found++;
      if (entry.event_type != EV_COMPLETION || entry.status != ST_OK ||
          entry.opcode != OP_PUT_INLINE || entry.queue != 0 || entry.length != 8) begin
        tb_error($sformatf(
                 "success event %0d: type %s, status %s, opcode %s, queue %0d, length %0d",
                 slot,
                 entry.event_type.name(),
                 entry.status.name(),
                 entry.opcode.name(),
                 entry.queue,
                 entry.length
                 ));
        continue;
      end
      if (!success_event_counter.exists(entry.remote_addr)) begin
        tb_error(
            $sformatf(
            "success event %0d: remote 0x%0h is no put that asked for one", slot, entry.remote_addr
            ));
        continue;
      end
      if (entry.counter != 16'(success_event_counter[entry.remote_addr])) begin
        tb_error($sformatf(
                 "success event %0d: counter field 0x%0h, the command has 0x%0h",
                 slot,
                 entry.counter,
                 16'(success_event_counter[entry.remote_addr])
                 ));
      end
      seen[entry.remote_addr] = seen.exists(entry.remote_addr) ? seen[entry.remote_addr] + 1 : 1;
    end
    foreach (success_event_counter[remote]) begin
      if (!seen.exists(remote) || seen[remote] != 1) begin
        tb_error($sformatf(
                 "put to 0x%0h has %0d success events, expected 1",
                 remote,
                 seen.exists(
                     remote
                 ) ? seen[remote] : 0
                 ));
      end
    end
    tb_info($sformatf("%0d success events for %0d puts that asked for one", found, expected));
    if (found != expected) begin
      tb_error($sformatf("%0d success events written, expected %0d", found, expected));
    end

    // Nothing dropped for want of ring space
    sw.expect_reg(sw.event_reg(SuccessEventQueue, EqRegProducer), expected, "event PRODUCER");
    sw.expect_reg(sw.event_reg(SuccessEventQueue, EqRegOverflowCount), 0, "event OVERFLOW_COUNT");
    sw.read_reg(sw.event_reg(SuccessEventQueue, EqRegStatus), value);
    if (value[0]) tb_error("the success event queue has its overflow flag set");
  endtask

  // Atomic request from an emulated initiator to the engine's word
  function automatic void inject_atomic(int unsigned node, int unsigned tag, addr_t word,
                                        trm_atomic_op_t operation, longint unsigned operand);
    perf_atomic_t request;
    request.header = '{
        pkt_type: PKT_ATOMIC,
        flags: '{last_segment: 1'b1, default: '0},
        src_node: 16'(node),
        dst_node: 16'(EngineNode),
        tag: '{gen: '0, tag: PktTagW'(tag)},
        remote_addr: word,
        rkey: sw.rkey(AtomicRegion),
        length: 16'(8),
        atomic_op: operation,
        status: ST_OK,
        local_addr: '0
    };
    request.upper = {192'd0, operand};
    atomic_to_send.push_back(request);
  endfunction

  // Fetching 64-bit adds to one cached word from four initiators
  task automatic atomic_rate(bit float);
    localparam int unsigned Initiators = 4;
    localparam int unsigned Skip = 32;
    int unsigned count = 512;
    addr_t word = AtomicArea + 3 * LineBytes + 8;
    longint unsigned start_value = float ? $realtobits(0.0) : {$urandom, $urandom};
    longint unsigned operand = float ? $realtobits(1.0) : 64'd1;
    longint unsigned fetched[$];
    trm_atomic_op_t operation = '0;
    trm_rights_t rights = '{valid: 1'b1, atomic: 1'b1, write: 1'b1, read: 1'b1};
    real interval;
    real target = float ? FloatAddIntervalTarget : FetchAddIntervalTarget;
    string what = float ? "FP64 add" : "fetch-add";
    bit [31:0] value;
    int unsigned polls = 0;
    void'($value$plusargs("count=%d", count));
    operation.op = float ? AOP_FADD : AOP_ADD;
    operation.wide = 1'b1;
    operation.fetch = 1'b1;

    sw.check_identity();
    sw.setup_region(AtomicRegion, 20'($urandom), rights, AtomicArea, AreaStride);
    host_memory[0].write_word(word, start_value, 8);
    sw.write_reg(sw.window_addr(WIN_ATOMIC, AtoRegInvalidate), 32'd1);
    do begin
      sw.read_reg(sw.window_addr(WIN_ATOMIC, AtoRegInvalidate), value);
      polls++;
    end while (value[0] && polls < 100);
    if (value[0]) tb_error("atomic cache invalidation never finished");

    // One atomic brings the line into the cache
    watched_line = word >> LineShift;
    watching = 1'b1;
    inject_atomic(FirstRemoteNode, 0, word, operation, operand);
    while (atomic_responses < 1) wait_cycles(10);
    write_through_cycles.delete();

    // Then a stream from every initiator, interleaved
    for (int unsigned k = 0; k < count; k++) begin
      inject_atomic(FirstRemoteNode + k % Initiators, 1 + k / Initiators, word, operation, operand);
    end
    while (atomic_responses < count + 1) wait_cycles(10);

    // Every fetched value is one step of a single serial order
    fetched = atomic_fetched;
    fetched.sort();
    foreach (fetched[k]) begin
      longint unsigned want = float ? $realtobits(real'(k)) : start_value + k;
      if (fetched[k] != want) begin
        tb_error($sformatf(
                 "%s: sorted fetched value %0d is 0x%0h, expected 0x%0h", what, k, fetched[k], want
                 ));
        break;
      end
    end
    if (host_memory[0].read_word(
            word, 8
        ) != (float ? $realtobits(
            real'(count + 1)
        ) : start_value + count + 1)) begin
      tb_error($sformatf(
               "%s: the word holds 0x%0h after %0d operations",
               what,
               host_memory[0].read_word(
                   word, 8
               ),
               count + 1
               ));
    end

    // Write-throughs of the word in steady state
    if (write_through_cycles.size() < 2 * Skip + 2) begin
      tb_error(
          $sformatf(
          "%s: only %0d write-throughs of the word were seen", what, write_through_cycles.size()));
    end else begin
      int unsigned first = Skip;
      int unsigned last = write_through_cycles.size() - 1 - Skip;
      interval = real'(write_through_cycles[last] - write_through_cycles[first]) /
          real'(last - first);
      tb_info($sformatf(
              "%s rate: one write-through every %0.2f cycles, target at most %0.0f",
              what,
              interval,
              target
              ));
      if (interval > target) begin
        tb_error($sformatf(
                 "%s interval %0.2f cycles is above the target of %0.0f", what, interval, target));
      end
    end
  endtask

  initial begin
    string name;
    set_default_knobs();
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.ar_ready_percent = 100;
    knobs.b_valid_percent = 100;
    knobs.r_valid_percent = 100;
    knobs.read_latency_min = HostLatency;
    knobs.read_latency_max = HostLatency;
    knobs.write_latency_min = HostLatency;
    knobs.write_latency_max = HostLatency;
    knobs.read_interleave_percent = 0;
    knobs.axil_gap_max = 0;
    knobs.watchdog_cycles = 10000;
    round_trip = RoundTrip;
    void'($value$plusargs("round_trip=%d", round_trip));
    void'($value$plusargs("host_latency=%d", knobs.read_latency_min));
    knobs.read_latency_max = knobs.read_latency_min;
    if (!$value$plusargs("testname=%s", name)) name = "";
    if (!$value$plusargs("test=%s", scenario)) scenario = name;
    if (name == "") name = scenario;
    test_name = name;
    create_memories();
    model = new();
    sw = new(0, u_axil, model);
    tb_info($sformatf(
            "test %s, scenario %s, host reads of %0d cycles, round trip of %0d cycles",
            name,
            scenario,
            knobs.read_latency_min,
            round_trip
            ));
    power_on_reset();
    case (scenario)
      "inline_put_rate": inline_put_rate();
      "put_beat_fill": put_beat_fill();
      "fence_latency": fence_latency();
      "atomic_add_rate": atomic_rate(1'b0);
      "atomic_fadd_rate": atomic_rate(1'b1);
      default: tb_error($sformatf("unknown scenario '%s'", scenario));
    endcase
    if (error_count != 0) begin
      $display("FAIL %s %0d errors, the first one above", name, error_count);
      $fatal(1, "test failed");
    end
    $display("PASS %s", name);
    $finish;
  end
endmodule
