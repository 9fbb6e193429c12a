// Post model and review cases

class tb_post_cases_test extends tb_post_path_test;
  // Walk cost that the bound of post_room_fairness assumes, per list node passed
  localparam int unsigned AssumedWalkCyclesPerNode = 2;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "disable_parked_release": disable_parked_release();
      "walker_equal_threshold_order": walker_equal_threshold_order();
      "fenced_release_stream_recovers": fenced_release_stream_recovers();
      "post_room_fairness": post_room_fairness();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // -------------------------------------------------------------------------------------------
  // Helpers

  // Cycle in which the queue disabled event of a queue was issued to host memory, or -1
  function automatic longint disabled_event_issued(int unsigned engine, int unsigned event_queue,
                                                   int unsigned queue);
    tb_software software = sw[engine];
    tb_memory memory = host_memory[engine];
    bit [15:0] size = 16'(1 << software.event_log2[event_queue]);
    for (int unsigned slot = 0; slot < size; slot++) begin
      addr_t line = software.event_base[event_queue] + slot * LineBytes;
      trm_event_t entry = trm_event_t'(memory.read_line(line));
      if (entry.event_type == EV_QUEUE_DISABLED && entry.queue == queue) begin
        for (int k = memory.landings.size() - 1; k >= 0; k--) begin
          if (memory.landings[k].line == line >> LineShift) return memory.landings[k].issued;
        end
      end
    end
    return -1;
  endfunction

  // Clear a queue's enable bit and wait until it reads disabled and its event has been read
  task automatic disable_queue_now(int unsigned engine, int unsigned queue, int unsigned limit,
                                   output bit [15:0] final_consumer);
    tb_software software = sw[engine];
    bit [31:0] status;
    bit [31:0] consumer;
    bit seen;
    trm_event_t entry;
    int unsigned waited = 0;
    software.write_reg(software.queue_reg(queue, QRegControl), 32'd0);
    do begin
      wait_cycles(20);
      waited += 20;
      software.read_reg(software.queue_reg(queue, QRegStatus), status);
    end while ((status[1:0] != QST_DISABLED || status[8]) && waited < limit);
    if (status[1:0] != QST_DISABLED || status[8]) begin
      tb_error($sformatf("node%0d queue %0d: STATUS 0x%0h %0d cycles after the disable",
                         node_of(engine), queue, status, waited));
    end
    wait_queue_event(engine, queue, EV_QUEUE_DISABLED, 5000, seen, entry);
    if (!seen) begin
      tb_error($sformatf("node%0d queue %0d: no queue disabled event", node_of(engine), queue));
    end
    software.poll_once();
    software.read_reg(software.queue_reg(queue, QRegConsumer), consumer);
    final_consumer = consumer[15:0];
    if (seen && entry.ring_index != final_consumer) begin
      tb_error($sformatf("the queue disabled event carries index %0d, CONSUMER reads %0d",
                         entry.ring_index, final_consumer));
    end
    tb_info($sformatf("node%0d queue %0d: disabled at consumer index %0d after %0d cycles",
                      node_of(engine), queue, final_consumer, waited));
  endtask

  // Ring one command and poll CONSUMER until it has passed it. Returns the cycles taken.
  task automatic ring_until_taken(int unsigned engine, int unsigned queue, tb_op op,
                                  int unsigned limit, output longint unsigned taken);
    bit [15:0] consumer;
    bit passed;
    longint unsigned rung;
    sw[engine].ring(queue);
    rung = cycle;
    do begin
      read_consumer(engine, queue, consumer);
      passed = !index_after(16'(op.ring_index + 1), consumer);
    end while (!passed && cycle - rung < limit);
    taken = cycle - rung;
    if (!passed) begin
      tb_error($sformatf("%s: CONSUMER %0d has not passed it %0d cycles after its doorbell",
                         op.describe(), consumer, taken));
    end
  endtask

  // Earliest request and latest acknowledgement of a list of puts
  function automatic void request_span(tb_op list[$], output longint first, output longint last);
    first = -1;
    last  = -1;
    foreach (list[k]) begin
      longint sent = request_cycle(list[k]);
      if (sent >= 0 && (first < 0 || sent < first)) first = sent;
      if (acked(list[k]) > last) last = acked(list[k]);
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Disable with a release waiting behind a fence

  // Queue 0 puts A to a node that holds its acknowledgement, posts T to the same node on a
  // counter at 0, fences, and adds 1 to that counter. The queue is disabled while T waits for
  // the fence. T completes once, issued or cancelled, and nothing of the queue is sent or
  // reported after its disabled event.
  task automatic disable_parked_release();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 0;
    localparam int unsigned ErrorEventQueue = 0;
    localparam int unsigned Target = 1;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned AheadWrite = 500;
    tb_software software = sw[Initiator];
    tb_op ahead;
    tb_op released;
    tb_op fence_op;
    tb_op add_op;
    tb_op queue_ops[$];
    bit reached;
    bit [15:0] final_consumer;
    int unsigned parked;
    longint disabled_at;
    longint last_sent;
    knobs.watchdog_cycles = 20000;
    software.set_counter(TriggerCounter, 0, 0);
    software.set_counter(Completion, 0, 0);

    // Write A, T, the fence and the add
    slow_put(Initiator, Queue, Target, random_range(64, 512), ahead, Completion, AheadWrite,
             AheadWrite + 50);
    post_triggered(Initiator, Queue, Target, 8, TriggerCounter, 1, Completion, released);
    fence(Initiator, Queue, fence_op);
    counter_add(Initiator, Queue, TriggerCounter, 1, add_op);
    model.released_from_list(released);
    queue_ops = '{ahead, released, fence_op, add_op};
    software.ring(Queue);

    // Wait until the add has released T and T waits for A
    wait_consumer(Initiator, Queue, add_op.ring_index + 1, 5000, reached);
    wait_cycles(100);
    expect_counter(Initiator, TriggerCounter, 1, 0, "T's counter after the add");
    read_parked(Initiator, parked);
    tb_info($sformatf("add taken, A %s, T %s, %0d parking slots in use",
                      acked(ahead) >= 0 ? "acknowledged" : "outstanding",
                      request_cycle(released) >= 0 ? "sent" : "waiting", parked));
    if (!reached || acked(ahead) >= 0 || request_cycle(released) >= 0) begin
      tb_error("T was not waiting behind the fence at the disable, so the case was not reached");
    end

    // Disable the queue while T waits, allowing T to be issued or cancelled
    tb_info($sformatf("disabling queue %0d", Queue));
    model.disable_queue(Initiator, Queue);
    released.allowed = '{ST_OK, ST_CANCELLED};
    released.optional = 1'b0;
    ahead.allowed = '{ST_OK};
    ahead.optional = 1'b0;
    disable_queue_now(Initiator, Queue, 10000, final_consumer);
    model.queue_disabled(Initiator, Queue, final_consumer);
    disabled_at = disabled_event_issued(Initiator, ErrorEventQueue, Queue);

    // Check that nothing of the queue follows the disabled event
    wait_cycles(AheadWrite + 1500);
    software.poll_once();
    last_sent = last_request(node_of(Initiator), node_of(Target));
    tb_info($sformatf(
            "disabled event issued in cycle %0d, T %s with %s in cycle %0d, %0d requests, last request to node%0d in cycle %0d",
            disabled_at, released.completed ? "completed" : "open", released.status.name(),
            event_issued(released), requests_of(released), node_of(Target), last_sent));
    if (disabled_at < 0) tb_error("the queue disabled event was not found in its ring");
    if (!released.completed) tb_error("T never completed");
    if (requests_of(released) > 1) begin
      tb_error($sformatf("T sent %0d requests", requests_of(released)));
    end
    if (released.completed && released.status == ST_CANCELLED) expect_untouched(released);
    if (disabled_at >= 0 && last_sent >= disabled_at) begin
      tb_error($sformatf("a request of queue %0d was sent in cycle %0d, after its disabled event",
                         Queue, last_sent));
    end
    foreach (queue_ops[k]) begin
      longint issued = event_issued(queue_ops[k]);
      if (disabled_at >= 0 && issued >= disabled_at) begin
        tb_error($sformatf("%s: completion issued in cycle %0d, after the disabled event",
                           queue_ops[k].describe(), issued));
      end
      if (queue_ops[k].completed &&
          queue_ops[k].event_index > model.disabled_event_index[Initiator][Queue]) begin
        tb_error($sformatf("%s: completion read after the disabled event",
                           queue_ops[k].describe()));
      end
    end
    wait_done("disable with a release waiting behind a fence");
  endtask

  // -------------------------------------------------------------------------------------------
  // Equal thresholds in posting order while the walker is busy

  // Counter C holds A (threshold 1) and B (threshold 2) of queue 0, and posts into the middle
  // of a list of 40 on counter D keep walks going. Queue 1 then posts P2 (threshold 1), adds 1
  // to C and posts P3 (threshold 1). P2 is linked between A and B by a walk, so it is due
  // before P3 is posted, and P3 must not leave before it.
  task automatic walker_equal_threshold_order();
    localparam int unsigned Initiator = 0;
    localparam int unsigned EqualQueue = 0;
    localparam int unsigned OrderQueue = 1;
    localparam int unsigned AddQueue = 2;
    localparam int unsigned ListQueue = 3;
    localparam int unsigned WalkQueue = 4;
    localparam int unsigned EqualCounter = 12;
    localparam int unsigned WalkCounter = 13;
    localparam int unsigned Completion = 6;
    localparam int unsigned ListPosts = 40;
    localparam int unsigned WalkPosts = 16;
    localparam int unsigned NodeA = 1;
    localparam int unsigned NodeP2 = 2;
    localparam int unsigned NodeP3 = 3;
    tb_software software = sw[Initiator];
    tb_op list[$];
    tb_op walkers[$];
    tb_op all[$];
    tb_op post_a;
    tb_op post_b;
    tb_op post_2;
    tb_op post_3;
    tb_op op;
    bit reached;
    bit [15:0] walk_taken;
    longint sent_a;
    longint sent_2;
    longint sent_3;
    knobs.watchdog_cycles = 30000;
    steady_timing();
    setup_queues(Initiator, WalkQueue, 1);
    software.set_counter(EqualCounter, 0, 0);
    software.set_counter(WalkCounter, 0, 0);
    software.set_counter(Completion, 0, 0);

    // Store the long list on D, and A and B on C
    for (int unsigned k = 0; k < ListPosts; k++) begin
      post_inline(Initiator, ListQueue, 1 + k % 3, WalkCounter, 2 * (k + 1), Completion, 1'b1,
                  op);
      list.push_back(op);
    end
    post_inline(Initiator, EqualQueue, NodeA, EqualCounter, 1, Completion, 1'b1, post_a);
    post_inline(Initiator, EqualQueue, NodeA, EqualCounter, 2, Completion, 1'b1, post_b);
    software.ring(ListQueue);
    software.ring(EqualQueue);
    wait_consumer(Initiator, ListQueue, ListPosts, 10000, reached);
    wait_consumer(Initiator, EqualQueue, post_b.ring_index + 1, 5000, reached);
    wait_cycles(200);
    if (count_completed(list) != 0 || post_a.completed || post_b.completed) begin
      tb_error("a stored post completed before its threshold");
    end

    // Start the walks on D, each into the list's upper half
    for (int unsigned k = 0; k < WalkPosts; k++) begin
      post_inline(Initiator, WalkQueue, 1 + k % 3, WalkCounter, ListPosts + 2 * k + 1, Completion,
                  1'b1, op);
      walkers.push_back(op);
    end
    post_inline(Initiator, OrderQueue, NodeP2, EqualCounter, 1, Completion, 1'b1, post_2);
    counter_add(Initiator, OrderQueue, EqualCounter, 1, op);
    post_inline(Initiator, OrderQueue, NodeP3, EqualCounter, 1, Completion, 1'b1, post_3);
    software.ring(WalkQueue);
    wait_consumer(Initiator, WalkQueue, 1, 5000, reached);
    software.ring(OrderQueue);
    wait_consumer(Initiator, OrderQueue, post_3.ring_index + 1, 10000, reached);
    read_consumer(Initiator, WalkQueue, walk_taken);
    tb_info($sformatf("P2, the add and P3 taken with %0d of %0d walking posts taken", walk_taken,
                      WalkPosts));
    if (walk_taken >= WalkPosts) begin
      tb_error("every walking post was taken before P2, so no walk ran beside it");
    end

    all = '{post_a, post_2, post_3};
    wait_ops_within(all, "A, P2 and P3", 10000);
    sent_a = request_cycle(post_a);
    sent_2 = request_cycle(post_2);
    sent_3 = request_cycle(post_3);
    tb_info($sformatf("A sent in cycle %0d, P2 in cycle %0d, P3 in cycle %0d", sent_a, sent_2,
                      sent_3));
    if (sent_2 < 0 || sent_3 < 0) begin
      tb_error("the requests of P2 or P3 were not seen, so their order goes unchecked");
    end else if (sent_3 <= sent_2) begin
      tb_error("P3 left before P2, though P2 was due first in C's list");
    end
    if (post_b.completed) tb_error("B completed before C reached its threshold");

    // Release the rest
    counter_add(Initiator, AddQueue, EqualCounter, 1, op);
    counter_add(Initiator, AddQueue, WalkCounter, 2 * ListPosts, op);
    software.ring(AddQueue);
    all = list;
    all.push_back(post_b);
    foreach (walkers[k]) all.push_back(walkers[k]);
    wait_ops_within(all, "the rest of both lists", 20000);
    expect_counter(Initiator, Completion, ListPosts + WalkPosts + 4, 0, "completions of the posts");
    wait_done("equal thresholds beside walks");
  endtask

  // -------------------------------------------------------------------------------------------
  // A fenced stream takes a list release and recovers its rate

  // A queue streams inline puts to one node, fences once and streams again. A stored post of
  // the queue to the same node is released while the fence waits. The release leaves within one
  // round trip of the last acknowledgement before the fence, and the stream after the fence
  // keeps at least 90% of its rate before it.
  task automatic fenced_release_stream_recovers();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 4;
    localparam int unsigned AddQueue = 2;
    localparam int unsigned Target = 1;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned PerSide = 48;
    tb_software software = sw[Initiator];
    tb_op ahead_puts[$];
    tb_op behind_puts[$];
    tb_op released;
    tb_op fence_op;
    tb_op op;
    tb_op list[$];
    bit reached;
    longint first_before;
    longint last_before;
    longint first_after;
    longint last_after;
    longint sent;
    longint round_trip = -1;
    real rate_before;
    real rate_after;
    knobs.watchdog_cycles = 30000;
    steady_timing();
    setup_queues(Initiator, Queue, 1);
    software.set_counter(TriggerCounter, 0, 0);
    software.set_counter(Completion, 0, 0);

    // Store the post, then the stream, the fence and the stream again
    post_inline(Initiator, Queue, Target, TriggerCounter, 1, Completion, 1'b1, released);
    for (int unsigned k = 0; k < PerSide; k++) begin
      plain_inline(Initiator, Queue, Target, Completion, 1'b0, op);
      ahead_puts.push_back(op);
    end
    fence(Initiator, Queue, fence_op);
    model.released_from_list(released);
    for (int unsigned k = 0; k < PerSide; k++) begin
      plain_inline(Initiator, Queue, Target, Completion, 1'b0, op);
      behind_puts.push_back(op);
    end
    software.ring(Queue);

    // Release the post once the fence has taken effect
    wait_consumer(Initiator, Queue, fence_op.ring_index + 1, 5000, reached);
    tb_info($sformatf("fence taken with %0d of %0d puts ahead of it acknowledged",
                      PerSide - open_acks(ahead_puts), PerSide));
    if (open_acks(ahead_puts) == 0) begin
      tb_error("every put ahead of the fence was acknowledged before it was taken");
    end
    counter_add(Initiator, AddQueue, TriggerCounter, 1, op);
    software.ring(AddQueue);

    list = '{released, fence_op};
    wait_acked(ahead_puts, 10000, "puts before the fence");
    wait_acked(behind_puts, 10000, "puts after the fence");
    wait_ops_within(list, "the release and the fence", 10000);

    // Measure the round trip and the rates
    foreach (ahead_puts[k]) begin
      longint trip = acked(ahead_puts[k]) - request_cycle(ahead_puts[k]);
      if (request_cycle(ahead_puts[k]) >= 0 && trip > round_trip) round_trip = trip;
    end
    request_span(ahead_puts, first_before, last_before);
    request_span(behind_puts, first_after, last_after);
    rate_before = (last_before > first_before) ?
        real'(PerSide) / real'(last_before - first_before) : 0.0;
    rate_after = (last_after > first_after) ? real'(PerSide) / real'(last_after - first_after) :
        0.0;
    sent = request_cycle(released);
    tb_info($sformatf(
            "last acknowledgement before the fence in cycle %0d, round trip %0d, release sent in cycle %0d",
            last_before, round_trip, sent));
    tb_info($sformatf("first put after the fence sent in cycle %0d, its last acknowledged in %0d",
                      first_after, last_after));
    tb_info($sformatf("rate to node%0d: %.4f per cycle before the fence, %.4f after (%.1f%%)",
                      node_of(Target), rate_before, rate_after, percent(rate_after, rate_before)));
    if (sent < 0 || last_before < 0 || round_trip < 0) begin
      tb_error("the release or the acknowledgements before the fence were not seen");
    end else if (sent <= last_before) begin
      tb_error("the release left before the last acknowledgement ahead of the fence");
    end else if (sent > last_before + round_trip) begin
      tb_error($sformatf("the release left %0d cycles after the last acknowledgement, bound %0d",
                         sent - last_before, round_trip));
    end
    if (rate_before <= 0.0 || rate_after < 0.9 * rate_before) begin
      tb_error($sformatf("the rate after the fence is %.1f%% of the rate before it, below 90%%",
                         percent(rate_after, rate_before)));
    end
    if (first_after >= 0 && first_after <= last_before) begin
      tb_error("a put after the fence left before the last acknowledgement ahead of it");
    end
    wait_done("a fenced stream with a list release");
  endtask

  function automatic int unsigned open_acks(tb_op list[$]);
    int unsigned count = 0;
    foreach (list[k]) if (acked(list[k]) < 0) count++;
    return count;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Posts and adds beside a stream of walks

  // Queue 1 posts into the middle of a list of 40 on counter 7 without pause, while queue 2
  // appends to counter 8 and adds to it, one command per doorbell. Each of queue 2's commands
  // must be taken within a few walks of the list.
  task automatic post_room_fairness();
    localparam int unsigned Initiator = 0;
    localparam int unsigned WalkQueue = 1;
    localparam int unsigned FairQueue = 2;
    localparam int unsigned ListQueue = 3;
    localparam int unsigned AddQueue = 0;
    localparam int unsigned ListCounter = 7;
    localparam int unsigned AppendCounter = 8;
    localparam int unsigned Completion = 6;
    localparam int unsigned ListPosts = 40;
    localparam int unsigned WalkPosts = 14;
    localparam int unsigned Appends = 8;
    localparam longint unsigned AppendBase = 1000;

    // The longest list has every walking post linked. Allow four walks of it at the assumed
    // cost per node, and 200 cycles for the doorbell, the command fetch and the CONSUMER read.
    localparam int unsigned LongestList = ListPosts + WalkPosts;
    localparam int unsigned TakenBound = 4 * LongestList * AssumedWalkCyclesPerNode + 200;
    tb_software software = sw[Initiator];
    tb_op list[$];
    tb_op walkers[$];
    tb_op appends[$];
    tb_op all[$];
    tb_op op;
    bit reached;
    bit [15:0] walk_taken;
    longint unsigned taken;
    longint unsigned longest = 0;
    int unsigned late = 0;
    int unsigned beside_walks = 0;
    knobs.watchdog_cycles = 30000;
    steady_timing();
    software.set_counter(ListCounter, 0, 0);
    software.set_counter(AppendCounter, 0, 0);
    software.set_counter(Completion, 0, 0);

    // Store the list, thresholds 2 to 80
    for (int unsigned k = 0; k < ListPosts; k++) begin
      post_inline(Initiator, ListQueue, 1 + k % 3, ListCounter, 2 * (k + 1), Completion, 1'b1, op);
      list.push_back(op);
    end
    software.ring(ListQueue);
    wait_consumer(Initiator, ListQueue, ListPosts, 10000, reached);
    wait_cycles(200);

    // Start the walks, odd thresholds from the list's middle up
    for (int unsigned k = 0; k < WalkPosts; k++) begin
      post_inline(Initiator, WalkQueue, 1 + k % 3, ListCounter, ListPosts + 2 * k + 1,
                  Completion, 1'b1, op);
      walkers.push_back(op);
    end
    software.ring(WalkQueue);
    wait_consumer(Initiator, WalkQueue, 1, 5000, reached);
    tb_info($sformatf("walks started, bound for each command of queue %0d is %0d cycles",
                      FairQueue, TakenBound));

    // Ring queue 2's appends and adds one at a time
    for (int unsigned k = 0; k < 2 * Appends; k++) begin
      if (k % 2 == 0) begin
        post_inline(Initiator, FairQueue, 1 + k % 3, AppendCounter, AppendBase + k, Completion,
                    1'b1, op);
        appends.push_back(op);
      end else begin
        counter_add(Initiator, FairQueue, AppendCounter, 1, op);
      end
      read_consumer(Initiator, WalkQueue, walk_taken);
      if (walk_taken < WalkPosts) beside_walks++;
      ring_until_taken(Initiator, FairQueue, op, 20000, taken);
      if (taken > longest) longest = taken;
      if (taken > TakenBound) begin
        late++;
        tb_error($sformatf("%s: taken %0d cycles after its doorbell, bound %0d", op.describe(),
                           taken, TakenBound));
      end
    end
    tb_info($sformatf(
            "queue %0d: %0d commands, %0d of them rung with walking posts untaken, longest %0d cycles, %0d late",
            FairQueue, 2 * Appends, beside_walks, longest, late));
    if (beside_walks == 0) begin
      tb_error($sformatf("queue %0d started after every walking post had been taken", FairQueue));
    end
    expect_counter(Initiator, AppendCounter, Appends, 0, "queue 2's adds");
    if (count_completed(appends) != 0) tb_error("an append completed before its threshold");

    // Release everything
    wait_consumer(Initiator, WalkQueue, WalkPosts, 20000, reached);
    counter_add(Initiator, AddQueue, ListCounter, 2 * ListPosts, op);
    counter_add(Initiator, AddQueue, AppendCounter, AppendBase + 2 * Appends, op);
    software.ring(AddQueue);
    all = list;
    foreach (walkers[k]) all.push_back(walkers[k]);
    foreach (appends[k]) all.push_back(appends[k]);
    wait_ops_within(all, "every post", 20000);
    expect_counter(Initiator, Completion, all.size(), 0, "completions of the posts");
    wait_done("posts and adds beside walks");
  endtask
endclass
