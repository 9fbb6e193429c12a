// Waits that hold only their own queue

class tb_wait_test extends tb_full_test;
  // Status of a post that finds every trigger slot in use
  localparam trm_status_e StNoTriggerSlot = trm_status_e'(8'd15);
  localparam int unsigned BigEventRingLog2 = 10;

  // Target bytes of each post as they were before it, by serial
  byte unsigned before_post[int unsigned][];

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "trigger_slots_exhaust": trigger_slots_exhaust();
      "post_answer_quiet": post_answer(1'b1);
      "post_answer_fence": post_answer(1'b0);
      "disable_sweep_posts": disable_sweep_posts();
      "invalidate_under_fetch_add": invalidate_under_fetch_add();
      "error_and_fenced_queues_rate": error_and_fenced_queues_rate();
      "quiet_release_stream_bound": release_stream_bound(1'b1);
      "fence_overflow_release_stream_bound": release_stream_bound(1'b0);
      "fence_overflow_other_releases": fence_overflow_other_releases();
      "release_run_counter_path_full": release_run_counter_path_full();
      "switched_fence_release_order": switched_fence_release_order();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // -------------------------------------------------------------------------------------------
  // Helpers

  // Event rings large enough that a burst of completions never wraps them
  task automatic widen_event_rings(int unsigned engine);
    for (int unsigned event_queue = 0; event_queue < TestEventQueues; event_queue++) begin
      sw[engine].setup_event_queue(event_queue, EventArea + event_queue * AreaStride,
                                   BigEventRingLog2, 1, 0, 1'b1);
    end
  endtask

  // Post a triggered put or inline put, keeping the target bytes it may leave untouched
  task automatic post_triggered(int unsigned engine, int unsigned queue, int unsigned target,
                                int unsigned length, int unsigned trigger_counter,
                                longint unsigned threshold, int counter, output tb_op op,
                                input bit may_fail = 1'b0, input int unsigned write_extra = 0);
    trm_cmd_t cmd;
    byte unsigned saved[];
    if (length <= 16) begin
      cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter, 1'b1);
      cmd.length = length;
      cmd.remote_addr = allocate(AreaTarget, target, length, 255);
      model.fill_random(target, cmd.remote_addr, length);
      cmd.rkey = sw[target].rkey(RegionMain);
      for (int unsigned k = 0; k < length; k++) cmd.payload[8*k+:8] = 8'($urandom);
    end else begin
      cmd = prepare_put(engine, queue, target, length, counter);
    end
    if (write_extra != 0) begin
      host_memory[target].add_slow(cmd.remote_addr, cmd.length, 0, 0, write_extra,
                                   write_extra + 100);
    end
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(trigger_counter);
    host_memory[target].read_bytes(cmd.remote_addr, cmd.length, saved);
    sw[engine].post(queue, cmd, op);
    before_post[op.serial] = saved;
    if (may_fail) op.allow(StNoTriggerSlot);
  endtask

  // A post that failed or was cancelled leaves its target bytes as they were
  function automatic void expect_untouched(tb_op op);
    if (!before_post.exists(op.serial) || op.target < 0) return;
    model.forget_effects(op);
    for (int unsigned k = 0; k < before_post[op.serial].size(); k++) begin
      model.expected[op.target].write_byte(op.cmd.remote_addr + k, before_post[op.serial][k]);
    end
    if (request_cycle(op) >= 0) begin
      tb_error($sformatf("%s: completed with %s but sent a request", op.describe(), op.status.name()
               ));
    end
  endfunction

  // Wait until a queue's consumer index reaches an index
  task automatic wait_consumer(int unsigned engine, int unsigned queue, bit [15:0] index,
                               int unsigned limit, output bit reached);
    bit [15:0] consumer;
    int unsigned waited = 0;
    do begin
      read_consumer(engine, queue, consumer);
      reached = !index_after(index, consumer);
      if (!reached) begin
        wait_cycles(50);
        waited += 50;
      end
    end while (!reached && waited < limit);
    if (!reached) begin
      tb_error($sformatf(
               "node%0d queue %0d: CONSUMER %0d after %0d cycles, expected %0d",
               node_of(
                   engine
               ),
               queue,
               consumer,
               waited,
               index
               ));
    end
  endtask

  function automatic int unsigned count_status(tb_op list[$], trm_status_e status);
    int unsigned count = 0;
    foreach (list[k]) begin
      if (list[k].completed && list[k].status == status) count++;
    end
    return count;
  endfunction

  function automatic int unsigned count_completed(tb_op list[$]);
    int unsigned count = 0;
    foreach (list[k]) if (list[k].completed) count++;
    return count;
  endfunction

  task automatic expect_counter(int unsigned engine, int unsigned index, longint unsigned success,
                                longint unsigned failure, string what);
    longint unsigned success_value;
    longint unsigned failure_value;
    sw[engine].read_counter(index, success_value, failure_value);
    tb_info($sformatf(
            "node%0d counter %0d (%s): success %0d failure %0d",
            node_of(
                engine
            ),
            index,
            what,
            success_value,
            failure_value
            ));
    if (success_value != success || failure_value != failure) begin
      tb_error($sformatf(
               "node%0d counter %0d (%s): success %0d failure %0d, expected %0d and %0d",
               node_of(
                   engine
               ),
               index,
               what,
               success_value,
               failure_value,
               success,
               failure
               ));
    end
  endtask

  // Cycle in which the write of an operation's completion event was issued, or -1
  function automatic longint event_issued(tb_op op);
    int unsigned event_queue = op.cmd.event_queue;
    tb_software software = sw[op.engine];
    bit [15:0] size = 16'(1 << software.event_log2[event_queue]);
    for (int unsigned slot = 0; slot < size; slot++) begin
      addr_t line = software.event_base[event_queue] + slot * LineBytes;
      trm_event_t entry = trm_event_t'(host_memory[op.engine].read_line(line));
      if (entry.event_type == EV_COMPLETION && entry.queue == op.queue &&
          entry.ring_index == op.ring_index) begin
        tb_memory memory = host_memory[op.engine];
        for (int k = memory.landings.size() - 1; k >= 0; k--) begin
          if (memory.landings[k].line == line >> LineShift) return memory.landings[k].issued;
        end
      end
    end
    return -1;
  endfunction

  // Event writes of an engine issued in a window of cycles
  function automatic int unsigned events_issued_between(int unsigned engine, longint unsigned first,
                                                        longint unsigned last);
    int unsigned count = 0;
    tb_memory memory = host_memory[engine];
    foreach (memory.landings[k]) begin
      addr_t addr = memory.landings[k].line << LineShift;
      if (addr >= EventArea && addr < EventArea + TestEventQueues * AreaStride &&
          memory.landings[k].issued > first && memory.landings[k].issued < last) begin
        count++;
      end
    end
    return count;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Trigger slot exhaustion

  // Sixteen queues post 65 triggered puts each on their own counter, then the add that fires
  // them. First the posts are rung alone, so exactly those past the last slot fail, then the
  // same again with every add rung together with its queue's posts.
  task automatic trigger_slots_exhaust();
    localparam int unsigned Initiator = 0;
    localparam int unsigned FirstQueue = 16;
    localparam int unsigned Queues = 16;
    localparam int unsigned PerQueue = 65;
    localparam int unsigned FirstTrigger = 100;
    localparam int unsigned Completion = 5;
    localparam int unsigned Posts = Queues * PerQueue;
    tb_op posts[Queues][$];
    tb_op all[$];
    tb_op op;
    bit reached;
    int unsigned failed;
    int unsigned waited;
    longint unsigned failures_before;
    if (NumTriggered >= Posts || NumQueues < FirstQueue + Queues) begin
      tb_error($sformatf(
               "%0d trigger slots and %0d queues: the test needs the full configuration",
               NumTriggered,
               NumQueues
               ));
      return;
    end
    knobs.watchdog_cycles = 60000;
    widen_event_rings(Initiator);
    setup_queues(Initiator, FirstQueue, Queues);
    sw[Initiator].set_counter(Completion, 0, 0);
    for (int unsigned q = 0; q < Queues; q++) sw[Initiator].set_counter(FirstTrigger + q, 0, 0);

    // Phase 1: every post is taken before any add, so the posts past the last slot fail
    tb_info($sformatf(
            "phase 1: %0d posts for %0d trigger slots, adds rung afterwards", Posts, NumTriggered));
    for (int unsigned k = 0; k < PerQueue; k++) begin
      for (int unsigned q = 0; q < Queues; q++) begin
        post_triggered(Initiator, FirstQueue + q, 1 + (q + k) % 3, random_range(1, 16),
                       FirstTrigger + q, k + 1, Completion, op, 1'b1);
        posts[q].push_back(op);
        all.push_back(op);
      end
    end
    for (int unsigned q = 0; q < Queues; q++) sw[Initiator].ring(FirstQueue + q);
    for (int unsigned q = 0; q < Queues; q++) begin
      wait_consumer(Initiator, FirstQueue + q, PerQueue, 20000, reached);
    end

    // The failures arrive as completions, and nothing is released yet
    waited = 0;
    while (count_completed(
        all
    ) < Posts - NumTriggered && waited < 5000) begin
      wait_cycles(50);
      waited += 50;
    end
    wait_cycles(500);
    sw[Initiator].poll_once();
    failed = count_status(all, StNoTriggerSlot);
    tb_info(
        $sformatf(
        "%0d posts failed with NO_TRIGGER_SLOT, %0d completed in all", failed, count_completed(all)
        ));
    if (failed != Posts - NumTriggered || count_completed(all) != failed) begin
      tb_error($sformatf(
               "%0d posts failed and %0d completed before any add, expected %0d failures",
               failed,
               count_completed(
                   all
               ),
               Posts - NumTriggered
               ));
    end

    // Within a queue the failed posts are its last ones, and they leave nothing behind
    for (int unsigned q = 0; q < Queues; q++) begin
      bit failing = 1'b0;
      for (int unsigned k = 0; k < posts[q].size(); k++) begin
        if (posts[q][k].completed) begin
          failing = 1'b1;
          expect_untouched(posts[q][k]);
        end else if (failing) begin
          tb_error($sformatf(
                   "%s: stored although an earlier post of its queue found no slot",
                   posts[q][k].describe()
                   ));
        end
      end
    end
    foreach (all[k]) if (!all[k].completed) all[k].allowed = '{ST_OK};
    expect_counter(Initiator, Completion, 0, failed, "completions of the posts");

    // One add per queue releases its stored posts
    for (int unsigned q = 0; q < Queues; q++) begin
      counter_add(Initiator, FirstQueue + q, FirstTrigger + q, PerQueue, op);
      sw[Initiator].ring(FirstQueue + q);
    end
    wait_ops_within(all, "stored posts released by their adds", 40000);
    for (int unsigned q = 0; q < Queues; q++) begin
      expect_counter(Initiator, FirstTrigger + q, PerQueue, 0, "trigger counter");
    end
    expect_counter(Initiator, Completion, Posts - failed, failed, "completions of the posts");
    failures_before = failed;

    // Phase 2: each queue's posts and its add rung at once
    tb_info("phase 2: posts and adds rung together");
    all.delete();
    for (int unsigned q = 0; q < Queues; q++) posts[q].delete();
    for (int unsigned q = 0; q < Queues; q++) begin
      for (int unsigned k = 0; k < PerQueue; k++) begin
        post_triggered(Initiator, FirstQueue + q, 1 + (q + k) % 3, random_range(1, 16),
                       FirstTrigger + q, PerQueue + k + 1, Completion, op, 1'b1);
        posts[q].push_back(op);
        all.push_back(op);
      end
      counter_add(Initiator, FirstQueue + q, FirstTrigger + q, PerQueue, op);
    end
    for (int unsigned q = 0; q < Queues; q++) sw[Initiator].ring(FirstQueue + q);
    wait_ops_within(all, "posts with their adds", 40000);
    failed = count_status(all, StNoTriggerSlot);
    tb_info($sformatf("%0d of %0d posts failed with NO_TRIGGER_SLOT", failed, Posts));
    if (failed > Posts - NumTriggered) begin
      tb_error($sformatf(
               "%0d posts failed, but at most %0d can find every slot in use",
               failed,
               Posts - NumTriggered
               ));
    end
    foreach (all[k]) if (all[k].completed && all[k].status != ST_OK) expect_untouched(all[k]);
    for (int unsigned q = 0; q < Queues; q++) begin
      expect_counter(Initiator, FirstTrigger + q, 2 * PerQueue, 0, "trigger counter");
    end
    expect_counter(Initiator, Completion, 2 * Posts - failures_before - failed,
                   failures_before + failed, "completions of the posts");
    wait_done("trigger slot exhaustion");
  endtask

  // -------------------------------------------------------------------------------------------
  // Posts answered at once

  // A post whose threshold has passed is answered while other queues' releases back up the
  // release path. A quiet behind it waits for its put, and a put behind a fence lands after it.
  task automatic post_answer(bit with_quiet);
    localparam int unsigned Initiator = 0;
    localparam int unsigned BacklogQueue = 1;
    localparam int unsigned AddQueue = 2;
    localparam int unsigned Queue = 3;
    localparam int unsigned Dest = 2;
    localparam int unsigned BacklogCounter = 12;
    localparam int unsigned PassedCounter = 13;
    localparam int unsigned Completion = 6;
    localparam int unsigned SlowWrite = 1500;
    int unsigned backlog_posts = NumTriggered - 8;
    tb_op backlog[$];
    tb_op list[$];
    tb_op passed;
    tb_op waiter;
    tb_op later;
    tb_op op;
    bit reached;
    int unsigned waited = 0;
    int unsigned unsent;
    longint acknowledged;
    knobs.watchdog_cycles = 40000;
    sw[Initiator].set_counter(BacklogCounter, 0, 0);
    sw[Initiator].set_counter(PassedCounter, 50, 0);

    // Stored posts of another queue, each a put whose writes answer late
    for (int unsigned k = 0; k < backlog_posts; k++) begin
      post_triggered(Initiator, BacklogQueue, 1 + k % 3, random_range(256, 2048), BacklogCounter, 1,
                     Completion, op, 1'b0, 600);
      backlog.push_back(op);
    end
    sw[Initiator].ring(BacklogQueue);
    wait_consumer(Initiator, BacklogQueue, backlog_posts, 20000, reached);

    // The post released at once, then the quiet, or the fence and a put to the same node
    post_triggered(Initiator, Queue, Dest, 2048, PassedCounter, 40, Completion, passed, 1'b0,
                   SlowWrite);
    if (with_quiet) begin
      quiet(Initiator, Queue, waiter);
    end else begin
      fence(Initiator, Queue, waiter);
      put(Initiator, Queue, Dest, 1024, later, Completion);
    end

    // Release the backlog, and ring the queue once the releases have started to leave
    counter_add(Initiator, AddQueue, BacklogCounter, 1, op);
    sw[Initiator].ring(AddQueue);
    while (waited < 5000) begin
      int unsigned sent = 0;
      foreach (backlog[k]) if (request_cycle(backlog[k]) >= 0) sent++;
      if (sent >= 4) break;
      wait_cycles(5);
      waited += 5;
    end
    unsent = 0;
    foreach (backlog[k]) if (request_cycle(backlog[k]) < 0) unsent++;
    tb_info($sformatf("%0d backlog releases not yet sent, ringing queue %0d", unsent, Queue));
    if (unsent < backlog_posts / 2) begin
      tb_error("the backlog had mostly left before the queue was rung, so nothing was backed up");
    end
    sw[Initiator].ring(Queue);
    list = '{passed, waiter};
    if (!with_quiet) list.push_back(later);
    wait_ops_within(list, "the post released at once and the commands behind it", 40000);
    acknowledged = monitor.last_response(node_of(Initiator), passed.cmd.dest,
                                         passed.cmd.remote_addr, passed.cmd.length);

    if (with_quiet) begin
      longint quiet_event = event_issued(waiter);
      tb_info($sformatf(
              "post acknowledged in cycle %0d, quiet's event issued in cycle %0d",
              acknowledged,
              quiet_event
              ));
      if (acknowledged < 0 || quiet_event < 0) begin
        tb_error("the post's acknowledgement or the quiet's event was not seen");
      end else if (quiet_event <= acknowledged) begin
        tb_error($sformatf(
                 "%s: completed before the put of the post ahead of it was acknowledged",
                 waiter.describe()
                 ));
      end
      if (waiter.completed && passed.completed && event_issued(
              waiter
          ) <= event_issued(
              passed
          )) begin
        tb_error("the quiet was reported before the post's put that it waited for");
      end
    end else begin
      tb_info($sformatf(
              "post acknowledged in cycle %0d, put after the fence sent in cycle %0d",
              acknowledged,
              request_cycle(
                  later
              )
              ));
      if (acknowledged < 0 || request_cycle(later) <= acknowledged) begin
        tb_error($sformatf(
                 "%s: sent before the post ahead of the fence was acknowledged", later.describe()));
      end
      expect_landed_after(passed, later, "fence after a post released at once");
    end
    wait_done("post answered at once behind a release backlog");
  endtask

  // -------------------------------------------------------------------------------------------
  // Disable with stored posts

  // A queue is disabled with posts stored in the middle of three counters' lists. Each is
  // cancelled once, its slot takes a new post, and later thresholds release nothing of it.
  task automatic disable_sweep_posts();
    localparam int unsigned Initiator = 0;
    localparam int unsigned AddQueue = 0;
    localparam int unsigned Keep = 1;
    localparam int unsigned Victim = 2;
    localparam int unsigned Burst = 3;
    localparam int unsigned Counters = 3;
    localparam int unsigned FirstCounter = 12;
    localparam int unsigned BurstCounter = 15;
    localparam int unsigned Completion = 7;
    localparam int unsigned PerList = 7;
    tb_software software = sw[Initiator];
    tb_op kept[$];
    tb_op victims[$];
    tb_op burst[$];
    tb_op op;
    tb_op list[$];
    trm_event_t entry;
    bit [31:0] status;
    bit [31:0] consumer;
    bit reached;
    bit seen;
    int unsigned waited = 0;
    int unsigned free_slots;
    for (int unsigned c = 0; c < Counters; c++) software.set_counter(FirstCounter + c, 100, 0);
    software.set_counter(BurstCounter, 0, 0);
    software.set_counter(Completion, 0, 0);

    // Thresholds 101 to 107 on each counter, the even ones from the victim, so that every victim
    // post has neighbours on both sides in its list
    for (int unsigned c = 0; c < Counters; c++) begin
      for (int unsigned k = 0; k < PerList; k++) begin
        int unsigned queue = (k % 2 == 1) ? Victim : Keep;
        post_triggered(Initiator, queue, 1 + (c + k) % 3, random_range(1, 600), FirstCounter + c,
                       101 + k, Completion, op);
        if (queue == Victim) victims.push_back(op);
        else kept.push_back(op);
      end
    end
    software.ring(Keep);
    software.ring(Victim);
    wait_consumer(Initiator, Keep, kept.size(), 10000, reached);
    wait_consumer(Initiator, Victim, victims.size(), 10000, reached);
    wait_cycles(500);
    if (count_completed(kept) + count_completed(victims) != 0) begin
      tb_error("a post completed before any threshold was reached");
    end

    // Disable the victim: each stored post is cancelled before the queue reads disabled
    tb_info($sformatf("disabling queue %0d with %0d posts stored", Victim, victims.size()));
    foreach (victims[k]) victims[k].allowed = '{ST_CANCELLED};
    software.write_reg(software.queue_reg(Victim, QRegControl), 32'd0);
    do begin
      wait_cycles(50);
      waited += 50;
      software.read_reg(software.queue_reg(Victim, QRegStatus), status);
    end while ((status[1:0] != QST_DISABLED || status[8]) && waited < 20000);
    if (status[1:0] != QST_DISABLED || status[8]) begin
      tb_error($sformatf(
               "node%0d queue %0d: STATUS 0x%0h %0d cycles after the disable",
               node_of(
                   Initiator
               ),
               Victim,
               status,
               waited
               ));
    end
    wait_queue_event(Initiator, Victim, EV_QUEUE_DISABLED, 5000, seen, entry);
    if (!seen) tb_error("no queue disabled event");
    software.poll_once();
    software.read_reg(software.queue_reg(Victim, QRegConsumer), consumer);
    if (seen && entry.ring_index != consumer[15:0]) begin
      tb_error($sformatf(
               "the queue disabled event carries index %0d, CONSUMER reads %0d",
               entry.ring_index,
               consumer[15:0]
               ));
    end
    foreach (victims[k]) begin
      if (!victims[k].completed) begin
        tb_error($sformatf("%s: not completed when its queue read disabled", victims[k].describe()
                 ));
      end else begin
        expect_untouched(victims[k]);
      end
    end
    expect_counter(Initiator, Completion, 0, count_completed(victims),
                   "completions of the stored posts");

    // Every slot but those of the kept posts takes a post again
    free_slots = NumTriggered - kept.size();
    tb_info($sformatf("posting %0d, which needs every slot the victim held", free_slots));
    for (int unsigned k = 0; k < free_slots; k++) begin
      post_triggered(Initiator, Burst, 1 + k % 3, random_range(1, 16), BurstCounter, 1, Completion,
                     op);
      burst.push_back(op);
      if (k % 16 == 15) software.ring(Burst);
    end
    software.ring(Burst);
    wait_consumer(Initiator, Burst, free_slots, 20000, reached);
    wait_cycles(500);
    software.poll_once();
    if (count_completed(burst) != 0) begin
      tb_error($sformatf(
               "%0d of the %0d new posts completed before their threshold",
               count_completed(
                   burst
               ),
               burst.size()
               ));
    end

    // Thresholds past every stored post release the kept ones alone
    for (int unsigned c = 0; c < Counters; c++) begin
      counter_add(Initiator, AddQueue, FirstCounter + c, 10, op);
    end
    software.ring(AddQueue);
    wait_ops_within(kept, "posts of the kept queue", 20000);
    wait_cycles(2000);
    foreach (victims[k]) begin
      if (request_cycle(victims[k]) >= 0) begin
        tb_error($sformatf("%s: sent after its queue was disabled", victims[k].describe()));
      end
    end
    counter_add(Initiator, AddQueue, BurstCounter, 1, op);
    software.ring(AddQueue);
    wait_ops_within(burst, "the new posts", 20000);
    expect_counter(Initiator, Completion, kept.size() + burst.size(), victims.size(),
                   "completions of every post");
    wait_done("disable with stored posts");
  endtask

  // -------------------------------------------------------------------------------------------
  // Invalidation under a fetch-add stream

  // Four initiators fetch-add one word whose write-throughs take about 400 cycles, and the
  // target's cache is invalidated in the middle of the stream
  task automatic invalidate_under_fetch_add();
    localparam int unsigned Target = 1;
    localparam int unsigned PerEngine = 250;
    localparam int unsigned Counter = 9;
    localparam int unsigned WriteExtra = 340;
    localparam int unsigned Margin = 32;
    localparam int unsigned StartAfter = 100;
    tb_software software = sw[Target];
    addr_t word;
    addr_t line;
    tb_op stream[$];
    bit [31:0] value;
    longint unsigned written;
    longint unsigned last_pending_read = 0;
    longint unsigned cleared = 0;
    longint unsigned longest_write = 0;
    longint unsigned longest_fill = 0;
    longint unsigned bound;
    int unsigned outstanding = 0;
    int unsigned landed = 0;
    int refill = -1;
    int unsigned waited = 0;

    // The host takes every write-through beat at once, and the fabric every response
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.fabric_ready_percent = 100;
    word = atomic_word(Target, {$urandom, $urandom});
    line = word & ~addr_t'(LineBytes - 1);
    host_memory[Target].add_slow(line, LineBytes, 0, 0, WriteExtra, WriteExtra);
    invalidate_atomic_cache(Target);

    // Fetch-adds from every node, rung a few at a time so that the stream stays steady
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          tb_op op;
          for (int unsigned k = 0; k < PerEngine; k++) begin
            atomic(index, k % 3, Target, word, AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom}, 0, op,
                   Counter);
            stream.push_back(op);
            if (k % 6 == 5) begin
              for (int unsigned queue = 0; queue < 3; queue++) sw[index].ring(queue);
            end
          end
          for (int unsigned queue = 0; queue < 3; queue++) sw[index].ring(queue);
          running--;
        end
      join_none
    end

    // Invalidate once the write-throughs are under way
    while (waited < 20000) begin
      landed = 0;
      foreach (host_memory[Target].landings[k]) begin
        if (host_memory[Target].landings[k].line == line >> LineShift) landed++;
      end
      if (landed >= StartAfter) break;
      wait_cycles(10);
      waited += 10;
    end
    outstanding = host_open_writes[Target];
    software.write_reg(software.window_addr(WIN_ATOMIC, AtoRegInvalidate), 32'd1);
    written = cycle;
    tb_info($sformatf(
            "INVALIDATE written by cycle %0d, %0d write-throughs landed and %0d host writes open",
            written,
            landed,
            outstanding
            ));
    if (landed < StartAfter) tb_error("the fetch-add stream did not start");

    // Poll until bit 0 reads 0, noting the start of the last read that still found it set
    waited = 0;
    do begin
      longint unsigned started = cycle;
      software.read_reg(software.window_addr(WIN_ATOMIC, AtoRegInvalidate), value);
      if (value[0]) last_pending_read = started;
      else cleared = cycle;
      waited = cycle - written;
    end while (value[0] && waited < 20000);
    if (value[0]) tb_error("the invalidation did not end within 20000 cycles");
    tb_info($sformatf(
            "INVALIDATE read 0 by cycle %0d, %0d cycles after the write", cleared, cleared - written
            ));
    wait_all();
    wait_ops_within(stream, "the fetch-add stream", 40000);

    // Longest write-through and fill of the line, as the bound takes them
    foreach (host_memory[Target].landings[k]) begin
      tb_landing_t landing = host_memory[Target].landings[k];
      if (landing.line == line >> LineShift && landing.answered > landing.issued &&
          landing.answered - landing.issued > longest_write) begin
        longest_write = landing.answered - landing.issued;
      end
    end
    foreach (host_memory[Target].reads[k]) begin
      tb_read_record_t read = host_memory[Target].reads[k];
      if (line >= read.addr && line < read.addr + read.beats * LineBytes &&
          read.returned > read.accepted &&
          read.returned - read.accepted > longest_fill) begin
        longest_fill = read.returned - read.accepted;
      end
      if (refill < 0 && line >= read.addr && line < read.addr + read.beats * LineBytes &&
          read.accepted > written) begin
        refill = k;
      end
    end
    bound = ((longest_write > longest_fill) ? longest_write : longest_fill) + Margin;
    tb_info($sformatf(
            "longest write-through %0d and fill %0d cycles, so the bound is %0d cycles; last read of 1 started %0d cycles after the write",
            longest_write,
            longest_fill,
            bound,
            (last_pending_read > written) ? last_pending_read - written : 0
            ));
    if (last_pending_read >= written + bound) begin
      tb_error($sformatf(
               "INVALIDATE still read 1 in a read started %0d cycles after the write, bound %0d",
               last_pending_read - written,
               bound
               ));
    end

    // The refill read the line only after every write-through issued before it was answered
    if (refill < 0) begin
      tb_error("no atomic read the line again after the invalidation");
    end else begin
      longint unsigned accepted = host_memory[Target].reads[refill].accepted;
      tb_info($sformatf("first fill after the invalidation accepted in cycle %0d", accepted));
      foreach (host_memory[Target].landings[k]) begin
        tb_landing_t landing = host_memory[Target].landings[k];
        if (landing.line == line >> LineShift && landing.issued < accepted &&
            (landing.answered == 0 || landing.answered > accepted)) begin
          tb_error($sformatf(
                   "the refill in cycle %0d read under a write-through issued in cycle %0d",
                   accepted,
                   landing.issued
                   ));
          break;
        end
      end
    end
    wait_done("fetch-adds around an invalidation");
  endtask

  // -------------------------------------------------------------------------------------------
  // Rates beside waiting queues

  // Fixed latencies on every path, so that two measurements of one stream differ only by what
  // the engine does differently
  function automatic void steady_timing();
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.ar_ready_percent = 100;
    knobs.b_valid_percent = 100;
    knobs.r_valid_percent = 100;
    knobs.read_latency_min = 40;
    knobs.read_latency_max = 40;
    knobs.write_latency_min = 40;
    knobs.write_latency_max = 40;
    knobs.fabric_ready_percent = 100;
    knobs.fabric_valid_percent = 100;
    knobs.fabric_delay_min = 40;
    knobs.fabric_delay_max = 40;
  endfunction

  // Eight-byte inline puts from a set of queues, each ring filled before its doorbell, and their
  // rate from the first request to the last acknowledgement. They ask for no event, so that the
  // event writes do not set the rate.
  task automatic stream_inline(int unsigned engine, int unsigned first_queue, int unsigned queues,
                               int unsigned per_queue, int counter, output real rate);
    tb_op stream[$];
    tb_op op;
    longint first = -1;
    longint last = -1;
    int unsigned waited = 0;
    int unsigned open_count;
    for (int unsigned k = 0; k < per_queue; k++) begin
      for (int unsigned queue = first_queue; queue < first_queue + queues; queue++) begin
        int unsigned target = 1 + (queue + k) % 2;
        trm_cmd_t cmd = command(
            OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter, 1'b0
        );
        cmd.length = 8;
        cmd.remote_addr = allocate(AreaTarget, target, 8, 255);
        model.fill_random(target, cmd.remote_addr, 8);
        cmd.rkey = sw[target].rkey(RegionMain);
        cmd.payload[63:0] = {$urandom, $urandom};
        sw[engine].post(queue, cmd, op);
        stream.push_back(op);
      end
    end
    for (int unsigned queue = first_queue; queue < first_queue + queues; queue++) begin
      sw[engine].ring(queue);
    end

    // The puts write no event, so wait for their acknowledgements
    do begin
      wait_cycles(50);
      waited += 50;
      open_count = 0;
      foreach (stream[k]) begin
        if (monitor.last_response(
                node_of(engine), stream[k].cmd.dest, stream[k].cmd.remote_addr, 8
            ) < 0) begin
          open_count++;
        end
      end
    end while (open_count != 0 && waited < 20000);
    if (open_count != 0) begin
      tb_error($sformatf(
               "%0d of %0d streaming inline puts were not acknowledged", open_count, stream.size()
               ));
    end
    foreach (stream[k]) begin
      longint sent = request_cycle(stream[k]);
      longint acknowledged = monitor.last_response(
          node_of(engine), stream[k].cmd.dest, stream[k].cmd.remote_addr, stream[k].cmd.length
      );
      if (sent >= 0 && (first < 0 || sent < first)) first = sent;
      if (acknowledged > last) last = acknowledged;
    end
    rate = (first >= 0 && last > first) ? real'(stream.size()) / real'(last - first) : 0.0;
    tb_info($sformatf(
            "%0d inline puts from %0d queues between cycles %0d and %0d: %.4f per cycle",
            stream.size(),
            queues,
            first,
            last,
            rate
            ));
  endtask

  // Sixty-four queues in the error state after fetch errors and 64 fenced behind a slow node,
  // while 16 queues stream inline puts at no less than 90% of their rate alone. Host reads take
  // 400 cycles, so a streaming queue needs most of its 16 command slots for its rate.
  task automatic error_and_fenced_queues_rate();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned StreamQueues = 16;
    localparam int unsigned ErrorQueues = 64;
    localparam int unsigned FencedQueues = 64;
    localparam int unsigned FirstStream = TestQueues;
    localparam int unsigned FirstError = FirstStream + StreamQueues;
    localparam int unsigned FirstFenced = FirstError + ErrorQueues;
    localparam int unsigned PerQueue = 48;
    localparam int unsigned Faulted = 3;
    localparam int unsigned Dropped = 13;
    localparam int unsigned Behind = 3;
    localparam int unsigned SlowWrite = 6500;
    localparam int unsigned WaitCounter = 1;
    localparam int unsigned StreamCounter = 2;
    localparam real Margin = 0.9;
    tb_op ahead[$];
    tb_op op;
    real alone;
    real beside;
    int unsigned waited = 0;
    int unsigned in_error = 0;
    bit [31:0] value;
    bit seen;
    trm_event_t entry;
    if (NumQueues < FirstFenced + FencedQueues) begin
      tb_error(
          $sformatf(
          "this build has %0d queues, the test needs %0d", NumQueues, FirstFenced + FencedQueues));
      return;
    end
    knobs.watchdog_cycles = 80000;
    steady_timing();
    knobs.read_latency_min = 400;
    knobs.read_latency_max = 400;
    widen_event_rings(Initiator);
    setup_queues(Initiator, FirstStream, StreamQueues + ErrorQueues + FencedQueues);

    tb_info("phase 1: streaming queues alone");
    stream_inline(Initiator, FirstStream, StreamQueues, PerQueue, StreamCounter, alone);

    // Queues in the error state: the read of their fourth command fails while the third waits
    // behind a fence
    tb_info($sformatf(
            "phase 2: %0d queues in the error state and %0d fenced", ErrorQueues, FencedQueues));
    for (int unsigned queue = FirstError; queue < FirstError + ErrorQueues; queue++) begin
      slow_put(Initiator, queue, Slow, random_range(64, 512), op, WaitCounter, SlowWrite,
               SlowWrite + 1000);
      ahead.push_back(op);
      fence(Initiator, queue, op);
      put(Initiator, queue, Slow, random_range(64, 512), op, WaitCounter);
      for (int unsigned k = 0; k < Dropped; k++) begin
        trm_cmd_t cmd = prepare_put(
            Initiator, queue, 1 + k % 2, random_range(64, 512), WaitCounter
        );
        post_unmodelled(Initiator, queue, cmd);
      end
      host_memory[Initiator].add_error(ring_slot(Initiator, queue, Faulted), LineBytes, AxiSlvErr,
                                       1'b1, 1'b0);
      sw[Initiator].ring(queue);
    end

    // Fenced queues with commands behind the fence
    for (int unsigned queue = FirstFenced; queue < FirstFenced + FencedQueues; queue++) begin
      slow_put(Initiator, queue, Slow, random_range(64, 512), op, WaitCounter, SlowWrite,
               SlowWrite + 1000);
      ahead.push_back(op);
      fence(Initiator, queue, op);
      for (int unsigned k = 0; k < Behind; k++) begin
        put(Initiator, queue, Slow, random_range(64, 512), op, WaitCounter);
      end
      sw[Initiator].ring(queue);
    end
    while (monitor.requests_sent(
        node_of(Initiator), node_of(Slow)
    ) < ErrorQueues + FencedQueues && waited < 10000) begin
      wait_cycles(50);
      waited += 50;
    end
    if (monitor.requests_sent(node_of(Initiator), node_of(Slow)) < ErrorQueues + FencedQueues) begin
      tb_error($sformatf(
               "only %0d of %0d waiting queues issued their first put",
               monitor.requests_sent(
                   node_of(Initiator), node_of(Slow)
               ),
               ErrorQueues + FencedQueues
               ));
    end
    wait_cycles(500);
    for (int unsigned queue = FirstError; queue < FirstError + ErrorQueues; queue++) begin
      sw[Initiator].read_reg(sw[Initiator].queue_reg(queue, QRegStatus), value);
      if (value[1:0] == QST_ERROR) in_error++;
    end
    tb_info($sformatf("%0d of %0d queues read the error state", in_error, ErrorQueues));
    if (in_error != ErrorQueues) begin
      tb_error(
          $sformatf(
          "only %0d of %0d queues with a failed fetch are in the error state", in_error, ErrorQueues
          ));
    end

    stream_inline(Initiator, FirstStream, StreamQueues, PerQueue, StreamCounter, beside);
    foreach (ahead[k]) begin
      if (ahead[k].completed) begin
        tb_error("a put to the slow node completed during the second stream");
        break;
      end
    end
    tb_info($sformatf(
            "streaming rate %.4f per cycle beside the waiting queues, %.4f alone (%.1f%%)",
            beside,
            alone,
            (alone > 0.0) ? 100.0 * beside / alone : 0.0
            ));
    if (alone <= 0.0 || beside < Margin * alone) begin
      tb_error($sformatf(
               "the streaming rate fell to %.1f%% of its rate alone, below %.0f%%",
               (alone > 0.0) ? 100.0 * beside / alone : 0.0,
               100.0 * Margin
               ));
    end

    // Every waiting queue finishes once the slow node answers, and each failed one reports once.
    // Host reads are fast again from here, to shorten the drain.
    knobs.read_latency_min = 40;
    knobs.read_latency_max = 40;
    wait_done("waiting queues after the slow node answered");
    for (int unsigned queue = FirstError; queue < FirstError + ErrorQueues; queue++) begin
      wait_queue_event(Initiator, queue, EV_QUEUE_ERROR, 5000, seen, entry);
      if (!seen || entry.status != ST_FETCH || entry.ring_index != Faulted || count_queue_events(
              Initiator, queue, EV_QUEUE_ERROR
          ) != 1) begin
        tb_error($sformatf(
                 "node%0d queue %0d: %0d queue error events, the first %s at index %0d, expected one FETCH at %0d",
                 node_of(
                     Initiator
                 ),
                 queue,
                 count_queue_events(
                     Initiator, queue, EV_QUEUE_ERROR
                 ),
                 seen ? entry.status.name() : "none",
                 seen ? entry.ring_index : 0,
                 Faulted
                 ));
      end
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Whole-queue waits beside a stream of releases

  // Triggered get whose reads at the target answer late
  task automatic post_triggered_get(int unsigned engine, int unsigned queue, int unsigned target,
                                    int unsigned length, int unsigned trigger_counter,
                                    longint unsigned threshold, int counter, output tb_op op,
                                    input int unsigned read_extra);
    trm_cmd_t cmd = prepare_get(engine, queue, target, length, counter);
    host_memory[target].add_slow(cmd.remote_addr, cmd.length, read_extra, read_extra + 100, 0, 0);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(trigger_counter);
    sw[engine].post(queue, cmd, op);
  endtask

  // A quiet, or a fence on an overflowed destination table, while its queue's own posts are
  // released one at a time. The wait completes within 2 + n cycles of the last operation taken
  // before it, n being the completions reported in between. At the ports the two completions
  // are seen as event writes, and the event path adds EventPathCycles at most.
  task automatic release_stream_bound(bit with_quiet);
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 1;
    localparam int unsigned AddQueue = 2;
    localparam int unsigned Releases = 24;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned AheadExtra = 3000;
    localparam int unsigned ReleaseExtra = 1500;
    localparam int unsigned Gap = 150;
    localparam int unsigned EventPathCycles = 64;
    localparam int unsigned ReleaseLeaves = 500;
    localparam int unsigned Slow = 1;
    tb_op earlier[$];
    tb_op released[$];
    tb_op list[$];
    tb_op waiter;
    tb_op after;
    tb_op op;
    bit reached;
    bit adding = 1'b1;
    longint unsigned added[Releases];
    longint last_before = -1;
    longint last_ack = -1;
    longint waiter_event;
    int unsigned between;
    int unsigned open_releases = 0;
    if (!with_quiet && NumEngines <= DestEntries) begin
      tb_error($sformatf("%0d nodes do not overflow a table of %0d entries", NumEngines, DestEntries
               ));
      return;
    end
    knobs.watchdog_cycles  = 40000;
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent  = 100;
    sw[Initiator].set_counter(TriggerCounter, 0, 0);

    // Posts of the queue, each released by one add of the stream
    for (int unsigned k = 0; k < Releases; k++) begin
      if (with_quiet) begin
        post_triggered(Initiator, Queue, 2 + k % 2, random_range(64, 1024), TriggerCounter, k + 1,
                       Completion, op, 1'b0, ReleaseExtra);
      end else begin
        post_triggered_get(Initiator, Queue, 2 + k % 2, random_range(64, 1024), TriggerCounter,
                           k + 1, Completion, op, ReleaseExtra);
      end
      released.push_back(op);
    end

    // Work taken before the wait: one slow put, and for the fence a put to every other node
    slow_put(Initiator, Queue, Slow, random_range(64, 1024), op, Completion, AheadExtra,
             AheadExtra + 100);
    earlier.push_back(op);
    if (!with_quiet) begin
      for (int unsigned target = 0; target < NumEngines; target++) begin
        if (target == Slow) continue;
        put(Initiator, Queue, target, random_range(64, 1024), op, Completion);
        earlier.push_back(op);
      end
    end
    if (with_quiet) quiet(Initiator, Queue, waiter);
    else fence(Initiator, Queue, waiter);
    if (!with_quiet) put(Initiator, Queue, Slow, random_range(64, 1024), after, Completion);
    sw[Initiator].ring(Queue);
    wait_consumer(Initiator, Queue, waiter.ring_index + 1, 10000, reached);
    tb_info($sformatf(
            "%s taken, starting one add every %0d cycles", with_quiet ? "quiet" : "fence", Gap));

    // The stream of releases runs until every post is released
    fork
      begin
        for (int unsigned k = 0; k < Releases; k++) begin
          tb_op add_op;
          counter_add(Initiator, AddQueue, TriggerCounter, 1, add_op);
          sw[Initiator].ring(AddQueue);
          added[k] = cycle;
          wait_cycles(Gap);
        end
        adding = 1'b0;
      end
    join_none
    list = earlier;
    list.push_back(waiter);
    wait_ops_within(list, "the wait and the work taken before it", 40000);
    foreach (released[k]) begin
      if (!released[k].completed) open_releases++;
    end
    wait (!adding);

    // The wait's completion against the last completion before it
    foreach (earlier[k]) begin
      longint issued = event_issued(earlier[k]);
      longint acknowledged = monitor.last_response(
          node_of(Initiator), earlier[k].cmd.dest, earlier[k].cmd.remote_addr, earlier[k].cmd.length
      );
      if (issued < 0) tb_error($sformatf("%s: no completion event seen", earlier[k].describe()));
      if (issued > last_before) last_before = issued;
      if (acknowledged > last_ack) last_ack = acknowledged;
    end
    waiter_event = event_issued(waiter);
    between = (last_before >= 0 && waiter_event > last_before) ?
        events_issued_between(Initiator, last_before, waiter_event) : 0;
    tb_info($sformatf(
            "last completion before the wait issued in cycle %0d, the wait's in %0d, %0d completions between, %0d releases still open",
            last_before,
            waiter_event,
            between,
            open_releases
            ));
    if (waiter_event < 0 || last_before < 0) begin
      tb_error("the completion events of the wait or the work before it were not seen");
    end else if (waiter_event < last_before) begin
      tb_error($sformatf("%s: reported before the work taken before it", waiter.describe()));
    end else if (waiter_event - last_before > 2 + between + EventPathCycles) begin
      tb_error($sformatf(
               "%s: completed %0d cycles after the last work before it, bound %0d",
               waiter.describe(),
               waiter_event - last_before,
               2 + between + EventPathCycles
               ));
    end
    if (open_releases == 0) begin
      tb_error("every release had completed when the wait did, so the stream delayed nothing");
    end

    // Releases of the queue are not held by its wait: each one rung well before the wait ended
    // has left by then
    foreach (released[k]) begin
      if (waiter_event >= 0 && added[k] != 0 && added[k] + ReleaseLeaves < waiter_event &&
          (request_cycle(
              released[k]
          ) < 0 || request_cycle(
              released[k]
          ) > waiter_event)) begin
        tb_error($sformatf(
                 "%s: released in cycle %0d but still not sent when the wait ended in %0d",
                 released[k].describe(),
                 added[k],
                 waiter_event
                 ));
        break;
      end
    end
    if (!with_quiet) begin
      list = '{after};
      wait_ops_within(list, "the put after the fence", 20000);
      if (request_cycle(after) <= last_ack) begin
        tb_error($sformatf(
                 "%s: sent before the last acknowledgement ahead of the fence", after.describe()));
      end
    end
    wait_done("a wait beside a stream of releases");
  endtask

  // A fence waits on an overflowed table on one queue while another queue's releases flow.
  // Their rate must stay within 10% of their rate without the fence.
  task automatic fence_overflow_other_releases();
    localparam int unsigned Initiator = 0;
    localparam int unsigned FenceQueue = 1;
    localparam int unsigned ReleaseQueue = 2;
    localparam int unsigned AddQueue = 3;
    localparam int unsigned Slow = 3;
    localparam int unsigned Releases = 48;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned SlowWrite = 15000;
    localparam real Margin = 0.9;
    tb_op ahead;
    tb_op after;
    tb_op op;
    real rate[2];
    bit reached;
    bit [31:0] value;
    if (NumEngines <= DestEntries) begin
      tb_error($sformatf("%0d nodes do not overflow a table of %0d entries", NumEngines, DestEntries
               ));
      return;
    end
    knobs.watchdog_cycles = 40000;
    steady_timing();
    sw[Initiator].set_counter(TriggerCounter, 0, 0);
    for (int phase = 0; phase < 2; phase++) begin
      tb_op released[$];
      longint first = -1;
      longint last = -1;
      longint unsigned rung;

      // In the second phase a fence waits on an overflowed table, with a put parked behind it
      if (phase == 1) begin
        slow_put(Initiator, FenceQueue, Slow, random_range(64, 1024), ahead, Completion, SlowWrite,
                 SlowWrite + 100);
        for (int unsigned target = 0; target < NumEngines; target++) begin
          if (target == Slow) continue;
          put(Initiator, FenceQueue, target, random_range(64, 1024), op, Completion);
        end
        fence(Initiator, FenceQueue, op);
        put(Initiator, FenceQueue, 1, random_range(64, 1024), after, Completion);
        sw[Initiator].ring(FenceQueue);
        wait_consumer(Initiator, FenceQueue, op.ring_index + 1, 10000, reached);
        wait_cycles(500);
        read_parked(Initiator, value);
        tb_info($sformatf(
                "phase 2: fence on an overflowed table taken, %0d parking slots in use", value));
      end else begin
        tb_info("phase 1: releases with no fence waiting");
      end

      // Stored posts of the other queue, all released by one add
      for (int unsigned k = 0; k < Releases; k++) begin
        post_triggered(Initiator, ReleaseQueue, 1 + k % 2, 256, TriggerCounter,
                       model.success[Initiator][TriggerCounter] + 1, Completion, op);
        released.push_back(op);
      end
      sw[Initiator].ring(ReleaseQueue);
      wait_consumer(Initiator, ReleaseQueue, sw[Initiator].producer[ReleaseQueue], 10000, reached);
      counter_add(Initiator, AddQueue, TriggerCounter, 1, op);
      sw[Initiator].ring(AddQueue);
      rung = cycle;
      wait_ops_within(released, "released puts", 20000);
      foreach (released[k]) begin
        longint sent = request_cycle(released[k]);
        longint acknowledged = monitor.last_response(
            node_of(
                Initiator
            ),
            released[k].cmd.dest,
            released[k].cmd.remote_addr,
            released[k].cmd.length
        );
        if (sent >= 0 && (first < 0 || sent < first)) first = sent;
        if (acknowledged > last) last = acknowledged;
      end
      rate[phase] = (first >= 0 && last > longint'(rung)) ? real'(Releases) / real'(last - rung) :
          0.0;
      tb_info($sformatf(
              "add rung in cycle %0d, %0d releases sent from cycle %0d and acknowledged by %0d: %.4f per cycle",
              rung,
              Releases,
              first,
              last,
              rate[phase]
              ));
    end
    if (ahead.completed) tb_error("the put ahead of the fence completed during the releases");
    if (request_cycle(after) >= 0) tb_error("the put behind the fence left during the releases");
    tb_info($sformatf(
            "release rate %.4f beside the fence, %.4f without (%.1f%%)",
            rate[1],
            rate[0],
            (rate[0] > 0.0) ? 100.0 * rate[1] / rate[0] : 0.0
            ));
    if (rate[0] <= 0.0 || rate[1] < Margin * rate[0]) begin
      tb_error($sformatf(
               "the release rate fell to %.1f%% of its rate without the fence, below %.0f%%",
               (rate[0] > 0.0) ? 100.0 * rate[1] / rate[0] : 0.0,
               100.0 * Margin
               ));
    end
    wait_done("releases beside a fence on an overflowed table");
  endtask
  // -------------------------------------------------------------------------------------------
  // Release runs and fences found by the model of triggered posts

  // Requests an operation sent, for a put that fits one packet
  function automatic int unsigned requests_of(tb_op op);
    int unsigned count = 0;
    foreach (monitor.requests_sent_at[k]) begin
      if (monitor.requests_sent_at[k].initiator == node_of(op.engine) &&
          monitor.requests_sent_at[k].target == op.cmd.dest &&
          monitor.requests_sent_at[k].remote == op.cmd.remote_addr) begin
        count++;
      end
    end
    return count;
  endfunction

  // One queue's posts on a counter are released in one run, longer than the release buffers,
  // while two other queues keep the counter command path full with adds and more posts on the
  // same counter.
  task automatic release_run_counter_path_full();
    localparam int unsigned Initiator = 0;
    localparam int unsigned StoreQueue = 0;
    localparam int unsigned StreamQueue = 1;
    localparam int unsigned AddQueue = 2;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned OtherCounter = 13;
    localparam int unsigned Completion = 6;
    localparam int unsigned Stored = 40;
    localparam int unsigned StreamPosts = 15;
    localparam int unsigned OtherAdds = 60;
    tb_op stored[$];
    tb_op streamed[$];
    tb_op all[$];
    tb_op op;
    bit reached;
    longint unsigned rung;
    longint unsigned stream_done = 0;
    longint first_release = -1;
    longint last_release = -1;
    int unsigned early = 0;
    int unsigned last_threshold;
    if (NumTriggered < Stored + StreamPosts) begin
      tb_error($sformatf("%0d trigger slots cannot hold %0d posts", NumTriggered,
                         Stored + StreamPosts));
      return;
    end
    knobs.watchdog_cycles = 40000;
    sw[Initiator].set_counter(TriggerCounter, 0, 0);
    sw[Initiator].set_counter(OtherCounter, 0, 0);
    sw[Initiator].set_counter(Completion, 0, 0);

    // Store the run, every post with threshold 1
    tb_info($sformatf("storing %0d posts on counter %0d", Stored, TriggerCounter));
    for (int unsigned k = 0; k < Stored; k++) begin
      post_triggered(Initiator, StoreQueue, 1 + k % 3, random_range(1, 16), TriggerCounter, 1,
                     Completion, op);
      stored.push_back(op);
      all.push_back(op);
    end
    sw[Initiator].ring(StoreQueue);
    wait_consumer(Initiator, StoreQueue, Stored, 10000, reached);
    wait_cycles(300);
    sw[Initiator].poll_once();
    if (count_completed(stored) != 0) begin
      tb_error($sformatf("%0d posts completed before their threshold", count_completed(stored)));
    end

    // Fill both streams before ringing: the first add makes the run due, and the rest keep
    // arriving at the counter unit while the run is released
    last_threshold = 1 + 2 * StreamPosts;
    counter_add(Initiator, StreamQueue, TriggerCounter, 1, op);
    for (int unsigned k = 0; k < StreamPosts; k++) begin
      post_triggered(Initiator, StreamQueue, 1 + k % 3, random_range(1, 16), TriggerCounter,
                     (k == StreamPosts - 1) ? last_threshold : random_range(1, last_threshold),
                     Completion, op);
      streamed.push_back(op);
      all.push_back(op);
      counter_add(Initiator, StreamQueue, TriggerCounter, 1, op);
      counter_add(Initiator, StreamQueue, OtherCounter, 1, op);
      counter_add(Initiator, StreamQueue, TriggerCounter, 1, op);
    end
    for (int unsigned k = 0; k < OtherAdds; k++) begin
      counter_add(Initiator, AddQueue, (k % 2 == 0) ? OtherCounter : TriggerCounter, 1, op);
    end
    sw[Initiator].ring(AddQueue);
    sw[Initiator].ring(StreamQueue);
    rung = cycle;

    // Note when both streams have been taken
    fork
      begin
        bit [31:0] stream_consumer;
        bit [31:0] add_consumer;
        int unsigned waited = 0;
        do begin
          wait_cycles(10);
          waited += 10;
          sw[Initiator].read_reg(sw[Initiator].queue_reg(StreamQueue, QRegConsumer),
                                 stream_consumer);
          sw[Initiator].read_reg(sw[Initiator].queue_reg(AddQueue, QRegConsumer), add_consumer);
        end while ((stream_consumer[15:0] != sw[Initiator].producer[StreamQueue][15:0] ||
                    add_consumer[15:0] != sw[Initiator].producer[AddQueue][15:0]) &&
                   waited < 20000);
        stream_done = cycle;
      end
    join_none
    wait_ops_within(all, "the release run and the posts of the stream", 30000);
    wait fork;

    // Each post sent exactly one request
    foreach (all[k]) begin
      int unsigned requests = requests_of(all[k]);
      if (requests != 1) begin
        tb_error($sformatf("%s: sent %0d requests, expected exactly one", all[k].describe(),
                           requests));
      end
    end
    foreach (stored[k]) begin
      longint sent = request_cycle(stored[k]);
      if (sent < 0) continue;
      if (first_release < 0 || sent < first_release) first_release = sent;
      if (sent > last_release) last_release = sent;
      if (sent < longint'(stream_done)) early++;
    end
    tb_info($sformatf(
            "streams rung in cycle %0d and taken by %0d, run sent from %0d to %0d, %0d sent while the streams ran",
            rung, stream_done, first_release, last_release, early));
    if (early == 0) begin
      tb_error("no release of the run left while the streams were taken, so the path was not loaded"
               );
    end

    // Counters as the model has them
    expect_counter(Initiator, TriggerCounter, model.success[Initiator][TriggerCounter],
                   model.failure[Initiator][TriggerCounter], "trigger counter");
    expect_counter(Initiator, OtherCounter, model.success[Initiator][OtherCounter],
                   model.failure[Initiator][OtherCounter], "other counter");
    expect_counter(Initiator, Completion, model.success[Initiator][Completion],
                   model.failure[Initiator][Completion], "completions of the posts");
    if (model.success[Initiator][Completion] != Stored + StreamPosts) begin
      tb_error($sformatf("the model counts %0d completions, expected %0d",
                         model.success[Initiator][Completion], Stored + StreamPosts));
    end
    wait_done("a release run beside a full counter command path");
  endtask

  // A post stored behind a put that overflows the destination table is released after the
  // fence that follows it took effect, so it must land after that put.
  task automatic switched_fence_release_order();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 1;
    localparam int unsigned FirstNode = 1;
    localparam int unsigned OverflowNode = 0;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned FirstWrite = 2000;
    localparam int unsigned OverflowWrite = 6000;
    tb_op first_put;
    tb_op overflow_put;
    tb_op post;
    tb_op fence_op;
    tb_op list[$];
    tb_op op;
    bit reached;
    longint unsigned taken;
    longint unsigned overflow_first, overflow_last, post_first, post_last;
    if (NumEngines <= DestEntries) begin
      tb_error($sformatf("%0d nodes do not overflow a table of %0d entries", NumEngines, DestEntries
               ));
      return;
    end
    knobs.watchdog_cycles = 40000;
    sw[Initiator].set_counter(TriggerCounter, 0, 0);
    sw[Initiator].set_counter(Completion, 0, 0);

    // Put A, puts to the other nodes, then the slow put B that overflows the table
    slow_put(Initiator, Queue, FirstNode, random_range(64, 1024), first_put, TriggerCounter,
             FirstWrite, FirstWrite + 100);
    list.push_back(first_put);
    for (int unsigned target = 0; target < NumEngines; target++) begin
      if (target == FirstNode || target == OverflowNode) continue;
      put(Initiator, Queue, target, random_range(64, 1024), op, Completion);
      list.push_back(op);
    end
    slow_put(Initiator, Queue, OverflowNode, random_range(64, 1024), overflow_put, Completion,
             OverflowWrite, OverflowWrite + 100);
    list.push_back(overflow_put);

    // Post P waits for A's completion, and fence F follows it
    post_triggered(Initiator, Queue, OverflowNode, random_range(64, 1024), TriggerCounter, 1,
                   Completion, post);
    fence(Initiator, Queue, fence_op);
    list.push_back(post);
    list.push_back(fence_op);
    sw[Initiator].ring(Queue);
    wait_consumer(Initiator, Queue, fence_op.ring_index + 1, 10000, reached);
    taken = cycle;
    tb_info($sformatf("fence taken by cycle %0d", taken));

    // The post is released after the fence took effect, so the model orders it behind the fence
    post.epoch = model.fence_epoch[Initiator][Queue];
    post.released_behind_fence = 1'b1;
    wait_ops_within(list, "the puts, the post and the fence", 30000);

    // The case needs A to finish after the fence was taken and before B
    tb_info($sformatf(
            "A completed in cycle %0d, B in %0d, P sent in %0d",
            first_put.completed_cycle,
            overflow_put.completed_cycle,
            request_cycle(
                post
            )
            ));
    if (first_put.completed_cycle <= taken) begin
      tb_error("A completed before the fence was taken, so the post was not released behind it");
    end
    if (overflow_put.completed_cycle <= first_put.completed_cycle) begin
      tb_error("B completed before A, so the released post had nothing to wait for");
    end
    // The model's fence check skips a pair whose writes it did not see, so require them here
    if (model.write_span(overflow_put, overflow_first, overflow_last) &&
        model.write_span(post, post_first, post_last)) begin
      tb_info($sformatf("B landed from cycle %0d to %0d, P from %0d to %0d", overflow_first,
                        overflow_last, post_first, post_last));
    end else begin
      tb_error("the writes of B or P were not seen at node 0, so the fence order goes unchecked");
    end
    wait_done("a post released behind a fence on an overflowed table");
  endtask
endclass
