// Mixed random traffic on every engine

// Failure notices that the fabric still holds for an engine
function automatic int unsigned pending_fail_notices(int unsigned engine);
  return u_fabric.fail_notices[engine].size();
endfunction

// A word that remote atomics share, with the number of operations it may still take
class tb_mixed_word;
  int unsigned target;
  addr_t addr;
  bit wide;
  bit small_values;
  bit floating;
  int unsigned ops_left;
  int unsigned free_ops_left;
endclass

class tb_mixed_test extends tb_target_test;
  // Roles of the engines in the run
  localparam int unsigned FailedEngine = 3;
  localparam int unsigned ResetEngine = 2;
  localparam int unsigned DisableEngine = 1;
  localparam int unsigned DisableQueue = 3;

  // Queues and event queues beyond the standard set-up
  localparam int unsigned DataQueues = 6;
  localparam int unsigned OverflowQueue = 6;
  localparam int unsigned CounterQueue = 7;
  localparam int unsigned MixedQueues = 8;
  localparam int unsigned ThresholdEventQueue = 4;
  localparam int unsigned HoldoffEventQueue = 5;
  localparam int unsigned OverflowEventQueue = 6;
  localparam int unsigned OverflowRingLog2 = 1;
  localparam int unsigned MixedThreshold = 3;
  localparam int unsigned HoldoffThreshold = 4;
  localparam int unsigned HoldoffUnits = 1;

  // Counters: completions use 0 to 6, operations towards the reset engine 7, triggers 8 to 11
  localparam int unsigned ResetTargetCounter = 7;
  localparam int unsigned FirstTriggerCounter = 8;
  localparam int unsigned TriggerCounters = 4;
  localparam int unsigned MaxStoredPosts = 40;

  // Atomic words per target
  localparam int unsigned WordsPerTarget = 8;
  localparam int unsigned OpsPerWord = 10;
  localparam int unsigned FreeOpsPerWord = 3;

  int unsigned ops_per_engine;
  bit stop_driver[NumEngines];
  bit target_paused[NumEngines];
  bit queue_paused[NumEngines][MixedQueues];
  int posting_queue[NumEngines];
  bit driver_active[NumEngines];
  int unsigned drivers_running;
  bit reset_done;
  tb_mixed_word words[NumEngines][$];
  addr_t error_word[NumEngines];
  int unsigned error_word_ops[NumEngines];

  // Trigger counters: value as rung, by ring cycle, and posts still stored
  longint unsigned rung_cycle[NumEngines][TriggerCounters][$];
  longint unsigned rung_value[NumEngines][TriggerCounters][$];
  longint unsigned highest_threshold[NumEngines][TriggerCounters];
  int unsigned stored_posts[NumEngines];
  tb_op triggered_ops[$];

  // Event queue bookkeeping
  int unsigned overflow_events[NumEngines];
  int unsigned irq_base[NumEngines][NumEventQueues];
  bit moderation_known[NumEngines];

  // Words packed eight bytes apart, so that many atomics share each line, and words made ahead.
  // Packed words are stored before the cache is invalidated, because the cache does not see
  // host stores to a line it holds.
  bit pack_words;
  addr_t packed_next[NumEngines];
  tb_mixed_word word_pool[NumEngines][$];

  // Queue disable results
  tb_op disabled_ops[$];
  int unsigned disabled_events_before;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "mixed_random": mixed_random();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // Check the model's floating-point adds against the committed softfloatpy vectors
  function automatic void check_fp_vectors(string path, bit wide);
    int file = $fopen(path, "r");
    int unsigned lines = 0;
    int unsigned wrong = 0;
    string text;
    trm_cmd_t cmd = '0;
    cmd.atomic_op.op   = AOP_FADD;
    cmd.atomic_op.wide = wide;
    if (file == 0) begin
      tb_error($sformatf("cannot open the vector file %s", path));
      return;
    end
    while ($fgets(
        text, file
    )) begin
      longint unsigned old_value;
      longint unsigned operand;
      longint unsigned expected;
      longint unsigned result;
      if (text.len() == 0 || text[0] == "#") continue;
      if ($sscanf(text, "%h %h %h", old_value, operand, expected) != 3) begin
        tb_error($sformatf("%s: unparsed line '%s'", path, text));
        continue;
      end
      cmd.payload[63:0] = operand;
      result = model.apply_atomic(cmd, old_value, wide ? 8 : 4);
      if (result != expected) begin
        if (wrong < 5) begin
          tb_error($sformatf(
                   "model %s add of 0x%0h and 0x%0h gives 0x%0h, softfloat 0x%0h",
                   wide ? "FP64" : "FP32",
                   old_value,
                   operand,
                   result,
                   expected
                   ));
        end
        wrong++;
      end
      lines++;
    end
    $fclose(file);
    if (lines < 100) tb_error($sformatf("%s holds only %0d vectors", path, lines));
    tb_info($sformatf("model floating-point add: %0d vectors of %s, %0d differ", lines, path, wrong
            ));
  endfunction

  // Knobs drawn from the seed, for host memory and all four fabric channels
  function automatic void draw_knobs();
    knobs.aw_ready_percent = random_range(40, 100);
    knobs.w_ready_percent = random_range(40, 100);
    knobs.ar_ready_percent = random_range(40, 100);
    knobs.b_valid_percent = random_range(40, 100);
    knobs.r_valid_percent = random_range(40, 100);
    knobs.read_latency_min = random_range(5, 40);
    knobs.read_latency_max = knobs.read_latency_min + random_range(10, 250);
    knobs.write_latency_min = random_range(5, 40);
    knobs.write_latency_max = knobs.write_latency_min + random_range(10, 250);
    knobs.read_interleave_percent = random_range(0, 40);
    knobs.fabric_ready_percent = random_range(40, 100);
    knobs.fabric_valid_percent = random_range(40, 100);
    knobs.fabric_delay_min = random_range(1, 20);
    knobs.fabric_delay_max = knobs.fabric_delay_min + random_range(10, 300);
    tb_info($sformatf(
            {
              "knobs: host ready %0d/%0d/%0d%%, responses %0d/%0d%%, reads %0d-%0d, ",
              "writes %0d-%0d, interleave %0d%%, fabric ready %0d%% valid %0d%% ",
              "delay %0d-%0d"
            },
            knobs.aw_ready_percent,
            knobs.w_ready_percent,
            knobs.ar_ready_percent,
            knobs.b_valid_percent,
            knobs.r_valid_percent,
            knobs.read_latency_min,
            knobs.read_latency_max,
            knobs.write_latency_min,
            knobs.write_latency_max,
            knobs.read_interleave_percent,
            knobs.fabric_ready_percent,
            knobs.fabric_valid_percent,
            knobs.fabric_delay_min,
            knobs.fabric_delay_max
            ));
  endfunction

  // Extra queues, moderated and overflowing event queues, trigger counters
  task automatic mixed_setup(int unsigned engine);
    tb_software software = sw[engine];
    for (int unsigned queue = TestQueues; queue < MixedQueues; queue++) begin
      software.setup_queue(queue, RingArea + queue * AreaStride, RingLog2, 0);
    end
    software.setup_event_queue(ThresholdEventQueue, EventArea + ThresholdEventQueue * AreaStride,
                               EventRingLog2, MixedThreshold, 0, 1'b1);
    software.setup_event_queue(HoldoffEventQueue, EventArea + HoldoffEventQueue * AreaStride,
                               EventRingLog2, HoldoffThreshold, HoldoffUnits, 1'b1);
    software.setup_event_queue(OverflowEventQueue, EventArea + OverflowEventQueue * AreaStride,
                               OverflowRingLog2, 1, 0, 1'b1);
    software.event_consumed[OverflowEventQueue] = 1'b0;
    overflow_events[engine] = 0;
    for (int unsigned event_queue = 0; event_queue < NumEventQueues; event_queue++) begin
      irq_base[engine][event_queue] = irq_count[engine][event_queue];
    end
    moderation_known[engine] = 1'b1;
    for (int unsigned index = 0; index < TriggerCounters; index++) begin
      rung_cycle[engine][index].delete();
      rung_value[engine][index].delete();
      rung_cycle[engine][index].push_back(cycle);
      rung_value[engine][index].push_back(model.success[engine][FirstTriggerCounter+index]);
      highest_threshold[engine][index] = 0;
    end
    stored_posts[engine]  = 0;
    posting_queue[engine] = -1;
  endtask

  // Store a word on a line of its own, or at the next eight bytes of the packed area
  function automatic addr_t word_address(int unsigned target, longint unsigned value);
    addr_t word;
    byte unsigned data[];
    if (!pack_words) return atomic_word(target, value);
    word = packed_next[target];
    packed_next[target] += 8;
    data = new[8];
    foreach (data[k]) data[k] = byte'(value >> (8 * k));
    model.host_store(target, word, data);
    return word;
  endfunction

  // Atomic words of one target, stored by its host before any atomic reaches them. Words made
  // ahead into the pool are taken first.
  function automatic tb_mixed_word new_word(int unsigned target, int unsigned kind);
    tb_mixed_word word = new();
    if (!pack_words && word_pool[target].size() != 0) return word_pool[target].pop_front();
    word.target = target;
    word.wide = kind != 2 && kind != 5;
    word.small_values = kind == 1 || kind == 2;
    word.floating = kind >= 4;
    word.ops_left = OpsPerWord;
    word.free_ops_left = FreeOpsPerWord;
    if (word.floating) begin
      real start = real'($urandom_range(2000, 0)) / 8.0 - 100.0;
      longint unsigned bits = word.wide ? $realtobits(
          start
      ) : longint'(fp32_from_fp64(
          $realtobits(start)
      ));
      word.addr = word_address(target, bits);
      if (!word.wide) word.addr += 4 * random_range(0, 1);
    end else begin
      word.addr = word_address(target, word.small_values ? 0 : {$urandom, $urandom});
      if (!word.wide) word.addr += 4 * random_range(0, 1);
    end
    return word;
  endfunction

  function automatic void fill_words(int unsigned target);
    words[target].delete();
    for (int unsigned k = 0; k < WordsPerTarget; k++)
    words[target].push_back(new_word(target, k % 6));
    error_word[target] = allocate(AreaAtomic, target, 8, 0);
    model.fill_random(target, error_word[target], 8);
    host_memory[target].add_error(error_word[target], 8, AxiSlvErr, 1'b1, 1'b1);
    error_word_ops[target] = 0;
  endfunction

  // Operand of a floating-point add: mostly ordinary values, sometimes special ones
  function automatic longint unsigned fp_operand(bit wide);
    real value = (real'($urandom_range(20000, 0)) - 10000.0) / 7.0;
    longint unsigned bits = $realtobits(value);
    case (random_range(
        0, 19
    ))
      0: bits = 64'h7FF0_0000_0000_0000;
      1: bits = 64'h8000_0000_0000_0000;
      2: bits = 64'h0000_0000_0000_0003;
      default: ;
    endcase
    if (!wide) begin
      if (bits == 64'h0000_0000_0000_0003) return 64'h0000_0005;
      return longint'(fp32_from_fp64(bits));
    end
    return bits;
  endfunction

  // An atomic of any operation on a shared word, or on the word whose host accesses fail
  function automatic trm_cmd_t prepare_atomic(int unsigned engine, int unsigned queue,
                                              int unsigned target, int counter, bit want_event,
                                              output tb_mixed_word chosen);
    trm_cmd_t cmd = command(
        OP_ATOMIC, node_of(target), queue % TestEventQueues, counter, want_event
    );
    int unsigned pick;
    bit fetch;
    tb_mixed_word word;
    chosen   = null;
    cmd.rkey = sw[target].rkey(RegionMain);
    if (error_word_ops[target] < 4 && chance(4)) begin
      error_word_ops[target]++;
      cmd.remote_addr = error_word[target];
      cmd.atomic_op.op = AOP_ADD;
      cmd.atomic_op.wide = 1'b1;
      cmd.atomic_op.fetch = chance(50);
    end else begin
      pick  = random_range(0, words[target].size() - 1);
      word  = words[target][pick];
      fetch = chance(75) || word.free_ops_left == 0;
      if (!fetch) word.free_ops_left--;
      word.ops_left--;
      if (word.ops_left == 0) begin
        words[target].delete(pick);
        words[target].push_back(new_word(target, random_range(0, 5)));
      end
      chosen = word;
      cmd.remote_addr = word.addr;
      cmd.atomic_op.wide = word.wide;
      cmd.atomic_op.fetch = fetch;
      if (word.floating) begin
        cmd.atomic_op.op  = chance(90) ? AOP_FADD : AOP_SWAP;
        cmd.payload[63:0] = fp_operand(word.wide);
      end else begin
        cmd.atomic_op.op = trm_aop_e'(random_range(0, 9));
        if (word.small_values) begin
          cmd.payload[63:0]   = random_range(0, 7);
          cmd.payload[127:64] = random_range(0, 7);
        end else begin
          cmd.payload[63:0]   = {$urandom, $urandom};
          cmd.payload[127:64] = chance(20) ? 64'd0 : {$urandom, $urandom};
        end
      end
    end
    if (cmd.atomic_op.fetch) begin
      cmd.local_addr = allocate(AreaLocal, engine, 8, 0);
      if (!cmd.atomic_op.wide) cmd.local_addr += 4 * random_range(0, 1);
      model.fill_random(engine, cmd.local_addr & ~addr_t'(7), 8);
    end
    return cmd;
  endfunction

  function automatic int unsigned mixed_length();
    int unsigned pick = random_range(0, 99);
    if (pick < 30) return random_range(1, 64);
    if (pick < 60) return random_range(65, 1024);
    if (pick < 85) return random_range(1025, 8192);
    return random_range(8193, 65536);
  endfunction

  // Fault one line in the middle of a buffer
  function automatic void fault_line(int unsigned engine, addr_t addr, addr_t length, bit on_write);
    addr_t line = (addr + random_range(0, length - 1)) & ~addr_t'(LineBytes - 1);
    host_memory[engine].add_error(line, LineBytes, chance(50) ? AxiSlvErr : AxiDecErr, !on_write,
                                  on_write);
  endfunction

  function automatic int unsigned pick_target(int unsigned engine);
    int unsigned target;
    do target = random_range(0, NumEngines - 1); while (target_paused[target]);
    return target;
  endfunction

  // Operations towards the engine that will be reset keep to a counter of their own, because
  // their count is lost with the reset
  function automatic int pick_counter(int unsigned target);
    if (target == ResetEngine && !reset_done) return chance(80) ? int'(ResetTargetCounter) : -1;
    return chance(80) ? int'(random_range(0, ResetTargetCounter - 1)) : -1;
  endfunction

  // Make a command triggered on one of the engine's trigger counters
  function automatic void make_triggered(int unsigned engine, ref trm_cmd_t cmd);
    int unsigned index = random_range(0, TriggerCounters - 1);
    longint unsigned value = model.success[engine][FirstTriggerCounter+index];
    longint unsigned threshold = value + random_range(0, 24);
    if (chance(20)) threshold = value - random_range(0, 3);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(FirstTriggerCounter + index);
    if (threshold > highest_threshold[engine][index]) highest_threshold[engine][index] = threshold;
  endfunction

  // Counter add or raising set on a trigger counter, rung at once
  task automatic counter_command(int unsigned engine, int unsigned index, longint unsigned amount,
                                 bit set);
    int unsigned counter = FirstTriggerCounter + index;
    trm_cmd_t cmd = command(set ? OP_CTR_SET : OP_CTR_ADD, 0, 0, -1, 1'b0);
    tb_op op;
    cmd.counter.index  = 11'(counter);
    cmd.counter.enable = chance(50);
    cmd.payload[63:0]  = set ? model.success[engine][counter] + amount : amount;
    sw[engine].post(CounterQueue, cmd, op);
    rung_cycle[engine][index].push_back(cycle);
    rung_value[engine][index].push_back(model.success[engine][counter]);
    sw[engine].ring(CounterQueue);
  endtask

  // Post one random command on one engine
  task automatic post_random(int unsigned engine, int queue_choice = -1);
    int unsigned pick = random_range(0, (queue_choice >= 0) ? 91 : 99);
    int unsigned queue;
    int unsigned target = pick_target(engine);
    int counter = pick_counter(target);
    bit want_event = chance(75);
    bit triggered = 1'b0;
    trm_cmd_t cmd;
    tb_op op;
    tb_mixed_word word;

    // Counter commands and no-operations for the overflowing ring have queues of their own
    if (pick >= 96) begin
      counter_command(engine, random_range(0, TriggerCounters - 1), random_range(1, 6), chance(30));
      return;
    end
    if (pick >= 92) begin
      cmd = command(OP_NOP, 0, OverflowEventQueue, -1, 1'b1);
      sw[engine].post(OverflowQueue, cmd, op, 1'b1);
      overflow_events[engine]++;
      if (chance(50)) sw[engine].ring(OverflowQueue);
      return;
    end
    if (queue_choice >= 0) queue = queue_choice;
    else do queue = random_range(0, DataQueues - 1); while (queue_paused[engine][queue]);
    posting_queue[engine] = queue;
    if (pick < 20) begin
      cmd = prepare_put(engine, queue, target, mixed_length(), counter, want_event);
      if (chance(4)) fault_line(engine, cmd.local_addr, cmd.length, 1'b0);
      else if (chance(3)) fault_line(target, cmd.remote_addr, cmd.length, 1'b1);
    end else if (pick < 30) begin
      cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter, want_event);
      cmd.length = random_range(1, InlineBytes);
      cmd.remote_addr = allocate(AreaTarget, target, cmd.length, 255);
      model.fill_random(target, cmd.remote_addr, cmd.length);
      cmd.rkey = sw[target].rkey(RegionMain);
      for (int unsigned k = 0; k < cmd.length; k++) cmd.payload[8*k+:8] = 8'($urandom);
    end else if (pick < 36) begin
      addr_t signal = atomic_word(target, {$urandom, $urandom});
      cmd = prepare_put_signal(engine, queue, target, mixed_length(), chance(50), signal,
                               {$urandom, $urandom}, counter);
      cmd.flags.event_on_success = want_event;
    end else if (pick < 51) begin
      cmd = prepare_get(engine, queue, target, mixed_length(), counter, want_event);
      if (chance(4)) fault_line(target, cmd.remote_addr, cmd.length, 1'b0);
      else if (chance(3)) fault_line(engine, cmd.local_addr, cmd.length, 1'b1);
    end else if (pick < 73) begin
      cmd = prepare_atomic(engine, queue, target, counter, want_event, word);
    end else if (pick < 77) begin
      cmd = command(OP_FENCE, 0, queue % TestEventQueues, -1, chance(50));
    end else if (pick < 80) begin
      cmd = command(OP_QUIET, 0, queue % TestEventQueues, -1, chance(70));
    end else if (pick < 90) begin
      // Triggered put, short inline put, get or atomic
      if (queue == DisableQueue || stored_posts[engine] >= MaxStoredPosts) begin
        cmd = command(OP_NOP, 0, queue % TestEventQueues, counter, 1'b1);
      end else begin
        case (random_range(
            0, 3
        ))
          0: cmd = prepare_put(engine, queue, target, random_range(1, 9000), counter, want_event);
          1: begin
            cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter,
                          want_event);
            cmd.length = random_range(1, 16);
            cmd.remote_addr = allocate(AreaTarget, target, cmd.length, 255);
            model.fill_random(target, cmd.remote_addr, cmd.length);
            cmd.rkey = sw[target].rkey(RegionMain);
            for (int unsigned k = 0; k < cmd.length; k++) cmd.payload[8*k+:8] = 8'($urandom);
          end
          2: cmd = prepare_get(engine, queue, target, random_range(1, 9000), counter, want_event);
          default: cmd = prepare_atomic(engine, queue, target, counter, want_event, word);
        endcase
        make_triggered(engine, cmd);
        triggered = 1'b1;
        stored_posts[engine]++;
      end
    end else begin
      // Malformed: a misaligned atomic or an empty get
      cmd = prepare_get(engine, queue, target, 64, counter, 1'b0);
      if (chance(50)) cmd.length = 0;
      else begin
        cmd.opcode = OP_ATOMIC;
        cmd.atomic_op.wide = 1'b1;
        cmd.remote_addr |= 64'd4;
      end
    end

    // Events of one queue go to one event queue, so that software reads them in the order they
    // were reported. Queues 4 and 5 report to the threshold and holdoff event queues.
    cmd.event_queue = 8'(queue);
    sw[engine].post(queue, cmd, op);
    if (triggered) triggered_ops.push_back(op);
    posting_queue[engine] = -1;
    if (chance(40)) sw[engine].ring(queue);
  endtask

  // Post an engine's share of the traffic at random pace
  task automatic drive(int unsigned engine);
    for (int unsigned k = 0; k < ops_per_engine && !stop_driver[engine]; k++) begin
      post_random(engine);
      if (chance(15)) begin
        for (int unsigned queue = 0; queue < MixedQueues; queue++) begin
          if (!queue_paused[engine][queue]) sw[engine].ring(queue);
        end
        wait_cycles(random_range(0, 150));
      end
    end
    for (int unsigned queue = 0; queue < MixedQueues; queue++) begin
      if (!queue_paused[engine][queue] && !stop_driver[engine]) sw[engine].ring(queue);
    end
  endtask

  function automatic void start_driver(int unsigned engine);
    drivers_running++;
    driver_active[engine] = 1'b1;
    fork
      begin
        drive(engine);
        driver_active[engine] = 1'b0;
        drivers_running--;
      end
    join_none
  endfunction

  // Wait until a driver has finished the post it is making to a queue
  task automatic wait_not_posting(int unsigned engine, int unsigned queue);
    while (posting_queue[engine] == int'(queue)) wait_cycles(1);
  endtask

  // Fail one node for good
  task automatic fail_destination();
    tb_info($sformatf("mixed: failing node%0d", node_of(FailedEngine)));
    stop_driver[FailedEngine] = 1'b1;
    while (driver_active[FailedEngine]) wait_cycles(1);
    sw[FailedEngine].halt();
    model.isolate(FailedEngine);
    fabric_fail_requests.push_back(FailedEngine);
    moderation_known[FailedEngine] = 1'b0;
  endtask

  // Disable one queue under traffic, check the drain and a doorbell, then enable it again
  task automatic disable_queue();
    tb_software software = sw[DisableEngine];
    bit [31:0] status;
    bit [31:0] producer_before;
    bit [31:0] consumer_before;
    int unsigned polls = 0;
    tb_op open_ops[$];
    queue_paused[DisableEngine][DisableQueue] = 1'b1;
    wait_not_posting(DisableEngine, DisableQueue);

    // Fill the queue, so that some commands are still buffered when it is disabled
    for (int unsigned k = 0; k < 12; k++) post_random(DisableEngine, DisableQueue);
    software.ring(DisableQueue);
    wait_cycles(random_range(0, 30));
    foreach (model.ops[key]) begin
      if (model.ops[key].engine == DisableEngine && model.ops[key].queue == DisableQueue) begin
        open_ops.push_back(model.ops[key]);
      end
    end
    disabled_events_before = count_disabled_events(DisableEngine, DisableQueue);
    tb_info($sformatf(
            "mixed: disabling node%0d queue %0d with %0d operations open",
            node_of(
                DisableEngine
            ),
            DisableQueue,
            open_ops.size()
            ));
    model.allow_cancelled(DisableEngine, DisableQueue);
    software.write_reg(software.queue_reg(DisableQueue, QRegControl), 32'd0);
    software.queue_enabled[DisableQueue] = 1'b0;

    // Wait for the drain to end
    do begin
      wait_cycles(50);
      software.read_reg(software.queue_reg(DisableQueue, QRegStatus), status);
      polls++;
    end while ((status[1:0] != QST_DISABLED || status[8]) && polls < 400);
    if (status[1:0] != QST_DISABLED || status[8]) begin
      tb_error($sformatf(
               "node%0d queue %0d: STATUS 0x%0h after %0d polls, not drained",
               node_of(
                   DisableEngine
               ),
               DisableQueue,
               status,
               polls
               ));
    end

    // A doorbell to the disabled queue is ignored
    software.read_reg(software.queue_reg(DisableQueue, QRegProducer), producer_before);
    software.read_reg(software.queue_reg(DisableQueue, QRegConsumer), consumer_before);
    if (producer_before != 32'(software.producer[DisableQueue]) ||
        16'(producer_before[15:0] - consumer_before[15:0]) > 16'(1 << RingLog2)) begin
      tb_error($sformatf(
               "node%0d queue %0d: PRODUCER %0d and CONSUMER %0d after the drain, last doorbell %0d",
               node_of(
                   DisableEngine
               ),
               DisableQueue,
               producer_before,
               consumer_before,
               software.producer[DisableQueue]
               ));
    end
    software.write_reg(software.window_addr(WIN_DOORBELL, DisableQueue * PageBytes),
                       32'(producer_before[15:0] + 16'd3));
    wait_cycles(200);
    software.expect_reg(software.queue_reg(DisableQueue, QRegProducer), producer_before,
                        "PRODUCER after a doorbell to a disabled queue");
    software.expect_reg(software.queue_reg(DisableQueue, QRegConsumer), consumer_before,
                        "CONSUMER after a doorbell to a disabled queue");

    // Wait for the disabled event and the last completions
    polls = 0;
    while (count_disabled_events(
        DisableEngine, DisableQueue
    ) == disabled_events_before && polls < 100) begin
      wait_cycles(50);
      polls++;
    end
    wait_cycles(500);
    software.poll_once();
    tb_info($sformatf(
            "mixed: node%0d queue %0d drained at consumer index %0d, producer index %0d",
            node_of(
                DisableEngine
            ),
            DisableQueue,
            consumer_before[15:0],
            producer_before[15:0]
            ));

    // Only taken commands complete. The rest never do, because enabling the queue again sets
    // its indexes to zero and the driver then writes new commands over their slots.
    foreach (open_ops[k]) begin
      disabled_ops.push_back(open_ops[k]);
      if (open_ops[k].completed && model.unfetched(open_ops[k], consumer_before[15:0])) begin
        tb_error($sformatf(
                 "%s: completed, but CONSUMER %0d says it was never taken",
                 open_ops[k].describe(),
                 consumer_before[15:0]
                 ));
      end
    end

    // Check that no put or get at or after CONSUMER sent a request. Atomics are left out because
    // other operations of the engine share their words.
    foreach (open_ops[k]) begin
      bit transfer = open_ops[k].cmd.opcode inside {OP_PUT, OP_PUT_INLINE, OP_PUT_SIGNAL, OP_GET};
      longint sent;
      if (!transfer || !model.unfetched(open_ops[k], consumer_before[15:0])) continue;
      sent = monitor.first_request(
          node_of(
              DisableEngine
          ),
          open_ops[k].cmd.dest,
          open_ops[k].cmd.remote_addr,
          (open_ops[k].cmd.length == 0) ? 1 : open_ops[k].cmd.length
      );
      if (sent >= 0) begin
        tb_error($sformatf(
                 "%s: at or after CONSUMER %0d, but its request left in cycle %0d",
                 open_ops[k].describe(),
                 consumer_before[15:0],
                 sent
                 ));
      end
    end

    // Check the consumer index that the disabled event carries
    for (int k = model.other_events[DisableEngine].size() - 1; k >= 0; k--) begin
      trm_event_t entry = model.other_events[DisableEngine][k];
      if (entry.event_type != EV_QUEUE_DISABLED || entry.queue != DisableQueue) continue;
      if (entry.ring_index != consumer_before[15:0]) begin
        tb_error($sformatf(
                 "node%0d queue %0d: the queue disabled event carries ring index %0d, CONSUMER reads %0d",
                 node_of(
                     DisableEngine
                 ),
                 DisableQueue,
                 entry.ring_index,
                 consumer_before[15:0]
                 ));
      end
      break;
    end
    model.drop_unfetched_atomics(DisableEngine, DisableQueue, consumer_before[15:0]);
    model.queue_disabled(DisableEngine, DisableQueue, consumer_before[15:0]);
    if (count_disabled_events(DisableEngine, DisableQueue) != disabled_events_before + 1) begin
      tb_error($sformatf(
               "node%0d queue %0d: %0d queue disabled events after the drain, expected 1",
               node_of(
                   DisableEngine
               ),
               DisableQueue,
               count_disabled_events(
                   DisableEngine, DisableQueue
               ) - disabled_events_before
               ));
    end

    // Enable it again and let the driver use it
    software.setup_queue(DisableQueue, RingArea + DisableQueue * AreaStride, RingLog2, 0);
    software.expect_reg(software.queue_reg(DisableQueue, QRegConsumer), 0,
                        "CONSUMER after enabling again");
    queue_paused[DisableEngine][DisableQueue] = 1'b0;
    tb_info($sformatf("mixed: node%0d queue %0d enabled again", node_of(DisableEngine), DisableQueue
            ));
  endtask

  function automatic int unsigned count_disabled_events(int unsigned engine, int unsigned queue);
    int unsigned count = 0;
    for (int k = 0; k < model.other_events[engine].size(); k++) begin
      if (model.other_events[engine][k].event_type == EV_QUEUE_DISABLED &&
          model.other_events[engine][k].queue == queue) begin
        count++;
      end
    end
    return count;
  endfunction

  // Reset one engine under traffic and bring it back
  task automatic reset_one_engine();
    tb_info($sformatf("mixed: resetting node%0d", node_of(ResetEngine)));
    target_paused[ResetEngine] = 1'b1;
    stop_driver[ResetEngine]   = 1'b1;
    while (driver_active[ResetEngine]) wait_cycles(1);
    for (int engine = 0; engine < NumEngines; engine++) begin
      while (posting_queue[engine] >= 0 && engine != int'(FailedEngine)) wait_cycles(1);
    end
    sw[ResetEngine].halt();

    // Words on the engine may hold updates of atomics that the reset cut short
    foreach (model.atomic_words[key]) begin
      if (model.atomic_words[key].target == ResetEngine) model.atomic_words.delete(key);
    end
    foreach (triggered_ops[k]) begin
      if (triggered_ops[k].engine == ResetEngine) triggered_ops[k].optional = 1'b1;
    end
    reset_engines(1 << ResetEngine);
    bring_up(ResetEngine);
    sw[ResetEngine].fail_set(node_of(FailedEngine));
    mixed_setup(ResetEngine);
    fill_words(ResetEngine);

    // Clear the failure only after every live engine has taken the notice of the reset
    for (int engine = 0; engine < NumEngines; engine++) begin
      int unsigned waited = 0;
      if (engine == int'(ResetEngine) || engine == int'(FailedEngine)) continue;
      while (pending_fail_notices(
          engine
      ) != 0 && waited < 5000) begin
        wait_cycles(10);
        waited += 10;
      end
      if (pending_fail_notices(engine) != 0) begin
        tb_error($sformatf(
                 "node%0d did not take the failure notice of the reset node%0d",
                 node_of(
                     engine
                 ),
                 node_of(
                     ResetEngine
                 )
                 ));
      end
      sw[engine].fail_clear(node_of(ResetEngine));
    end
    reset_done = 1'b1;
    target_paused[ResetEngine] = 1'b0;
    stop_driver[ResetEngine] = 1'b0;
    start_driver(ResetEngine);
    tb_info($sformatf("mixed: node%0d is back", node_of(ResetEngine)));
  endtask

  // Raise every trigger counter past its highest threshold
  task automatic release_all(int unsigned engine);
    for (int unsigned index = 0; index < TriggerCounters; index++) begin
      longint unsigned value = model.success[engine][FirstTriggerCounter+index];
      if (highest_threshold[engine][index] >= value) begin
        counter_command(engine, index, highest_threshold[engine][index] - value + 1, 1'b0);
      end
    end
  endtask

  // No triggered operation left before its threshold was rung
  function automatic void check_releases();
    int unsigned checked = 0;
    foreach (triggered_ops[k]) begin
      tb_op op = triggered_ops[k];
      int unsigned index = op.cmd.payload[PayTriggerCounterLsb+:16] - FirstTriggerCounter;
      longint unsigned threshold = op.cmd.payload[PayThresholdLsb+:64];
      longint unsigned earliest = op.posted_cycle;
      longint sent;
      if (op.optional || op.engine == FailedEngine || op.cmd.opcode == OP_ATOMIC) continue;
      if (op.completed && op.status != ST_OK) continue;
      for (int r = 0; r < rung_value[op.engine][index].size(); r++) begin
        if (rung_value[op.engine][index][r] >= threshold) begin
          if (rung_cycle[op.engine][index][r] > earliest)
            earliest = rung_cycle[op.engine][index][r];
          break;
        end
      end
      sent = monitor.first_request(
          node_of(
              op.engine
          ),
          op.cmd.dest,
          op.cmd.remote_addr,
          (op.cmd.length == 0) ? 1 : op.cmd.length
      );
      if (sent >= 0 && sent < longint'(earliest)) begin
        tb_error($sformatf(
                 "%s: request left in cycle %0d, before its threshold %0d was rung in %0d",
                 op.describe(),
                 sent,
                 threshold,
                 earliest
                 ));
      end
      checked++;
    end
    tb_info($sformatf("triggered operations: %0d checked against their release", checked));
  endfunction

  // Cancelled operations sent nothing
  function automatic void check_cancelled();
    int unsigned cancelled = 0;
    foreach (disabled_ops[k]) begin
      tb_op op = disabled_ops[k];
      if (!op.completed || op.status != ST_CANCELLED) continue;
      cancelled++;
      if (op.cmd.opcode inside {OP_PUT, OP_PUT_INLINE, OP_PUT_SIGNAL, OP_GET} &&
          monitor.requests_within(
              node_of(op.engine), op.cmd.dest, op.cmd.remote_addr, op.cmd.length
          ) != 0) begin
        tb_error($sformatf("%s: completed CANCELLED but sent a request", op.describe()));
      end
    end
    tb_info($sformatf(
            "queue disable: %0d operations open, %0d cancelled", disabled_ops.size(), cancelled));
  endfunction

  // Overflow counts and interrupt moderation of every engine that ran to the end
  task automatic check_event_queues(int unsigned engine);
    tb_software software = sw[engine];
    bit [31:0] produced;
    int unsigned pulses;
    int unsigned ring = 1 << OverflowRingLog2;
    int unsigned dropped = (overflow_events[engine] > ring) ? overflow_events[engine] - ring : 0;

    // The unread ring keeps its first events and counts the rest
    software.expect_reg(software.event_reg(OverflowEventQueue, EqRegProducer),
                        (overflow_events[engine] > ring) ? ring : overflow_events[engine],
                        "PRODUCER of the unread ring");
    software.expect_reg(software.event_reg(OverflowEventQueue, EqRegOverflowCount), dropped,
                        "OVERFLOW_COUNT of the unread ring");
    software.expect_reg(software.event_reg(OverflowEventQueue, EqRegStatus), dropped != 0,
                        "overflow flag of the unread ring");
    pulses = irq_count[engine][OverflowEventQueue] - irq_base[engine][OverflowEventQueue];
    if (pulses != overflow_events[engine] - dropped) begin
      tb_error($sformatf(
               "node%0d: %0d interrupts for %0d events written with threshold 1",
               node_of(
                   engine
               ),
               pulses,
               overflow_events[engine] - dropped
               ));
    end

    // Threshold alone pulses once per full count, the holdoff clears every remainder
    software.read_reg(software.event_reg(ThresholdEventQueue, EqRegProducer), produced);
    pulses = irq_count[engine][ThresholdEventQueue] - irq_base[engine][ThresholdEventQueue];
    if (pulses != produced[15:0] / MixedThreshold) begin
      tb_error($sformatf(
               "node%0d event queue %0d: %0d interrupts for %0d events, threshold %0d",
               node_of(
                   engine
               ),
               ThresholdEventQueue,
               pulses,
               produced[15:0],
               MixedThreshold
               ));
    end
    software.read_reg(software.event_reg(HoldoffEventQueue, EqRegProducer), produced);
    pulses = irq_count[engine][HoldoffEventQueue] - irq_base[engine][HoldoffEventQueue];
    if (pulses * HoldoffThreshold < produced[15:0] || pulses > produced[15:0]) begin
      tb_error($sformatf(
               {
                 "node%0d event queue %0d: %0d interrupts for %0d events, threshold ",
                 "%0d with holdoff"
               },
               node_of(
                   engine
               ),
               HoldoffEventQueue,
               pulses,
               produced[15:0],
               HoldoffThreshold
               ));
    end
    tb_info($sformatf(
            "node%0d: %0d events to the unread ring, %0d dropped; moderation checked",
            node_of(
                engine
            ),
            overflow_events[engine],
            dropped
            ));
  endtask

  // Count the completions seen, by command and status
  function automatic void report_mix();
    int unsigned counts[string];
    foreach (model.history[k]) begin
      tb_op op = model.history[k];
      string name = op.cmd.flags.triggered ? {"triggered ", op.cmd.opcode.name()} :
          op.cmd.opcode.name();
      if (op.cmd.opcode == OP_ATOMIC) begin
        name = {
          name,
          " ",
          op.cmd.atomic_op.op.name(),
          op.cmd.atomic_op.wide ? "/64" : "/32",
          op.cmd.atomic_op.fetch ? " fetch" : ""
        };
      end
      if (op.completed) name = {name, " ", op.status.name()};
      else if (op.optional || !model.ops.exists(
              model.key_of(op.engine, op.queue, op.ring_index)
          ) || model.ops[model.key_of(
              op.engine, op.queue, op.ring_index
          )] != op)
        name = {name, " not seen (engine lost or ring unread)"};
      else if (op.silent) name = {name, " silent, checked at the end"};
      else name = {name, " open"};
      counts[name] = counts.exists(name) ? counts[name] + 1 : 1;
    end
    foreach (counts[name]) tb_info($sformatf("mix: %0d %s", counts[name], name));
  endfunction

  // Wait for every completion, and list what is still open when completions stop
  task automatic wait_mixed_done();
    int unsigned last_completions = model.completions;
    longint unsigned last_change = cycle;
    tb_info($sformatf("waiting for %0d operations: mixed traffic", model.open_required()));
    while (model.open_required() != 0) begin
      wait_cycles(50);
      if (model.completions != last_completions) begin
        last_completions = model.completions;
        last_change = cycle;
      end else if (cycle - last_change > knobs.watchdog_cycles / 2) begin
        tb_error($sformatf(
                 "no completion for %0d cycles, %0d operations open",
                 cycle - last_change,
                 model.open_required()
                 ));
        foreach (model.ops[key]) begin
          if (!model.ops[key].optional && !model.ops[key].silent) begin
            $display("  open: %s%s", model.ops[key].describe(),
                     model.ops[key].cmd.flags.triggered ? " (triggered)" : "");
          end
        end
        last_change = cycle;
      end
    end
    tb_info("done: mixed traffic");
  endtask

  task automatic mixed_random();
    longint unsigned started = cycle;
    int unsigned total;
    check_active = 1'b1;
    if (!$value$plusargs("mixed_ops=%d", ops_per_engine)) ops_per_engine = 120;
    check_fp_vectors("dv/tests/cases/atomic_fp/fp64.txt", 1'b1);
    check_fp_vectors("dv/tests/cases/atomic_fp/fp32.txt", 1'b0);
    check_fp_vectors("dv/tests/cases/atomic_fp/fp64_chain.txt", 1'b1);
    check_fp_vectors("dv/tests/cases/atomic_fp/fp32_chain.txt", 1'b0);
    draw_knobs();

    // Let the final counter check retry for longer than its own limit before the watchdog ends it
    knobs.watchdog_cycles = 100000;
    for (int engine = 0; engine < NumEngines; engine++) begin
      mixed_setup(engine);
      fill_words(engine);
    end
    for (int engine = 0; engine < NumEngines; engine++) invalidate_atomic_cache(engine);

    // Every engine posts at once, while one node fails, one queue drains and one engine resets
    drivers_running = 0;
    for (int engine = 0; engine < NumEngines; engine++) start_driver(engine);
    total = ops_per_engine * (NumEngines - 1);
    while (model.next_serial < total / 4 && drivers_running != 0) wait_cycles(20);
    fail_destination();
    while (model.next_serial < total / 2 && drivers_running != 0) wait_cycles(20);
    if (!$test$plusargs("mixed_skip_disable")) disable_queue();
    while (model.next_serial < 3 * total / 4 && drivers_running != 0) wait_cycles(20);
    reset_one_engine();
    while (drivers_running != 0) wait_cycles(20);

    // Release every stored post, then wait for all completions and the last holdoff
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine != int'(FailedEngine)) release_all(engine);
    end
    wait_mixed_done();
    wait_cycles((HoldoffUnits + 1) * 256 + 400);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine != int'(FailedEngine)) sw[engine].poll_once();
    end
    check_releases();
    check_cancelled();
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine != int'(FailedEngine)) check_event_queues(engine);
    end

    // Words on the failed node may hold updates of atomics that failed there
    foreach (model.atomic_words[key]) begin
      if (model.atomic_words[key].target == FailedEngine) model.atomic_words.delete(key);
    end
    report_mix();
    tb_info($sformatf("mixed: %0d commands posted in %0d cycles", model.next_serial, cycle - started
            ));
  endtask
endclass
