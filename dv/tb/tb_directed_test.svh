// Directed top-level scenarios

// Hand the fabric a failure notice for an engine, as the transport would
function automatic void fabric_add_notice(int unsigned engine, int unsigned node);
  u_fabric.fail_notices[engine].push_back(node);
endfunction

// Queue a whole packet for delivery to an engine in the current session of both ends
// Request valid and failure notice valid that the fabric offers an engine
function automatic bit [1:0] fabric_offers(int unsigned engine);
  return {u_fabric.req_rx_valid_o[engine], u_fabric.fail_valid_o[engine]};
endfunction

function automatic void fabric_deliver(tb_packet packet);
  packet.destination_session = u_fabric.session[packet.destination];
  packet.source_session = u_fabric.session[packet.source];
  packet.request_session = -1;
  packet.due = 0;
  u_fabric.pending[packet.traffic_class][packet.destination].push_back(packet);
endfunction

class tb_directed_test extends tb_mixed_test;
  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "queue_disable_drain": queue_disable_drain();
      "trigger_thresholds": trigger_thresholds();
      "atomic_all_ops": atomic_all_ops();
      "get_error_beat": get_error_beat();
      "dest_failure_outstanding": dest_failure_outstanding();
      "release_backlog": release_backlog();
      "first_cycle_access": first_cycle_access();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // Wait until a request of an operation has left, and say whether it did
  task automatic wait_request(tb_op op, int unsigned limit, output bit sent);
    int unsigned waited = 0;
    addr_t count = (op.cmd.opcode == OP_ATOMIC) ? 1 : op.cmd.length;
    while (monitor.first_request(
        node_of(op.engine), op.cmd.dest, op.cmd.remote_addr, count
    ) < 0 && waited < limit) begin
      wait_cycles(10);
      waited += 10;
    end
    sent = monitor.first_request(node_of(op.engine), op.cmd.dest, op.cmd.remote_addr, count) >= 0;
  endtask

  function automatic longint request_cycle(tb_op op);
    addr_t count = (op.cmd.opcode == OP_ATOMIC) ? 1 : op.cmd.length;
    return monitor.first_request(node_of(op.engine), op.cmd.dest, op.cmd.remote_addr, count);
  endfunction

  // Last request sent from one node to another
  function automatic longint last_request(int unsigned initiator, int unsigned target);
    longint last = -1;
    foreach (monitor.requests_sent_at[k]) begin
      if (monitor.requests_sent_at[k].initiator == initiator &&
          monitor.requests_sent_at[k].target == target &&
          longint'(monitor.requests_sent_at[k].cycle) > last) begin
        last = monitor.requests_sent_at[k].cycle;
      end
    end
    return last;
  endfunction

  // A request from one node to a remote address was delivered
  function automatic bit delivered(int unsigned initiator, int unsigned target, addr_t remote);
    foreach (monitor.requests_delivered_at[k]) begin
      if (monitor.requests_delivered_at[k].initiator == initiator &&
          monitor.requests_delivered_at[k].target == target &&
          monitor.requests_delivered_at[k].remote == remote) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void expect_status(tb_op op, trm_status_e status);
    if (!op.completed) begin
      tb_error($sformatf("%s: not completed, expected %s", op.describe(), status.name()));
    end else if (op.status != status) begin
      tb_error($sformatf(
               "%s: completed with %s, expected %s", op.describe(), op.status.name(), status.name()
               ));
    end
  endfunction

  // Triggered inline put of a few bytes
  task automatic triggered_inline(int unsigned engine, int unsigned queue, int unsigned target,
                                  int unsigned counter, longint unsigned threshold,
                                  output tb_op op);
    trm_cmd_t cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, 3, 1'b1);
    cmd.length = random_range(1, 16);
    cmd.remote_addr = allocate(AreaTarget, target, cmd.length, 255);
    model.fill_random(target, cmd.remote_addr, cmd.length);
    cmd.rkey = sw[target].rkey(RegionMain);
    for (int unsigned k = 0; k < cmd.length; k++) cmd.payload[8*k+:8] = 8'($urandom);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(counter);
    sw[engine].post(queue, cmd, op);
  endtask

  task automatic counter_op(int unsigned engine, int unsigned queue, int unsigned counter,
                            longint unsigned value, bit set);
    trm_cmd_t cmd = command(set ? OP_CTR_SET : OP_CTR_ADD, 0, 0, -1, 1'b0);
    tb_op op;
    cmd.counter.index = 11'(counter);
    cmd.payload[63:0] = value;
    sw[engine].post(queue, cmd, op);
  endtask

  // Bytes that a command changes when it takes effect: the target data of a put or atomic, and
  // the local data of a get or a fetching atomic
  function automatic void effect_bytes(tb_op op, ref byte unsigned data[]);
    byte unsigned fetched[];
    int unsigned  size;
    case (op.cmd.opcode)
      OP_PUT, OP_PUT_INLINE: begin
        host_memory[op.target].read_bytes(op.cmd.remote_addr, op.cmd.length, data);
      end
      OP_GET:  host_memory[op.engine].read_bytes(op.cmd.local_addr, op.cmd.length, data);
      OP_ATOMIC: begin
        host_memory[op.target].read_bytes(op.cmd.remote_addr, 8, data);
        if (op.cmd.atomic_op.fetch) begin
          host_memory[op.engine].read_bytes(op.cmd.local_addr, 8, fetched);
          size = data.size();
          data = new[size + fetched.size()] (data);
          foreach (fetched[k]) data[size+k] = fetched[k];
        end
      end
      default: data = new[0];
    endcase
  endfunction

  // -------------------------------------------------------------------------------------------
  // Queue disable under traffic: issued operations complete, a kept head is cancelled, commands
  // given back never take effect, the disabled event follows every completion and carries the
  // final consumer index, a doorbell is ignored and the queue works again once enabled
  task automatic queue_disable_drain();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 5;
    localparam int unsigned ErrorEventQueue = 6;
    localparam int unsigned OpsEventQueue = Queue % TestEventQueues;
    localparam int unsigned Slow = 1;
    localparam int unsigned Other = 2;
    localparam int unsigned Counter = 9;
    tb_software software = sw[Initiator];
    addr_t ops_ring = EventArea + OpsEventQueue * AreaStride;
    addr_t error_ring = EventArea + ErrorEventQueue * AreaStride;
    tb_op issued[$];
    tb_op behind[$];
    tb_op background[$];
    tb_op untaken[$];
    tb_op op;
    trm_cmd_t cmd;
    byte unsigned original_data[$][];
    bit [31:0] status;
    bit [31:0] producer_before;
    bit [31:0] consumer_before;
    bit [31:0] consumer_final;
    bit sent;
    longint unsigned disabled_cycle;
    longint unsigned first;
    longint unsigned last;
    longint unsigned disabled_landing;
    longint unsigned completion_landing = 0;
    int unsigned polls = 0;
    int unsigned cancelled = 0;
    longint unsigned success_count;
    longint unsigned failure_count;

    software.setup_event_queue(ErrorEventQueue, error_ring, 4, 1, 0, 1'b1);
    software.setup_event_queue(OpsEventQueue, ops_ring, EventRingLog2, 1, 0, 1'b1);
    software.setup_queue(Queue, RingArea + Queue * AreaStride, RingLog2, ErrorEventQueue);
    host_memory[Slow].add_slow(TargetArea, TargetLength, 0, 0, 1500, 2000);

    // Four slow puts, a fence, then commands that wait behind it
    for (int unsigned k = 0; k < 4; k++) begin
      put(Initiator, Queue, Slow, random_range(500, 3000), op, Counter);
      issued.push_back(op);
    end
    fence(Initiator, Queue, op);
    behind.push_back(op);
    put(Initiator, Queue, Slow, 700, op, Counter);
    behind.push_back(op);
    get(Initiator, Queue, Other, 900, op, Counter);
    behind.push_back(op);
    inline_put(Initiator, Queue, Other, 12, op, Counter);
    behind.push_back(op);
    atomic(Initiator, Queue, Other, atomic_word(Other, 5), AOP_ADD, 1'b1, 1'b1, 3, 0, op, Counter);
    behind.push_back(op);
    put(Initiator, Queue, Other, 5000, op, Counter);
    behind.push_back(op);
    quiet(Initiator, Queue, op);
    behind.push_back(op);
    software.post(Queue, command(OP_NOP, 0, OpsEventQueue, Counter, 1'b1), op);
    behind.push_back(op);
    foreach (behind[k]) begin
      byte unsigned data[];
      effect_bytes(behind[k], data);
      original_data.push_back(data);
    end
    invalidate_atomic_cache(Other);
    software.ring(Queue);

    // Other queues keep going meanwhile
    for (int unsigned k = 0; k < 6; k++) begin
      put(Initiator, 0, Other + k % 2, random_range(100, 6000), op, 10);
      background.push_back(op);
    end
    software.ring(0);

    // Disable once the slow puts have left
    foreach (issued[k]) begin
      wait_request(issued[k], 5000, sent);
      if (!sent) tb_error($sformatf("%s: never sent", issued[k].describe()));
    end
    foreach (behind[k]) begin
      model.forget_effects(behind[k]);
      behind[k].allow(ST_CANCELLED);
    end
    tb_info("disabling the queue with four puts in flight and seven commands behind a fence");
    software.write_reg(software.queue_reg(Queue, QRegControl), {16'd0, 8'(ErrorEventQueue), 8'd0});
    software.read_reg(software.queue_reg(Queue, QRegStatus), status);
    if (status[1:0] != QST_DRAINING || !status[8]) begin
      tb_error($sformatf("STATUS 0x%0h right after the disable, expected draining and busy", status
               ));
    end

    // Wait for the drain, and check that nothing of the queue leaves afterwards
    do begin
      wait_cycles(20);
      software.read_reg(software.queue_reg(Queue, QRegStatus), status);
      polls++;
    end while ((status[1:0] != QST_DISABLED || status[8]) && polls < 1000);
    disabled_cycle = cycle;
    if (status[1:0] != QST_DISABLED || status[8]) begin
      tb_error($sformatf("STATUS 0x%0h after %0d polls, never disabled", status, polls));
    end
    software.read_reg(software.queue_reg(Queue, QRegConsumer), consumer_final);
    tb_info($sformatf(
            "queue disabled by cycle %0d with CONSUMER %0d", disabled_cycle, consumer_final[15:0]));
    if (16'(consumer_final[15:0] - issued[0].ring_index) < 16'(issued.size()) ||
        16'(consumer_final[15:0] - issued[0].ring_index) > 16'(issued.size() + behind.size())) begin
      tb_error($sformatf(
               "CONSUMER %0d after the drain, expected %0d to %0d",
               consumer_final[15:0],
               16'(issued[0].ring_index + issued.size()),
               16'(issued[0].ring_index + issued.size() + behind.size())
               ));
    end
    wait_cycles(3000);
    software.poll_once();

    // Issued puts completed normally, and every command before CONSUMER completed once
    foreach (issued[k]) expect_status(issued[k], ST_OK);
    foreach (behind[k]) begin
      longint sent_cycle = request_cycle(behind[k]);
      byte unsigned data[];
      effect_bytes(behind[k], data);

      // Check that commands at or after CONSUMER did nothing at all
      if (model.unfetched(behind[k], consumer_final[15:0])) begin
        untaken.push_back(behind[k]);
        if (behind[k].completed) begin
          tb_error($sformatf(
                   "%s: completed with %s, but lies at or after CONSUMER %0d",
                   behind[k].describe(),
                   behind[k].status.name(),
                   consumer_final[15:0]
                   ));
        end
        if (sent_cycle >= 0) begin
          tb_error(
              $sformatf(
              "%s: not taken, but its request left in cycle %0d", behind[k].describe(), sent_cycle
              ));
        end
        if (data != original_data[k]) begin
          tb_error($sformatf("%s: not taken, but wrote", behind[k].describe()));
        end
        continue;
      end

      if (!behind[k].completed) begin
        tb_error($sformatf(
                 "%s: before CONSUMER %0d, but no completion after the queue was disabled",
                 behind[k].describe(),
                 consumer_final[15:0]
                 ));
        continue;
      end
      if (sent_cycle >= 0 && sent_cycle > longint'(disabled_cycle)) begin
        tb_error($sformatf(
                 "%s: request left in cycle %0d, after the queue was disabled in %0d",
                 behind[k].describe(),
                 sent_cycle,
                 disabled_cycle
                 ));
      end
      if (behind[k].status != ST_CANCELLED) continue;
      cancelled++;
      if (sent_cycle >= 0) begin
        tb_error(
            $sformatf(
            "%s: cancelled, but its request left in cycle %0d", behind[k].describe(), sent_cycle));
      end
      if (data != original_data[k]) begin
        tb_error($sformatf("%s: cancelled, but wrote", behind[k].describe()));
      end
    end
    tb_info($sformatf(
            "%0d of %0d commands behind the fence were cancelled and %0d never taken",
            cancelled,
            behind.size(),
            untaken.size()
            ));
    if (cancelled == 0) tb_error("no command was cancelled, so the buffered case was not reached");

    // Take the commands that were never taken out of the model, since they never complete
    model.drop_unfetched_atomics(Initiator, Queue, consumer_final[15:0]);
    foreach (untaken[k]) model.retire(untaken[k]);

    // Check that the counter saw the completions and nothing of the untaken commands
    software.read_counter(Counter, success_count, failure_count);
    if (success_count != model.success[Initiator][Counter] ||
        failure_count != model.failure[Initiator][Counter]) begin
      tb_error($sformatf(
               "counter %0d: success %0d failure %0d after the drain, expected %0d and %0d",
               Counter,
               success_count,
               failure_count,
               model.success[Initiator][Counter],
               model.failure[Initiator][Counter]
               ));
    end

    // One disabled event, written after every completion of the queue
    if (count_disabled_events(Initiator, Queue) != 1) begin
      tb_error($sformatf(
               "%0d queue disabled events, expected 1", count_disabled_events(Initiator, Queue)));
    end else begin
      trm_event_t entry = trm_event_t'(host_memory[Initiator].read_line(error_ring));
      if (entry.event_type != EV_QUEUE_DISABLED || entry.queue != Queue) begin
        tb_error("the error event queue does not hold the queue disabled event in its first slot");
      end else if (entry.ring_index != consumer_final[15:0]) begin
        tb_error($sformatf(
                 "the queue disabled event carries ring index %0d, CONSUMER reads %0d",
                 entry.ring_index,
                 consumer_final[15:0]
                 ));
      end
    end
    void'(host_memory[Initiator].landing_span(error_ring, LineBytes, first, disabled_landing));
    for (int unsigned slot = 0; slot < 16; slot++) begin
      if (host_memory[Initiator].landing_span(
              ops_ring + slot * LineBytes, LineBytes, first, last
          ) && last > completion_landing) begin
        completion_landing = last;
      end
    end
    tb_info($sformatf(
            "last completion event landed in cycle %0d, disabled event in %0d",
            completion_landing,
            disabled_landing
            ));
    if (completion_landing >= disabled_landing) begin
      tb_error("a completion event of the queue landed after its queue disabled event");
    end

    // A doorbell to the disabled queue is ignored: a no-operation in the ring never completes
    software.read_reg(software.queue_reg(Queue, QRegProducer), producer_before);
    software.read_reg(software.queue_reg(Queue, QRegConsumer), consumer_before);
    cmd = command(OP_NOP, 0, OpsEventQueue, -1, 1'b1);
    model.host_store_line(
        Initiator,
        RingArea + Queue * AreaStride + (producer_before[15:0] % (1 << RingLog2)) * LineBytes,
        line_t'(cmd));
    software.write_reg(software.window_addr(WIN_DOORBELL, Queue * PageBytes),
                       32'(producer_before[15:0] + 16'd1));
    wait_cycles(1500);
    software.expect_reg(software.queue_reg(Queue, QRegProducer), producer_before,
                        "PRODUCER after a doorbell to the disabled queue");
    software.expect_reg(software.queue_reg(Queue, QRegConsumer), consumer_before,
                        "CONSUMER after a doorbell to the disabled queue");
    software.poll_once();

    // Enable again: indexes restart and new work completes
    software.setup_queue(Queue, RingArea + Queue * AreaStride, RingLog2, ErrorEventQueue);
    software.expect_reg(software.queue_reg(Queue, QRegProducer), 0, "PRODUCER after enabling");
    software.expect_reg(software.queue_reg(Queue, QRegConsumer), 0, "CONSUMER after enabling");
    software.read_reg(software.queue_reg(Queue, QRegStatus), status);
    if (status[1:0] != QST_ACTIVE) tb_error($sformatf("STATUS 0x%0h after enabling", status));
    put(Initiator, Queue, Slow, 300, op, Counter);
    get(Initiator, Queue, Other, 300, op, Counter);
    inline_put(Initiator, Queue, Other, 20, op, Counter);
    software.ring(Queue);
    wait_done("work on the queue enabled again, and the other queue");
    foreach (background[k]) expect_status(background[k], ST_OK);
  endtask

  // -------------------------------------------------------------------------------------------
  // One update crossing several thresholds, equal thresholds in posting order, posts whose
  // threshold has passed, and a set right behind an update that made many posts due
  task automatic trigger_thresholds();
    localparam int unsigned Initiator = 0;
    localparam int unsigned PostQueue = 1;
    localparam int unsigned CounterQueue = 2;
    localparam int unsigned Crossed = 12;
    localparam int unsigned Raced = 13;
    localparam int unsigned Quiet = 1500;
    longint unsigned thresholds[9] = '{103, 101, 105, 102, 104, 110, 107, 107, 107};
    tb_op crossing[$];
    tb_op due[$];
    tb_op raced[$];
    tb_op later[$];
    tb_op op;
    longint unsigned rung;
    longint previous;
    bit [31:0] low;
    bit [31:0] high;

    sw[Initiator].set_counter(Crossed, 100, 0);
    sw[Initiator].set_counter(Raced, 190, 0);

    // Nine posts out of order, none due yet
    foreach (thresholds[k]) begin
      triggered_inline(Initiator, PostQueue, 1 + k % 2, Crossed, thresholds[k], op);
      crossing.push_back(op);
    end
    sw[Initiator].ring(PostQueue);
    wait_cycles(Quiet);
    foreach (crossing[k]) begin
      if (request_cycle(crossing[k]) >= 0) begin
        tb_error(
            $sformatf(
            "%s: left before its threshold %0d was reached", crossing[k].describe(), thresholds[k]
            ));
      end
    end

    // One add to 108 crosses eight thresholds and leaves 110 stored
    counter_op(Initiator, CounterQueue, Crossed, 8, 1'b0);
    rung = cycle;
    sw[Initiator].ring(CounterQueue);
    foreach (crossing[k]) if (thresholds[k] <= 108) due.push_back(crossing[k]);
    wait_ops(due, "eight posts released by one add");
    wait_cycles(Quiet);
    foreach (crossing[k]) begin
      longint sent = request_cycle(crossing[k]);
      if (thresholds[k] > 108 && sent >= 0) begin
        tb_error($sformatf(
                 "%s: threshold %0d left at a count of 108", crossing[k].describe(), thresholds[k]
                 ));
      end
      if (thresholds[k] <= 108 && sent >= 0 && sent < longint'(rung)) begin
        tb_error($sformatf(
                 "%s: left in cycle %0d, before the add was rung in %0d",
                 crossing[k].describe(),
                 sent,
                 rung
                 ));
      end
    end

    // Equal thresholds leave in posting order
    previous = -1;
    for (int unsigned k = 6; k < 9; k++) begin
      longint sent = request_cycle(crossing[k]);
      tb_info($sformatf("post %0d at threshold 107 left in cycle %0d", k - 5, sent));
      if (sent <= previous) begin
        tb_error($sformatf(
                 "%s: equal threshold left in cycle %0d, not after the one posted before it in %0d",
                 crossing[k].describe(),
                 sent,
                 previous
                 ));
      end
      previous = sent;
    end

    // Posts at or below the count issue at once, without another update
    triggered_inline(Initiator, PostQueue, 2, Crossed, 50, op);
    later.push_back(op);
    triggered_inline(Initiator, PostQueue, 1, Crossed, 108, op);
    later.push_back(op);
    sw[Initiator].ring(PostQueue);
    wait_ops(later, "posts whose threshold has passed");
    if (request_cycle(crossing[5]) >= 0) tb_error("threshold 110 left before the count reached it");
    counter_op(Initiator, CounterQueue, Crossed, 2, 1'b0);
    sw[Initiator].ring(CounterQueue);
    later = '{crossing[5]};
    wait_ops(later, "the post at 110 after an add of two");

    // Twenty posts, then an add that makes all due and a set to zero right behind it
    for (int unsigned k = 0; k < 20; k++) begin
      triggered_inline(Initiator, PostQueue, 1 + k % 3, Raced, 200 + (k * 7) % 20, op);
      raced.push_back(op);
    end
    sw[Initiator].ring(PostQueue);
    wait_cycles(Quiet);
    counter_op(Initiator, CounterQueue, Raced, 40, 1'b0);
    counter_op(Initiator, CounterQueue, Raced, 0, 1'b1);
    sw[Initiator].ring(CounterQueue);
    wait_ops(raced, "twenty posts made due by an add that a set follows");
    wait_cycles(200);
    sw[Initiator].read_reg(sw[Initiator].counter_reg(Raced, CtrRegSuccessLo), low);
    sw[Initiator].read_reg(sw[Initiator].counter_reg(Raced, CtrRegSuccessHi), high);
    if ({high, low} != 0) begin
      tb_error($sformatf("counter %0d holds %0d after the set to zero", Raced, {high, low}));
    end

    // After the set, a post above zero waits for the next add
    triggered_inline(Initiator, PostQueue, 3, Raced, 5, op);
    later = '{op};
    sw[Initiator].ring(PostQueue);
    wait_cycles(Quiet);
    if (op.completed || request_cycle(op) >= 0) tb_error("a post at 5 left at a count of zero");
    counter_op(Initiator, CounterQueue, Raced, 5, 1'b0);
    sw[Initiator].ring(CounterQueue);
    wait_ops(later, "the post at 5 after an add of five");
    wait_done("triggered posts");
  endtask

  // -------------------------------------------------------------------------------------------
  // Every atomic operation in both widths, fetching or not, on a miss, a hit and after eviction
  task automatic atomic_all_ops();
    localparam int unsigned Target = 1;
    localparam int unsigned Group = 4;
    localparam int unsigned Combinations = 11 * 4;
    int unsigned hits = 0;
    int unsigned refills = 0;
    check_fp_vectors("dv/tests/cases/atomic_fp/fp64.txt", 1'b1);
    check_fp_vectors("dv/tests/cases/atomic_fp/fp32.txt", 1'b0);
    invalidate_atomic_cache(Target);
    for (int unsigned base = 0; base < Combinations; base += Group) begin
      addr_t words[Group];
      trm_cmd_t cmds[Group][3];
      longint unsigned values[Group][4];
      int reads[Group][3];
      tb_op ops[Group][3];
      tb_op list[$];

      // Pick the initial values and the three commands of each word
      for (int unsigned g = 0; g < Group; g++) begin
        int unsigned combination = base + g;
        trm_aop_e operation = trm_aop_e'(combination / 4);
        bit wide = combination[0];
        bit fetch = combination[1];
        int unsigned width = wide ? 8 : 4;
        longint unsigned mask = wide ? '1 : 64'hFFFF_FFFF;
        longint unsigned start;
        if (operation == AOP_FADD) begin
          start = wide ? $realtobits(3.25) : 64'h4050_0000;
        end else begin
          start = {$urandom, $urandom} & mask;
        end
        words[g] = atomic_word(Target, 0) + (wide ? 0 : 4 * random_range(0, 1));
        model.expected[Target].write_word(words[g], start, width);
        host_memory[Target].write_word(words[g], start, width);
        values[g][0] = start;
        for (int unsigned step = 0; step < 3; step++) begin
          trm_cmd_t cmd = command(OP_ATOMIC, node_of(Target), step, 11, 1'b1);
          cmd.remote_addr = words[g];
          cmd.rkey = sw[Target].rkey(RegionMain);
          cmd.atomic_op.op = operation;
          cmd.atomic_op.wide = wide;
          cmd.atomic_op.fetch = fetch;
          cmd.payload[63:0] = (operation == AOP_FADD) ? fp_operand(wide) : {$urandom, $urandom};
          if (step == 1 && chance(50)) cmd.payload[width*8-1] = ~values[g][step][width*8-1];

          // Compare-swaps hit, miss, then hit again
          cmd.payload[127:64] = (step == 1) ? ~values[g][step] : values[g][step];
          if (fetch) begin
            cmd.local_addr = allocate(AreaLocal, step, 8, 0) + (wide ? 0 : 4 * random_range(0, 1));
            model.fill_random(step, cmd.local_addr & ~addr_t'(7), 8);
          end
          cmds[g][step] = cmd;
          values[g][step+1] = model.apply_atomic(cmd, values[g][step], width);
        end
      end
      invalidate_atomic_cache(Target);

      // Miss, hit, then a miss again after many other lines went through the cache
      for (int unsigned step = 0; step < 3; step++) begin
        list.delete();
        if (step == 2) begin
          tb_op evict[$];
          for (int unsigned k = 0; k < 3 * CacheLines; k++) begin
            tb_op op;
            atomic(3, k % 3, Target, atomic_word(Target, {$urandom, $urandom}), AOP_ADD, 1'b1, 1'b0,
                   1, 0, op, 12);
            evict.push_back(op);
          end
          for (int unsigned queue = 0; queue < 3; queue++) sw[3].ring(queue);
          wait_ops(evict, "fetch-adds on other lines");
        end
        for (int unsigned g = 0; g < Group; g++) begin
          reads[g][step] = host_memory[Target].reads.size();
          sw[step].post(step, cmds[g][step], ops[g][step]);
          list.push_back(ops[g][step]);
        end
        sw[step].ring(step);
        wait_ops(list, $sformatf("step %0d of operations %0d to %0d", step, base, base + Group - 1
                 ));

        // Value and fetched value exact, written through before the completion
        for (int unsigned g = 0; g < Group; g++) begin
          tb_op op = ops[g][step];
          int unsigned width = op.cmd.atomic_op.wide ? 8 : 4;
          longint unsigned stored = host_memory[Target].read_word(words[g], width);
          expect_status(op, ST_OK);
          if (stored != values[g][step+1]) begin
            tb_error($sformatf(
                     "%s %s: word holds 0x%0h, expected 0x%0h",
                     op.describe(),
                     op.cmd.atomic_op.op.name(),
                     stored,
                     values[g][step+1]
                     ));
          end
          if (op.cmd.atomic_op.fetch && op.fetched != values[g][step]) begin
            tb_error($sformatf(
                     "%s %s: fetched 0x%0h, expected 0x%0h",
                     op.describe(),
                     op.cmd.atomic_op.op.name(),
                     op.fetched,
                     values[g][step]
                     ));
          end
          if (step > 0) begin
            bit reread = 1'b0;
            for (int r = reads[g][step]; r < host_memory[Target].reads.size(); r++) begin
              if ((host_memory[Target].reads[r].addr >> LineShift) == (words[g] >> LineShift))
                reread = 1'b1;
            end
            if (step == 1 && !reread) hits++;
            if (step == 2 && reread) refills++;
          end
        end
      end
    end
    tb_info($sformatf(
            "%0d second operations hit the cache, %0d third ones refilled their line", hits, refills
            ));
    if (hits == 0) tb_error("no operation hit the atomic cache");
    if (refills == 0) tb_error("no line was refilled after eviction");
  endtask

  // -------------------------------------------------------------------------------------------
  // SLVERR and DECERR on exactly one beat of a target get read and of a local get-data write
  task automatic get_error_beat();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Target = 2;
    tb_op failing[$];
    trm_status_e expected[$];
    tb_op clean[$];
    tb_op op;
    trm_cmd_t cmd;
    for (int unsigned side = 0; side < 2; side++) begin
      // One 256-byte burst, faulting beat 0, 1, 2 or 3
      for (int unsigned beat = 0; beat < 4; beat++) begin
        axi_resp_t resp = (beat % 2) ? AxiDecErr : AxiSlvErr;
        cmd = prepare_get(Initiator, beat % 3, Target, 512, 4 + side, 1'b0);
        if (side == 0) begin
          cmd.remote_addr = (cmd.remote_addr + 255) & ~addr_t'(255);
          cmd.local_addr = cmd.local_addr + random_range(0, 63);
          cmd.length = 256;
          host_memory[Target].add_error(cmd.remote_addr + beat * LineBytes, LineBytes, resp, 1'b1,
                                        1'b0);
        end else begin
          cmd.local_addr = (cmd.local_addr + 255) & ~addr_t'(255);
          cmd.length = 256;
          host_memory[Initiator].add_error(cmd.local_addr + beat * LineBytes, LineBytes, resp, 1'b0,
                                           1'b1);
        end
        sw[Initiator].post(beat % 3, cmd, op);
        failing.push_back(op);
        expected.push_back(side == 0 ? ST_TARGET_READ : ST_LOCAL_WRITE);
      end

      // One beat inside the second segment of a long get
      cmd = prepare_get(Initiator, 3, Target, 9000, 4 + side, 1'b0);
      if (side == 0) begin
        host_memory[Target].add_error((cmd.remote_addr + second_segment_offset(cmd, 900
                                      )) & ~addr_t'(LineBytes - 1), LineBytes, AxiDecErr, 1'b1,
                                      1'b0);
      end else begin
        host_memory[Initiator].add_error((cmd.local_addr + second_segment_offset(cmd, 900
                                         )) & ~addr_t'(LineBytes - 1), LineBytes, AxiSlvErr, 1'b0,
                                         1'b1);
      end
      sw[Initiator].post(3, cmd, op);
      failing.push_back(op);
      expected.push_back(side == 0 ? ST_TARGET_READ : ST_LOCAL_WRITE);
    end

    // Clean gets beside them
    for (int unsigned k = 0; k < 4; k++) begin
      get(Initiator, k, Target, random_range(200, 9000), op, 6);
      clean.push_back(op);
    end
    for (int unsigned queue = 0; queue < TestQueues; queue++) sw[Initiator].ring(queue);
    wait_done("gets with one faulting beat");
    wait_ops_within(failing, "error events of the faulting gets", 20000);
    foreach (failing[k]) expect_status(failing[k], expected[k]);
    foreach (clean[k]) expect_status(clean[k], ST_OK);
  endtask

  // -------------------------------------------------------------------------------------------
  // A destination fails with puts with signal, gets and fetching atomics outstanding to it
  task automatic dest_failure_outstanding();
    localparam int unsigned Failed = 3;
    localparam int unsigned Queue = 2;
    tb_op outstanding[$];
    tb_op after[$];
    tb_op op;
    trm_cmd_t cmd;
    bit sent;
    int unsigned waited = 0;
    int unsigned failed_count = 0;
    longint unsigned failed_cycle;
    // Slow target writes hold the puts with signal, and slow local writes hold the get data and
    // fetched values that have come back
    host_memory[Failed].add_slow(TargetArea, AtomicArea - TargetArea, 0, 0, 2500, 3500);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine != Failed) host_memory[engine].add_slow(LocalArea, TargetLength, 0, 0, 5000, 6000);
    end
    invalidate_atomic_cache(Failed);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == Failed) continue;
      cmd = prepare_put_signal(
          engine,
          Queue,
          Failed,
          random_range(
              4500, 9000
          ),
          engine % 2,
          atomic_word(
              Failed, {$urandom, $urandom}
          ),
          {
            $urandom, $urandom
          },
          13
      );
      sw[engine].post(Queue, cmd, op);
      outstanding.push_back(op);
      get(engine, Queue, Failed, random_range(3000, 9000), op, 13);
      outstanding.push_back(op);
      for (int unsigned k = 0; k < 2; k++) begin
        atomic(engine, Queue, Failed, atomic_word(Failed, {$urandom, $urandom}),
               trm_aop_e'(random_range(0, 9)), k[0], 1'b1, {$urandom, $urandom}, 0, op, 13);
        outstanding.push_back(op);
      end
      put(engine, Queue, (engine + 1) % Failed, random_range(100, 5000), op, 14);
      sw[engine].ring(Queue);
    end
    foreach (outstanding[k]) begin
      wait_request(outstanding[k], 5000, sent);
      if (!sent) tb_error($sformatf("%s: never sent", outstanding[k].describe()));
    end

    // Let the get data and atomic responses arrive, so that their local writes are in flight at
    // the failure
    foreach (outstanding[k]) begin
      int unsigned get_wait = 0;
      if (!(outstanding[k].cmd.opcode inside {OP_GET, OP_ATOMIC})) continue;
      while (monitor.last_response(
          node_of(
              outstanding[k].engine
          ),
          node_of(
              Failed
          ),
          outstanding[k].cmd.remote_addr,
          (outstanding[k].cmd.opcode == OP_ATOMIC) ? 1 : outstanding[k].cmd.length
      ) < 0 && get_wait < 5000) begin
        wait_cycles(10);
        get_wait += 10;
      end
    end
    wait_cycles(50);
    foreach (outstanding[k]) begin
      if (outstanding[k].completed) begin
        tb_error($sformatf("%s: completed before the failure", outstanding[k].describe()));
      end
    end

    // Fail the node with every operation still unanswered
    tb_info($sformatf("failing node%0d", node_of(Failed)));
    sw[Failed].halt();
    model.isolate(Failed);
    fabric_fail_requests.push_back(Failed);
    failed_cycle = cycle;

    // The queues go on to the live nodes while the failed operations drain
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == Failed) continue;
      for (int unsigned k = 0; k < 3; k++) begin
        if (k == 1) get(engine, Queue, (engine + k) % Failed, random_range(100, 5000), op, 14);
        else put(engine, Queue, (engine + k) % Failed, random_range(100, 5000), op, 14);
        after.push_back(op);
      end
      put(engine, Queue, Failed, 100, op, 13);
      outstanding.push_back(op);
      sw[engine].ring(Queue);
    end
    wait_done("operations around the failed node");
    wait_cycles(3000);
    foreach (outstanding[k]) begin
      tb_op failed_op = outstanding[k];
      longint unsigned first;
      longint unsigned last;
      addr_t count = (failed_op.cmd.opcode == OP_ATOMIC) ? (failed_op.cmd.atomic_op.wide ? 8 : 4) :
          failed_op.cmd.length;
      expect_status(failed_op, ST_DEST_FAILED);
      if (failed_op.status == ST_DEST_FAILED) failed_count++;

      // No local write of a completed operation lands after its completion
      if (failed_op.cmd.opcode inside {OP_GET, OP_ATOMIC} && host_memory[failed_op.engine].landing_span(
              failed_op.cmd.local_addr, count, first, last
          ) && last > failed_op.completed_cycle) begin
        tb_error($sformatf(
                 "%s: a local write landed in cycle %0d, after its completion in %0d",
                 failed_op.describe(),
                 last,
                 failed_op.completed_cycle
                 ));
      end
    end
    foreach (after[k]) expect_status(after[k], ST_OK);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine == Failed) continue;
      if (last_request(node_of(engine), node_of(Failed)) > longint'(failed_cycle + 2000)) begin
        tb_error($sformatf(
                 "node%0d sent a request to node%0d long after the failure",
                 node_of(
                     engine
                 ),
                 node_of(
                     Failed
                 )
                 ));
      end
    end
    tb_info($sformatf("%0d outstanding operations failed with DEST_FAILED", failed_count));

    // Failed atomics may have updated their words, which the serial order cannot tell
    foreach (model.atomic_words[key]) begin
      if (model.atomic_words[key].target == Failed) model.atomic_words.delete(key);
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Many posts released at once into one queue whose next command is a post with a passed
  // threshold, while counter commands of other counters queue behind the releases
  task automatic release_backlog();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Released = 12;
    localparam int unsigned Passed = 13;
    localparam int unsigned Busy = 14;
    localparam int unsigned Other = 15;
    localparam int unsigned Posts = NumTriggered - 12;
    tb_software software = sw[Initiator];
    tb_op backlog[$];
    tb_op passed[$];
    tb_op op;
    trm_cmd_t cmd;
    longint unsigned rung;
    longint unsigned settled;
    bit [31:0] low;
    bit [31:0] high;
    software.set_counter(Released, 1000, 0);
    software.set_counter(Passed, 500, 0);
    software.set_counter(Busy, 0, 0);
    software.set_counter(Other, 0, 0);

    // Store the backlog from queue 1, then a post that has passed and more work behind it
    for (int unsigned k = 0; k < Posts; k++) begin
      cmd = prepare_put(Initiator, 1, 1 + k % 3, random_range(64, 2000), 3);
      cmd.flags.triggered = 1'b1;
      cmd.payload[PayThresholdLsb+:64] = 1001 + random_range(0, Posts - 1);
      cmd.payload[PayTriggerCounterLsb+:16] = 16'(Released);
      software.post(1, cmd, op);
      backlog.push_back(op);
    end
    software.ring(1);
    wait_cycles(2000);
    cmd = prepare_put(Initiator, 1, 2, 300, 3);
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = 400;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(Passed);
    software.post(1, cmd, op);
    passed.push_back(op);
    put(Initiator, 1, 3, 500, op, 3);
    passed.push_back(op);
    fence(Initiator, 1, op);
    passed.push_back(op);
    inline_put(Initiator, 1, 3, 8, op, 3);
    passed.push_back(op);

    // Release the whole backlog, with more passed posts and counter commands right behind
    counter_op(Initiator, 2, Released, Posts, 1'b0);
    for (int unsigned k = 0; k < 10; k++) begin
      cmd = prepare_put(Initiator, 3, 1 + k % 3, random_range(64, 600), 3);
      cmd.flags.triggered = 1'b1;
      cmd.payload[PayThresholdLsb+:64] = 500 - k;
      cmd.payload[PayTriggerCounterLsb+:16] = 16'(Passed);
      software.post(3, cmd, op);
      passed.push_back(op);
      counter_op(Initiator, 3, Busy, k + 1, 1'b0);
      counter_op(Initiator, 2, Other, k + 1, 1'b0);
    end
    counter_op(Initiator, 2, Other, 77, 1'b1);
    rung = cycle;
    software.ring(2);
    software.ring(1);
    software.ring(3);

    // The counter commands are only delayed
    do begin
      software.read_reg(software.counter_reg(Other, CtrRegSuccessLo), low);
      software.read_reg(software.counter_reg(Other, CtrRegSuccessHi), high);
    end while ({high, low} != 77 && cycle < rung + 100000);
    settled = cycle;
    if ({high, low} != 77) begin
      tb_error($sformatf(
               "counter %0d holds %0d, the counter commands behind the releases never landed",
               Other,
               {
                 high, low
               }
               ));
    end
    tb_info($sformatf(
            "counter commands behind %0d releases landed within %0d cycles", Posts, settled - rung
            ));
    wait_ops(backlog, "the released backlog");
    wait_ops(passed, "the passed posts and the work behind them");
    tb_info($sformatf(
            "%0d releases and %0d passed posts completed %0d cycles after the add",
            backlog.size(),
            passed.size(),
            cycle - rung
            ));
    wait_done("release backlog");
  endtask

  // -------------------------------------------------------------------------------------------
  // Every input port of an engine offers a transfer from the first cycle after its reset ends
  task automatic first_cycle_access();
    localparam int unsigned Victim = 1;
    localparam int unsigned Sender = 0;
    localparam int unsigned Named = 3;
    // A notice waits for the failed-node map's clear of 2,048 cycles after reset
    localparam int unsigned Limit = 5000;
    tb_software software = sw[Victim];
    tb_packet request = new();
    trm_pkt_hdr_t hdr = '0;
    bit [95:0] key;
    int unsigned accepted_before;
    int unsigned waited = 0;
    bit failed;
    bit [31:0] value;
    axi_resp_t resp;
    tb_op op;

    // Host ports ready at once, fabric beats without gaps
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.ar_ready_percent = 100;
    knobs.fabric_valid_percent = 100;
    software.halt();
    software.bus_idle();
    @(posedge ctrl.clk_i);
    ctrl.rst_n[Victim] <= 1'b0;
    wait_cycles(ResetCycles);
    software.forget();
    ctrl.rst_n[Victim] <= 1'b1;

    // Between the edge that releases the reset and the next one, offer everything
    @(negedge ctrl.clk_i);
    accepted_before = fail_notices_accepted[Victim];
    fabric_add_notice(Victim, node_of(Named));
    hdr.pkt_type = PKT_PUT;
    hdr.flags.last_segment = 1'b1;
    hdr.flags.inline_data = 1'b1;
    hdr.src_node = 16'(node_of(Sender));
    hdr.dst_node = 16'(node_of(Victim));
    hdr.tag = '{gen: '1, tag: '1};
    hdr.remote_addr = TargetArea;
    hdr.rkey = '{check: '0, index: '1};
    hdr.length = 8;
    request.data.push_back('0);
    request.data[0][HdrW-1:0] = hdr;
    request.data[0][HdrW+:64] = {$urandom, $urandom};
    request.keep.push_back('1);
    request.poison.push_back(1'b0);
    request.dest.push_back(16'(node_of(Victim)));
    request.serial = 32'hFFFF_0000;
    request.source = Sender;
    request.destination = Victim;
    request.traffic_class = ClassRequest;
    fabric_deliver(request);

    // Once the fabric has picked the request, give it a stale source session, so that the answer
    // is dropped instead of reaching a sender that never asked
    fork
      begin
        @(posedge ctrl.clk_i);
        @(negedge ctrl.clk_i);
        request.source_session += 1000;
        if (fabric_offers(Victim) != 2'b11 || software.vif.awvalid !== 1'b1) begin
          tb_error($sformatf(
                   "not every input is offered in the first cycle (fabric %b, awvalid %b)",
                   fabric_offers(
                       Victim
                   ),
                   software.vif.awvalid
                   ));
        end
      end
    join_none
    key = monitor.request_key(16'(node_of(Sender)), hdr.tag, hdr.remote_addr);
    tb_info("reset released: register write, host readies, a request and a failure notice offered");
    software.axil_write(software.window_addr(WIN_GLOBAL, RegIdleLimit), 32'd40, resp, 1'b1);
    if (resp != AxiOkay) tb_error($sformatf("first register write got response %0d", resp));
    software.axil_read(software.window_addr(WIN_GLOBAL, RegIdleLimit), value, resp, 1'b1);
    if (resp != AxiOkay || value != 40) begin
      tb_error($sformatf(
               "IDLE_LIMIT reads 0x%0h with response %0d after the first write", value, resp));
    end

    // The notice is taken and the request answered
    while ((fail_notices_accepted[Victim] == accepted_before || !delivered(
        node_of(Sender), node_of(Victim), hdr.remote_addr
    ) || monitor.open_requests.exists(
        key
    )) && waited < Limit) begin
      wait_cycles(1);
      waited++;
    end
    if (fail_notices_accepted[Victim] == accepted_before) begin
      tb_error("the failure notice offered in the first cycle was never taken");
    end
    if (!delivered(node_of(Sender), node_of(Victim), hdr.remote_addr)) begin
      tb_error("the request offered in the first cycle was never taken");
    end else if (monitor.open_requests.exists(key)) begin
      tb_error("the request offered in the first cycle was never answered");
    end
    tb_info($sformatf("notice taken and request answered within %0d cycles", waited));
    software.read_fail_bit(node_of(Named), failed);
    if (!failed)
      tb_error($sformatf("FAIL_MAP does not mark node%0d after the notice", node_of(Named)));

    // The engine works normally afterwards
    bring_up(Victim);
    software.fail_clear(node_of(Named));
    for (int engine = 0; engine < NumEngines; engine++) begin
      waited = 0;
      if (engine == Victim) continue;
      while (pending_fail_notices(
          engine
      ) != 0 && waited < 5000) begin
        wait_cycles(10);
        waited += 10;
      end
      sw[engine].fail_clear(node_of(Victim));
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      put(engine, 0, (engine + 1) % NumEngines, random_range(100, 3000), op, 3);
      get(engine, 1, (engine + 2) % NumEngines, random_range(100, 3000), op, 3);
      sw[engine].ring(0);
      sw[engine].ring(1);
    end
    wait_done("traffic after the first-cycle accesses");
  endtask
endclass
