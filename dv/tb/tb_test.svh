// Top-level test scenarios

class tb_test;
  virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl;
  tb_software sw[NumEngines];
  tb_model model;
  string name;
  string scenario;
  bit check_active;
  int avoid_target;
  int running;
  int traffic_running;

  // Address plan of every node's host memory
  localparam addr_t RingArea = 64'h0000_0001_0000_0000;
  localparam addr_t EventArea = 64'h0000_0002_0000_0000;
  localparam addr_t SourceArea = 64'h0000_0010_0000_0000;
  localparam addr_t TargetArea = 64'h0000_0020_0000_0000;
  localparam addr_t ReadOnlyArea = 64'h0000_0028_0000_0000;
  localparam addr_t SmallArea = 64'h0000_002C_0000_0000;
  localparam addr_t LocalArea = 64'h0000_0030_0000_0000;
  localparam addr_t AtomicArea = 64'h0000_0020_8000_0000;
  localparam addr_t AreaStride = 64'h0000_0000_0010_0000;
  localparam addr_t TargetLength = 64'h0000_0001_0000_0000;
  localparam addr_t SmallLength = 64'd4608;

  // Standard set-up of every engine
  localparam int unsigned TestQueues = 4;
  localparam int unsigned TestEventQueues = 4;
  localparam int unsigned TestCounters = 16;
  localparam int unsigned RingLog2 = 6;
  localparam int unsigned EventRingLog2 = 8;
  localparam int unsigned RegionMain = 1;
  localparam int unsigned RegionReadOnly = 2;
  localparam int unsigned RegionSmall = 3;
  localparam int unsigned RegionNoAtomic = 4;
  localparam int unsigned RegionWriteOnly = 5;
  localparam int unsigned RegionInvalid = 6;
  localparam int unsigned ResetCycles = 10;

  // Next free address by area and engine
  localparam int unsigned AreaSource = 0;
  localparam int unsigned AreaTarget = 1;
  localparam int unsigned AreaLocal = 2;
  localparam int unsigned AreaAtomic = 3;
  localparam int unsigned AreaReadOnly = 4;
  addr_t next_free[5][NumEngines];

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    this.ctrl = ctrl;
    this.model = model;
    check_active = 1'b1;
    avoid_target = -1;
    for (int engine = 0; engine < NumEngines; engine++) begin
      next_free[AreaSource][engine] = SourceArea;
      next_free[AreaTarget][engine] = TargetArea;
      next_free[AreaLocal][engine] = LocalArea;
      next_free[AreaAtomic][engine] = AtomicArea;
      next_free[AreaReadOnly][engine] = ReadOnlyArea;
    end
  endfunction

  // Buffers at random alignment, never shared between operations
  function automatic addr_t allocate(int unsigned area, int unsigned engine, addr_t bytes,
                                     int unsigned skew);
    addr_t addr = next_free[area][engine] + random_range(0, skew);
    next_free[area][engine] = ((addr + bytes + LineBytes - 1) & ~addr_t'(LineBytes - 1)) +
                              LineBytes * random_range(0, 2);
    return addr;
  endfunction

  function automatic trm_cmd_t command(trm_opcode_e opcode, int unsigned dest_node,
                                       int unsigned event_queue, int counter, bit want_event);
    trm_cmd_t cmd = '0;
    cmd.opcode = opcode;
    cmd.dest = 16'(dest_node);
    cmd.event_queue = 8'(event_queue);
    cmd.flags.event_on_success = want_event;
    if (counter >= 0) begin
      cmd.counter.enable = 1'b1;
      cmd.counter.index  = 11'(counter);
    end
    return cmd;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge ctrl.clk_i);
  endtask

  // Reset engines, then make an access in the first cycle after reset ends
  task automatic reset_engines(bit [NumEngines-1:0] which);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (which[engine]) sw[engine].bus_idle();
    end
    @(posedge ctrl.clk_i);
    ctrl.rst_n <= ctrl.rst_n & ~which;
    wait_cycles(ResetCycles);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (which[engine]) sw[engine].forget();
    end
    ctrl.rst_n <= ctrl.rst_n | which;
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (which[engine]) begin
        automatic int index = engine;
        running++;
        fork
          begin
            first_access(index);
            running--;
          end
        join_none
      end
    end
    wait_all();
  endtask

  // Wait for the tasks started above; pollers outlive them, so wait fork would hang
  task automatic wait_all();
    while (running != 0) @(posedge ctrl.clk_i);
  endtask

  task automatic first_access(int unsigned engine);
    bit [31:0] data;
    axi_resp_t resp;
    sw[engine].axil_read(sw[engine].window_addr(WIN_GLOBAL, RegId), data, resp, 1'b1);
    if (resp != AxiOkay || data != IdValue) begin
      tb_error($sformatf(
               "node%0d: ID read in the first cycle after reset returned 0x%08h, response %0d",
               node_of(
                   engine
               ),
               data,
               resp
               ));
    end
    sw[engine].axil_write(sw[engine].window_addr(WIN_GLOBAL, RegIdleLimit), 32'd40, resp, 1'b1);
    if (resp != AxiOkay) begin
      tb_error($sformatf(
               "node%0d: IDLE_LIMIT write after reset got response %0d", node_of(engine), resp));
    end
    sw[engine].expect_reg(sw[engine].window_addr(WIN_GLOBAL, RegIdleLimit), 32'd40, "IDLE_LIMIT");
    tb_info($sformatf("node%0d: first access after reset done", node_of(engine)));
  endtask

  // Identity, regions, counters, event queues and command queues of one engine
  task automatic bring_up(int unsigned engine);
    tb_software  software = sw[engine];
    trm_rights_t rights;
    software.check_identity();
    software.regions_after_reset();
    rights = '{valid: 1'b1, atomic: 1'b1, write: 1'b1, read: 1'b1};
    software.setup_region(RegionMain, 20'($urandom), rights, TargetArea, TargetLength);
    rights = '{valid: 1'b1, atomic: 1'b0, write: 1'b0, read: 1'b1};
    software.setup_region(RegionReadOnly, 20'($urandom), rights, ReadOnlyArea, TargetLength);
    rights = '{valid: 1'b1, atomic: 1'b1, write: 1'b1, read: 1'b1};
    software.setup_region(RegionSmall, 20'($urandom), rights, SmallArea, SmallLength);
    rights = '{valid: 1'b1, atomic: 1'b0, write: 1'b1, read: 1'b1};
    software.setup_region(RegionNoAtomic, 20'($urandom), rights, TargetArea, TargetLength);
    rights = '{valid: 1'b1, atomic: 1'b0, write: 1'b1, read: 1'b0};
    software.setup_region(RegionWriteOnly, 20'($urandom), rights, TargetArea, TargetLength);
    rights = '{valid: 1'b0, atomic: 1'b1, write: 1'b1, read: 1'b1};
    software.setup_region(RegionInvalid, 20'($urandom), rights, TargetArea, TargetLength);
    for (int unsigned index = 0; index < TestCounters; index++) begin
      software.set_counter(index, {$urandom, $urandom}, {$urandom, $urandom});
    end
    for (int unsigned event_queue = 0; event_queue < TestEventQueues; event_queue++) begin
      software.setup_event_queue(event_queue, EventArea + event_queue * AreaStride, EventRingLog2,
                                 1, 0, 1'b1);
    end
    for (int unsigned queue = 0; queue < TestQueues; queue++) begin
      software.setup_queue(queue, RingArea + queue * AreaStride, RingLog2, 0);
    end
    software.start_poller();
    tb_info($sformatf("node%0d: set up", node_of(engine)));
  endtask

  task automatic bring_up_all();
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          bring_up(index);
          running--;
        end
      join_none
    end
    wait_all();
  endtask

  // Put from one engine's source buffer to a fresh target buffer
  function automatic trm_cmd_t prepare_put(
      int unsigned engine, int unsigned queue, int unsigned target, int unsigned length,
      int counter = -1, bit want_event = 1'b1, int unsigned region = RegionMain);
    trm_cmd_t cmd = command(OP_PUT, node_of(target), queue % TestEventQueues, counter, want_event);
    addr_t source = allocate(AreaSource, engine, length, 255);
    addr_t remote = allocate(
        (region == RegionReadOnly) ? AreaReadOnly : AreaTarget, target, length, 4095
    );
    model.fill_random(engine, source, length);
    model.fill_random(target, remote, length);
    cmd.length = length;
    cmd.local_addr = source;
    cmd.remote_addr = remote;
    cmd.rkey = sw[target].rkey(region);
    return cmd;
  endfunction

  task automatic put(int unsigned engine, int unsigned queue, int unsigned target,
                     int unsigned length, output tb_op op, input int counter = -1,
                     input bit want_event = 1'b1, input int unsigned region = RegionMain,
                     input bit optional = 1'b0);
    trm_cmd_t cmd = prepare_put(engine, queue, target, length, counter, want_event, region);
    sw[engine].post(queue, cmd, op, optional);
  endtask

  task automatic inline_put(int unsigned engine, int unsigned queue, int unsigned target,
                            int unsigned length, output tb_op op, input int counter = -1);
    trm_cmd_t cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter, 1'b1);
    addr_t remote = allocate(AreaTarget, target, length, 255);
    model.fill_random(target, remote, length);
    cmd.length = length;
    cmd.remote_addr = remote;
    cmd.rkey = sw[target].rkey(RegionMain);
    for (int unsigned k = 0; k < length; k++) cmd.payload[8*k+:8] = 8'($urandom);
    sw[engine].post(queue, cmd, op);
  endtask

  // Get from a fresh source buffer of the target into a fresh local buffer
  function automatic trm_cmd_t prepare_get(
      int unsigned engine, int unsigned queue, int unsigned target, int unsigned length,
      int counter = -1, bit want_event = 1'b1, int unsigned region = RegionMain);
    trm_cmd_t cmd = command(OP_GET, node_of(target), queue % TestEventQueues, counter, want_event);
    addr_t remote = allocate(
        (region == RegionReadOnly) ? AreaReadOnly : AreaTarget, target, length, 4095
    );
    addr_t local_addr = allocate(AreaLocal, engine, length, 255);
    model.fill_random(target, remote, length);
    model.fill_random(engine, local_addr, length);
    cmd.length = length;
    cmd.local_addr = local_addr;
    cmd.remote_addr = remote;
    cmd.rkey = sw[target].rkey(region);
    return cmd;
  endfunction

  task automatic get(int unsigned engine, int unsigned queue, int unsigned target,
                     int unsigned length, output tb_op op, input int counter = -1,
                     input bit want_event = 1'b1, input int unsigned region = RegionMain);
    trm_cmd_t cmd = prepare_get(engine, queue, target, length, counter, want_event, region);
    sw[engine].post(queue, cmd, op);
  endtask

  // Atomic on a word of the target, with the fetched value in a fresh local word
  task automatic atomic(int unsigned engine, int unsigned queue, int unsigned target, addr_t word,
                        trm_aop_e operation, bit wide, bit fetch, longint unsigned operand,
                        longint unsigned compare, output tb_op op, input int counter = -1);
    trm_cmd_t cmd = command(OP_ATOMIC, node_of(target), queue % TestEventQueues, counter, 1'b1);
    cmd.remote_addr = word;
    cmd.rkey = sw[target].rkey(RegionMain);
    cmd.atomic_op.op = operation;
    cmd.atomic_op.wide = wide;
    cmd.atomic_op.fetch = fetch;
    cmd.payload[63:0] = operand;
    cmd.payload[127:64] = compare;
    if (fetch) begin
      cmd.local_addr = allocate(AreaLocal, engine, 8, 0);
      model.fill_random(engine, cmd.local_addr, 8);
    end
    sw[engine].post(queue, cmd, op);
  endtask

  // Words that remote atomics use, stored by the host, then the cache invalidated
  function automatic addr_t atomic_word(int unsigned target, longint unsigned value);
    addr_t word = allocate(AreaAtomic, target, 8, 0);
    byte unsigned data[];
    data = new[8];
    foreach (data[k]) data[k] = byte'(value >> (8 * k));
    model.host_store(target, word, data);
    return word;
  endfunction

  task automatic invalidate_atomic_cache(int unsigned engine);
    bit [31:0] value;
    int unsigned polls = 0;
    sw[engine].write_reg(sw[engine].window_addr(WIN_ATOMIC, AtoRegInvalidate), 32'd1);
    do begin
      sw[engine].read_reg(sw[engine].window_addr(WIN_ATOMIC, AtoRegInvalidate), value);
      polls++;
    end while (value[0] && polls < 100);
    if (value[0])
      tb_error($sformatf("node%0d: atomic cache invalidation never finished", node_of(engine)));
  endtask

  task automatic fence(int unsigned engine, int unsigned queue, output tb_op op);
    sw[engine].post(queue, command(OP_FENCE, 0, queue % TestEventQueues, -1, 1'b1), op);
  endtask

  task automatic quiet(int unsigned engine, int unsigned queue, output tb_op op);
    sw[engine].post(queue, command(OP_QUIET, 0, queue % TestEventQueues, -1, 1'b1), op);
  endtask

  // Wait until every operation that must complete has completed
  task automatic wait_done(string what);
    tb_info($sformatf("waiting for %0d operations: %s", model.open_required(), what));
    while (model.open_required() != 0) wait_cycles(50);
    tb_info($sformatf("done: %s", what));
  endtask

  // Wait until the given operations have completed
  task automatic wait_ops(tb_op list[$], string what);
    tb_info($sformatf("waiting for %0d operations: %s", list.size(), what));
    foreach (list[k]) begin
      while (!list[k].completed) wait_cycles(50);
    end
    tb_info($sformatf("done: %s", what));
  endtask

  // Counters, including completions that wrote no event
  task automatic check_counters(int unsigned engine);
    localparam int unsigned Attempts = 40;
    bit matched = 1'b0;
    for (int unsigned attempt = 0; attempt < Attempts && !matched; attempt++) begin
      longint unsigned expected_success[TestCounters];
      longint unsigned expected_failure[TestCounters];
      matched = 1'b1;
      for (int unsigned index = 0; index < TestCounters; index++) begin
        expected_success[index] = model.success[engine][index];
        expected_failure[index] = model.failure[engine][index];
      end
      foreach (model.ops[key]) begin
        tb_op op = model.ops[key];
        if (op.engine == engine && op.silent && !op.optional && op.cmd.counter.enable &&
            op.cmd.counter.index < TestCounters &&
            !(op.cmd.opcode inside {OP_CTR_ADD, OP_CTR_SET})) begin
          expected_success[op.cmd.counter.index]++;
        end
      end
      for (int unsigned index = 0; index < TestCounters; index++) begin
        longint unsigned success_value;
        longint unsigned failure_value;
        if (!model.counter_known[engine][index]) continue;
        sw[engine].read_counter(index, success_value, failure_value);
        if (success_value != expected_success[index] || failure_value != expected_failure[index]) begin
          matched = 1'b0;
          if (attempt == Attempts - 1) begin
            tb_error($sformatf(
                     "node%0d counter %0d: success %0d failure %0d, expected %0d and %0d",
                     node_of(
                         engine
                     ),
                     index,
                     success_value,
                     failure_value,
                     expected_success[index],
                     expected_failure[index]
                     ));
          end
        end
      end
      if (!matched) wait_cycles(500);
    end

    // Operations that wrote no event have now completed
    if (matched) begin
      tb_op silent_ops[$];
      foreach (model.ops[key]) begin
        if (model.ops[key].engine == engine && model.ops[key].silent && !model.ops[key].optional) begin
          silent_ops.push_back(model.ops[key]);
        end
      end
      foreach (silent_ops[k]) model.complete(silent_ops[k], ST_OK);
      tb_info($sformatf("node%0d: counters match the model", node_of(engine)));
    end
  endtask

  // Host port status: nothing outstanding, and every error response counted
  task automatic check_host_port(int unsigned engine);
    tb_software software = sw[engine];
    software.expect_reg(software.window_addr(WIN_HOST, 'h0), 0, "READS_OUTSTANDING");
    software.expect_reg(software.window_addr(WIN_HOST, 'h4), 0, "WRITES_OUTSTANDING");
    software.expect_reg(software.window_addr(WIN_HOST, 'h8), host_read_error_beats[engine],
                        "READ_ERRORS");
    software.expect_reg(software.window_addr(WIN_HOST, 'hC), host_write_error_bursts[engine],
                        "WRITE_ERRORS");
  endtask

  // Final checks of every invariant, then the verdict
  task automatic finish();
    wait_cycles(300);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (!sw[engine].halted) sw[engine].poll_once();
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (!sw[engine].halted) check_counters(engine);
    end
    if (model.open_required() != 0) begin
      tb_error($sformatf("%0d operations never completed", model.open_required()));
      model.report_open(20);
    end
    model.check_memories();
    model.check_fences();
    model.check_atomics();
    if (monitor.open_requests.size() != 0) begin
      tb_error($sformatf(
               "fabric: %0d delivered requests were never answered", monitor.open_requests.size()));
      monitor.report_open(10);
    end
    if (check_active) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (sw[engine].halted) continue;
        sw[engine].expect_reg(sw[engine].window_addr(WIN_TRACKER, TrkRegActive), 0,
                              "tracker ACTIVE after all completions");
      end
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (!sw[engine].halted) check_host_port(engine);
    end
    tb_info($sformatf(
            "%0d operations completed and %0d of them failed as expected",
            model.completions,
            model.failures_seen
            ));
    tb_info($sformatf(
            "fabric: %0d requests and %0d responses sent, %0d delivered, %0d dropped",
            monitor.requests_seen,
            monitor.responses_seen,
            fabric_delivered,
            fabric_dropped
            ));
    for (int engine = 0; engine < NumEngines; engine++) begin
      tb_info($sformatf(
              "node%0d host memory: %0d read and %0d write bursts, %0d read error beats and %0d write error bursts since reset",
              node_of(
                  engine
              ),
              host_read_bursts[engine],
              host_write_bursts[engine],
              host_read_error_beats[engine],
              host_write_error_bursts[engine]
              ));
    end
    report_hold_checks();
    if (error_count != 0) begin
      $display("FAIL %s %0d errors, the first one above", name, error_count);
      $fatal(1, "test failed");
    end
    $display("PASS %s", name);
    $finish;
  endtask

  // Scenarios of a derived test class
  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b0;
  endtask

  task automatic run();
    if (!$value$plusargs("testname=%s", name)) name = "";
    if (!$value$plusargs("test=%s", scenario)) scenario = name;
    if (name == "") name = scenario;
    test_name = name;
    tb_info($sformatf("test %s, scenario %s", name, scenario));
    ctrl.rst_n <= '0;
    reset_engines('1);
    bring_up_all();
    case (scenario)
      "put_single": put_single();
      "put_inline": put_inline_sizes();
      "put_random": put_random(8, 65536);
      "random_init_put": put_random(3, 16384);
      "protection": protection();
      "poison_source": poison_source();
      "target_write_error": target_write_error();
      "reset_mid_traffic": reset_mid_traffic();
      "get_single": get_single();
      "atomic_single": atomic_single();
      "get_basic": get_basic();
      "atomic_serial": atomic_serial();
      "fence_order": fence_order();
      "quiet_order": quiet_order();
      "dest_failure": dest_failure();
      "command_checks": command_checks();
      "event_queues": event_queues();
      "fail_notice_gated": fail_notice_gated();
      "holdoff_idle": holdoff_idle();
      "reset_mid_packet": reset_mid_packet();
      "fence_table_full": fence_table_full();
      "triggered_quiet": triggered_quiet();
      default: begin
        bit found;
        run_corner(scenario, found);
        if (!found) begin
          $display("FAIL %s unknown scenario '%s'", name, scenario);
          $fatal(1, "unknown scenario");
        end
      end
    endcase
    finish();
  endtask

  // One put from doorbell to acknowledgement, counter, event and interrupt
  task automatic put_single();
    tb_op op;
    longint unsigned success_before = model.success[0][3];
    put(0, 0, 1, 200, op, 3);
    sw[0].ring(0);
    wait_done("one put");
    if (op.status != ST_OK) tb_error("the put did not succeed");
    if (model.success[0][3] != success_before + 1) tb_error("model counter did not move");
    wait_cycles(200);
    if (sw[0].irq_pulses(0) != 1) begin
      tb_error($sformatf(
               "node1 event queue 0: %0d interrupt pulses for one event with threshold 1",
               sw[0].irq_pulses(
                   0
               )
               ));
    end
  endtask

  // Inline puts of every length from 1 to 32 bytes
  task automatic put_inline_sizes();
    for (int unsigned length = 1; length <= InlineBytes; length++) begin
      tb_op op;
      int unsigned queue = length % TestQueues;
      inline_put(0, queue, 1 + length % 3, length, op, queue);
    end
    for (int unsigned queue = 0; queue < TestQueues; queue++) sw[0].ring(queue);
    wait_done("inline puts of 1 to 32 bytes");
  endtask

  // Puts of random size and alignment from several queues on every engine at once
  task automatic put_random(int unsigned per_queue, int unsigned max_length);
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          random_puts(index, per_queue, max_length);
          running--;
        end
      join_none
    end
    wait_all();
    wait_done("random puts on every engine");
  endtask

  function automatic int unsigned random_length(int unsigned max_length);
    int unsigned pick = random_range(0, 99);
    int unsigned length;
    if (pick < 35) length = random_range(1, 64);
    else if (pick < 65) length = random_range(65, 1024);
    else if (pick < 90) length = random_range(1025, 8192);
    else length = random_range(8193, max_length);
    return (length > max_length) ? max_length : length;
  endfunction

  task automatic random_puts(int unsigned engine, int unsigned per_queue, int unsigned max_length);
    for (int unsigned round = 0; round < per_queue; round++) begin
      for (int unsigned queue = 0; queue < 3; queue++) begin
        tb_op op;
        int unsigned target = random_range(0, NumEngines - 1);
        int counter = int'(random_range(0, 7));
        bit want_event = chance(80);
        put(engine, queue, target, random_length(max_length), op, counter, want_event);
        if (chance(50)) sw[engine].ring(queue);
      end
      wait_cycles(random_range(0, 200));
    end
    for (int unsigned queue = 0; queue < 3; queue++) sw[engine].ring(queue);
  endtask

  // Protection failures at the target leave its memory unchanged
  task automatic protection();
    tb_op op;
    trm_cmd_t cmd;
    addr_t remote;
    addr_t source;

    // Control put and the failing cases, each with a counter and an error event
    put(0, 0, 1, 100, op, 4);
    put(0, 0, 1, 300, op, 4, 1'b0, RegionInvalid);
    put(0, 1, 2, 64, op, 5, 1'b0, RegionReadOnly);

    // Check value that does not match the entry
    cmd = command(OP_PUT, node_of(1), 1, 5, 1'b0);
    source = allocate(AreaSource, 0, 128, 63);
    remote = allocate(AreaTarget, 1, 128, 63);
    model.fill_random(0, source, 128);
    model.fill_random(1, remote, 128);
    cmd.length = 128;
    cmd.local_addr = source;
    cmd.remote_addr = remote;
    cmd.rkey = sw[1].rkey(RegionMain);
    cmd.rkey.check ^= 20'h00010;
    sw[0].post(1, cmd, op);

    // Segments past the end of a small region, and one starting before it
    cmd = command(OP_PUT, node_of(3), 2, 6, 1'b1);
    source = allocate(AreaSource, 0, 6000, 63);
    model.fill_random(0, source, 6000);
    model.fill_random(3, SmallArea, SmallLength + 4096);
    cmd.length = 6000;
    cmd.local_addr = source;
    cmd.remote_addr = SmallArea + 100;
    cmd.rkey = sw[3].rkey(RegionSmall);
    sw[0].post(2, cmd, op);
    model.fill_random(3, SmallArea - 64, 64);
    cmd.length = 40;
    cmd.remote_addr = SmallArea - 8;
    sw[0].post(2, cmd, op);

    // Rights of a read-only region, and a valid put beside it
    put(0, 3, 2, 2000, op, 6, 1'b1, RegionReadOnly);
    put(0, 3, 2, 2000, op, 6, 1'b1, RegionWriteOnly);
    for (int unsigned queue = 0; queue < TestQueues; queue++) sw[0].ring(queue);
    wait_done("protection failures");
  endtask

  // Offset of a line well inside the second segment of a put
  function automatic addr_t second_segment_offset(trm_cmd_t cmd, addr_t into);
    return (PageBytes - cmd.remote_addr % PageBytes) + into;
  endfunction

  // Poisoned source beats fail their segment only
  task automatic poison_source();
    tb_op op;
    trm_cmd_t cmd;

    // SLVERR on one beat inside the second of three segments
    cmd = prepare_put(1, 0, 2, 9000, 2);
    host_memory[1].add_error((cmd.local_addr + second_segment_offset(cmd, 640
                             )) & ~addr_t'(LineBytes - 1), LineBytes, AxiSlvErr, 1'b1, 1'b0);
    sw[1].post(0, cmd, op);

    // DECERR on one beat of a single-segment put
    cmd = prepare_put(1, 1, 3, 1000, 2);
    host_memory[1].add_error((cmd.local_addr + 500) & ~addr_t'(LineBytes - 1), LineBytes, AxiDecErr,
                             1'b1, 1'b0);
    sw[1].post(1, cmd, op);

    // Clean put beside them
    put(1, 2, 0, 3000, op, 2);
    for (int unsigned queue = 0; queue < 3; queue++) sw[1].ring(queue);
    wait_done("puts with poisoned source beats");
  endtask

  // A faulting target write fails its segment
  task automatic target_write_error();
    tb_op op;
    trm_cmd_t cmd;

    // SLVERR on one line inside the second of three segments
    cmd = prepare_put(2, 0, 3, 9000, 1);
    host_memory[3].add_error((cmd.remote_addr + second_segment_offset(cmd, 1024
                             )) & ~addr_t'(LineBytes - 1), LineBytes, AxiSlvErr, 1'b0, 1'b1);
    sw[2].post(0, cmd, op);

    // DECERR on a single-segment put
    cmd = prepare_put(2, 1, 0, 700, 1);
    host_memory[0].add_error((cmd.remote_addr + 300) & ~addr_t'(LineBytes - 1), LineBytes,
                             AxiDecErr, 1'b0, 1'b1);
    sw[2].post(1, cmd, op);

    // Clean put beside them
    put(2, 2, 1, 5000, op, 1);
    for (int unsigned queue = 0; queue < 3; queue++) sw[2].ring(queue);
    wait_done("puts with faulting target writes");
  endtask

  // Reset one engine under traffic; the others keep working
  task automatic reset_mid_traffic();
    localparam int unsigned Victim = 3;
    check_active = 1'b0;

    // The victim posts its work first, then is reset with it in flight
    traffic_round(Victim, Victim, 2);
    traffic_running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      if (engine != Victim) begin
        traffic_running++;
        fork
          begin
            traffic_round(index, Victim, 6);
            traffic_running--;
          end
        join_none
      end
    end
    wait_cycles(800);
    avoid_target = Victim;
    tb_info($sformatf("resetting node%0d under traffic", node_of(Victim)));
    sw[Victim].halt();
    reset_engines(1 << Victim);
    bring_up(Victim);

    // The reset engine works again, while the others finish their traffic
    traffic_round(Victim, Victim, 3);
    while (traffic_running != 0) wait_cycles(1);
    wait_done("traffic around the reset engine");
    tb_info($sformatf(
            "failure notices accepted by node1 to node3: %0d %0d %0d",
            fail_notices_accepted[0],
            fail_notices_accepted[1],
            fail_notices_accepted[2]
            ));
  endtask

  // Puts to random engines; those to the victim carry no counter and may never complete
  task automatic traffic_round(int unsigned engine, int unsigned victim, int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned queue = 0; queue < 3; queue++) begin
        tb_op op;
        int unsigned target = random_range(0, NumEngines - 1);
        bit towards_victim;
        if (int'(target) == avoid_target && engine != victim) target = (target + 1) % NumEngines;
        towards_victim = (target == victim && engine != victim);
        put(engine, queue, target, random_length(12000), op, towards_victim ? -1 : int'(queue),
            1'b1, RegionMain, towards_victim);
        sw[engine].ring(queue);
      end
      wait_cycles(random_range(50, 300));
    end
  endtask
  // One get from doorbell to landed data
  task automatic get_single();
    tb_op op;
    get(0, 0, 1, 200, op, 3);
    sw[0].ring(0);
    wait_done("one get");
  endtask

  // One fetching add, then a quiet behind it
  task automatic atomic_single();
    localparam int unsigned Target = 2;
    addr_t word = atomic_word(Target, {$urandom, $urandom});
    tb_op  op;
    invalidate_atomic_cache(Target);
    atomic(0, 0, Target, word, AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom}, 0, op, 3);
    quiet(0, 0, op);
    sw[0].ring(0);
    wait_done("one fetching add and a quiet");
  endtask

  // Gets of random size on every engine, then protection and host errors
  task automatic get_basic();
    tb_op op;
    trm_cmd_t cmd;
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          random_gets(index, 4);
          running--;
        end
      join_none
    end
    wait_all();

    // Rights and key failures
    get(0, 3, 1, 100, op, 9, 1'b1, RegionWriteOnly);
    get(0, 3, 2, 300, op, 9, 1'b1, RegionInvalid);

    // SLVERR on a target read inside the second segment
    cmd = prepare_get(0, 3, 2, 6000, 9);
    host_memory[2].add_error((cmd.remote_addr + second_segment_offset(cmd, 700
                             )) & ~addr_t'(LineBytes - 1), LineBytes, AxiSlvErr, 1'b1, 1'b0);
    sw[0].post(3, cmd, op);

    // DECERR on a local get-data write
    cmd = prepare_get(0, 3, 3, 2000, 9);
    host_memory[0].add_error((cmd.local_addr + 1000) & ~addr_t'(LineBytes - 1), LineBytes,
                             AxiDecErr, 1'b0, 1'b1);
    sw[0].post(3, cmd, op);
    sw[0].ring(3);
    wait_done("gets on every engine, with protection and host errors");
  endtask

  task automatic random_gets(int unsigned engine, int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned queue = 0; queue < 3; queue++) begin
        tb_op op;
        int unsigned target = random_range(0, NumEngines - 1);
        get(engine, queue, target, random_length(20000), op, int'(queue), chance(80));
        if (chance(50)) sw[engine].ring(queue);
      end
      wait_cycles(random_range(0, 200));
    end
    for (int unsigned queue = 0; queue < 3; queue++) sw[engine].ring(queue);
  endtask

  // Atomics from every engine on shared words fit one serial order
  task automatic atomic_serial();
    localparam int unsigned Target = 1;
    addr_t add_word = atomic_word(Target, {$urandom, $urandom});
    addr_t narrow_word = atomic_word(Target, {$urandom, $urandom}) + 4;
    addr_t swap_word = atomic_word(Target, 0);
    addr_t order_word = atomic_word(Target, {$urandom, $urandom});
    addr_t float_word = atomic_word(Target, $realtobits(1.5));
    invalidate_atomic_cache(Target);
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          tb_op op;
          for (int unsigned k = 0; k < 6; k++) begin
            atomic(index, k % 3, Target, add_word, AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom}, 0, op,
                   11);
          end
          atomic(index, 0, Target, narrow_word, AOP_ADD, 1'b0, 1'b1, $urandom, 0, op, 11);
          atomic(index, 1, Target, narrow_word, AOP_XOR, 1'b0, 1'b1, $urandom, 0, op, 11);
          atomic(index, 2, Target, swap_word, AOP_CSWAP, 1'b1, 1'b1, index + 1, 0, op, 11);
          atomic(index, 0, Target, order_word, AOP_MAX_S, 1'b1, 1'b1, {$urandom, $urandom}, 0, op);
          atomic(index, 1, Target, order_word, AOP_MIN_U, 1'b1, 1'b1, {$urandom, $urandom}, 0, op);
          atomic(index, 2, Target, float_word, AOP_FADD, 1'b1, 1'b1, $realtobits(
                 real'($urandom_range(1000, 1)) / 7.0), 0, op);
          for (int unsigned queue = 0; queue < 3; queue++) sw[index].ring(queue);
          running--;
        end
      join_none
    end
    wait_all();
    wait_done("atomics from every engine on five words");
  endtask

  // No put after a fence lands before the puts ahead of it to that destination
  task automatic fence_order();
    for (int unsigned group = 0; group < 4; group++) begin
      tb_op op;
      for (int unsigned k = 0; k < 4; k++) begin
        put(0, 0, 1 + k % 2, random_length(6000), op, 10);
        put(2, 1, 3 - k % 2, random_length(3000), op, 10);
      end
      fence(0, 0, op);
      fence(2, 1, op);
    end
    sw[0].ring(0);
    sw[2].ring(1);
    wait_done("puts separated by fences");
  endtask

  // A quiet completes after every earlier operation of its queue
  task automatic quiet_order();
    for (int unsigned group = 0; group < 3; group++) begin
      tb_op op;
      for (int unsigned k = 0; k < 4; k++) begin
        put(1, 0, random_range(0, NumEngines - 1), random_length(8000), op, 12);
        get(1, 0, random_range(0, NumEngines - 1), random_length(8000), op, 12);
      end
      quiet(1, 0, op);
    end
    sw[1].ring(0);
    wait_done("operations followed by quiets");
  endtask

  // A failed destination fails its operations, and later ones send no packet
  task automatic dest_failure();
    localparam int unsigned Failed = 3;
    localparam int unsigned NoticeCycles = 5000;
    int unsigned sent_before[NumEngines];
    tb_op later[$];
    tb_op op;
    bit failed;

    // Traffic among all engines, then the fabric fails one node
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          mixed_traffic(index, 2, 1'b0);
          running--;
        end
      join_none
    end
    wait_all();
    wait_cycles(300);

    // One-segment puts to the node, each sent and not yet answered when the node fails
    for (int engine = 0; engine < NumEngines; engine++) begin
      trm_cmd_t cmd;
      if (engine == Failed) continue;
      sent_before[engine] = monitor.requests_sent(node_of(engine), node_of(Failed));
      cmd = prepare_put(engine, 3, Failed, 2 * PageBytes, 13);
      cmd.remote_addr = (cmd.remote_addr + PageBytes - 1) & ~addr_t'(PageBytes - 1);
      cmd.length = PageBytes / 2;
      sw[engine].post(3, cmd, op);
      sw[engine].ring(3);
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      int unsigned waited = 0;
      if (engine == Failed) continue;
      while (monitor.requests_sent(node_of(engine), node_of(Failed)) == sent_before[engine] &&
             waited < NoticeCycles) begin
        wait_cycles(1);
        waited++;
      end
      if (waited == NoticeCycles) begin
        tb_error($sformatf("node%0d sent no request to node%0d within %0d cycles", node_of(engine),
                           node_of(Failed), NoticeCycles));
      end
    end
    tb_info($sformatf("failing node%0d", node_of(Failed)));
    sw[Failed].halt();
    model.isolate(Failed);
    fabric_fail_requests.push_back(Failed);

    // Every live engine accepts the notice and marks the node
    for (int unsigned waited = 0; waited < NoticeCycles; waited++) begin
      if (fail_notices_accepted[0] != 0 && fail_notices_accepted[1] != 0 &&
          fail_notices_accepted[2] != 0) begin
        break;
      end
      wait_cycles(1);
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == Failed) continue;
      if (fail_notices_accepted[engine] == 0) begin
        tb_error($sformatf(
                 "node%0d did not accept the failure notice within %0d cycles",
                 node_of(
                     engine
                 ),
                 NoticeCycles
                 ));
      end
      sw[engine].read_fail_bit(node_of(Failed), failed);
      if (!failed)
        tb_error($sformatf(
                 "node%0d: FAIL_MAP does not mark node%0d", node_of(engine), node_of(Failed)));
    end
    // Later operations to the failed node complete at once without a packet
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == Failed) continue;
      sent_before[engine] = monitor.requests_sent(node_of(engine), node_of(Failed));
      put(engine, 3, Failed, 100, op, 13);
      later.push_back(op);
      get(engine, 3, Failed, 100, op, 13);
      later.push_back(op);
      sw[engine].ring(3);
    end
    wait_ops(later, "operations to the failed node");
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == Failed) continue;
      if (monitor.requests_sent(node_of(engine), node_of(Failed)) != sent_before[engine]) begin
        tb_error($sformatf(
                 "node%0d sent a request to the failed node%0d", node_of(engine), node_of(Failed)));
      end
    end

    // Software marks a live node failed, then live again
    sw[0].fail_set(node_of(1));
    put(0, 3, 1, 64, op, 13);
    sw[0].ring(3);
    later = '{op};
    wait_ops(later, "put to a node marked failed by software");
    sw[0].read_fail_bit(node_of(1), failed);
    if (!failed) tb_error("node1: FAIL_SET did not mark node2");
    sw[0].fail_clear(node_of(1));
    sw[0].read_fail_bit(node_of(1), failed);
    if (failed) tb_error("node1: FAIL_CLEAR did not clear node2");
    put(0, 3, 1, 64, op, 13);
    sw[0].ring(3);
    later = '{op};
    wait_ops(later, "put to a node marked live again");

    // Operations that were in flight to the failed node
    wait_done("operations around the failed node");
  endtask

  // Puts, and gets if asked, to random engines, with counters and events
  task automatic mixed_traffic(int unsigned engine, int unsigned rounds, bit with_gets);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned queue = 0; queue < 3; queue++) begin
        tb_op op;
        int unsigned target = random_range(0, NumEngines - 1);
        if (!with_gets || chance(50))
          put(engine, queue, target, random_length(12000), op, int'(queue));
        else get(engine, queue, target, random_length(12000), op, int'(queue));
        sw[engine].ring(queue);
      end
      wait_cycles(random_range(50, 300));
    end
  endtask
  // No-operations, malformed commands and counter commands
  task automatic command_checks();
    localparam int unsigned Counter = 14;
    localparam int unsigned AddCounter = 15;
    int unsigned sent_before = monitor.requests_sent(node_of(0), node_of(1));
    longint unsigned added = {$urandom, $urandom};
    longint unsigned stored = {$urandom, $urandom};
    int unsigned put_segments;
    trm_cmd_t cmd;
    tb_op op;

    // A no-operation completes at once, with its event
    sw[0].post(0, command(OP_NOP, 0, 0, Counter, 1'b1), op);

    // Unknown opcode, reserved flag, zero lengths, long inline data, misaligned atomic
    cmd = command(trm_opcode_e'(8'h0F), node_of(1), 0, Counter, 1'b0);
    sw[0].post(0, cmd, op);
    cmd = prepare_put(0, 0, 1, 64, Counter, 1'b0);
    cmd.flags.reserved = 5'h04;
    sw[0].post(0, cmd, op);
    cmd = prepare_put(0, 0, 1, 64, Counter, 1'b0);
    cmd.length = 0;
    sw[0].post(0, cmd, op);
    cmd = prepare_get(0, 0, 1, 64, Counter, 1'b0);
    cmd.length = 0;
    sw[0].post(0, cmd, op);
    cmd = command(OP_PUT_INLINE, node_of(1), 0, Counter, 1'b0);
    cmd.length = 33;
    cmd.remote_addr = allocate(AreaTarget, 1, 64, 0);
    cmd.rkey = sw[1].rkey(RegionMain);
    sw[0].post(0, cmd, op);
    cmd = command(OP_ATOMIC, node_of(1), 0, Counter, 1'b0);
    cmd.remote_addr = allocate(AreaAtomic, 1, 8, 0) + 4;
    cmd.rkey = sw[1].rkey(RegionMain);
    cmd.atomic_op.wide = 1'b1;
    sw[0].post(0, cmd, op);
    cmd = command(OP_ATOMIC, node_of(1), 0, Counter, 1'b0);
    cmd.remote_addr = allocate(AreaAtomic, 1, 8, 0);
    cmd.rkey = sw[1].rkey(RegionMain);
    cmd.atomic_op.op = trm_aop_e'(4'd12);
    sw[0].post(0, cmd, op);
    cmd = command(OP_FENCE, 0, 0, Counter, 1'b0);
    cmd.flags.triggered = 1'b1;
    sw[0].post(0, cmd, op);

    // The queue goes on after them
    put(0, 0, 1, 300, op, Counter);
    put_segments = 32'(((op.cmd.remote_addr + 299) >> 12) - (op.cmd.remote_addr >> 12)) + 1;

    // Counter add and set change only the success count, on a path of their own
    cmd = command(OP_CTR_ADD, 0, 1, AddCounter, 1'b0);
    cmd.payload[63:0] = added;
    sw[0].post(1, cmd, op);
    cmd = command(OP_CTR_SET, 0, 2, Counter - 1, 1'b0);
    cmd.payload[63:0] = stored;
    sw[0].post(2, cmd, op);
    for (int unsigned queue = 0; queue < 3; queue++) sw[0].ring(queue);
    wait_done("no-operation, malformed and counter commands");
    // Expect one request per 4 KB page of the valid put's remote range
    if (monitor.requests_sent(node_of(0), node_of(1)) != sent_before + put_segments) begin
      tb_error($sformatf(
               "node1 sent %0d requests to node2, expected %0d for the valid put",
               monitor.requests_sent(
                   node_of(0), node_of(1)
               ) - sent_before,
               put_segments
               ));
    end
  endtask

  // Event ring overflow, interrupt threshold and holdoff
  task automatic event_queues();
    localparam int unsigned Overflowing = 5;
    localparam int unsigned Holdoff = 6;
    localparam int unsigned Threshold = 7;
    localparam int unsigned HoldoffUnits = 1;
    tb_software software = sw[0];
    tb_op op;
    trm_event_t entry;

    // A ring of two events that software does not read
    software.setup_event_queue(Overflowing, EventArea + Overflowing * AreaStride, 1, 1, 0, 1'b1);
    software.event_consumed[Overflowing] = 1'b0;
    software.setup_event_queue(Holdoff, EventArea + Holdoff * AreaStride, 4, 4, HoldoffUnits, 1'b1);
    software.setup_event_queue(Threshold, EventArea + Threshold * AreaStride, 4, 2, 0, 1'b1);
    for (int unsigned k = 0; k < 5; k++) begin
      software.post(0, command(OP_NOP, 0, Overflowing, -1, 1'b1), op, 1'b1);
      software.post(1, command(OP_NOP, 0, Threshold, -1, 1'b1), op);
    end
    for (int unsigned k = 0; k < 3; k++)
      software.post(2, command(OP_NOP, 0, Holdoff, -1, 1'b1), op);
    software.ring(0);
    software.ring(1);
    software.ring(2);
    wait_done("no-operations with events");
    wait_cycles((HoldoffUnits + 1) * 256 + 200);

    // Two events landed, three were dropped and counted
    software.expect_reg(software.event_reg(Overflowing, EqRegProducer), 2,
                        "PRODUCER of a full ring");
    software.expect_reg(software.event_reg(Overflowing, EqRegOverflowCount), 3, "OVERFLOW_COUNT");
    software.expect_reg(software.event_reg(Overflowing, EqRegStatus), 1, "overflow flag");
    for (int unsigned slot = 0; slot < 2; slot++) begin
      entry = trm_event_t
          '(host_memory[0].read_line(EventArea + Overflowing * AreaStride + slot * LineBytes));
      if (entry.phase != 1'b1 || entry.event_type != EV_COMPLETION || entry.opcode != OP_NOP ||
          entry.queue != 0) begin
        tb_error(
            $sformatf(
            "node1 event queue %0d slot %0d does not hold a no-operation event", Overflowing, slot
            ));
      end
    end
    software.write_reg(software.event_reg(Overflowing, EqRegStatus), 32'd1);
    software.expect_reg(software.event_reg(Overflowing, EqRegOverflowCount), 0,
                        "OVERFLOW_COUNT after clearing");
    software.expect_reg(software.event_reg(Overflowing, EqRegStatus), 0,
                        "overflow flag after clearing");

    // Interrupts: one per two events, and one holdoff pulse for three events under a threshold of four
    if (software.irq_pulses(Overflowing) != 2) begin
      tb_error($sformatf(
               "event queue %0d: %0d interrupts for two events",
               Overflowing,
               software.irq_pulses(
                   Overflowing
               )
               ));
    end
    if (software.irq_pulses(Threshold) != 2) begin
      tb_error($sformatf(
               "event queue %0d: %0d interrupts for five events with threshold two",
               Threshold,
               software.irq_pulses(
                   Threshold
               )
               ));
    end
    if (software.irq_pulses(Holdoff) != 1) begin
      tb_error($sformatf(
               "event queue %0d: %0d interrupts for three events under the holdoff",
               Holdoff,
               software.irq_pulses(
                   Holdoff
               )
               ));
    end

    // Software reads the two events it kept
    software.event_consumed[Overflowing] = 1'b1;
    software.poll_once();
  endtask
  // Wait until a unit of an engine has dropped its clock enable
  task automatic wait_gated(int unsigned engine, trm_unit_e unit, int unsigned limit);
    int unsigned waited = 0;
    while (clock_enables[engine][unit] !== 1'b0 && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (clock_enables[engine][unit] !== 1'b0) begin
      tb_error($sformatf("node%0d: the %s enable did not drop within %0d cycles", node_of(engine),
                         unit.name(), limit));
    end
  endtask

  // A failure notice reaches an idle, gated engine, and software marks the node again after reset
  task automatic fail_notice_gated();
    localparam int unsigned Failed = 3;
    localparam int unsigned Watched = 0;
    localparam int unsigned NoticeCycles = 2000;
    int unsigned accepted_before;
    int unsigned sent_before;
    tb_op later[$];
    tb_op op;
    bit failed;

    // The engine is idle and its tracker gated before the notice
    put(Watched, 0, 1, 500, op, 3);
    sw[Watched].ring(0);
    wait_done("a put before the engine goes idle");
    wait_gated(Watched, UNIT_TRACKER, 5000);
    tb_info($sformatf("node%0d enables %b before the notice", node_of(Watched),
                      clock_enables[Watched]));
    accepted_before = fail_notices_accepted[Watched];
    sw[Failed].halt();
    model.isolate(Failed);
    fabric_fail_requests.push_back(Failed);
    for (int unsigned waited = 0; waited < NoticeCycles; waited++) begin
      if (fail_notices_accepted[Watched] != accepted_before) break;
      wait_cycles(1);
    end
    if (fail_notices_accepted[Watched] == accepted_before) begin
      tb_error($sformatf("node%0d: the gated engine did not take the failure notice in %0d cycles",
                         node_of(Watched), NoticeCycles));
    end
    sw[Watched].read_fail_bit(node_of(Failed), failed);
    if (!failed) begin
      tb_error($sformatf("node%0d: FAIL_MAP does not mark node%0d after the notice",
                         node_of(Watched), node_of(Failed)));
    end

    // A put to the failed node and a quiet behind it complete without a packet
    sent_before = monitor.requests_sent(node_of(Watched), node_of(Failed));
    put(Watched, 1, Failed, 300, op, 4);
    later.push_back(op);
    quiet(Watched, 1, op);
    later.push_back(op);
    sw[Watched].ring(1);
    wait_ops(later, "put to the failed node and a quiet");

    // Reset clears the map, and FAIL_SET marks the node again
    tb_info($sformatf("resetting node%0d", node_of(Watched)));
    sw[Watched].halt();
    reset_engines(1 << Watched);
    bring_up(Watched);
    sw[Watched].read_fail_bit(node_of(Failed), failed);
    if (failed) begin
      tb_error($sformatf("node%0d: FAIL_MAP still marks node%0d after reset", node_of(Watched),
                         node_of(Failed)));
    end
    sw[Watched].fail_set(node_of(Failed));
    sw[Watched].read_fail_bit(node_of(Failed), failed);
    if (!failed) begin
      tb_error($sformatf("node%0d: FAIL_SET did not mark node%0d", node_of(Watched),
                         node_of(Failed)));
    end
    put(Watched, 2, Failed, 300, op, 5);
    later = '{op};
    sw[Watched].ring(2);
    wait_ops(later, "put to the node marked failed again");
    if (monitor.requests_sent(node_of(Watched), node_of(Failed)) != sent_before) begin
      tb_error($sformatf("node%0d sent a request to the failed node%0d", node_of(Watched),
                         node_of(Failed)));
    end
    check_active = 1'b0;
  endtask

  // Events below the threshold, then silence: the holdoff interrupt comes while the engine idles
  task automatic holdoff_idle();
    localparam int unsigned EventQueue = 9;
    localparam int unsigned Threshold = 4;
    localparam int unsigned HoldoffUnits = 2;
    localparam int unsigned Events = 2;

    // The event counts at its write response, which can follow the landing by a few cycles
    localparam int unsigned ResponseSlack = 8;
    localparam int unsigned Earliest = HoldoffUnits * 256 + 1;
    localparam int unsigned Latest = (HoldoffUnits + 1) * 256 + ResponseSlack;
    tb_software software = sw[0];
    addr_t base = EventArea + EventQueue * AreaStride;
    longint unsigned first_landing;
    longint unsigned last_landing;
    longint unsigned delay;
    logic [NumGatedUnits-1:0] dropped = '0;
    bit event_unit_dropped = 1'b0;
    tb_op op;

    software.setup_event_queue(EventQueue, base, 4, Threshold, HoldoffUnits, 1'b1);
    for (int unsigned k = 0; k < Events; k++) begin
      software.post(0, command(OP_NOP, 0, EventQueue, -1, 1'b1), op);
    end
    software.ring(0);

    // Watch the enables from the first event until well past the holdoff
    while (!host_memory[0].landing_span(base, LineBytes, first_landing, last_landing)) begin
      wait_cycles(1);
    end
    tb_info($sformatf("first event landed in cycle %0d", first_landing));
    while (cycle < first_landing + 2 * Latest) begin
      wait_cycles(1);
      if (software.irq_pulses(EventQueue) == 0) begin
        dropped |= ~clock_enables[0];
        if (clock_enables[0][UNIT_EVENT] !== 1'b1) event_unit_dropped = 1'b1;
      end
    end
    if (software.irq_pulses(EventQueue) != 1) begin
      tb_error($sformatf("event queue %0d: %0d interrupts for %0d events under a threshold of %0d",
                         EventQueue, software.irq_pulses(EventQueue), Events, Threshold));
    end else begin
      delay = irq_last_cycle[0][EventQueue] - first_landing;
      tb_info($sformatf("holdoff interrupt %0d cycles after the first event, allowed %0d to %0d",
                        delay, Earliest, Latest));
      if (delay < Earliest || delay > Latest) begin
        tb_error($sformatf("event queue %0d: holdoff interrupt %0d cycles after the first event",
                           EventQueue, delay));
      end
    end
    if (event_unit_dropped) begin
      tb_error("the event unit dropped its enable while its holdoff timer ran");
    end
    if (dropped == '0) begin
      tb_error("no unit dropped its enable during the silence, so gating was not exercised");
    end
    tb_info($sformatf("enables dropped during the holdoff: %b", dropped));
  endtask

  // Reset one engine while the fabric is part way through delivering it a request
  task automatic reset_mid_packet();
    localparam int unsigned Victim = 2;
    localparam int unsigned SearchCycles = 20000;
    int unsigned waited = 0;
    bit found = 1'b0;
    check_active = 1'b0;

    // The victim's own puts, then long puts to it from every other engine
    traffic_round(Victim, Victim, 2);
    traffic_running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      if (engine != Victim) begin
        traffic_running++;
        fork
          begin
            for (int unsigned round = 0; round < 4 && avoid_target != Victim; round++) begin
              tb_op op;
              for (int unsigned queue = 0; queue < 3; queue++) begin
                put(index, queue, Victim, random_range(5000, 12000), op, -1, 1'b1, RegionMain,
                    1'b1);
                sw[index].ring(queue);
              end
              wait_cycles(random_range(50, 300));
            end
            traffic_running--;
          end
        join_none
      end
    end

    // A request beat past the header, with more to come, is in the victim's port
    while (!found && waited < SearchCycles) begin
      wait_cycles(1);
      waited++;
      found = delivering_length[ClassRequest][Victim] >= 6 &&
          delivering_beat[ClassRequest][Victim] >= 2 &&
          delivering_beat[ClassRequest][Victim] + 3 <= delivering_length[ClassRequest][Victim];
    end
    if (!found) begin
      tb_error($sformatf("node%0d never received a request of six beats or more", node_of(Victim)));
      return;
    end
    tb_info($sformatf("resetting node%0d after beat %0d of a %0d-beat request", node_of(Victim),
                      delivering_beat[ClassRequest][Victim],
                      delivering_length[ClassRequest][Victim]));
    avoid_target = Victim;
    sw[Victim].halt();
    reset_engines(1 << Victim);
    bring_up(Victim);

    // The new session works both ways while the others finish
    traffic_round(Victim, Victim, 3);
    while (traffic_running != 0) wait_cycles(1);
    for (int engine = 0; engine < NumEngines; engine++) begin
      tb_op op;
      if (engine == Victim) continue;
      sw[engine].fail_clear(node_of(Victim));
      put(engine, 3, Victim, random_range(5000, 12000), op, 7);
      sw[engine].ring(3);
    end
    wait_done("traffic after the reset in mid-packet");
  endtask

  // A fence on a queue with more destinations in use than its table holds waits for the queue
  task automatic fence_table_full();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 0;
    localparam int unsigned Rounds = 3;
    int unsigned destinations = NumEngines;
    if (destinations <= DestEntries) begin
      tb_error($sformatf("%0d destinations do not overflow a table of %0d entries", destinations,
                         DestEntries));
      return;
    end
    for (int unsigned round = 0; round < Rounds; round++) begin
      tb_op earlier[$];
      tb_op later[$];
      tb_op op;
      longint last_ack = -1;
      longint first_after = -1;

      // Puts to every node, a long one to the last, then the fence and a put to each again
      for (int unsigned target = 0; target < destinations; target++) begin
        put(Initiator, Queue, target, (target == destinations - 1) ? 20000 : random_length(3000),
            op, 10);
        earlier.push_back(op);
      end
      fence(Initiator, Queue, op);
      for (int unsigned target = 0; target < destinations; target++) begin
        put(Initiator, Queue, target, random_length(3000), op, 10);
        later.push_back(op);
      end
      sw[Initiator].ring(Queue);
      wait_ops(later, "puts after a fence on a full destination table");

      // Every post-fence request left after the last pre-fence acknowledgement
      foreach (earlier[k]) begin
        longint ack = monitor.last_response(node_of(Initiator), earlier[k].cmd.dest,
                                            earlier[k].cmd.remote_addr, earlier[k].cmd.length);
        if (ack > last_ack) last_ack = ack;
      end
      foreach (later[k]) begin
        longint sent = monitor.first_request(node_of(Initiator), later[k].cmd.dest,
                                             later[k].cmd.remote_addr, later[k].cmd.length);
        if (sent >= 0 && (first_after < 0 || sent < first_after)) first_after = sent;
      end
      tb_info($sformatf({"round %0d: last pre-fence acknowledgement in cycle %0d, ",
                         "first post-fence request in cycle %0d"}, round, last_ack, first_after));
      if (last_ack < 0 || first_after < 0) begin
        tb_error($sformatf("round %0d: packets of the fenced puts were not seen", round));
      end else if (first_after <= last_ack) begin
        tb_error($sformatf("round %0d: a post-fence request left before the whole queue completed",
                           round));
      end
    end
    wait_done("fences on a full destination table");
  endtask

  // Triggered puts whose threshold has passed, then a quiet and a fence behind them
  task automatic triggered_quiet();
    localparam int unsigned TriggerCounter = 12;
    trm_cmd_t cmd;
    tb_op op;

    // Released at once, then a quiet that must complete after it
    cmd = prepare_put(0, 0, 1, 3000, 3);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = model.success[0][TriggerCounter];
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(TriggerCounter);
    sw[0].post(0, cmd, op);
    quiet(0, 0, op);

    // Released at once, then a fence and a put to the same node
    cmd = prepare_put(0, 1, 2, 5000, 3);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = model.success[0][TriggerCounter] - 1;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(TriggerCounter);
    sw[0].post(1, cmd, op);
    fence(0, 1, op);
    put(0, 1, 2, 2000, op, 3);
    sw[0].ring(0);
    sw[0].ring(1);
    wait_done("triggered puts followed by a quiet and a fence");
  endtask
endclass
