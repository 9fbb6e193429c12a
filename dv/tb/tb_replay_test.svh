// Fence replay scenarios

class tb_replay_test extends tb_corner_test;
  // Ring size of the extra queues, slow target writes, and queues that fill the parking slots
  localparam int unsigned ExtraRingLog2 = 7;
  localparam int unsigned SlowWriteMin = 6000;
  localparam int unsigned SlowWriteMax = 7000;
  localparam int unsigned Fillers = NumParking;
  int unsigned parked_full;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    super.run_corner(scenario, found);
    if (found) return;
    found = 1'b1;
    case (scenario)
      "replay_no_slot": replay_no_slot();
      "replay_many_blocks": replay_many_blocks();
      "replay_release_blocked": replay_release_blocked();
      "replay_quiet_disable": replay_quiet_disable();
      "replay_readahead_failure": replay_readahead_failure();
      "replay_fenced_rate": replay_fenced_rate();
      default: found = 1'b0;
    endcase
  endtask

  // Enable queues past the standard four
  task automatic setup_queues(int unsigned engine, int unsigned first, int unsigned count);
    for (int unsigned queue = first; queue < first + count; queue++) begin
      if (queue >= NumQueues) begin
        tb_error($sformatf("queue %0d does not exist in this build of %0d queues", queue, NumQueues
                 ));
        return;
      end
      sw[engine].setup_queue(queue, RingArea + queue * AreaStride, ExtraRingLog2, 0);
    end
  endtask

  // Put whose target writes answer late, so its destination stays fenced
  task automatic slow_put(int unsigned engine, int unsigned queue, int unsigned target,
                          int unsigned length, output tb_op op, input int counter,
                          input int unsigned extra_min = SlowWriteMin,
                          input int unsigned extra_max = SlowWriteMax);
    trm_cmd_t cmd = prepare_put(engine, queue, target, length, counter);
    host_memory[target].add_slow(cmd.remote_addr, cmd.length, 0, 0, extra_min, extra_max);
    sw[engine].post(queue, cmd, op);
  endtask

  // Triggered put posted to a counter with a threshold
  task automatic triggered_put(int unsigned engine, int unsigned queue, int unsigned target,
                               int unsigned length, int unsigned trigger_counter,
                               longint unsigned threshold, output tb_op op, input int counter);
    trm_cmd_t cmd = prepare_put(engine, queue, target, length, counter);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(trigger_counter);
    sw[engine].post(queue, cmd, op);
  endtask

  task automatic counter_add(int unsigned engine, int unsigned queue, int unsigned counter,
                             longint unsigned amount, output tb_op op);
    trm_cmd_t cmd = command(OP_CTR_ADD, 0, queue % TestEventQueues, counter, 1'b0);
    cmd.payload[63:0] = amount;
    sw[engine].post(queue, cmd, op);
  endtask

  // Command with an opcode that no version defines
  task automatic malformed_command(int unsigned engine, int unsigned queue, int counter,
                                   output tb_op op);
    sw[engine].post(queue, command(trm_opcode_e'(8'h3E), 0, queue % TestEventQueues, counter, 1'b0),
                    op);
  endtask

  task automatic read_parked(int unsigned engine, output int unsigned parked);
    bit [31:0] value;
    sw[engine].read_reg(sw[engine].window_addr(WIN_ORDERING, OrdRegParked), value);
    parked = value;
  endtask

  // Wait until the waiting queues have all issued their first put and the number of parking slots
  // in use has settled. Some slots may be kept for released operations, so the number that ring
  // commands can fill is taken from the register.
  task automatic wait_slots_settled(int unsigned engine, tb_op firsts[$], int unsigned limit);
    int unsigned parked = 0;
    int unsigned previous = 0;
    int unsigned steady = 0;
    int unsigned waited = 0;
    bit all_sent = 1'b0;
    while (waited < limit && !(all_sent && parked != 0 && steady >= 300)) begin
      wait_cycles(20);
      waited += 20;
      read_parked(engine, parked);
      steady   = (parked == previous) ? steady + 20 : 0;
      previous = parked;
      all_sent = 1'b1;
      foreach (firsts[k]) begin
        if (monitor.first_request(
                node_of(engine), firsts[k].cmd.dest, firsts[k].cmd.remote_addr, firsts[k].cmd.length
            ) < 0) begin
          all_sent = 1'b0;
        end
      end
    end
    parked_full = parked;
    tb_info($sformatf(
            "node%0d: %0d of %0d parking slots in use with %0d queues waiting",
            node_of(
                engine
            ),
            parked,
            NumParking,
            firsts.size()
            ));
    if (!all_sent || parked == 0) begin
      tb_error($sformatf(
               "node%0d: the waiting queues did not all issue and park within %0d cycles",
               node_of(
                   engine
               ),
               limit
               ));
    end
  endtask

  // Take every parking slot that ring commands can use, with one queue for each slot waiting
  // behind a slow destination
  task automatic fill_parking(int unsigned engine, int unsigned first_queue, int unsigned target,
                              int counter, ref tb_op ops[$],
                              input int unsigned extra_min = SlowWriteMin,
                              input int unsigned extra_max = SlowWriteMax);
    tb_op firsts[$];
    for (int unsigned k = 0; k < Fillers; k++) begin
      tb_op op;
      int unsigned queue = first_queue + k;
      slow_put(engine, queue, target, random_range(64, 2000), op, counter, extra_min, extra_max);
      ops.push_back(op);
      firsts.push_back(op);
      fence(engine, queue, op);
      ops.push_back(op);
      put(engine, queue, target, random_range(64, 2000), op, counter);
      ops.push_back(op);
      sw[engine].ring(queue);
    end
    wait_slots_settled(engine, firsts, 5000);
  endtask

  // Check that an operation landed entirely after another one at the same target
  function automatic void expect_landed_after(tb_op first_op, tb_op later_op, string what);
    longint unsigned first_start, first_end, later_start, later_end;
    if (first_op.status != ST_OK || later_op.status != ST_OK) return;
    if (!model.write_span(
            first_op, first_start, first_end
        ) || !model.write_span(
            later_op, later_start, later_end
        )) begin
      tb_error($sformatf(
               "%s: writes of %s or %s not seen", what, first_op.describe(), later_op.describe()));
    end else if (later_start <= first_end) begin
      tb_error($sformatf(
               "%s: %s landed from cycle %0d, before %s finished in cycle %0d",
               what,
               later_op.describe(),
               later_start,
               first_op.describe(),
               first_end
               ));
    end
  endfunction

  function automatic int unsigned open_count(tb_op list[$]);
    int unsigned count = 0;
    foreach (list[k]) begin
      if (!list[k].completed) count++;
    end
    return count;
  endfunction

  // Check that every operation of a list landed after one operation at the same target
  function automatic void expect_all_after(tb_op first_op, tb_op later[$], string what);
    foreach (later[k]) expect_landed_after(first_op, later[k], what);
  endfunction

  // Fail unless the parking slots are still as full as the fillers made them
  task automatic expect_slots_full(int unsigned engine, string when);
    int unsigned parked;
    read_parked(engine, parked);
    tb_info($sformatf("node%0d: %0d parking slots in use %s", node_of(engine), parked, when));
    if (parked < parked_full) begin
      tb_error($sformatf(
               "node%0d: only %0d parking slots in use %s, so no wait found them full",
               node_of(
                   engine
               ),
               parked,
               when
               ));
    end
  endtask

  // Fail if an operation has sent a request already
  function automatic void expect_not_sent(int unsigned engine, tb_op op, string when);
    if (monitor.first_request(
            node_of(engine), op.cmd.dest, op.cmd.remote_addr, op.cmd.length
        ) >= 0) begin
      tb_error($sformatf("%s: sent %s", op.describe(), when));
    end
  endfunction

  // Clear a queue's enable bit, wait for its drain and its disabled event, then enable it again
  task automatic disable_queue(int unsigned engine, int unsigned queue, int unsigned limit);
    tb_software software = sw[engine];
    bit [31:0] status;
    bit [31:0] consumer;
    int unsigned waited = 0;
    bit event_seen = 1'b0;
    model.disable_queue(engine, queue);
    software.write_reg(software.queue_reg(queue, QRegControl), 32'd0);
    tb_info($sformatf("node%0d: queue %0d disabled, waiting for its drain", node_of(engine), queue
            ));
    do begin
      wait_cycles(50);
      waited += 50;
      software.read_reg(software.queue_reg(queue, QRegStatus), status);
      for (int k = 0; k < model.other_events[engine].size(); k++) begin
        if (model.other_events[engine][k].event_type == EV_QUEUE_DISABLED &&
            model.other_events[engine][k].queue == queue) begin
          event_seen = 1'b1;
        end
      end
    end while (!(event_seen && status[1:0] == 2'd0 && !status[8]) && waited < limit);
    if (!event_seen || status[1:0] != 2'd0 || status[8]) begin
      tb_error($sformatf(
               "node%0d queue %0d: STATUS 0x%0h and %s disabled event after %0d cycles",
               node_of(
                   engine
               ),
               queue,
               status,
               event_seen ? "a" : "no",
               waited
               ));
    end
    for (int k = 0; k < model.other_events[engine].size(); k++) begin
      if (model.other_events[engine][k].event_type == EV_QUEUE_DISABLED &&
          model.other_events[engine][k].queue == queue) begin
        model.other_events[engine].delete(k);
        break;
      end
    end

    // Take the last completions, then close the queue in the model at its consumer index
    wait_cycles(300);
    software.poll_once();
    software.read_reg(software.queue_reg(queue, QRegConsumer), consumer);
    tb_info(
        $sformatf(
        "node%0d queue %0d: drained at consumer index %0d", node_of(engine), queue, consumer[15:0]
        ));
    model.queue_disabled(engine, queue, consumer[15:0]);
    software.setup_queue(queue, RingArea + queue * AreaStride, ExtraRingLog2, 0);
  endtask

  // One queue waits for a fence with every parking slot taken, round after round, with a quiet,
  // a counter add and puts behind each wait
  task automatic replay_many_blocks();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4 + Fillers;
    localparam int unsigned FillCounter = 1;
    localparam int unsigned QueueCounter = 2;
    localparam int unsigned AddedCounter = 3;
    localparam int unsigned Rounds = 16;
    tb_op fillers[$];
    tb_op ahead[Rounds];
    tb_op waiting[Rounds];
    tb_op later[$];
    tb_op op;
    // Let a build that stops every queue until the fillers' fences clear run to its checks
    knobs.watchdog_cycles = 60000;
    setup_queues(Initiator, 4, Fillers + 1);
    fill_parking(Initiator, 4, Slow, FillCounter, fillers, 40000, 41000);

    for (int unsigned round = 0; round < Rounds; round++) begin
      slow_put(Initiator, Queue, 1, random_range(64, 3000), ahead[round], QueueCounter, 300, 600);
      fence(Initiator, Queue, op);
      put(Initiator, Queue, 1, random_range(64, 2000), waiting[round], QueueCounter);
      quiet(Initiator, Queue, op);
      counter_add(Initiator, Queue, AddedCounter, round + 1, op);
      put(Initiator, Queue, 2, random_range(64, 2000), op, QueueCounter);
      inline_put(Initiator, Queue, 1, 8, op, QueueCounter);
      if (round % 2 == 1) sw[Initiator].ring(Queue);
      wait_cycles(random_range(0, 300));
    end
    sw[Initiator].ring(Queue);
    later = '{waiting[Rounds-1]};
    wait_ops_within(later, "the last waiting put", 40000);
    expect_slots_full(Initiator, "when the last round completed");
    wait_done("rounds of waits with every slot taken");
    for (int unsigned round = 0; round < Rounds; round++) begin
      expect_landed_after(ahead[round], waiting[round], $sformatf("round %0d", round));
    end
  endtask

  // Releases of triggered puts to the destination that a blocked queue waits for, while other
  // queues keep issuing
  task automatic replay_release_blocked();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Fenced = 1;
    localparam int unsigned Queue = 4 + Fillers;
    localparam int unsigned FillCounter = 1;
    localparam int unsigned QueueCounter = 2;
    localparam int unsigned StreamCounter = 3;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Releases = 2 * NumParking;
    localparam int unsigned StreamPuts = 24;
    tb_op fillers[$];
    tb_op released[$];
    tb_op stream[$];
    tb_op ahead;
    tb_op waiting;
    tb_op op;
    longint unsigned base;
    longint unsigned stream_done = 0;
    int unsigned waited = 0;
    // Let a build that stops every queue until the fillers' fences clear run to its checks
    knobs.watchdog_cycles = 60000;
    setup_queues(Initiator, 4, Fillers + 2);
    sw[Initiator].set_counter(TriggerCounter, 0, 0);
    base = model.success[Initiator][TriggerCounter];
    fill_parking(Initiator, 4, Slow, FillCounter, fillers, 20000, 21000);

    // The queue fences its destination, posts puts to it, and waits at the next put
    slow_put(Initiator, Queue, Fenced, random_range(64, 3000), ahead, QueueCounter, 5000, 5500);
    fence(Initiator, Queue, op);
    for (int unsigned k = 0; k < Releases; k++) begin
      triggered_put(Initiator, Queue, Fenced, random_range(64, 3000), TriggerCounter, base + 1 + k,
                    op, QueueCounter);
      released.push_back(op);
    end
    put(Initiator, Queue, Fenced, random_range(64, 2000), waiting, QueueCounter);
    put(Initiator, Queue, 2, random_range(64, 2000), op, QueueCounter);
    sw[Initiator].ring(Queue);
    wait_cycles(600);
    expect_not_sent(Initiator, waiting, "before the fenced destination's put completed");

    // Release every post at once, and stream puts from other queues behind the releases
    counter_add(Initiator, Queue + 1, TriggerCounter, Releases, op);
    sw[Initiator].ring(Queue + 1);
    for (int unsigned k = 0; k < StreamPuts; k++) begin
      put(Initiator, k % 4, 2, random_range(64, 1500), op, StreamCounter);
      stream.push_back(op);
    end
    for (int unsigned queue = 0; queue < 4; queue++) sw[Initiator].ring(queue);
    while (open_count(
        stream
    ) != 0 && waited < 20000) begin
      wait_cycles(50);
      waited += 50;
    end
    if (open_count(stream) != 0) begin
      tb_error($sformatf(
               "%0d of %0d puts of other queues did not complete within %0d cycles",
               open_count(
                   stream
               ),
               StreamPuts,
               waited
               ));
    end
    foreach (stream[k]) begin
      if (stream[k].completed_cycle > stream_done) stream_done = stream[k].completed_cycle;
    end
    tb_info($sformatf(
            "other queues done in cycle %0d, the fenced put in cycle %0d",
            stream_done,
            ahead.completed ? ahead.completed_cycle : 0
            ));
    if (ahead.completed) begin
      tb_error(
          "the fenced destination's put completed before the other queues' puts, so they were not shown to pass the waiting releases");
    end
    expect_slots_full(Initiator, "while the releases wait");
    wait_ops_within(released, "released puts", 40000);
    wait_done("releases to a blocked queue's fenced destination");
    expect_all_after(ahead, released, "release after fence");
    expect_landed_after(ahead, waiting, "fence");
  endtask

  // A quiet posted while its queue is blocked, then a queue disable while it is blocked again
  task automatic replay_quiet_disable();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4 + Fillers;
    localparam int unsigned FillCounter = 1;
    localparam int unsigned QueueCounter = 2;
    localparam int unsigned AddedCounter = 3;
    tb_op fillers[$];
    tb_op list[$];
    tb_op ahead;
    tb_op waiting;
    tb_op quiet_op;
    tb_op op;
    // Let a build that stops every queue until the fillers' fences clear run to its checks
    knobs.watchdog_cycles = 60000;
    setup_queues(Initiator, 4, Fillers + 1);
    fill_parking(Initiator, 4, Slow, FillCounter, fillers, 30000, 31000);

    // Quiet behind a blocked put
    tb_info("phase 1: a quiet reaches a blocked queue");
    slow_put(Initiator, Queue, 1, random_range(64, 3000), ahead, QueueCounter, 2500, 3000);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, 1, random_range(64, 2000), waiting, QueueCounter);
    sw[Initiator].ring(Queue);
    wait_cycles(500);
    expect_not_sent(Initiator, waiting, "while its destination was fenced");
    quiet(Initiator, Queue, quiet_op);
    counter_add(Initiator, Queue, AddedCounter, 77, op);
    put(Initiator, Queue, 2, random_range(64, 2000), op, QueueCounter);
    sw[Initiator].ring(Queue);
    list = '{ahead, waiting, quiet_op};
    wait_ops_within(list, "the quiet behind the blocked put", 40000);
    if (quiet_op.completed_cycle < waiting.completed_cycle) begin
      tb_error("the quiet completed before the put it follows");
    end
    expect_landed_after(ahead, waiting, "fence");

    // Disable while blocked: the fenced put was issued and completes, the rest may be cancelled
    tb_info("phase 2: the queue is disabled while blocked");
    slow_put(Initiator, Queue, 1, random_range(64, 3000), ahead, QueueCounter, 3000, 3500);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, 1, random_range(64, 2000), waiting, QueueCounter);
    put(Initiator, Queue, 2, random_range(64, 2000), op, QueueCounter);
    quiet(Initiator, Queue, op);
    put(Initiator, Queue, 2, random_range(64, 2000), op, QueueCounter);
    sw[Initiator].ring(Queue);
    wait_cycles(500);
    expect_not_sent(Initiator, waiting, "while its destination was fenced");
    if (monitor.first_request(
            node_of(Initiator), ahead.cmd.dest, ahead.cmd.remote_addr, ahead.cmd.length
        ) < 0) begin
      tb_error("the put ahead of the fence was not sent before the disable");
    end
    disable_queue(Initiator, Queue, 40000);
    if (!ahead.completed || ahead.status != ST_OK) begin
      tb_error($sformatf(
               "%s: issued before the disable, but %s",
               ahead.describe(),
               ahead.completed ? ahead.status.name() : "never completed"
               ));
    end
    if (waiting.completed) expect_landed_after(ahead, waiting, "fence");

    // The queue works again after it is enabled
    tb_info("phase 3: the queue is enabled again");
    slow_put(Initiator, Queue, 1, random_range(64, 3000), ahead, QueueCounter, 300, 500);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, 1, random_range(64, 2000), waiting, QueueCounter);
    quiet(Initiator, Queue, op);
    sw[Initiator].ring(Queue);
    wait_done("the queue after it was enabled again");
    expect_landed_after(ahead, waiting, "fence");
  endtask

  // Read of a put's source that the host has accepted and not yet answered
  function automatic bit read_open(int unsigned engine, addr_t addr, addr_t count);
    tb_memory memory = host_memory[engine];
    foreach (memory.reads[k]) begin
      if (memory.reads[k].returned == 0 && memory.reads[k].addr < addr + count &&
          addr < memory.reads[k].addr + memory.reads[k].beats * LineBytes) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Post a put whose target writes answer late, a fence, and a 4 KB put that must wait for it
  task automatic post_parked_put(int unsigned engine, int unsigned queue, int unsigned target,
                                 int unsigned write_delay, int counter, output tb_op ahead,
                                 output tb_op parked);
    tb_op op;
    slow_put(engine, queue, target, random_range(64, 1000), ahead, counter, write_delay,
             write_delay + 500);
    fence(engine, queue, op);
    put(engine, queue, target, PageBytes, parked, counter);
  endtask

  // Wait for a read of a parked put's source that starts before the acknowledgement that clears
  // its fence arrives. A put that may find the read-ahead space taken is only reported.
  task automatic watch_read_ahead(int unsigned engine, tb_op ahead, tb_op parked, bit required);
    int unsigned waited = 0;
    longint read_seen = -1;
    longint acknowledged;
    while (read_seen < 0 && waited < 3000) begin
      if (read_open(engine, parked.cmd.local_addr, parked.cmd.length)) read_seen = cycle;
      else wait_cycles(1);
      waited++;
    end
    acknowledged = monitor.last_response(node_of(engine), ahead.cmd.dest, ahead.cmd.remote_addr,
                                         ahead.cmd.length);
    if (read_seen >= 0 && acknowledged < 0) begin
      tb_info($sformatf("%s: source read ahead while parked", parked.describe()));
    end else if (required) begin
      tb_error($sformatf(
               "%s: no read ahead of its source while it waited for the fence", parked.describe()));
    end else begin
      tb_info($sformatf("%s: source read after its fence cleared", parked.describe()));
    end
  endtask

  // A destination failure and a queue disable while parked puts have source reads outstanding,
  // each with another put parking at once behind it, which must send its own bytes
  task automatic replay_readahead_failure();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Failed = 3;
    localparam int unsigned QueueCounter = 2;
    localparam int unsigned ReadLatency = 400;
    int unsigned accepted_before = fail_notices_accepted[Initiator];
    int unsigned waited = 0;
    tb_op ahead;
    tb_op parked;
    tb_op next_ahead;
    tb_op next_parked;
    tb_op list[$];
    setup_queues(Initiator, 4, 4);

    // Source reads take 400 cycles, while command fetches stay short so that the next put parks
    // while the earlier put's reads are still out
    host_memory[Initiator].add_slow(SourceArea, TargetLength, ReadLatency - 40, ReadLatency, 0, 0);

    // Park a put to the node that fails, and fail it with its source reads in flight
    tb_info("phase 1: destination failure during read-ahead");
    post_parked_put(Initiator, 4, Failed, 4000, QueueCounter, ahead, parked);
    sw[Initiator].ring(4);
    watch_read_ahead(Initiator, ahead, parked, 1'b1);
    post_parked_put(Initiator, 5, 1, 1500, QueueCounter, next_ahead, next_parked);
    sw[Failed].halt();
    model.isolate(Failed);
    fabric_fail_requests.push_back(Failed);
    sw[Initiator].ring(5);
    wait_cycles(100);
    tb_info($sformatf(
            "reads of the failed put's source %s 100 cycles after the next doorbell",
            read_open(
                Initiator, parked.cmd.local_addr, parked.cmd.length
            ) ? "still out" : "all returned"
            ));
    while (fail_notices_accepted[Initiator] == accepted_before && waited < 5000) begin
      wait_cycles(10);
      waited += 10;
    end
    list = '{ahead, parked};
    wait_ops_within(list, "puts to the failed node", 20000);
    if (parked.status != ST_DEST_FAILED) begin
      tb_error($sformatf(
               "%s: completed with %s after its destination failed",
               parked.describe(),
               parked.status.name()
               ));
    end
    watch_read_ahead(Initiator, next_ahead, next_parked, 1'b0);
    list = '{next_ahead, next_parked};
    wait_ops_within(list, "the put parked after the failure", 20000);
    expect_landed_after(next_ahead, next_parked, "fence");

    // Park a put, then disable its queue with the source reads in flight
    tb_info("phase 2: queue disable during read-ahead");
    post_parked_put(Initiator, 6, 1, 3000, QueueCounter, ahead, parked);
    sw[Initiator].ring(6);
    watch_read_ahead(Initiator, ahead, parked, 1'b1);
    post_parked_put(Initiator, 7, 2, 1500, QueueCounter, next_ahead, next_parked);
    sw[Initiator].ring(7);
    disable_queue(Initiator, 6, 40000);
    if (parked.completed && parked.status == ST_OK) expect_landed_after(ahead, parked, "fence");
    list = '{next_ahead, next_parked};
    wait_ops_within(list, "the put parked after the disable", 20000);
    expect_landed_after(next_ahead, next_parked, "fence");
    wait_done("parked puts around a failure and a disable");
  endtask

  // Post puts from a set of queues to the fast nodes, ring them, and wait for them, for a number
  // of rounds. Return puts per cycle over the middle two thirds of each round's acknowledgements.
  task automatic stream_puts(int unsigned engine, int unsigned first_queue, int unsigned queues,
                             int unsigned per_queue, int counter, output real rate,
                             input int unsigned rounds = 1);
    longint unsigned timed_puts = 0;
    longint unsigned timed_cycles = 0;
    rate = 0.0;
    for (int unsigned round = 0; round < rounds; round++) begin
      tb_op stream[$];
      tb_op op;
      longint acknowledged[$];
      int unsigned waited = 0;
      int unsigned skipped;
      longint from_cycle;
      longint to_cycle;

      // Post and ring the round
      for (int unsigned k = 0; k < per_queue; k++) begin
        for (int unsigned queue = first_queue; queue < first_queue + queues; queue++) begin
          put(engine, queue, 1 + (queue + k) % 2, 256, op, counter);
          stream.push_back(op);
        end
      end
      for (int unsigned queue = first_queue; queue < first_queue + queues; queue++) begin
        sw[engine].ring(queue);
      end
      while (open_count(
          stream
      ) != 0 && waited < 20000) begin
        wait_cycles(50);
        waited += 50;
      end
      if (open_count(stream) != 0) begin
        tb_error($sformatf(
                 "%0d of %0d streaming puts did not complete within %0d cycles",
                 open_count(
                     stream
                 ),
                 stream.size(),
                 waited
                 ));
        return;
      end

      // Time the acknowledgements
      foreach (stream[k]) begin
        acknowledged.push_back(monitor.last_response(
                               node_of(engine), stream[k].cmd.dest, stream[k].cmd.remote_addr,
                               stream[k].cmd.length));
      end
      acknowledged.sort();

      // Leave out the first and last sixth. The queues get going one after another, as their
      // command and source reads return in order, and finish one after another, so the ends of a
      // round follow the host latency of a few reads more than the rate of the engine.
      skipped = stream.size() / 6;
      from_cycle = acknowledged[skipped];
      to_cycle = acknowledged[stream.size()-1-skipped];
      if (acknowledged[0] < 0 || to_cycle <= from_cycle) begin
        tb_error("the streaming puts left no acknowledgements to time");
        return;
      end
      timed_puts += stream.size() - 2 * skipped - 1;
      timed_cycles += to_cycle - from_cycle;
      tb_info($sformatf(
              "round %0d: %0d puts from %0d queues, acknowledgements %0d to %0d between cycles %0d and %0d: %.4f puts per cycle",
              round,
              stream.size(),
              queues,
              skipped + 1,
              stream.size() - skipped,
              from_cycle,
              to_cycle,
              real'(stream.size() - 2 * skipped - 1) / real'(to_cycle - from_cycle)
              ));
    end
    rate = real'(timed_puts) / real'(timed_cycles);
  endtask

  // Many queues wait behind a slow destination while others stream puts, whose rate must stay
  // within 10% of their rate with no fences elsewhere
  task automatic replay_fenced_rate();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned FencedQueues = 200;
    localparam int unsigned StreamQueues = 50;
    localparam int unsigned PerQueue = 20;
    localparam int unsigned AfterFence = 4;
    localparam int unsigned FencedCounter = 1;
    localparam int unsigned StreamCounter = 2;
    localparam real Margin = 0.9;
    int unsigned first_stream = FencedQueues;
    tb_op ahead[$];
    tb_op op;
    real alone;
    real beside;
    int unsigned waited = 0;
    if (NumQueues < FencedQueues + StreamQueues) begin
      tb_error(
          $sformatf(
          "this build has %0d queues, the test needs %0d", NumQueues, FencedQueues + StreamQueues));
      return;
    end
    knobs.watchdog_cycles = 80000;
    setup_queues(Initiator, TestQueues, FencedQueues + StreamQueues - TestQueues);

    // Rate of the streaming queues alone
    tb_info("phase 1: streaming queues alone");
    stream_puts(Initiator, first_stream, StreamQueues, PerQueue, StreamCounter, alone);

    // Fence every other queue behind the slow node, with commands waiting after each fence
    tb_info("phase 2: streaming beside queues that wait for fences");
    for (int unsigned queue = 0; queue < FencedQueues; queue++) begin
      slow_put(Initiator, queue, Slow, random_range(64, 512), op, FencedCounter, 20000, 21000);
      ahead.push_back(op);
      fence(Initiator, queue, op);
      for (int unsigned k = 0; k < AfterFence; k++) begin
        put(Initiator, queue, Slow, random_range(64, 512), op, FencedCounter);
      end
      sw[Initiator].ring(queue);
    end
    while (monitor.requests_sent(
        node_of(Initiator), node_of(Slow)
    ) < FencedQueues && waited < 10000) begin
      wait_cycles(50);
      waited += 50;
    end
    tb_info($sformatf(
            "%0d requests to the slow node sent",
            monitor.requests_sent(
                node_of(Initiator), node_of(Slow)
            )
            ));
    if (monitor.requests_sent(node_of(Initiator), node_of(Slow)) < FencedQueues) begin
      tb_error($sformatf(
               "only %0d of %0d fenced queues issued their first put, so waiting queues held up the others",
               monitor.requests_sent(
                   node_of(Initiator), node_of(Slow)
               ),
               FencedQueues
               ));
    end
    stream_puts(Initiator, first_stream, StreamQueues, PerQueue, StreamCounter, beside);
    foreach (ahead[k]) begin
      if (ahead[k].completed) begin
        tb_error(
            "a put to the slow node completed during the second stream, so the fences did not hold throughout");
        break;
      end
    end
    tb_info($sformatf(
            "streaming rate %.4f puts per cycle beside the fenced queues, %.4f alone (%.1f%%)",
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
    wait_done("fenced queues after their destination answered");
  endtask

  // A put to a fenced destination finds no parking slot free, with a counter add, two posts and
  // a malformed command behind it in its queue
  task automatic replay_no_slot();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4 + Fillers;
    localparam int unsigned FillCounter = 1;
    localparam int unsigned QueueCounter = 2;
    localparam int unsigned AddedCounter = 3;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned LaterCounter = 13;
    localparam int unsigned Rounds = 3;
    tb_op fillers[$];
    tb_op op;
    sw[Initiator].set_counter(LaterCounter, 0, 0);
    setup_queues(Initiator, 4, Fillers + 2);

    for (int unsigned round = 0; round < Rounds; round++) begin
      tb_op before_fence;
      tb_op waiting;
      tb_op at_once;
      tb_op later_post;
      tb_op list[$];
      longint unsigned added = random_range(1, 1000);
      tb_info($sformatf("round %0d: fill the parking slots", round));
      fillers.delete();
      fill_parking(Initiator, 4, Slow, FillCounter, fillers);

      // Queue Q: put, fence, then a put to the fenced node with no slot free
      slow_put(Initiator, Queue, Slow, random_range(64, 4000), before_fence, QueueCounter, 2000,
               2500);
      fence(Initiator, Queue, op);
      put(Initiator, Queue, Slow, random_range(64, 3000), waiting, QueueCounter);
      counter_add(Initiator, Queue, AddedCounter, added, op);
      triggered_put(Initiator, Queue, 1, random_range(64, 3000), TriggerCounter,
                    model.success[Initiator][TriggerCounter], at_once, QueueCounter);
      triggered_put(Initiator, Queue, 2, random_range(64, 3000), LaterCounter,
                    model.success[Initiator][LaterCounter] + 1, later_post, QueueCounter);
      malformed_command(Initiator, Queue, QueueCounter, op);
      list.push_back(op);
      put(Initiator, Queue, 1, random_range(64, 3000), op, QueueCounter);
      list.push_back(op);
      inline_put(Initiator, Queue, 2, 16, op, QueueCounter);
      list.push_back(op);
      sw[Initiator].ring(Queue);

      // The post released at once and the operations behind the wait complete
      list.push_back(at_once);
      wait_ops_within(list, "operations behind the waiting put", 40000);

      // Release the later post from another queue, then let everything finish
      counter_add(Initiator, Queue + 1, LaterCounter, 1, op);
      sw[Initiator].ring(Queue + 1);
      list = '{before_fence, waiting, later_post};
      wait_ops_within(list, "the fenced put and the later post", 40000);
      wait_done($sformatf("round %0d", round));
      expect_landed_after(before_fence, waiting, "fence");
      check_counters(Initiator);
    end
  endtask
endclass
