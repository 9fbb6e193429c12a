// Remote traffic under held write responses

class tb_wrsp_test extends tb_hold_test;
  // The queue disable of the mixed test runs on the engine under test
  localparam int unsigned HoldEngine = DisableEngine;
  localparam int unsigned HoldQueues = 4;

  // Packed area of the engine under test: the first two lines of each 256-byte block hold
  // words, one slot in four a signal word, and the last two take small puts in 32-byte chunks
  localparam addr_t PackedArea = AtomicArea + 64'h0000_0000_4000_0000;
  localparam int unsigned BlockBytes = 256;
  localparam int unsigned PackedBlocks = 40;
  localparam int unsigned SlotsPerBlock = 16;
  localparam int unsigned ChunkBytes = 32;
  localparam int unsigned ChunksPerBlock = 4;
  localparam int unsigned NeighbourPercent = 40;

  // Longest run without a completion before the test gives up
  localparam int unsigned StallCycles = 12000;

  addr_t signal_pool[$];
  int unsigned chunks_used[addr_t];
  bit hold_traffic_done;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "write_response_hold": write_response_hold();
      "write_response_deadlock": write_response_deadlock();
      "write_response_events": write_response_events();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // Host memory and fabric at full rate, so that only the held responses slow the traffic
  function automatic void hold_knobs();
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.ar_ready_percent = 100;
    knobs.b_valid_percent = 100;
    knobs.r_valid_percent = 100;
    knobs.read_latency_min = 20;
    knobs.read_latency_max = 120;
    knobs.write_latency_min = 20;
    knobs.write_latency_max = 120;
    knobs.fabric_ready_percent = 100;
    knobs.fabric_valid_percent = 100;
    knobs.fabric_delay_min = 5;
    knobs.fabric_delay_max = 80;
  endfunction

  function automatic int unsigned hold_length();
    int unsigned pick = random_range(0, 99);
    if (pick < 30) return random_range(1, 64);
    if (pick < 60) return random_range(65, 1024);
    return random_range(1025, PageBytes);
  endfunction

  // Make the packed words and signal words of the engine under test ahead of the traffic
  function automatic void fill_packed(int unsigned target);
    pack_words = 1'b1;
    word_pool[target].delete();
    signal_pool.delete();
    chunks_used.delete();
    for (int unsigned block = 0; block < PackedBlocks; block++) begin
      addr_t base = PackedArea + block * BlockBytes;
      for (int unsigned slot = 0; slot < SlotsPerBlock; slot++) begin
        packed_next[target] = base + slot * 8;
        if (slot % 4 == 3) signal_pool.push_back(word_address(target, {$urandom, $urandom}));
        else word_pool[target].push_back(new_word(target, random_range(0, 5)));
      end
      model.fill_random(target, base + BlockBytes / 2, BlockBytes / 2);
    end
    pack_words = 1'b0;
  endfunction

  function automatic addr_t next_signal(int unsigned target);
    if (signal_pool.size() != 0) return signal_pool.pop_front();
    return atomic_word(target, {$urandom, $urandom});
  endfunction

  // Next free chunk beside a word that atomics use now, or zero once its block has none left
  function automatic addr_t neighbour_chunk();
    tb_mixed_word word = words[HoldEngine][random_range(0, words[HoldEngine].size() - 1)];
    addr_t block = word.addr & ~addr_t'(BlockBytes - 1);
    if (word.addr < PackedArea) return 0;
    if (!chunks_used.exists(block)) chunks_used[block] = 0;
    if (chunks_used[block] == ChunksPerBlock) return 0;
    chunks_used[block]++;
    return block + BlockBytes / 2 + (chunks_used[block] - 1) * ChunkBytes;
  endfunction

  function automatic int unsigned pick_queue(int unsigned engine);
    int unsigned queue;
    do queue = random_range(0, HoldQueues - 1); while (queue_paused[engine][queue]);
    return queue;
  endfunction

  // Put, put with signal, get or atomic from one initiator to the engine under test
  task automatic post_remote(int unsigned engine);
    int unsigned pick = random_range(0, 99);
    int unsigned queue = pick_queue(engine);
    int counter = pick_counter(HoldEngine);
    bit want_event = chance(75);
    trm_cmd_t cmd;
    tb_op op;
    tb_mixed_word word;
    posting_queue[engine] = queue;
    if (pick < 40) begin
      // Small puts beside the atomic words drop their lines from the atomic cache
      addr_t chunk = chance(NeighbourPercent) ? neighbour_chunk() : 0;
      int unsigned length = (chunk != 0) ? random_range(1, ChunkBytes) : hold_length();
      if (chance(20)) begin
        cmd = prepare_put_signal(engine, queue, HoldEngine, length, chance(50),
                                 next_signal(HoldEngine), {$urandom, $urandom}, counter);
        cmd.flags.event_on_success = want_event;
      end else begin
        cmd = prepare_put(engine, queue, HoldEngine, length, counter, want_event);
      end
      if (chunk != 0) cmd.remote_addr = chunk;
    end else if (pick < 60) begin
      cmd = prepare_get(engine, queue, HoldEngine, hold_length(), counter, want_event);
    end else begin
      cmd = prepare_atomic(engine, queue, HoldEngine, counter, want_event, word);
    end
    sw[engine].post(queue, cmd, op);
    posting_queue[engine] = -1;
    if (chance(40)) sw[engine].ring(queue);
  endtask

  // Get from another engine, or a no-operation with an event, on the engine under test
  task automatic post_own();
    int unsigned queue = pick_queue(HoldEngine);
    int unsigned target;
    trm_cmd_t cmd;
    tb_op op;
    posting_queue[HoldEngine] = queue;
    if (chance(50)) begin
      do target = random_range(0, NumEngines - 1); while (target == HoldEngine);
      cmd = prepare_get(HoldEngine, queue, target, hold_length(), pick_counter(target), chance(75));
    end else begin
      cmd = command(OP_NOP, 0, queue, -1, 1'b1);
    end
    sw[HoldEngine].post(queue, cmd, op);
    posting_queue[HoldEngine] = -1;
    if (chance(40)) sw[HoldEngine].ring(queue);
  endtask

  task automatic drive_hold(int unsigned engine);
    for (int unsigned k = 0; k < ops_per_engine; k++) begin
      if (engine == HoldEngine) post_own();
      else post_remote(engine);
      if (chance(15)) begin
        for (int unsigned queue = 0; queue < HoldQueues; queue++) begin
          if (!queue_paused[engine][queue]) sw[engine].ring(queue);
        end
        wait_cycles(random_range(0, 150));
      end
    end
    for (int unsigned queue = 0; queue < HoldQueues; queue++) begin
      if (!queue_paused[engine][queue]) sw[engine].ring(queue);
    end
  endtask

  // Fail once completions stop while operations are open, wherever the test thread waits
  task automatic watch_completions();
    int unsigned last_completions = model.completions;
    longint unsigned last_change = cycle;
    while (!hold_traffic_done) begin
      wait_cycles(100);
      if (model.completions != last_completions || model.open_required() == 0) begin
        last_completions = model.completions;
        last_change = cycle;
      end else if (cycle - last_change > StallCycles) begin
        tb_error($sformatf(
                 "no completion for %0d cycles, %0d operations open",
                 cycle - last_change,
                 model.open_required()
                 ));
        model.report_open(20);
        for (int engine = 0; engine < NumEngines; engine++) begin
          $display("  node%0d host memory: %0d writes and %0d reads open", node_of(engine),
                   host_open_writes[engine], host_open_reads[engine]);
        end
        $display("FAIL %s completions stopped", test_name);
        $fatal(1, "completions stopped");
      end
    end
  endtask

  task automatic write_response_hold();
    longint unsigned started = cycle;
    int unsigned total;
    check_active = 1'b1;
    if (!$value$plusargs("hold_ops=%d", ops_per_engine)) ops_per_engine = 400;
    hold_knobs();
    tb_info($sformatf(
            "hold: node%0d takes remote traffic, write responses held %0d to %0d cycles in %0d",
            node_of(
                HoldEngine
            ),
            knobs.b_hold_min,
            knobs.b_hold_max,
            knobs.b_hold_period
            ));
    if (knobs.b_hold_period == 0) tb_error("write responses are never held, give +b_hold_period");

    // Set up every engine, with packed words on the engine under test
    for (int engine = 0; engine < NumEngines; engine++) mixed_setup(engine);
    fill_packed(HoldEngine);
    for (int engine = 0; engine < NumEngines; engine++) fill_words(engine);
    for (int engine = 0; engine < NumEngines; engine++) invalidate_atomic_cache(engine);

    // Start every driver and the completion watch
    hold_traffic_done = 1'b0;
    fork
      watch_completions();
    join_none
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          drive_hold(index);
          running--;
        end
      join_none
    end

    // Disable one queue of the engine under test halfway
    total = ops_per_engine * NumEngines;
    while (model.next_serial < total / 2 && running != 0) wait_cycles(20);
    disable_queue();
    wait_all();
    tb_info($sformatf("hold: %0d commands posted, waiting for completions", model.next_serial));
    while (model.open_required() != 0) wait_cycles(50);
    hold_traffic_done = 1'b1;
    check_cancelled();
    report_mix();
    tb_info($sformatf(
            "hold: %0d signal words and %0d packed words left, %0d commands in %0d cycles",
            signal_pool.size(),
            word_pool[HoldEngine].size(),
            model.next_serial,
            cycle - started
            ));
  endtask

  // Wait until the host memory of an engine holds a number of writes, or give up
  task automatic wait_host_writes(int unsigned engine, int unsigned count, string what);
    longint unsigned since = cycle;
    while (host_open_writes[engine] < count && cycle - since < 5000) wait_cycles(1);
    if (host_open_writes[engine] < count) begin
      tb_error($sformatf(
               "node%0d host memory holds %0d writes, %0d expected after %s",
               node_of(
                   engine
               ),
               host_open_writes[engine],
               count,
               what
               ));
    end else begin
      tb_info($sformatf(
              "node%0d host memory holds %0d writes after %s in cycle %0d",
              node_of(
                  engine
              ),
              host_open_writes[engine],
              what,
              cycle
              ));
    end
  endtask

  // Requests that the fabric has handed to a target for one address
  function automatic int unsigned requests_delivered(int unsigned target, addr_t addr);
    int unsigned count = 0;
    foreach (monitor.requests_delivered_at[k]) begin
      if (monitor.requests_delivered_at[k].target == node_of(target) &&
          monitor.requests_delivered_at[k].remote == addr) begin
        count++;
      end
    end
    return count;
  endfunction

  // Report the write response channel of the engine under test and every open operation
  function automatic void report_response_stall(int unsigned engine, int unsigned taken);
    $display("  node%0d took %0d write responses after the hold", node_of(engine),
             host_responses_taken[engine] - taken);
    if (host_response_refused_since[engine] != 0) begin
      $display("  node%0d has kept m_axi_bready_o low with BVALID high since cycle %0d",
               node_of(engine), host_response_refused_since[engine]);
    end
    for (int other = 0; other < NumEngines; other++) begin
      $display("  node%0d host memory: %0d writes and %0d reads open", node_of(other),
               host_open_writes[other], host_open_reads[other]);
    end
    model.report_open(40);
  endfunction

  // A put with signal, puts that hold tickets on one block's bucket and atomics that fill the
  // atomic unit's wait storage behind that block's fill, all while the target holds its write
  // responses. Responses then return in issue order, so the put with signal's data comes first.
  task automatic write_response_deadlock();
    localparam int unsigned Target = HoldEngine;
    localparam int unsigned SignalQueue = 0;
    localparam int unsigned PutQueue = 1;
    localparam int unsigned AtomicQueue = 2;
    localparam int unsigned SignalPutBytes = 64;
    localparam int unsigned WordOffset = BlockBytes - 8;
    localparam int unsigned HoldCycles = 3000;
    localparam int unsigned DrainCycles = 6000;
    int unsigned initiators[3] = '{0, 2, 3};
    int unsigned block_puts;
    int unsigned atomics;
    int unsigned taken;
    int unsigned last_completions;
    longint unsigned last_change;
    longint unsigned held_from;
    addr_t block;
    addr_t word;
    addr_t signal;
    addr_t offset;
    trm_cmd_t cmd;
    tb_op signal_op;
    tb_op op;

    if (!$value$plusargs("block_puts=%d", block_puts)) block_puts = 12;
    if (!$value$plusargs("block_atomics=%d", atomics)) atomics = 18;
    hold_knobs();
    knobs.b_in_order = 1'b1;
    knobs.b_hold_engine = Target;
    tb_info($sformatf(
            "deadlock: node%0d holds write responses %0d cycles, then answers in issue order",
            node_of(
                Target
            ),
            HoldCycles
            ));

    // Place block K and its word, with the signal word in another block
    block = allocate(AreaAtomic, Target, 2 * BlockBytes, 0);
    block = (block + BlockBytes - 1) & ~addr_t'(BlockBytes - 1);
    model.fill_random(Target, block, BlockBytes);
    word = block + WordOffset;
    signal = atomic_word(Target, {$urandom, $urandom});
    invalidate_atomic_cache(Target);
    tb_info($sformatf("deadlock: block 0x%0h, word 0x%0h, signal word 0x%0h", block, word, signal));

    // Hold write responses at the target
    knobs.b_held = 1'b1;
    held_from = cycle;

    // Send the put with signal first, so that its data is the oldest write
    cmd = prepare_put_signal(initiators[0], SignalQueue, Target, SignalPutBytes, 1'b0, signal,
                             {$urandom, $urandom}, -1);
    sw[initiators[0]].post(SignalQueue, cmd, signal_op);
    sw[initiators[0]].ring(SignalQueue);
    wait_host_writes(Target, 1, "the put with signal");

    // Cut the block below the word into puts that do not overlap
    offset = 0;
    for (int unsigned k = 0; k < block_puts; k++) begin
      int unsigned engine = initiators[k % 3];
      addr_t next = (WordOffset * (k + 1)) / block_puts;
      cmd = prepare_put(engine, PutQueue, Target, int'(next - offset));
      cmd.remote_addr = block + offset;
      sw[engine].post(PutQueue, cmd, op);
      offset = next;
    end
    foreach (initiators[k]) sw[initiators[k]].ring(PutQueue);
    wait_host_writes(Target, 1 + block_puts, "the puts into the block");

    // Send fetch-adds on the word from three initiators
    for (int unsigned k = 0; k < atomics; k++) begin
      atomic(initiators[k % 3], AtomicQueue, Target, word, AOP_ADD, 1'b1, 1'b1,
             {$urandom, $urandom}, 0, op);
    end
    foreach (initiators[k]) sw[initiators[k]].ring(AtomicQueue);

    // End the hold
    while (cycle - held_from < HoldCycles) wait_cycles(10);
    tb_info($sformatf(
            {
              "deadlock: hold ends in cycle %0d, node%0d took %0d of %0d atomics, ",
              "%0d writes and %0d reads open"
            },
            cycle,
            node_of(
                Target
            ),
            requests_delivered(Target, word),
            atomics,
            host_open_writes[Target],
            host_open_reads[Target]
            ));
    taken = host_responses_taken[Target];
    knobs.b_held = 1'b0;

    // Fail once completions stop while operations are open
    last_completions = model.completions;
    last_change = cycle;
    while (model.open_required() != 0) begin
      wait_cycles(50);
      if (model.completions != last_completions) begin
        last_completions = model.completions;
        last_change = cycle;
      end else if (cycle - last_change > DrainCycles) begin
        tb_error($sformatf(
                 "no completion for %0d cycles after the hold, %0d operations open",
                 cycle - last_change,
                 model.open_required()
                 ));
        report_response_stall(Target, taken);
        $display("FAIL %s completions stopped", test_name);
        $fatal(1, "completions stopped");
      end
    end
    tb_info($sformatf(
            "deadlock: every operation completed by cycle %0d, node%0d took %0d write responses",
            cycle,
            node_of(
                Target
            ),
            host_responses_taken[Target] - taken
            ));
    check_signal_order(signal_op);
  endtask

  // Wait until the open writes at an engine's host memory have stopped changing
  task automatic wait_host_writes_settle(int unsigned engine, int unsigned quiet_cycles);
    int unsigned last = host_open_writes[engine];
    longint unsigned since = cycle;
    while (cycle - since < quiet_cycles) begin
      wait_cycles(10);
      if (host_open_writes[engine] != last) begin
        last  = host_open_writes[engine];
        since = cycle;
      end
    end
  endtask

  // Gets whose local writes are the oldest at the target, then events whose writes follow, then
  // a queue disabled event that waits for those event writes, then enough events behind it to
  // fill the event unit. Responses return in issue order once the hold ends, so the gets' local
  // write responses come first, and their completions need the event unit to move.
  task automatic write_response_events();
    localparam int unsigned Target = HoldEngine;
    localparam int unsigned GetQueue = 0;
    localparam int unsigned FirstQueue = 1;
    localparam int unsigned DisabledQueue = 2;
    localparam int unsigned LaterQueue = 3;
    localparam int unsigned ErrorEventQueue = 0;
    localparam int unsigned GetBytes = 64;
    localparam int unsigned DisabledQueueCommands = 2;
    localparam int unsigned SettleCycles = 400;
    localparam int unsigned DrainCycles = 6000;
    int unsigned gets;
    int unsigned first_events;
    int unsigned later_events;
    int unsigned hold_cycles;
    int shared_event_queue;
    int unsigned first_event_queue;
    int unsigned later_event_queue;
    int unsigned get_writes;
    int unsigned taken;
    int unsigned last_completions;
    int unsigned initiators[$];
    longint unsigned last_change;
    longint unsigned held_from;
    bit [31:0] status;
    bit [31:0] value;
    bit [15:0] consumer;
    int unsigned polls;
    trm_cmd_t cmd;
    tb_op op;
    tb_op disabled_ops[$];
    tb_op later_ops[$];

    if (!$value$plusargs("event_gets=%d", gets)) gets = 20;
    if (!$value$plusargs("first_events=%d", first_events)) first_events = 10;
    if (!$value$plusargs("later_events=%d", later_events)) later_events = 40;
    if (!$value$plusargs("event_hold=%d", hold_cycles)) hold_cycles = 4000;
    if (!$value$plusargs("shared_event_queue=%d", shared_event_queue)) shared_event_queue = -1;
    first_event_queue = (shared_event_queue < 0) ? FirstQueue : shared_event_queue;
    later_event_queue = (shared_event_queue < 0) ? LaterQueue : shared_event_queue;
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine != Target) initiators.push_back(engine);
    end
    hold_knobs();
    knobs.b_in_order = 1'b1;
    knobs.b_hold_engine = Target;
    tb_info($sformatf(
            {
              "events: node%0d holds write responses %0d cycles, %0d gets, %0d events to ",
              "queue %0d, a disable, %0d events to queue %0d"
            },
            node_of(
                Target
            ),
            hold_cycles,
            gets,
            first_events,
            first_event_queue,
            later_events,
            later_event_queue
            ));

    // Hold write responses at the target
    knobs.b_held = 1'b1;
    held_from = cycle;

    // Issue gets from the other nodes, so that their local writes are the oldest
    for (int unsigned k = 0; k < gets; k++) begin
      cmd = prepare_get(Target, GetQueue, initiators[k % initiators.size()], GetBytes);
      sw[Target].post(GetQueue, cmd, op);
    end
    sw[Target].ring(GetQueue);
    wait_host_writes(Target, gets, "the gets' data");
    wait_host_writes_settle(Target, SettleCycles);
    get_writes = host_open_writes[Target];
    tb_info($sformatf("events: %0d local writes of the gets open in cycle %0d", get_writes, cycle));

    // Write events behind the gets' writes
    for (int unsigned k = 0; k < first_events; k++) begin
      sw[Target].post(FirstQueue, command(OP_NOP, 0, first_event_queue, -1, 1'b1), op);
    end
    sw[Target].ring(FirstQueue);
    wait_host_writes(Target, get_writes + first_events, "the first events");

    // Disable a queue that has just been given commands
    for (int unsigned k = 0; k < DisabledQueueCommands; k++) begin
      sw[Target].post(DisabledQueue, command(OP_NOP, 0, ErrorEventQueue, -1, 1'b1), op);
      disabled_ops.push_back(op);
    end
    model.allow_cancelled(Target, DisabledQueue);
    sw[Target].ring(DisabledQueue);
    sw[Target].write_reg(sw[Target].queue_reg(DisabledQueue, QRegControl), 32'd0);
    sw[Target].queue_enabled[DisabledQueue] = 1'b0;
    polls = 0;
    do begin
      wait_cycles(20);
      sw[Target].read_reg(sw[Target].queue_reg(DisabledQueue, QRegStatus), status);
      polls++;
    end while ((status[1:0] != QST_DISABLED || status[8]) && polls < 100);
    if (status[1:0] != QST_DISABLED || status[8]) begin
      tb_error($sformatf("node%0d queue %0d: STATUS 0x%0h after %0d polls, not drained",
                         node_of(Target), DisabledQueue, status, polls));
    end
    sw[Target].read_reg(sw[Target].queue_reg(DisabledQueue, QRegConsumer), value);
    consumer = value[15:0];

    // Forget the commands that were never fetched, so that a completion of one is an error
    foreach (disabled_ops[k]) begin
      if (model.unfetched(disabled_ops[k], consumer)) model.retire(disabled_ops[k]);
    end
    tb_info($sformatf("events: node%0d queue %0d reads disabled at consumer index %0d in cycle %0d",
                      node_of(Target), DisabledQueue, consumer, cycle));

    // Pile events up behind the queue disabled event
    for (int unsigned k = 0; k < later_events; k++) begin
      sw[Target].post(LaterQueue, command(OP_NOP, 0, later_event_queue, -1, 1'b1), op);
      later_ops.push_back(op);
    end
    sw[Target].ring(LaterQueue);

    // End the hold
    while (cycle - held_from < hold_cycles) wait_cycles(10);
    tb_info($sformatf(
            {
              "events: hold ends in cycle %0d, %0d writes open, %0d of %0d later events ",
              "written, disabled event %0s"
            },
            cycle,
            host_open_writes[Target],
            count_completed(later_ops),
            later_events,
            (count_disabled_events(Target, DisabledQueue) != 0) ? "written" : "not written"
            ));
    taken = host_responses_taken[Target];
    knobs.b_held = 1'b0;

    // Fail once completions stop while operations are open
    last_completions = model.completions;
    last_change = cycle;
    while (model.open_required() != 0 ||
           count_disabled_events(Target, DisabledQueue) == 0) begin
      wait_cycles(50);
      if (model.completions != last_completions) begin
        last_completions = model.completions;
        last_change = cycle;
      end else if (cycle - last_change > DrainCycles) begin
        tb_error($sformatf(
                 "no completion for %0d cycles after the hold, %0d operations open, disabled event %0s",
                 cycle - last_change,
                 model.open_required(),
                 (count_disabled_events(Target, DisabledQueue) != 0) ? "written" : "not written"
                 ));
        report_response_stall(Target, taken);
        $display("FAIL %s completions stopped", test_name);
        $fatal(1, "completions stopped");
      end
    end
    tb_info($sformatf(
            "events: every operation completed by cycle %0d, node%0d took %0d write responses",
            cycle,
            node_of(
                Target
            ),
            host_responses_taken[Target] - taken
            ));

    // Check the queue disabled event and the completions reported before it
    wait_cycles(200);
    sw[Target].poll_once();
    if (count_disabled_events(Target, DisabledQueue) != 1) begin
      tb_error($sformatf("node%0d queue %0d: %0d queue disabled events, expected 1",
                         node_of(Target), DisabledQueue,
                         count_disabled_events(Target, DisabledQueue)));
    end
    for (int k = 0; k < model.other_events[Target].size(); k++) begin
      trm_event_t entry = model.other_events[Target][k];
      if (entry.event_type != EV_QUEUE_DISABLED || entry.queue != DisabledQueue) continue;
      if (entry.ring_index != consumer) begin
        tb_error($sformatf("the queue disabled event carries ring index %0d, CONSUMER reads %0d",
                           entry.ring_index, consumer));
      end
    end
    foreach (disabled_ops[k]) begin
      if (!disabled_ops[k].completed) continue;
      if (disabled_ops[k].event_index > model.disabled_event_index[Target][DisabledQueue]) begin
        tb_error($sformatf("%s: reported after its queue's disabled event",
                           disabled_ops[k].describe()));
      end
    end
    model.queue_disabled(Target, DisabledQueue, consumer);
  endtask

  function automatic int unsigned count_completed(tb_op list[$]);
    int unsigned count = 0;
    foreach (list[k]) begin
      if (list[k].completed) count++;
    end
    return count;
  endfunction
endclass
