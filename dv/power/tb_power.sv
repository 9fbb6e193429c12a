// Power measurement testbench

`timescale 1ns / 1ps

module tb_power;
  import trm_pkg::*;
  import tb_trm_pkg::*;
  import tb_perf_pkg::*;

  // Clock of the requirements, in nanoseconds
  localparam realtime ClockPeriod = 2.5;

  // Conditions of the load, as in the beat fill measurement
  localparam int unsigned HostLatency = 400;
  localparam int unsigned RoundTrip = 2000;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned Queues = 16;
  localparam int unsigned FullLoadPuts = 40;
  localparam int unsigned IdleLoadPuts = 1;
  localparam int unsigned CompletionCounter = 0;
  localparam int unsigned ErrorEventQueue = 0;
  localparam int unsigned EventRingLog2 = 8;
  localparam int unsigned SourceBuffers = 16;

  // Work of the emulated initiators at full load, each round one put, one
  // get and one atomic, and completion events for the engine's own puts
  localparam int unsigned TargetRounds = 160;
  localparam int unsigned TargetRegion = 1;
  localparam int unsigned GetPages = 16;
  localparam int unsigned AtomicWords = 64;
  localparam int unsigned FullEventRingLog2 = 10;

  // Address plan of the host memory
  localparam addr_t RingArea = 64'h0000_0001_0000_0000;
  localparam addr_t EventArea = 64'h0000_0002_0000_0000;
  localparam addr_t SourceArea = 64'h0000_0010_0000_0000;
  localparam addr_t TargetArea = 64'h0000_0020_0000_0000;
  localparam addr_t AreaStride = 64'h0000_0000_0010_0000;

  // Region of the engine that the emulated initiators use
  localparam addr_t RegionArea = 64'h0000_0030_0000_0000;
  localparam addr_t RegionBytes = 64'h0000_0000_0100_0000;
  localparam addr_t SinkArea = RegionArea;
  localparam addr_t GetArea = RegionArea + 64'h0000_0000_0080_0000;
  localparam addr_t AtomicArea = RegionArea + 64'h0000_0000_00C0_0000;
  localparam addr_t GetReturnArea = 64'h0000_0040_0000_0000;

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
  logic fabric_req_valid;
  logic [DataW-1:0] fabric_req_data;
  logic [KeepW-1:0] fabric_req_keep;
  logic fabric_req_last;
  logic [NodeW-1:0] fabric_req_dest;
  logic fabric_req_poison;
  logic fabric_rsp_ready;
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
      .req_rx_valid_o (fabric_req_valid),
      .req_rx_ready_i (1'b0),
      .req_rx_data_o  (fabric_req_data),
      .req_rx_keep_o  (fabric_req_keep),
      .req_rx_last_o  (fabric_req_last),
      .req_rx_dest_o  (fabric_req_dest),
      .req_rx_poison_o(fabric_req_poison),
      .rsp_tx_valid_i (1'b0),
      .rsp_tx_ready_o (fabric_rsp_ready),
      .rsp_tx_data_i  (rsp_tx_data),
      .rsp_tx_keep_i  (rsp_tx_keep),
      .rsp_tx_last_i  (rsp_tx_last),
      .rsp_tx_dest_i  (rsp_tx_dest),
      .rsp_tx_poison_i(rsp_tx_poison)
  );

  // Requests into the engine and its responses
  tb_power_target u_target (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_o (req_rx_valid),
      .req_ready_i (req_rx_ready),
      .req_data_o  (req_rx_data),
      .req_keep_o  (req_rx_keep),
      .req_last_o  (req_rx_last),
      .req_dest_o  (req_rx_dest),
      .req_poison_o(req_rx_poison),
      .rsp_valid_i (rsp_tx_valid),
      .rsp_ready_o (rsp_tx_ready),
      .rsp_data_i  (rsp_tx_data),
      .rsp_keep_i  (rsp_tx_keep),
      .rsp_last_i  (rsp_tx_last),
      .rsp_dest_i  (rsp_tx_dest),
      .rsp_poison_i(rsp_tx_poison)
  );

  // Clock, with rising edges at odd multiples of half a period
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
  end

  // Activity window, from its first clock period to its last
  string run;
  longint unsigned window_start = 6000;
  longint unsigned window_cycles = 4000;
  bit window_open;
  bit drained;
  longint unsigned window_beats;
  longint unsigned window_transfers;
  longint unsigned window_target_beats;
  longint unsigned window_response_beats;
  int unsigned enable_cycles[NumGatedUnits];

  // Count request beats, port transfers and enabled units in the window
  always @(posedge clk) begin
    if (window_open) begin
      if (req_tx_valid && req_tx_ready) window_beats++;
      if (req_rx_valid && req_rx_ready) window_target_beats++;
      if (rsp_tx_valid && rsp_tx_ready) window_response_beats++;
      window_transfers += (req_tx_valid && req_tx_ready) + (rsp_rx_valid && rsp_rx_ready) +
          (req_rx_valid && req_rx_ready) + (rsp_tx_valid && rsp_tx_ready) +
          (arvalid && arready) + (rvalid && rready) + (awvalid && awready) + (wvalid && wready) +
          (bvalid && bready);
      for (int unit = 0; unit < NumGatedUnits; unit++) begin
        if (clk_en[unit]) enable_cycles[unit]++;
      end
    end
  end

  tb_software sw;
  bit [15:0] producer[NumQueues];
  addr_t next_remote;
  int unsigned total_posted;
  bit events_on;

  // Posted puts by remote address, to match their completion events
  typedef struct {
    int unsigned queue;
    int unsigned ring_index;
    int unsigned dest;
    addr_t local_addr;
  } posted_t;
  posted_t posted[addr_t];

  // Power-on reset: high at time zero, then low before the first clock edge
  task automatic power_on_reset();
    rst_n = 1'b1;
    sw.bus_idle();
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Rings, counter and error event queue of the engine
  task automatic setup_engine(int unsigned ring_log2);
    sw.check_identity();
    sw.set_counter(CompletionCounter, 0, 0);
    sw.setup_event_queue(ErrorEventQueue, EventArea, events_on ? FullEventRingLog2 : EventRingLog2,
                         1, 0, 1'b0);
    for (int unsigned queue = 0; queue < Queues; queue++) begin
      sw.setup_queue(queue, RingArea + queue * AreaStride, ring_log2, ErrorEventQueue);
      producer[queue] = 0;
    end
    next_remote  = TargetArea;
    total_posted = 0;
  endtask

  function automatic void fill_sources();
    for (int unsigned buffer = 0; buffer < SourceBuffers; buffer++) begin
      for (int unsigned line = 0; line < PageBytes / LineBytes; line++) begin
        line_t data;
        for (int unsigned word = 0; word < DataW / 32; word++) data[32*word+:32] = $urandom;
        host_memory[0].write_line(SourceArea + buffer * PageBytes + line * LineBytes, data, '1);
      end
    end
  endfunction

  // Put of one page from a source buffer to a fresh remote page
  function automatic void post_put(int unsigned queue, int unsigned dest, addr_t source);
    trm_cmd_t cmd = '0;
    perf_request_t request;
    int unsigned size = 1 << sw.ring_log2[queue];
    addr_t slot = sw.ring_base[queue] + addr_t'(producer[queue] % size) * LineBytes;
    cmd.opcode = OP_PUT;
    cmd.flags.event_on_success = events_on;
    cmd.dest = 16'(dest);
    cmd.event_queue = 8'(ErrorEventQueue);
    cmd.counter.enable = 1'b1;
    cmd.counter.index = 11'(CompletionCounter);
    cmd.rkey.index = 12'(dest);
    cmd.rkey.check = 20'(dest * 32'h1111);
    cmd.length = PageBytes;
    cmd.local_addr = source;
    cmd.remote_addr = next_remote;
    next_remote += PageBytes;
    request = '{
        queue: queue,
        dest: dest,
        rkey: cmd.rkey,
        length: PageBytes,
        inline_data: 1'b0,
        local_addr: source,
        payload: '0
    };
    if (producer[queue] >= size) begin
      tb_error($sformatf("power: ring of queue %0d is too small for the commands", queue));
    end
    expect_request(cmd.remote_addr, request);
    posted[cmd.remote_addr] = '{
        queue: queue,
        ring_index: producer[queue],
        dest: dest,
        local_addr: source
    };
    host_memory[0].write_line(slot, line_t'(cmd), '1);
    producer[queue]++;
    total_posted++;
  endfunction

  // Post page puts on every queue and ring the doorbells
  task automatic start_puts(int unsigned per_queue);
    setup_engine($clog2(per_queue + 1));
    fill_sources();
    for (int unsigned index = 0; index < per_queue; index++) begin
      for (int unsigned queue = 0; queue < Queues; queue++) begin
        post_put(queue, FirstRemoteNode + (index + queue) % RemoteNodes,
                 SourceArea + ((index + queue) % SourceBuffers) * PageBytes);
      end
    end
    for (int unsigned queue = 0; queue < Queues; queue++) begin
      sw.write_reg(sw.window_addr(WIN_DOORBELL, queue * PageBytes), {16'd0, producer[queue]});
    end
    tb_info($sformatf("posted %0d puts of 4 KB on %0d queues", total_posted, Queues));
  endtask

  // Give the emulated initiators a region and queue their puts, gets and atomics
  task automatic start_target();
    trm_rights_t rights = '{valid: 1'b1, atomic: 1'b1, write: 1'b1, read: 1'b1};
    trm_rkey_t   rkey;
    sw.setup_region(TargetRegion, 20'($urandom), rights, RegionArea, RegionBytes);
    rkey = sw.rkey(TargetRegion);
    for (int unsigned line = 0; line < GetPages * PageBytes / LineBytes; line++) begin
      line_t data;
      for (int unsigned word = 0; word < DataW / 32; word++) data[32*word+:32] = $urandom;
      host_memory[0].write_line(GetArea + line * LineBytes, data, '1);
    end
    for (int unsigned word = 0; word < AtomicWords; word++) begin
      host_memory[0].write_word(AtomicArea + word * 8, {$urandom, $urandom}, 8);
    end
    for (int unsigned round = 0; round < TargetRounds; round++) begin
      bit [15:0] node = 16'(FirstRemoteNode + round % RemoteNodes);
      u_target.queue_put(node, rkey, SinkArea + round * PageBytes);
      u_target.queue_get(16'(FirstRemoteNode + (round + 3) % RemoteNodes), rkey,
                         GetArea + (round % GetPages) * PageBytes,
                         GetReturnArea + round * PageBytes);
      u_target.queue_atomic(16'(FirstRemoteNode + (round + 5) % RemoteNodes), rkey,
                            AtomicArea + (round % AtomicWords) * 8);
    end
    tb_info($sformatf("queued %0d puts, gets and atomics of the emulated initiators", TargetRounds
            ));
  endtask

  // Every completion event in the ring belongs to a posted put that succeeded
  function automatic void check_events();
    int unsigned found = 0;
    for (int unsigned slot = 0; slot < (1 << FullEventRingLog2); slot++) begin
      trm_event_t entry = trm_event_t'(host_memory[0].read_line(EventArea + slot * LineBytes));
      posted_t put;
      if (!entry.phase) continue;
      found++;
      if (!posted.exists(entry.remote_addr)) begin
        tb_error($sformatf(
                 "event in slot %0d names remote 0x%0h, which no put used", slot, entry.remote_addr
                 ));
        continue;
      end
      put = posted[entry.remote_addr];
      if (entry.event_type != EV_COMPLETION || entry.status != ST_OK || entry.opcode != OP_PUT ||
          entry.queue != 16'(put.queue) || entry.ring_index != 16'(put.ring_index) ||
          entry.dest != 16'(put.dest) || entry.length != PageBytes ||
          entry.local_addr != put.local_addr) begin
        tb_error($sformatf("event in slot %0d is %h, which differs from its put", slot, entry));
      end
    end
    tb_info($sformatf("%0d completion events checked", found));
    if (found == 0) tb_error("no completion event was written");
  endfunction

  // Wait for every put to be acknowledged and counted, then for every unit to gate
  task automatic drain();
    bit [31:0] low;
    bit [31:0] high;
    while (!(expected_requests.size() == 0 && acks_accepted == requests_seen) &&
           cycle < window_start) begin
      @(posedge clk);
    end
    if (cycle >= window_start) return;
    sw.read_reg(sw.counter_reg(CompletionCounter, CtrRegSuccessLo), low);
    sw.read_reg(sw.counter_reg(CompletionCounter, CtrRegSuccessHi), high);
    if ({high, low} != 64'(total_posted)) begin
      tb_error($sformatf("counter reads %0d successes, expected %0d", {high, low}, total_posted));
    end
    tb_info($sformatf("%0d puts acknowledged and counted", total_posted));
    while (clk_en != '0 && cycle < window_start) @(posedge clk);
    if (clk_en == '0) begin
      drained = 1'b1;
      tb_info("every unit has dropped its clock enable");
    end
  endtask

  // Open the window at a fixed time, close it, and report what it held
  task automatic measure();
    #(ClockPeriod * window_start);
    tb_info($sformatf("%s window opens at %0.1f ns for %0d cycles", run, $realtime, window_cycles));
    if (run == "idle" && !drained) begin
      tb_error($sformatf(
               "the engine had not drained and gated by cycle %0d, enables %b", window_start, clk_en
               ));
    end
    window_open = 1'b1;
    #(ClockPeriod * window_cycles);
    window_open = 1'b0;
    tb_info($sformatf("%s window closes at %0.1f ns", run, $realtime));
    tb_info($sformatf(
            "%0d request beats (%0.2f%% of cycles), %0d transfers at the ports",
            window_beats,
            100.0 * real'(window_beats) / real'(window_cycles),
            window_transfers
            ));
    tb_info($sformatf(
            "%0d request beats into the engine and %0d response beats out (%0.2f%% and %0.2f%%)",
            window_target_beats,
            window_response_beats,
            100.0 * real'(window_target_beats) / real'(window_cycles),
            100.0 * real'(window_response_beats) / real'(window_cycles)
            ));
    for (int unit = 0; unit < NumGatedUnits; unit++) begin
      trm_unit_e name = trm_unit_e'(unit);
      tb_info($sformatf("%s enabled in %0d cycles", name.name(), enable_cycles[unit]));
    end

    // Full load must keep work on every queue, and idle must stay still
    if (run == "full") begin
      for (int unsigned queue = 0; queue < Queues; queue++) begin
        if (unsent[queue] == 0) tb_error($sformatf("queue %0d ran out of work", queue));
      end
      if (u_target.unsent_requests() == 0) tb_error("the emulated initiators ran out of work");
      tb_info($sformatf(
              "emulated initiators: %0d puts acknowledged, %0d gets and %0d atomics answered",
              u_target.puts_acked,
              u_target.gets_answered,
              u_target.atomics_answered
              ));
      u_target.check_puts();
      check_events();
    end else if (window_transfers != 0) begin
      tb_error($sformatf("%0d transfers at the ports in the idle window", window_transfers));
    end
  endtask

  initial begin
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
    round_trip = RoundTrip;
    if (!$value$plusargs("run=%s", run)) run = "";
    void'($value$plusargs("window_start=%d", window_start));
    void'($value$plusargs("window_cycles=%d", window_cycles));
    test_name = {"power_", run};
    create_memories();
    model = new();
    sw = new(0, u_axil, model);
    tb_info($sformatf(
            "%s run, activity window of %0d cycles from cycle %0d", run, window_cycles, window_start
            ));
    fork
      begin
        power_on_reset();
        case (run)
          "full": begin
            events_on = 1'b1;
            start_target();
            start_puts(FullLoadPuts);
          end
          "idle": begin
            start_puts(IdleLoadPuts);
            drain();
          end
          default: tb_error($sformatf("unknown run '%s', use +run=full or +run=idle", run));
        endcase
      end
    join_none
    measure();
    if (error_count != 0) begin
      $display("FAIL %s %0d errors, the first one above", test_name, error_count);
      $fatal(1, "test failed");
    end
    $display("PASS %s", test_name);
    $finish;
  end
endmodule
