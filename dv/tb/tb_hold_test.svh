// Remote traffic under held write responses

class tb_hold_test extends tb_post_cases_test;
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
endclass
