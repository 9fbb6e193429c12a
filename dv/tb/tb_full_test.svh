// Corner cases at full size, and reset of each node

class tb_full_test extends tb_verify_test;
  addr_t phantom_next = TargetArea;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "full_dest_fail_1024": full_dest_fail_1024();
      "full_fence_table_full": full_fence_destinations(DestEntries);
      "full_fence_17th_dest": full_fence_destinations(DestEntries + 1);
      "full_threshold_cross": full_threshold_cross();
      "full_cas_evict_wt": full_cas_evict_wt();
      "full_slverr_source_beat": full_slverr_beat(1'b1);
      "full_slverr_target_beat": full_slverr_beat(1'b0);
      "reset_node_1": reset_node(0);
      "reset_node_2": reset_node(1);
      "reset_node_3": reset_node(2);
      "reset_node_4": reset_node(3);
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // Refuse to run a full-size case in the reduced build, where it would prove nothing
  function automatic bit full_size(string what);
    if (NumTags < 1024 || DestEntries < 16 || NumTriggered < 1024 || CacheLines < 64) begin
      tb_error($sformatf("%s needs the full configuration, this build has %0d tags", what, NumTags
               ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned failures_of(tb_op list[$], trm_status_e status);
    int unsigned count = 0;
    foreach (list[k]) if (list[k].completed && list[k].status == status) count++;
    return count;
  endfunction

  task automatic read_active(int unsigned engine, output bit [31:0] active);
    sw[engine].read_reg(sw[engine].window_addr(WIN_TRACKER, TrkRegActive), active);
  endtask

  task automatic read_consumer(int unsigned engine, int unsigned queue, output bit [15:0] consumer);
    bit [31:0] value;
    sw[engine].read_reg(sw[engine].queue_reg(queue, QRegConsumer), value);
    consumer = value[15:0];
  endtask

  // Single-packet operations to a node: an inline put, a put or a get inside one 4 KB page
  task automatic single_packet_op(int unsigned engine, int unsigned queue, int unsigned target,
                                  int counter, output tb_op op);
    int unsigned pick = random_range(0, 99);
    trm_cmd_t cmd;
    if (pick < 40) begin
      inline_put_in_page(engine, queue, target, op, counter);
      return;
    end
    if (pick < 75) cmd = prepare_put(engine, queue, target, 512, counter);
    else cmd = prepare_get(engine, queue, target, 1024, counter);
    cmd.length = random_range(1, 256);
    if (cmd.remote_addr % PageBytes + cmd.length > PageBytes) begin
      cmd.remote_addr += PageBytes - cmd.remote_addr % PageBytes;
    end
    if (cmd.opcode == OP_GET && cmd.local_addr % PageBytes + cmd.length > PageBytes) begin
      cmd.local_addr += PageBytes - cmd.local_addr % PageBytes;
    end
    sw[engine].post(queue, cmd, op);
  endtask

  // -------------------------------------------------------------------------------------------
  // A destination fails with every tag held by operations to it and a quiet behind them
  task automatic full_dest_fail_1024();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Failed = 3;
    localparam int unsigned Queue = 4;
    localparam int unsigned SideQueue = 5;
    localparam int unsigned FailedCounter = 13;
    localparam int unsigned OtherCounter = 14;
    localparam int unsigned SideCounter = 15;
    localparam int unsigned Stuck = 1500000;
    int unsigned to_failed = NumTags + NumTags / 4;
    tb_op failed_ops[$];
    tb_op other_ops[$];
    tb_op later_failed[$];
    tb_op op;
    tb_op first_quiet;
    tb_op last_quiet;
    longint unsigned success_before[3];
    longint unsigned failure_before[3];
    longint unsigned success_after;
    longint unsigned failure_after;
    int unsigned counters[3] = '{FailedCounter, OtherCounter, SideCounter};
    int unsigned failures_before = model.failures_seen;
    int unsigned expected_failures;
    int unsigned outstanding = 0;
    int unsigned waited = 0;
    int unsigned accepted_before;
    int unsigned sent_before;
    bit [31:0] active;
    bit [31:0] error_status;
    bit [31:0] error_info;
    if (!full_size("full_dest_fail_1024")) return;

    // The failing node's host never answers, so nothing sent to it completes before the failure
    host_memory[Failed].add_slow(TargetArea, TargetLength, Stuck, Stuck, Stuck, Stuck);
    sw[Initiator].setup_queue(Queue, RingArea + Queue * AreaStride, $clog2(4 * NumTags), 0);
    sw[Initiator].setup_queue(SideQueue, RingArea + SideQueue * AreaStride, RingLog2, 0);
    foreach (counters[k]) begin
      sw[Initiator].read_counter(counters[k], success_before[k], failure_before[k]);
    end

    // Single-packet operations to the failing node with some to two live nodes, then a quiet
    for (int unsigned k = 0; failed_ops.size() < to_failed; k++) begin
      if (k % 8 == 3) begin
        single_packet_op(Initiator, Queue, 1 + k % 2, OtherCounter, op);
        other_ops.push_back(op);
      end else begin
        single_packet_op(Initiator, Queue, Failed, FailedCounter, op);
        failed_ops.push_back(op);
      end
      if (k % 16 == 15) sw[Initiator].ring(Queue);
    end
    quiet(Initiator, Queue, first_quiet);
    sw[Initiator].ring(Queue);

    // Wait until every tag is held by an operation to the failing node
    do begin
      wait_cycles(200);
      waited += 200;
      read_active(Initiator, active);
    end while (active != NumTags && waited < 20 * NumTags);
    wait_cycles(1000);
    read_active(Initiator, active);
    foreach (failed_ops[k]) begin
      if (!failed_ops[k].completed && request_cycle(failed_ops[k]) >= 0) outstanding++;
    end
    tb_info($sformatf(
            "tracker ACTIVE %0d, %0d operations to node%0d sent and open",
            active,
            outstanding,
            node_of(
                Failed
            )
            ));
    if (active != NumTags || outstanding != NumTags) begin
      tb_error($sformatf(
               "expected all %0d tags held by operations to node%0d before the failure",
               NumTags,
               node_of(
                   Failed
               )
               ));
    end
    if (first_quiet.completed) tb_error("the quiet completed before the failure");

    // Side traffic waits for tags meanwhile
    for (int unsigned k = 0; k < 24; k++) begin
      put(Initiator, SideQueue, 1 + k % 2, random_length(6000), op, SideCounter);
      other_ops.push_back(op);
    end
    sw[Initiator].ring(SideQueue);
    wait_cycles(500);

    // Fail the node, with the error capture cleared just before
    clear_error_status(Initiator);
    accepted_before = fail_notices_accepted[Initiator];
    tb_info($sformatf("failing node%0d", node_of(Failed)));
    sw[Failed].halt();
    model.isolate(Failed);
    fabric_fail_requests.push_back(Failed);
    waited = 0;
    while (fail_notices_accepted[Initiator] == accepted_before && waited < 5000) begin
      wait_cycles(10);
      waited += 10;
    end
    if (fail_notices_accepted[Initiator] == accepted_before) begin
      tb_error("the initiator did not accept the failure notice");
    end
    sent_before = monitor.requests_sent(node_of(Initiator), node_of(Failed));

    // The queue goes on: live destinations, more operations to the failed node and a quiet
    for (int unsigned k = 0; k < 64; k++) begin
      if (k % 4 == 1) begin
        single_packet_op(Initiator, Queue, Failed, FailedCounter, op);
        later_failed.push_back(op);
      end else begin
        if (chance(60)) put(Initiator, Queue, 1 + k % 2, random_length(6000), op, OtherCounter);
        else get(Initiator, Queue, 1 + k % 2, random_length(6000), op, OtherCounter);
        other_ops.push_back(op);
      end
    end
    quiet(Initiator, Queue, last_quiet);
    sw[Initiator].ring(Queue);
    wait_done("operations around the failed node");

    // Every operation to the failed node failed once, with its event; every other one succeeded
    if (failures_of(failed_ops, ST_DEST_FAILED) != failed_ops.size()) begin
      tb_error($sformatf(
               "%0d of %0d operations to node%0d ended DEST_FAILED",
               failures_of(
                   failed_ops, ST_DEST_FAILED
               ),
               failed_ops.size(),
               node_of(
                   Failed
               )
               ));
    end
    if (failures_of(later_failed, ST_DEST_FAILED) != later_failed.size()) begin
      tb_error($sformatf(
               "%0d of %0d later operations to node%0d ended DEST_FAILED",
               failures_of(
                   later_failed, ST_DEST_FAILED
               ),
               later_failed.size(),
               node_of(
                   Failed
               )
               ));
    end
    if (failures_of(other_ops, ST_OK) != other_ops.size()) begin
      tb_error($sformatf(
               "%0d of %0d operations to live nodes succeeded",
               failures_of(
                   other_ops, ST_OK
               ),
               other_ops.size()
               ));
    end
    if (monitor.requests_sent(node_of(Initiator), node_of(Failed)) != sent_before) begin
      tb_error($sformatf(
               "node%0d sent requests to node%0d after taking the failure notice",
               node_of(
                   Initiator
               ),
               node_of(
                   Failed
               )
               ));
    end
    expected_failures = failed_ops.size() + later_failed.size();
    if (model.failures_seen - failures_before != expected_failures) begin
      tb_error($sformatf(
               "%0d failure events, expected %0d",
               model.failures_seen - failures_before,
               expected_failures
               ));
    end

    // The failed destination is the first error captured since the clear
    sw[Initiator].read_reg(sw[Initiator].window_addr(WIN_GLOBAL, RegErrStatus), error_status);
    sw[Initiator].read_reg(sw[Initiator].window_addr(WIN_GLOBAL, RegErrInfo), error_info);
    tb_info($sformatf("ERR_STATUS 0x%08h ERR_INFO 0x%08h", error_status, error_info));
    if (!error_status[0] || error_status[23:16] != ST_DEST_FAILED || error_info != node_of(
            Failed
        )) begin
      tb_error($sformatf(
               "ERR_STATUS 0x%08h and ERR_INFO 0x%08h, expected status %0d and node %0d",
               error_status,
               error_info,
               ST_DEST_FAILED,
               node_of(
                   Failed
               )
               ));
    end

    // The quiet came after every operation ahead of it, and the queue served others around it
    if (first_quiet.status != ST_OK) tb_error("the quiet did not complete OK");
    foreach (failed_ops[k]) begin
      if (failed_ops[k].completed_cycle > first_quiet.completed_cycle) begin
        tb_error($sformatf("%s: completed after the quiet behind it", failed_ops[k].describe()));
      end
    end
    foreach (other_ops[k]) begin
      if (other_ops[k].serial < first_quiet.serial &&
          other_ops[k].completed_cycle > first_quiet.completed_cycle) begin
        tb_error($sformatf("%s: completed after the quiet behind it", other_ops[k].describe()));
      end
    end

    // Counters moved by exactly the completions
    foreach (counters[k]) begin
      longint unsigned want_success = 0;
      longint unsigned want_failure = 0;
      if (counters[k] == FailedCounter) want_failure = expected_failures;
      else begin
        foreach (other_ops[j]) if (other_ops[j].cmd.counter.index == counters[k]) want_success++;
      end
      sw[Initiator].read_counter(counters[k], success_after, failure_after);
      if (success_after - success_before[k] != want_success ||
          failure_after - failure_before[k] != want_failure) begin
        tb_error($sformatf(
                 "counter %0d moved by %0d successes and %0d failures, expected %0d and %0d",
                 counters[k],
                 success_after - success_before[k],
                 failure_after - failure_before[k],
                 want_success,
                 want_failure
                 ));
      end
    end
    tb_info($sformatf(
            "%0d operations to node%0d failed once each, %0d to live nodes succeeded",
            expected_failures,
            node_of(
                Failed
            ),
            other_ops.size()
            ));
  endtask

  // -------------------------------------------------------------------------------------------
  // A fence on a queue with as many destinations in use as given. Phantom nodes beyond the four
  // engines make up the destinations, and one of them acknowledges slowly.
  task automatic full_fence_destinations(int unsigned destinations);
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 0;
    localparam int unsigned FirstPhantom = 100;
    localparam int unsigned Rounds = 2;
    localparam int unsigned SlowAck = 6000;
    bit overflow = destinations > DestEntries;
    int unsigned nodes[$];
    if (!full_size("full fence")) return;

    // Three live nodes, then phantoms; the last phantom is slow
    for (int unsigned engine = 1; engine < NumEngines; engine++) nodes.push_back(node_of(engine));
    for (int unsigned k = 0; nodes.size() < destinations; k++) begin
      nodes.push_back(FirstPhantom + k);
      phantom_delay_min[FirstPhantom+k] = 800;
      phantom_delay_max[FirstPhantom+k] = 1200;
    end
    phantom_delay_min[nodes[$]] = SlowAck;
    phantom_delay_max[nodes[$]] = SlowAck + 500;

    // Live nodes answer late too, so every destination is still in use when the fence arrives
    for (int unsigned engine = 1; engine < NumEngines; engine++) begin
      host_memory[engine].add_slow(TargetArea, TargetLength, 0, 0, 800, 1200);
    end
    tb_info($sformatf("fence with %0d destinations in use, table of %0d", destinations, DestEntries
            ));

    for (int unsigned round = 0; round < Rounds; round++) begin
      tb_op earlier[$];
      tb_op later[$];
      tb_op op;
      longint last_ack = -1;
      longint first_after = -1;
      longint fast_done = 0;

      // Puts to every destination, then the fence and a put to each again
      foreach (nodes[k]) begin
        fence_put(Initiator, Queue, nodes[k], op);
        earlier.push_back(op);
      end
      fence(Initiator, Queue, op);
      foreach (nodes[k]) begin
        fence_put(Initiator, Queue, nodes[k], op);
        later.push_back(op);
      end
      sw[Initiator].ring(Queue);
      wait_ops(later, $sformatf("round %0d: puts after the fence", round));

      // Per destination: no post-fence write lands before the pre-fence put has completed
      foreach (nodes[k]) begin
        longint done = op_acked(earlier[k]);
        longint landed = op_landed(later[k]);
        if (done < 0 || landed < 0) begin
          tb_error($sformatf("round %0d: packets to node %0d were not seen", round, nodes[k]));
        end else if (landed <= done) begin
          tb_error($sformatf(
                   {
                     "round %0d: a post-fence write to node %0d landed in cycle %0d, ",
                     "before the pre-fence put completed in %0d"
                   },
                   round,
                   nodes[k],
                   landed,
                   done
                   ));
        end
        if (done > last_ack) last_ack = done;
        if (first_after < 0 || (landed >= 0 && landed < first_after)) first_after = landed;
        if (k + 1 < nodes.size() && longint'(later[k].completed_cycle) > fast_done) begin
          fast_done = longint'(later[k].completed_cycle);
        end
      end
      tb_info($sformatf(
              {
                "round %0d: last pre-fence acknowledgement in cycle %0d, first ",
                "post-fence landing in %0d, post-fence puts to the fast nodes done by %0d"
              },
              round,
              last_ack,
              first_after,
              fast_done
              ));

      // Past the table the fence waits for the whole queue, within it only for each destination
      if (overflow && first_after <= last_ack) begin
        tb_error($sformatf(
                 "round %0d: a post-fence write landed before the whole queue completed", round));
      end
      if (!overflow && fast_done >= op_acked(earlier[$])) begin
        tb_error($sformatf(
                 {
                   "round %0d: with %0d destinations the post-fence puts to fast nodes ",
                   "waited for the slow node"
                 },
                 round,
                 destinations
                 ));
      end
    end
    wait_done("fences");
  endtask

  // A put of up to 2 KB to any node, live or phantom
  task automatic fence_put(int unsigned engine, int unsigned queue, int unsigned node,
                           output tb_op op);
    int unsigned length = random_range(8, 2048);
    if (engine_of(node) >= 0) begin
      put(engine, queue, engine_of(node), length, op, 10);
    end else begin
      trm_cmd_t cmd = command(OP_PUT, node, queue % TestEventQueues, 10, 1'b1);
      cmd.length = length;
      cmd.local_addr = allocate(AreaSource, engine, length, 255);
      model.fill_random(engine, cmd.local_addr, length);
      cmd.remote_addr = phantom_next + random_range(0, 255);
      phantom_next = (cmd.remote_addr + length + PageBytes - 1) & ~addr_t'(PageBytes - 1);
      cmd.rkey = '{check: 20'(node), index: 12'd1};
      sw[engine].post(queue, cmd, op);
    end
  endtask

  // Cycle in which the last acknowledgement of an operation arrived
  function automatic longint op_acked(tb_op op);
    return
        monitor.last_response(node_of(op.engine), op.cmd.dest, op.cmd.remote_addr, op.cmd.length);
  endfunction

  // Cycle in which the first write of an operation landed at its destination
  function automatic longint op_landed(tb_op op);
    longint first = -1;
    longint unsigned last;
    longint unsigned earliest;
    if (op.target >= 0) begin
      if (!host_memory[op.target].landing_span(
              op.cmd.remote_addr, op.cmd.length, earliest, last
          )) begin
        return -1;
      end
      return earliest;
    end
    foreach (phantom_landings[k]) begin
      if (phantom_landings[k].initiator == node_of(
              op.engine
          ) && phantom_landings[k].target == op.cmd.dest &&
              phantom_landings[k].remote >= op.cmd.remote_addr && phantom_landings[k].remote <
              op.cmd.remote_addr + op.cmd.length && phantom_landings[k].cycle >= op.posted_cycle &&
              (first < 0 || phantom_landings[k].cycle < first)) begin
        first = phantom_landings[k].cycle;
      end
    end
    return first;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Every trigger slot holds a post, then one add crosses many thresholds of one counter
  task automatic full_threshold_cross();
    localparam int unsigned Initiator = 0;
    localparam int unsigned LongQueue = 4;
    localparam int unsigned ShortQueue = 5;
    localparam int unsigned CounterQueue = 6;
    localparam int unsigned LongTrigger = 12;
    localparam int unsigned ShortTrigger = 13;
    localparam int unsigned LongDone = 14;
    localparam int unsigned ShortDone = 15;
    localparam int unsigned EqualRun = 4;
    localparam int unsigned ShortPosts = 24;
    localparam longint unsigned Base = 5000;
    localparam int unsigned Crossed = 40;
    localparam int unsigned Quiet = 3000;
    int unsigned long_posts = NumTriggered - ShortPosts;
    tb_op long_ops[$];
    tb_op short_ops[$];
    longint unsigned thresholds[$];
    longint unsigned success_value;
    longint unsigned failure_value;
    longint unsigned rung;
    bit [15:0] consumer;
    int unsigned waited = 0;
    int unsigned in_order = 0;
    int unsigned pairs = 0;
    tb_op op;
    if (!full_size("full_threshold_cross")) return;

    sw[Initiator].setup_queue(LongQueue, RingArea + LongQueue * AreaStride, 11, 0);
    sw[Initiator].setup_queue(ShortQueue, RingArea + ShortQueue * AreaStride, RingLog2, 0);
    sw[Initiator].setup_queue(CounterQueue, RingArea + CounterQueue * AreaStride, RingLog2, 0);
    sw[Initiator].set_counter(LongTrigger, Base, 0);
    sw[Initiator].set_counter(ShortTrigger, Base, 0);
    sw[Initiator].set_counter(LongDone, 0, 0);
    sw[Initiator].set_counter(ShortDone, 0, 0);

    // Fill every slot: rising thresholds in runs of equal ones, and a short list posted out of order
    for (int unsigned k = 0; k < long_posts; k++) begin
      thresholds.push_back(Base + 1 + k / EqualRun);
      silent_trigger(Initiator, LongQueue, 1 + k % 3, LongTrigger, thresholds[k], LongDone, op);
      long_ops.push_back(op);
      if (k % 32 == 31) sw[Initiator].ring(LongQueue);
    end
    for (int unsigned k = 0; k < ShortPosts; k++) begin
      silent_trigger(Initiator, ShortQueue, 1 + k % 3, ShortTrigger, Base + 10 - (k * 7) % 10,
                     ShortDone, op);
      short_ops.push_back(op);
    end
    sw[Initiator].ring(LongQueue);
    sw[Initiator].ring(ShortQueue);

    // Every post has reached the counter unit and none left
    do begin
      wait_cycles(200);
      waited += 200;
      read_consumer(Initiator, LongQueue, consumer);
    end while (consumer != 16'(long_posts) && waited < 40 * NumTriggered);
    if (consumer != 16'(long_posts)) begin
      tb_error($sformatf("%0d of %0d posts taken", consumer, long_posts));
    end
    read_consumer(Initiator, ShortQueue, consumer);
    if (consumer != 16'(ShortPosts))
      tb_error($sformatf("%0d of %0d short posts taken", consumer, ShortPosts));
    wait_cycles(Quiet);
    expect_unsent(long_ops, 0, "before any add");
    expect_unsent(short_ops, 0, "before any add");
    tb_info($sformatf("%0d posts stored in %0d trigger slots", long_posts + ShortPosts, NumTriggered
            ));

    // One add crosses forty thresholds, four posts each
    counter_op(Initiator, CounterQueue, LongTrigger, Crossed, 1'b0);
    rung = cycle;
    sw[Initiator].ring(CounterQueue);
    wait_count(LongDone, Crossed * EqualRun, "posts released by one add");
    wait_cycles(Quiet);
    sw[Initiator].read_counter(LongDone, success_value, failure_value);
    if (success_value != Crossed * EqualRun || failure_value != 0) begin
      tb_error($sformatf(
               "the add released %0d posts with %0d failures, expected %0d",
               success_value,
               failure_value,
               Crossed * EqualRun
               ));
    end
    foreach (long_ops[k]) begin
      longint sent = request_cycle(long_ops[k]);
      if (thresholds[k] <= Base + Crossed && sent < longint'(rung)) begin
        tb_error($sformatf(
                 "%s: threshold %0d not released by the add, or released before it",
                 long_ops[k].describe(),
                 thresholds[k]
                 ));
      end
    end
    expect_unsent(long_ops, Crossed * EqualRun, "above the count");
    expect_unsent(short_ops, 0, "of another counter");

    // Departure order of equal thresholds, which the ports do not order
    for (int unsigned k = 1; k < Crossed * EqualRun; k++) begin
      if (thresholds[k] != thresholds[k-1]) continue;
      pairs++;
      if (request_cycle(long_ops[k]) > request_cycle(long_ops[k-1])) in_order++;
    end
    tb_info($sformatf(
            "equal thresholds: %0d of %0d neighbouring pairs left in posting order", in_order, pairs
            ));

    // A post whose threshold has passed leaves at once, with nothing due left in the list
    silent_trigger(Initiator, ShortQueue, 1, LongTrigger, Base + 10, LongDone, op);
    sw[Initiator].ring(ShortQueue);
    wait_count(LongDone, Crossed * EqualRun + 1, "a post below the count");
    expect_unsent(long_ops, Crossed * EqualRun, "above the count after a post below it");

    // One add releases the rest of the long list, and a set to zero right behind it cancels none
    counter_op(Initiator, CounterQueue, LongTrigger, long_posts, 1'b0);
    counter_op(Initiator, CounterQueue, LongTrigger, 0, 1'b1);
    counter_op(Initiator, CounterQueue, ShortTrigger, 10, 1'b0);
    sw[Initiator].ring(CounterQueue);
    wait_count(LongDone, long_posts + 1, "the rest of the long list");
    wait_count(ShortDone, ShortPosts, "the short list");
    sw[Initiator].read_counter(LongTrigger, success_value, failure_value);
    if (success_value != 0) begin
      tb_error($sformatf("counter %0d holds %0d after the set to zero", LongTrigger, success_value
               ));
    end
  endtask

  // Triggered inline put that writes no event on success, counted on its own counter
  task automatic silent_trigger(int unsigned engine, int unsigned queue, int unsigned target,
                                int unsigned trigger, longint unsigned threshold,
                                int unsigned done_counter, output tb_op op);
    trm_cmd_t cmd = command(
        OP_PUT_INLINE, node_of(target), queue % TestEventQueues, done_counter, 1'b0
    );
    cmd.length = random_range(1, 16);
    cmd.remote_addr = allocate(AreaTarget, target, cmd.length, 255);
    model.fill_random(target, cmd.remote_addr, cmd.length);
    cmd.rkey = sw[target].rkey(RegionMain);
    for (int unsigned k = 0; k < cmd.length; k++) cmd.payload[8*k+:8] = 8'($urandom);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(trigger);
    sw[engine].post(queue, cmd, op);
  endtask

  task automatic expect_unsent(tb_op list[$], int unsigned from, string what);
    int unsigned sent = 0;
    for (int unsigned k = from; k < list.size(); k++) begin
      if (request_cycle(list[k]) >= 0) begin
        if (sent < 5) tb_error($sformatf("%s: left %s", list[k].describe(), what));
        sent++;
      end
    end
    if (sent != 0) tb_error($sformatf("%0d posts %s left", sent, what));
  endtask

  // Wait until a counter's success count reaches a value
  task automatic wait_count(int unsigned index, longint unsigned value, string what);
    longint unsigned success_value;
    longint unsigned failure_value;
    int unsigned waited = 0;
    tb_info($sformatf("waiting for counter %0d to reach %0d: %s", index, value, what));
    do begin
      wait_cycles(500);
      waited += 500;
      sw[0].read_counter(index, success_value, failure_value);
      if (success_value != 0) note_progress();
    end while (success_value + failure_value < value && waited < 400000);
    if (success_value != value || failure_value != 0) begin
      tb_error($sformatf(
               "counter %0d: %0d successes and %0d failures, expected %0d successes",
               index,
               success_value,
               failure_value,
               value
               ));
    end
    tb_info($sformatf("done: %s", what));
  endtask

  // -------------------------------------------------------------------------------------------
  // Compare-swaps from four nodes on a working set twice the cache, with slow write-throughs, so
  // lines are evicted while their write-throughs are pending and then refilled
  task automatic full_cas_evict_wt();
    localparam int unsigned Target = 1;
    localparam int unsigned Steps = 16;
    localparam int unsigned SwapWords = 4;
    localparam int unsigned EvictWords = 2 * CacheLines;
    addr_t swap_words[SwapWords + 1];
    addr_t evict_words[EvictWords];
    bit [31:0] status;
    tb_op swaps[$];
    if (!full_size("full_cas_evict_wt")) return;

    // Counting words, one of them 32 bits wide, and a wide spread of fetch-add words
    for (int unsigned k = 0; k < SwapWords; k++) swap_words[k] = atomic_word(Target, 0);
    swap_words[SwapWords] = atomic_word(Target, 0) + 4;
    for (int unsigned k = 0; k < EvictWords; k++) begin
      evict_words[k] = atomic_word(Target, {$urandom, $urandom});
    end
    host_memory[Target].add_slow(AtomicArea, AreaStride, 0, 40, 800, 1600);
    invalidate_atomic_cache(Target);

    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          tb_op op;
          for (int unsigned step = 0; step < Steps; step++) begin
            for (int unsigned k = 0; k <= SwapWords; k++) begin
              atomic(index, (step + k) % 3, Target, swap_words[k], AOP_CSWAP, k < SwapWords, 1'b1,
                     step + 1, step, op, 11);
              swaps.push_back(op);
            end
            for (int unsigned k = 0; k < 4; k++) begin
              atomic(index, k % 3, Target, evict_words[random_range(0, EvictWords-1)], AOP_ADD,
                     1'b1, chance(70), {$urandom, $urandom}, 0, op, 12);
            end
            for (int unsigned queue = 0; queue < 3; queue++) sw[index].ring(queue);
            wait_cycles(random_range(0, 60));
          end
          running--;
        end
      join_none
    end
    wait_all();
    wait_done("compare-swaps racing with evicting fetch-adds");

    // Each step of a word won at most once, and the word ends at its count of wins
    for (int unsigned k = 0; k <= SwapWords; k++) begin
      int unsigned width = (k < SwapWords) ? 8 : 4;
      bit won[Steps];
      int unsigned successes = 0;
      longint unsigned final_value = host_memory[Target].read_word(swap_words[k], width);
      foreach (swaps[s]) begin
        longint unsigned step = swaps[s].cmd.payload[64+:32];
        if (swaps[s].cmd.remote_addr != swap_words[k]) continue;
        if (swaps[s].status != ST_OK) begin
          tb_error($sformatf("%s: completed with %s", swaps[s].describe(), swaps[s].status.name()));
          continue;
        end
        if (swaps[s].fetched == step) begin
          if (won[step])
            tb_error($sformatf("word 0x%0h: two compare-swaps won step %0d", swap_words[k], step));
          won[step] = 1'b1;
          successes++;
        end else if (swaps[s].fetched > Steps) begin
          tb_error(
              $sformatf(
              "%s: fetched 0x%0h, which the word never held", swaps[s].describe(), swaps[s].fetched
              ));
        end
      end
      if (final_value != successes) begin
        tb_error($sformatf(
                 "word 0x%0h ends at %0d after %0d winning compare-swaps",
                 swap_words[k],
                 final_value,
                 successes
                 ));
      end else begin
        tb_info($sformatf("word 0x%0h: %0d compare-swaps won", swap_words[k], successes));
      end
    end
    sw[Target].read_reg(sw[Target].window_addr(WIN_ATOMIC, AtoRegStatus), status);
    tb_info($sformatf(
            "node%0d atomic cache: %0d valid lines of %0d, %0d words touched",
            node_of(
                Target
            ),
            status[7:0],
            CacheLines,
            SwapWords + 1 + EvictWords
            ));
  endtask

  // -------------------------------------------------------------------------------------------
  // SLVERR on one beat of a multi-beat put, on a source read or on a target write, under traffic
  task automatic full_slverr_beat(bit on_source);
    localparam int unsigned FirstCounter = 4;
    trm_status_e status = on_source ? ST_POISON : ST_TARGET_WRITE;
    tb_op failing[$];
    tb_op clean[$];
    tb_op op;
    trm_cmd_t cmd;
    longint unsigned success_before[$];
    longint unsigned failure_before[$];
    int unsigned failures_before = model.failures_seen;
    if (!full_size("full SLVERR")) return;

    // One faulting beat each: inside a 4-beat burst, in a middle segment, on the last beat
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned initiator = k;
      int unsigned target = (k + 2) % NumEngines;
      addr_t beat;
      cmd = prepare_put(initiator, 1, target, 3 * PageBytes, FirstCounter + k, 1'b0);
      case (k)
        0: begin
          cmd.length = 4 * LineBytes;
          beat = 2 * LineBytes;
        end
        1: begin
          cmd.length = 3 * PageBytes;
          beat = second_segment_offset(cmd, 1024);
        end
        default: begin
          cmd.length = 2 * PageBytes + 100;
          beat = cmd.length - 1;
        end
      endcase
      if (on_source) begin
        host_memory[initiator].add_error((cmd.local_addr + beat) & ~addr_t'(LineBytes - 1),
                                         LineBytes, AxiSlvErr, 1'b1, 1'b0);
      end else begin
        host_memory[target].add_error((cmd.remote_addr + beat) & ~addr_t'(LineBytes - 1), LineBytes,
                                      AxiSlvErr, 1'b0, 1'b1);
      end
      sw[initiator].post(1, cmd, op);
      failing.push_back(op);
    end
    foreach (failing[k]) begin
      longint unsigned success_value;
      longint unsigned failure_value;
      sw[failing[k].engine].read_counter(failing[k].cmd.counter.index, success_value,
                                         failure_value);
      success_before.push_back(success_value);
      failure_before.push_back(failure_value);
    end

    // Clean puts and gets on every engine, also on the failing puts' queues and targets
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned k = 0; k < 12; k++) begin
        int unsigned target = random_range(0, NumEngines - 1);
        if (k % 3 == 2) get(engine, k % 3, target, random_length(12000), op, 2);
        else put(engine, k % 3, target, random_length(12000), op, 2);
        clean.push_back(op);
      end
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned queue = 0; queue < 3; queue++) sw[engine].ring(queue);
    end
    wait_ops_within(failing, "puts with one faulting beat", 40000);
    wait_done("clean traffic beside them");
    wait_cycles(1000);

    // Exactly one failure each, with the specified status, and nothing else failed
    foreach (failing[k]) begin
      longint unsigned success_value;
      longint unsigned failure_value;
      if (failing[k].status != status) begin
        tb_error($sformatf(
                 "%s: completed with %s, expected %s",
                 failing[k].describe(),
                 failing[k].status.name(),
                 status.name()
                 ));
      end
      sw[failing[k].engine].read_counter(failing[k].cmd.counter.index, success_value,
                                         failure_value);
      if (success_value != success_before[k] || failure_value != failure_before[k] + 1) begin
        tb_error($sformatf(
                 "%s: counter moved by %0d successes and %0d failures, expected one failure",
                 failing[k].describe(),
                 success_value - success_before[k],
                 failure_value - failure_before[k]
                 ));
      end
    end
    if (failures_of(clean, ST_OK) != clean.size()) begin
      tb_error($sformatf(
               "%0d of %0d clean operations succeeded", failures_of(clean, ST_OK), clean.size()));
    end
    if (model.failures_seen - failures_before != failing.size()) begin
      tb_error(
          $sformatf(
          "%0d failure events, expected %0d", model.failures_seen - failures_before, failing.size()
          ));
    end
    tb_info($sformatf(
            "%0d puts failed once with %s, %0d clean operations succeeded",
            failing.size(),
            status.name(),
            clean.size()
            ));
  endtask

  // -------------------------------------------------------------------------------------------
  // Reset one node alone under traffic, offer a transfer on every input in the first cycle after
  // its reset ends, and check that the others treat it as a failed destination
  task automatic reset_node(int unsigned victim);
    localparam int unsigned Limit = 5000;
    int unsigned named = (victim + 2) % NumEngines;
    int unsigned sender = (victim + 1) % NumEngines;
    int unsigned accepted_before[NumEngines];
    int unsigned open_toward = 0;
    int unsigned open_own = 0;
    tb_op toward[$];
    tb_op probes[$];
    tb_op op;
    tb_packet request = new();
    trm_pkt_hdr_t hdr = '0;
    bit [95:0] key;
    bit [31:0] value;
    axi_resp_t resp;
    bit failed;
    int unsigned waited = 0;

    // The victim posts its own work, then traffic runs in every direction, some of it to the victim
    check_active = 1'b1;
    traffic_round(victim, victim, 2);
    for (int unsigned k = 1; k < NumEngines; k++) begin
      put(victim, 3, (victim + k) % NumEngines, random_range(40000, 60000), op, 7);
    end
    sw[victim].ring(3);
    traffic_running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      if (engine == int'(victim)) continue;
      traffic_running++;
      fork
        begin
          traffic_round(index, victim, 6);
          traffic_running--;
        end
      join_none
    end
    wait_cycles(800);

    // The victim has work in flight both ways
    foreach (model.ops[k]) begin
      if (model.ops[k].engine == victim) open_own++;
      else if (model.ops[k].target == int'(victim)) begin
        open_toward++;
        toward.push_back(model.ops[k]);
      end
    end
    tb_info($sformatf(
            "node%0d: %0d own operations and %0d toward it open before its reset",
            node_of(
                victim
            ),
            open_own,
            open_toward
            ));
    if (open_own == 0 || open_toward == 0) begin
      tb_error($sformatf("node%0d was not in mid-traffic when reset", node_of(victim)));
    end

    // Reset the victim alone, with host readies and fabric beats offered without gaps
    for (int engine = 0; engine < NumEngines; engine++) begin
      accepted_before[engine] = fail_notices_accepted[engine];
    end
    avoid_target = victim;
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.ar_ready_percent = 100;
    knobs.fabric_valid_percent = 100;
    tb_info($sformatf("resetting node%0d under traffic", node_of(victim)));
    sw[victim].halt();
    sw[victim].bus_idle();
    @(posedge ctrl.clk_i);
    ctrl.rst_n[victim] <= 1'b0;
    wait_cycles(ResetCycles);
    sw[victim].forget();
    ctrl.rst_n[victim] <= 1'b1;

    // Between the edge that releases the reset and the next one, offer a register write, a
    // request and a failure notice naming another node
    @(negedge ctrl.clk_i);
    fabric_add_notice(victim, node_of(named));
    hdr.pkt_type = PKT_PUT;
    hdr.flags.last_segment = 1'b1;
    hdr.flags.inline_data = 1'b1;
    hdr.src_node = 16'(node_of(sender));
    hdr.dst_node = 16'(node_of(victim));
    hdr.tag = '{gen: '1, tag: '1};
    hdr.remote_addr = TargetArea;
    hdr.rkey = '{check: '0, index: '1};
    hdr.length = 8;
    request.data.push_back('0);
    request.data[0][HdrW-1:0] = hdr;
    request.data[0][HdrW+:64] = {$urandom, $urandom};
    request.keep.push_back('1);
    request.poison.push_back(1'b0);
    request.dest.push_back(16'(node_of(victim)));
    request.serial = 32'hFFFF_0000 + victim;
    request.source = sender;
    request.destination = victim;
    request.traffic_class = ClassRequest;
    fabric_deliver(request);

    // The answer goes to a stale session of the sender, which never asked
    fork
      begin
        @(posedge ctrl.clk_i);
        @(negedge ctrl.clk_i);
        request.source_session += 1000;
        if (fabric_offers(victim) != 2'b11 || sw[victim].vif.awvalid !== 1'b1) begin
          tb_error($sformatf(
                   "not every input is offered in the first cycle (fabric %b, awvalid %b)",
                   fabric_offers(
                       victim
                   ),
                   sw[victim].vif.awvalid
                   ));
        end
      end
    join_none
    key = monitor.request_key(16'(node_of(sender)), hdr.tag, hdr.remote_addr);
    sw[victim].axil_write(sw[victim].window_addr(WIN_GLOBAL, RegIdleLimit), 32'd40, resp, 1'b1);
    if (resp != AxiOkay) tb_error($sformatf("first register write got response %0d", resp));
    sw[victim].axil_read(sw[victim].window_addr(WIN_GLOBAL, RegIdleLimit), value, resp, 1'b1);
    if (resp != AxiOkay || value != 40) begin
      tb_error($sformatf(
               "IDLE_LIMIT reads 0x%0h with response %0d after the first write", value, resp));
    end
    set_default_knobs();
    while ((fail_notices_accepted[victim] == accepted_before[victim] || !delivered(
        node_of(sender), node_of(victim), hdr.remote_addr
    ) || monitor.open_requests.exists(
        key
    )) && waited < Limit) begin
      wait_cycles(1);
      waited++;
    end
    if (fail_notices_accepted[victim] == accepted_before[victim]) begin
      tb_error("the notice offered in the first cycle was never taken");
    end
    if (!delivered(node_of(sender), node_of(victim), hdr.remote_addr)) begin
      tb_error("the request offered in the first cycle was never taken");
    end else if (monitor.open_requests.exists(key)) begin
      tb_error("the request offered in the first cycle was never answered");
    end
    sw[victim].read_fail_bit(node_of(named), failed);
    if (!failed)
      tb_error($sformatf(
               "node%0d: FAIL_MAP does not mark node%0d after the notice",
               node_of(
                   victim
               ),
               node_of(
                   named
               )
               ));

    // Every other engine takes a failure notice for the victim and marks it
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == int'(victim)) continue;
      waited = 0;
      while (fail_notices_accepted[engine] == accepted_before[engine] && waited < Limit) begin
        wait_cycles(10);
        waited += 10;
      end
      if (fail_notices_accepted[engine] == accepted_before[engine]) begin
        tb_error(
            $sformatf(
            "node%0d took no failure notice for the reset node%0d", node_of(engine), node_of(victim)
            ));
      end
      sw[engine].read_fail_bit(node_of(victim), failed);
      if (!failed)
        tb_error(
            $sformatf(
            "node%0d: FAIL_MAP does not mark the reset node%0d", node_of(engine), node_of(victim)));
    end

    // Operations to it complete as failed without a packet, and those in flight complete
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == int'(victim)) continue;
      put(engine, 3, victim, random_range(64, 3000), op, 13);
      probes.push_back(op);
      sw[engine].ring(3);
    end
    wait_ops(probes, "operations to the reset node");
    foreach (probes[k]) begin
      expect_status(probes[k], ST_DEST_FAILED);
      if (request_cycle(probes[k]) >= 0) begin
        tb_error($sformatf("%s: sent a request to the node marked failed", probes[k].describe()));
      end
    end
    wait_ops_within(toward, "operations that were in flight to the reset node", 20000);
    tb_info($sformatf(
            "of %0d operations in flight to node%0d: %0d DEST_FAILED, %0d OK",
            toward.size(),
            node_of(
                victim
            ),
            failures_of(
                toward, ST_DEST_FAILED
            ),
            failures_of(
                toward, ST_OK
            )
            ));

    // The node comes back, the others clear it, and traffic runs both ways
    bring_up(victim);
    sw[victim].fail_clear(node_of(named));
    while (traffic_running != 0) wait_cycles(1);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine != int'(victim)) sw[engine].fail_clear(node_of(victim));
    end
    avoid_target = -1;
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          mixed_traffic(index, 2, 1'b1);
          running--;
        end
      join_none
    end
    wait_all();
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == int'(victim)) continue;
      put(engine, 3, victim, random_range(64, 6000), op, 7);
      sw[engine].ring(3);
    end
    wait_done($sformatf("traffic after the reset of node%0d", node_of(victim)));
  endtask
endclass
