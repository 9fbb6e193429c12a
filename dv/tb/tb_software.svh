// Software model of one engine's host

class tb_software;
  int unsigned engine;
  virtual tb_axil_if vif;
  tb_model model;
  bit bus_busy;
  bit halted;
  bit poller_running;
  int unsigned accesses;

  // Command queues
  addr_t ring_base[NumQueues];
  int unsigned ring_log2[NumQueues];
  bit [15:0] producer[NumQueues];
  bit [15:0] doorbell_value[NumQueues];
  bit [15:0] consumer_seen[NumQueues];
  bit queue_enabled[NumQueues];

  // Event queues
  addr_t event_base[NumEventQueues];
  int unsigned event_log2[NumEventQueues];
  bit [15:0] event_consumer[NumEventQueues];
  bit event_phase[NumEventQueues];
  bit event_enabled[NumEventQueues];
  bit event_consumed[NumEventQueues];

  // Region check values, by entry
  bit [19:0] region_check[NumRegions];

  function new(int unsigned engine, virtual tb_axil_if vif, tb_model model);
    this.engine = engine;
    this.vif = vif;
    this.model = model;
    forget();
  endfunction

  // Software state is lost with the engine's reset
  function automatic void forget();
    halted = 1'b0;
    for (int queue = 0; queue < NumQueues; queue++) begin
      queue_enabled[queue] = 1'b0;
      producer[queue] = 0;
      doorbell_value[queue] = 0;
      consumer_seen[queue] = 0;
    end
    for (int event_queue = 0; event_queue < NumEventQueues; event_queue++) begin
      event_enabled[event_queue] = 1'b0;
    end
  endfunction

  function automatic string node_name();
    return $sformatf("node%0d", node_of(engine));
  endfunction

  // Drive the AXI4-Lite master outputs idle
  function automatic void bus_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
  endfunction

  task automatic acquire_bus();
    while (bus_busy) @(posedge vif.clk_i);
    bus_busy = 1'b1;
  endtask

  task automatic release_bus();
    bus_busy = 1'b0;
  endtask

  task automatic random_gap();
    repeat (random_range(0, knobs.axil_gap_max)) @(posedge vif.clk_i);
  endtask

  // One AXI4-Lite write, with address and data offered a random cycle apart
  task automatic axil_write(bit [RegAddrW-1:0] addr, bit [31:0] data, output axi_resp_t resp,
                            input bit no_gap = 1'b0);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int unsigned data_delay = random_range(0, 2);
    int unsigned response_delay = random_range(0, 2);
    acquire_bus();
    if (!no_gap) random_gap();
    vif.awaddr  <= addr;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= 4'hF;
    vif.wvalid  <= (data_delay == 0);
    while (!(address_done && data_done)) begin
      @(posedge vif.clk_i);
      if (vif.awvalid && vif.awready) begin
        address_done = 1'b1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        data_done = 1'b1;
        vif.wvalid <= 1'b0;
      end else if (!data_done && data_delay > 0) begin
        data_delay--;
        if (data_delay == 0) vif.wvalid <= 1'b1;
      end
    end
    vif.bready <= (response_delay == 0);
    forever begin
      @(posedge vif.clk_i);
      if (vif.bvalid && vif.bready) begin
        resp = vif.bresp;
        break;
      end
      if (response_delay > 0) begin
        response_delay--;
        if (response_delay == 0) vif.bready <= 1'b1;
      end
    end
    vif.bready <= 1'b0;
    accesses++;
    release_bus();
  endtask

  task automatic axil_read(bit [RegAddrW-1:0] addr, output bit [31:0] data, output axi_resp_t resp,
                           input bit no_gap = 1'b0);
    int unsigned response_delay = random_range(0, 2);
    acquire_bus();
    if (!no_gap) random_gap();
    vif.araddr  <= addr;
    vif.arvalid <= 1'b1;
    forever begin
      @(posedge vif.clk_i);
      if (vif.arvalid && vif.arready) break;
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= (response_delay == 0);
    forever begin
      @(posedge vif.clk_i);
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        resp = vif.rresp;
        break;
      end
      if (response_delay > 0) begin
        response_delay--;
        if (response_delay == 0) vif.rready <= 1'b1;
      end
    end
    vif.rready <= 1'b0;
    accesses++;
    release_bus();
  endtask

  task automatic write_reg(bit [RegAddrW-1:0] addr, bit [31:0] data);
    axi_resp_t resp;
    axil_write(addr, data, resp);
    note_progress();
    if (resp != AxiOkay) begin
      tb_error($sformatf("%s: register write 0x%06h got response %0d", node_name(), addr, resp));
    end
  endtask

  task automatic read_reg(bit [RegAddrW-1:0] addr, output bit [31:0] data);
    axi_resp_t resp;
    axil_read(addr, data, resp);
    if (resp != AxiOkay) begin
      tb_error($sformatf("%s: register read 0x%06h got response %0d", node_name(), addr, resp));
    end
  endtask

  task automatic expect_reg(bit [RegAddrW-1:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    read_reg(addr, data);
    if (data != value) begin
      tb_error($sformatf("%s: %s reads 0x%08h, expected 0x%08h", node_name(), what, data, value));
    end
  endtask

  // Register addresses
  function automatic bit [RegAddrW-1:0] window_addr(trm_reg_window_e window, int unsigned offset);
    return {window, 20'(offset)};
  endfunction

  function automatic bit [RegAddrW-1:0] queue_reg(int unsigned queue, bit [5:0] offset);
    return window_addr(WIN_QUEUE, queue * QueueStride + offset);
  endfunction

  function automatic bit [RegAddrW-1:0] region_reg(int unsigned entry, bit [4:0] offset);
    return window_addr(WIN_REGION, entry * RegionStride + offset);
  endfunction

  function automatic bit [RegAddrW-1:0] counter_reg(int unsigned index, bit [3:0] offset);
    return window_addr(WIN_COUNTER, index * CounterStride + offset);
  endfunction

  function automatic bit [RegAddrW-1:0] event_reg(int unsigned event_queue, bit [5:0] offset);
    return window_addr(WIN_EVENT, event_queue * EventQueueStride + offset);
  endfunction

  // Identity and build configuration
  task automatic check_identity();
    bit [31:0] config_value;
    expect_reg(window_addr(WIN_GLOBAL, RegId), IdValue, "ID");
    expect_reg(window_addr(WIN_GLOBAL, RegVersion), VersionValue, "VERSION");
    expect_reg(window_addr(WIN_GLOBAL, RegNodeId), node_of(engine), "NODE_ID");
    config_value = {
      12'd0,
      4'($clog2(NumRegions)),
      4'($clog2(NumCounters)),
      4'($clog2(NumEventQueues)),
      4'($clog2(NumTags)),
      4'($clog2(NumQueues))
    };
    expect_reg(window_addr(WIN_GLOBAL, RegConfig), config_value, "CONFIG");
  endtask

  // Memory-region table: clear the valid bit first and set it last
  task automatic setup_region(int unsigned entry, bit [19:0] check, trm_rights_t rights,
                              addr_t base, addr_t length);
    trm_region_t region;
    write_reg(region_reg(entry, MrRegRights), 32'd0);
    write_reg(region_reg(entry, MrRegCheck), 32'(check));
    write_reg(region_reg(entry, MrRegBaseLo), base[31:0]);
    write_reg(region_reg(entry, MrRegBaseHi), base[63:32]);
    write_reg(region_reg(entry, MrRegLengthLo), length[31:0]);
    write_reg(region_reg(entry, MrRegLengthHi), length[63:32]);
    write_reg(region_reg(entry, MrRegRights), 32'(rights));
    region.rights = rights;
    region.check = check;
    region.base = base;
    region.length = length;
    model.regions[engine][entry] = region;
    model.region_known[engine][entry] = 1'b1;
    region_check[entry] = check;
  endtask

  // Every valid bit of the table is clear after reset, so no entry is written
  function automatic void regions_after_reset();
    for (int unsigned entry = 0; entry < NumRegions; entry++) begin
      model.regions[engine][entry] = '0;
      model.region_known[engine][entry] = 1'b1;
    end
  endfunction

  function automatic trm_rkey_t rkey(int unsigned entry);
    trm_rkey_t key;
    key.index = 12'(entry);
    key.check = region_check[entry];
    return key;
  endfunction

  // Counters: the high half of a write stores the value, a low read captures the high half
  task automatic set_counter(int unsigned index, longint unsigned success_value,
                             longint unsigned failure_value);
    write_reg(counter_reg(index, CtrRegSuccessLo), success_value[31:0]);
    write_reg(counter_reg(index, CtrRegSuccessHi), success_value[63:32]);
    write_reg(counter_reg(index, CtrRegFailureLo), failure_value[31:0]);
    write_reg(counter_reg(index, CtrRegFailureHi), failure_value[63:32]);
    model.success[engine][index] = success_value;
    model.failure[engine][index] = failure_value;
    model.counter_known[engine][index] = 1'b1;
  endtask

  task automatic read_counter(int unsigned index, output longint unsigned success_value,
                              output longint unsigned failure_value);
    bit [31:0] low;
    bit [31:0] high;
    read_reg(counter_reg(index, CtrRegSuccessLo), low);
    read_reg(counter_reg(index, CtrRegSuccessHi), high);
    success_value = {high, low};
    read_reg(counter_reg(index, CtrRegFailureLo), low);
    read_reg(counter_reg(index, CtrRegFailureHi), high);
    failure_value = {high, low};
  endtask

  // Event queues: the ring is cleared so that no stale phase bit reads as new
  task automatic setup_event_queue(int unsigned event_queue, addr_t base, int unsigned size_log2,
                                   int unsigned threshold, int unsigned holdoff, bit interrupts);
    for (addr_t slot = 0; slot < (addr_t'(1) << size_log2); slot++) begin
      host_memory[engine].write_line(base + slot * LineBytes, '0, '1);
    end
    model.add_engine_area(engine, base, (addr_t'(1) << size_log2) * LineBytes);
    write_reg(event_reg(event_queue, EqRegControl), 32'd0);
    write_reg(event_reg(event_queue, EqRegBaseLo), base[31:0]);
    write_reg(event_reg(event_queue, EqRegBaseHi), base[63:32]);
    write_reg(event_reg(event_queue, EqRegSize), 32'(size_log2));
    write_reg(event_reg(event_queue, EqRegConsumer), 32'd0);
    write_reg(event_reg(event_queue, EqRegThreshold), 32'(threshold));
    write_reg(event_reg(event_queue, EqRegHoldoff), 32'(holdoff));
    event_base[event_queue] = base;
    event_log2[event_queue] = size_log2;
    event_consumer[event_queue] = 0;
    event_phase[event_queue] = 1'b1;
    event_enabled[event_queue] = 1'b1;
    event_consumed[event_queue] = 1'b1;
    write_reg(event_reg(event_queue, EqRegControl), {30'd0, interrupts, 1'b1});
  endtask

  // Command queues
  task automatic setup_queue(int unsigned queue, addr_t base, int unsigned size_log2,
                             int unsigned error_event_queue);
    write_reg(queue_reg(queue, QRegControl), 32'd0);
    write_reg(queue_reg(queue, QRegRingBaseLo), base[31:0]);
    write_reg(queue_reg(queue, QRegRingBaseHi), base[63:32]);
    write_reg(queue_reg(queue, QRegRingSize), 32'(size_log2));
    ring_base[queue] = base;
    ring_log2[queue] = size_log2;
    producer[queue] = 0;
    doorbell_value[queue] = 0;
    consumer_seen[queue] = 0;
    queue_enabled[queue] = 1'b1;
    write_reg(queue_reg(queue, QRegControl), {16'd0, 8'(error_event_queue), 7'd0, 1'b1});
  endtask

  // Write a command into the ring, waiting for a free slot
  task automatic post(int unsigned queue, trm_cmd_t cmd, output tb_op op,
                      input bit optional = 1'b0);
    bit [15:0] size = 16'(1 << ring_log2[queue]);
    addr_t slot;
    while (16'(producer[queue] - consumer_seen[queue]) >= size) begin
      bit [31:0] value;
      if (doorbell_value[queue] != producer[queue]) ring(queue);
      read_reg(queue_reg(queue, QRegConsumer), value);
      consumer_seen[queue] = value[15:0];
      if (16'(producer[queue] - consumer_seen[queue]) >= size) begin
        repeat (32) @(posedge vif.clk_i);
      end
    end
    slot = ring_base[queue] + addr_t'(producer[queue] % size) * LineBytes;
    model.host_store_line(engine, slot, line_t'(cmd));
    op = model.post(engine, queue, producer[queue], cmd, optional);
    producer[queue]++;
  endtask

  task automatic ring(int unsigned queue);
    doorbell_value[queue] = producer[queue];
    write_reg(window_addr(WIN_DOORBELL, queue * PageBytes), {16'd0, producer[queue]});
  endtask

  // Read new events by their phase bit and hand them to the model
  task automatic poll_once();
    for (int unsigned event_queue = 0; event_queue < NumEventQueues; event_queue++) begin
      int unsigned consumed = 0;
      if (!event_enabled[event_queue] || !event_consumed[event_queue]) continue;
      forever begin
        bit [15:0] size = 16'(1 << event_log2[event_queue]);
        addr_t slot = event_base[event_queue] + addr_t'(event_consumer[event_queue] % size) * LineBytes;
        trm_event_t entry = trm_event_t'(host_memory[engine].read_line(slot));
        if (entry.phase != event_phase[event_queue]) break;
        model.on_event(engine, event_queue, entry);
        event_consumer[event_queue]++;
        if (event_consumer[event_queue] % size == 0) event_phase[event_queue] ^= 1'b1;
        consumed++;
      end
      if (consumed != 0 && !halted) begin
        write_reg(event_reg(event_queue, EqRegConsumer), {16'd0, event_consumer[event_queue]});
      end
    end
  endtask

  task automatic poll_events();
    poller_running = 1'b1;
    while (!halted) begin
      repeat (random_range(knobs.poll_interval / 2, knobs.poll_interval)) @(posedge vif.clk_i);
      if (!halted) poll_once();
    end
    poller_running = 1'b0;
  endtask

  function automatic void start_poller();
    fork
      poll_events();
    join_none
  endfunction

  // Stop every software activity, as before a reset
  task automatic halt();
    halted = 1'b1;
    while (poller_running || bus_busy) @(posedge vif.clk_i);
  endtask

  // Failed-node map
  task automatic fail_set(int unsigned node);
    write_reg(window_addr(WIN_TRACKER, TrkRegFailSet), node);
    if (engine_of(node) >= 0) model.declare_failed(engine, engine_of(node), 1'b1);
    else model.declare_outside_failed(engine, node);
  endtask

  task automatic fail_clear(int unsigned node);
    write_reg(window_addr(WIN_TRACKER, TrkRegFailClear), node);
    if (engine_of(node) >= 0) model.clear_failed(engine, engine_of(node));
    else model.clear_outside_failed(engine, node);
  endtask

  task automatic read_fail_bit(int unsigned node, output bit failed);
    bit [31:0] word;
    read_reg(window_addr(WIN_TRACKER, TrkRegFailMap + 4 * (node / 32)), word);
    failed = word[node%32];
  endtask

  function automatic int unsigned irq_pulses(int unsigned event_queue);
    return irq_count[engine][event_queue];
  endfunction
endclass
