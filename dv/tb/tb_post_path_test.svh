// Post and release path

class tb_post_path_test extends tb_wait_test;
  // Bounds of the specification. Zero means the specification does not give the figure yet, and
  // every check that needs it fails.
  localparam int unsigned WalkCyclesPerNode = 2;
  localparam int unsigned WalkCyclesFixed = 16;
  localparam int unsigned ControlWriteCycles = 40;

  // Cycles that the testbench's own AXI4-Lite master adds to a write: up to two before the
  // data and two before the response ready, and one for each handshake
  localparam int unsigned WriteMasterCycles = 6;

  // Fresh ring area for a queue enabled again, clear of every queue's standard ring
  localparam addr_t NewRingArea = RingArea + 64 * AreaStride;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "post_place_fence": post_place(1'b0);
      "post_place_quiet": post_place(1'b1);
      "passed_posts_fenced_rate": passed_posts_fenced_rate();
      "disable_own_walk": disable_during_walk(1'b1);
      "disable_other_walk": disable_during_walk(1'b0);
      "walk_bound_full": walk_bound_full();
      "release_order_free": release_order_free();
      "fence_overflow_many_releases": fence_overflow_many_releases();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // -------------------------------------------------------------------------------------------
  // Helpers

  task automatic read_trigger_free(int unsigned engine, output int unsigned free_slots);
    bit [31:0] value;
    sw[engine].read_reg(sw[engine].window_addr(WIN_ORDERING, OrdRegTriggerFree), value);
    free_slots = value;
  endtask

  // Longest time a walk over a number of nodes may take, or 0 while the figure is not given
  function automatic longint unsigned walk_bound(int unsigned nodes);
    if (WalkCyclesPerNode == 0 || WalkCyclesFixed == 0) begin
      tb_error("the walk bound of the specification is not set, so the walk time goes unchecked");
      return 0;
    end
    return longint'(WalkCyclesPerNode) * nodes + WalkCyclesFixed;
  endfunction

  // Triggered eight-byte inline put, with or without an event
  task automatic post_inline(int unsigned engine, int unsigned queue, int unsigned target,
                             int unsigned trigger_counter, longint unsigned threshold, int counter,
                             bit want_event, output tb_op op);
    trm_cmd_t cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter,
                            want_event);
    cmd.length = 8;
    cmd.remote_addr = allocate(AreaTarget, target, 8, 255);
    model.fill_random(target, cmd.remote_addr, 8);
    cmd.rkey = sw[target].rkey(RegionMain);
    cmd.payload[63:0] = {$urandom, $urandom};
    cmd.flags.triggered = 1'b1;
    cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.payload[PayTriggerCounterLsb+:16] = 16'(trigger_counter);
    sw[engine].post(queue, cmd, op);
  endtask

  task automatic plain_inline(int unsigned engine, int unsigned queue, int unsigned target,
                              int counter, bit want_event, output tb_op op);
    trm_cmd_t cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter,
                            want_event);
    cmd.length = 8;
    cmd.remote_addr = allocate(AreaTarget, target, 8, 255);
    model.fill_random(target, cmd.remote_addr, 8);
    cmd.rkey = sw[target].rkey(RegionMain);
    cmd.payload[63:0] = {$urandom, $urandom};
    sw[engine].post(queue, cmd, op);
  endtask

  task automatic counter_set(int unsigned engine, int unsigned queue, int unsigned counter,
                             longint unsigned value, output tb_op op);
    trm_cmd_t cmd = command(OP_CTR_SET, 0, queue % TestEventQueues, counter, 1'b0);
    cmd.payload[63:0] = value;
    sw[engine].post(queue, cmd, op);
  endtask

  function automatic longint acked(tb_op op);
    return monitor.last_response(node_of(op.engine), op.cmd.dest, op.cmd.remote_addr,
                                 op.cmd.length);
  endfunction

  // Wait until every operation of a list has its last acknowledgement, for work without events
  task automatic wait_acked(tb_op list[$], int unsigned limit, string what);
    int unsigned waited = 0;
    int unsigned open_ops;
    do begin
      open_ops = 0;
      foreach (list[k]) if (acked(list[k]) < 0) open_ops++;
      if (open_ops != 0) begin
        wait_cycles(20);
        waited += 20;
      end
    end while (open_ops != 0 && waited < limit);
    if (open_ops != 0) begin
      tb_error($sformatf("%s: %0d of %0d operations not acknowledged within %0d cycles", what,
                         open_ops, list.size(), limit));
    end
  endtask

  // Operations per cycle from a start cycle to the last acknowledgement
  function automatic real rate_from(tb_op list[$], longint unsigned start);
    longint last = -1;
    foreach (list[k]) if (acked(list[k]) > last) last = acked(list[k]);
    if (last <= longint'(start)) return 0.0;
    return real'(list.size()) / real'(last - start);
  endfunction

  function automatic real percent(real part, real whole);
    return (whole > 0.0) ? 100.0 * part / whole : 0.0;
  endfunction

  function automatic void expect_rate(real beside, real alone, string what);
    tb_info($sformatf("%s: %.4f per cycle beside the waiting queue, %.4f alone (%.1f%%)", what,
                      beside, alone, percent(beside, alone)));
    if (alone <= 0.0 || beside < 0.9 * alone) begin
      tb_error($sformatf("%s: rate fell to %.1f%% of its rate alone, below 90%%", what,
                         percent(beside, alone)));
    end
  endfunction

  // Write a queue's CONTROL with the poller stopped, and check the cycles to the write response
  task automatic timed_control_write(int unsigned engine, int unsigned queue, bit [31:0] value);
    axi_resp_t resp;
    longint unsigned started;
    longint unsigned taken;
    sw[engine].halt();
    started = cycle;
    sw[engine].axil_write(sw[engine].queue_reg(queue, QRegControl), value, resp, 1'b1);
    taken = cycle - started;
    note_progress();
    sw[engine].halted = 1'b0;
    sw[engine].start_poller();
    tb_info($sformatf("node%0d queue %0d: CONTROL write of 0x%0h answered after %0d cycles",
                      node_of(engine), queue, value, taken));
    if (resp != AxiOkay) tb_error($sformatf("CONTROL write got response %0d", resp));
    if (ControlWriteCycles == 0) begin
      tb_error("the CONTROL write bound of the specification is not set, so it goes unchecked");
    end else if (taken > ControlWriteCycles + WriteMasterCycles) begin
      tb_error($sformatf("CONTROL write answered after %0d cycles, bound %0d plus %0d", taken,
                         ControlWriteCycles, WriteMasterCycles));
    end
  endtask

  // Disable a queue and wait for its disabled state and event. Returns the final consumer index.
  task automatic disable_and_wait(int unsigned engine, int unsigned queue, int unsigned limit,
                                  output bit [15:0] final_consumer);
    bit [31:0] status;
    bit [31:0] consumer;
    bit seen;
    trm_event_t entry;
    int unsigned waited = 0;
    timed_control_write(engine, queue, 32'd0);
    do begin
      wait_cycles(50);
      waited += 50;
      sw[engine].read_reg(sw[engine].queue_reg(queue, QRegStatus), status);
    end while ((status[1:0] != QST_DISABLED || status[8]) && waited < limit);
    if (status[1:0] != QST_DISABLED || status[8]) begin
      tb_error($sformatf("node%0d queue %0d: STATUS 0x%0h %0d cycles after the disable",
                         node_of(engine), queue, status, waited));
    end
    wait_queue_event(engine, queue, EV_QUEUE_DISABLED, 5000, seen, entry);
    if (!seen) tb_error($sformatf("node%0d queue %0d: no queue disabled event", node_of(engine),
                                  queue));
    wait_cycles(300);
    sw[engine].poll_once();
    sw[engine].read_reg(sw[engine].queue_reg(queue, QRegConsumer), consumer);
    final_consumer = consumer[15:0];
    if (seen && entry.ring_index != final_consumer) begin
      tb_error($sformatf("the queue disabled event carries index %0d, CONSUMER reads %0d",
                         entry.ring_index, final_consumer));
    end
    tb_info($sformatf("node%0d queue %0d: disabled at consumer index %0d after %0d cycles",
                      node_of(engine), queue, final_consumer, waited));
    for (int k = 0; k < model.other_events[engine].size(); k++) begin
      if (model.other_events[engine][k].event_type == EV_QUEUE_DISABLED &&
          model.other_events[engine][k].queue == queue) begin
        model.other_events[engine].delete(k);
        break;
      end
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // A release at once keeps its post's place

  // A queue puts A to a slow node D and fences it, then posts P to D past its threshold, so P
  // must wait and parks in the one free slot. A fence and a put X to D follow, or a quiet. X must
  // land after P, and the quiet must complete after P has landed.
  task automatic post_place(bit with_quiet);
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 4;
    localparam int unsigned FirstFiller = 8;
    localparam int unsigned FillTarget = 3;
    localparam int unsigned Dest = 2;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned AheadWrite = 2500;
    localparam int unsigned PostWrite = 1500;
    tb_op fillers[$];
    tb_op list[$];
    tb_op ahead;
    tb_op passed;
    tb_op waiter;
    tb_op later;
    tb_op op;
    bit reached;
    longint landed_last = -1;
    longint unsigned first_byte;
    longint unsigned last_byte;
    knobs.watchdog_cycles = 40000;
    setup_queues(Initiator, Queue, 1);
    setup_queues(Initiator, FirstFiller, Fillers);
    sw[Initiator].set_counter(TriggerCounter, 50, 0);
    sw[Initiator].set_counter(Completion, 0, 0);

    // Fill every queue-head parking slot
    fill_parking(Initiator, FirstFiller, FillTarget, Completion, fillers);
    tb_info($sformatf("%0d of %0d parking slots in use before the post", parked_full, NumParking));
    if (parked_full != NumParking - 1) begin
      tb_error($sformatf("%0d parking slots in use, the case needs exactly one free",
                         parked_full));
    end

    // A to D and a fence, P past its threshold, then the fence and X or the quiet
    slow_put(Initiator, Queue, Dest, random_range(64, 1024), ahead, Completion, AheadWrite,
             AheadWrite + 100);
    fence(Initiator, Queue, op);
    post_triggered(Initiator, Queue, Dest, 2048, TriggerCounter, 40, Completion, passed, 1'b0,
                   PostWrite);
    model.release_at_once(passed);
    if (with_quiet) begin
      quiet(Initiator, Queue, waiter);
    end else begin
      fence(Initiator, Queue, waiter);
      put(Initiator, Queue, Dest, 1024, later, Completion);
    end
    sw[Initiator].ring(Queue);

    // P waits for A and takes the last slot
    wait_parked(Initiator, NumParking, 3000, reached);
    tb_info($sformatf("post %s the last parking slot", reached ? "took" : "did not take"));
    if (!reached) tb_error("the post released at once did not park in the free slot");

    list = '{ahead, passed, waiter};
    if (!with_quiet) list.push_back(later);
    wait_ops_within(list, "A, the post and the commands behind it", 30000);
    if (acked(ahead) >= 0 && request_cycle(passed) >= 0) begin
      tb_info($sformatf("A acknowledged in cycle %0d, P sent in cycle %0d", acked(ahead),
                        request_cycle(passed)));
    end
    if (request_cycle(passed) >= 0 && request_cycle(passed) <= acked(ahead)) begin
      tb_error("the post left before the put ahead of its fence was acknowledged");
    end
    if (!model.write_span(passed, first_byte, last_byte)) begin
      tb_error("the writes of the post were not seen, so its place goes unchecked");
    end else begin
      landed_last = last_byte;
    end

    if (with_quiet) begin
      longint quiet_event = event_issued(waiter);
      tb_info($sformatf("post landed by cycle %0d, quiet's event issued in cycle %0d", landed_last,
                        quiet_event));
      if (quiet_event < 0) begin
        tb_error("the quiet's event was not seen");
      end else if (landed_last >= 0 && quiet_event <= landed_last) begin
        tb_error($sformatf("%s: completed before the post ahead of it had landed",
                           waiter.describe()));
      end
    end else begin
      tb_info($sformatf("post landed by cycle %0d, put after the fence sent in cycle %0d",
                        landed_last, request_cycle(later)));
      expect_landed_after(passed, later, "fence after a post released at once");
    end
    wait_done("a post released at once behind a fence, with one parking slot free");
  endtask

  // -------------------------------------------------------------------------------------------
  // Releases at once that wait hold no shared room

  // Queues that each alternate triggered puts past their threshold and plain inline puts, all
  // without events, and their rate from the first request to the last acknowledgement
  task automatic stream_post_put(int unsigned engine, int unsigned first_queue,
                                 int unsigned queues, int unsigned per_queue,
                                 int unsigned trigger_counter, int counter, output real rate);
    tb_op stream[$];
    tb_op op;
    longint first = -1;
    for (int unsigned k = 0; k < per_queue; k++) begin
      for (int unsigned queue = first_queue; queue < first_queue + queues; queue++) begin
        int unsigned target = 1 + (queue + k) % 2;
        if (k % 2 == 0) begin
          post_inline(engine, queue, target, trigger_counter, 1, counter, 1'b0, op);
          model.release_at_once(op);
        end else begin
          plain_inline(engine, queue, target, counter, 1'b0, op);
        end
        stream.push_back(op);
      end
    end
    for (int unsigned queue = first_queue; queue < first_queue + queues; queue++) begin
      sw[engine].ring(queue);
    end
    wait_acked(stream, 20000, "posts and puts of the streaming queues");
    foreach (stream[k]) begin
      longint sent = request_cycle(stream[k]);
      if (sent >= 0 && (first < 0 || sent < first)) first = sent;
    end
    rate = (first >= 0) ? rate_from(stream, first) : 0.0;
    tb_info($sformatf("%0d posts and puts from %0d queues from cycle %0d: %.4f per cycle",
                      stream.size(), queues, first, rate));
  endtask

  // One queue, fenced behind a slow node, posts 200 puts to that node whose thresholds have
  // passed, in rounds of 40 behind a new fence each, while the other 15 queues post and put.
  // Their rate must stay within 10% of their rate alone.
  task automatic passed_posts_fenced_rate();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Fenced = 0;
    localparam int unsigned FirstStream = 1;
    localparam int unsigned StreamQueues = NumQueues - 1;
    localparam int unsigned Slow = 3;
    localparam int unsigned Rounds = 5;
    localparam int unsigned PerRound = 40;
    localparam int unsigned PerQueue = 24;
    localparam int unsigned SlowWrite = 1200;
    localparam int unsigned PassedCounter = 12;
    localparam int unsigned StreamCounter = 2;
    localparam int unsigned Completion = 6;
    tb_op aheads[$];
    tb_op posts[$];
    tb_op fences[$];
    tb_op all[$];
    real alone;
    real beside;
    bit posting = 1'b1;
    bit reached;
    bit [15:0] consumer_before;
    bit [15:0] consumer_after;
    knobs.watchdog_cycles = 40000;
    steady_timing();
    widen_event_rings(Initiator);
    setup_queues(Initiator, TestQueues, NumQueues - TestQueues);
    sw[Initiator].set_counter(PassedCounter, 1000, 0);
    sw[Initiator].set_counter(StreamCounter, 0, 0);
    sw[Initiator].set_counter(Completion, 0, 0);

    tb_info($sformatf("phase 1: %0d queues post and put alone", StreamQueues));
    stream_post_put(Initiator, FirstStream, StreamQueues, PerQueue, PassedCounter, StreamCounter,
                    alone);

    // The fenced queue's rounds: a slow put, a fence, and 40 posts to the slow node
    tb_info($sformatf("phase 2: queue %0d posts %0d passed thresholds behind fences", Fenced,
                      Rounds * PerRound));
    fork
      begin
        for (int unsigned round = 0; round < Rounds; round++) begin
          tb_op op;
          slow_put(Initiator, Fenced, Slow, random_range(64, 512), op, Completion, SlowWrite,
                   SlowWrite + 100);
          aheads.push_back(op);
          all.push_back(op);
          fence(Initiator, Fenced, op);
          fences.push_back(op);
          all.push_back(op);
          for (int unsigned k = 0; k < PerRound; k++) begin
            post_inline(Initiator, Fenced, Slow, PassedCounter, 1, Completion, 1'b1, op);
            model.release_at_once(op);
            posts.push_back(op);
            all.push_back(op);
            if (k % 8 == 7) sw[Initiator].ring(Fenced);
          end
          sw[Initiator].ring(Fenced);
        end
        posting = 1'b0;
      end
    join_none

    // Start the stream once the first round's posts are all taken and A still waits
    while (fences.size() == 0) wait_cycles(10);
    wait_consumer(Initiator, Fenced, fences[0].ring_index + 1 + PerRound, 10000, reached);
    read_consumer(Initiator, Fenced, consumer_before);
    tb_info($sformatf("queue %0d: %0d posts taken behind the first fence, A %s", Fenced,
                      PerRound, aheads[0].completed ? "completed" : "still open"));
    if (aheads[0].completed) begin
      tb_error("the first slow put completed before the stream started, so nothing waited");
    end
    stream_post_put(Initiator, FirstStream, StreamQueues, PerQueue, PassedCounter, StreamCounter,
                    beside);
    read_consumer(Initiator, Fenced, consumer_after);
    tb_info($sformatf("queue %0d took %0d commands while the stream ran", Fenced,
                      16'(consumer_after - consumer_before)));
    expect_rate(beside, alone, "posts and puts of the other queues");

    wait (!posting);
    wait_ops_within(all, "the fenced queue's rounds", 40000);
    foreach (posts[k]) begin
      tb_op ahead = aheads[k / PerRound];
      if (posts[k].completed && request_cycle(posts[k]) <= acked(ahead)) begin
        tb_error($sformatf("%s: sent before the slow put ahead of its fence was acknowledged",
                           posts[k].describe()));
        break;
      end
    end
    wait_done("passed posts behind fences beside a stream");
  endtask

  // -------------------------------------------------------------------------------------------
  // Disable sweep during walks

  // A list of 40 posts of one queue on a counter, thresholds 2 to 80. With own_walk the victim's
  // posts fall in the list's upper half, so each walks, and the victim is disabled as its first
  // post is taken. Otherwise the victim's posts are stored in the list first, and it is disabled
  // while another queue's posts walk past them. Each stored post of the victim completes once as
  // cancelled before its disabled event, TRIGGER_FREE returns to its value before the victim's
  // posts, and the queue enabled again under a new ring counts nothing of the old one.
  task automatic disable_during_walk(bit own_walk);
    localparam int unsigned Initiator = 0;
    localparam int unsigned AddQueue = 0;
    localparam int unsigned Keep = 1;
    localparam int unsigned Walker = 2;
    localparam int unsigned Victim = 4;
    localparam int unsigned ListCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned VictimCompletion = 7;
    localparam int unsigned NewCompletion = 8;
    localparam int unsigned ListPosts = 40;
    localparam int unsigned VictimPosts = 12;
    localparam int unsigned WalkerPosts = 10;
    tb_software software = sw[Initiator];
    tb_op kept[$];
    tb_op victims[$];
    tb_op walkers[$];
    tb_op fresh[$];
    tb_op op;
    bit reached;
    bit [15:0] consumer;
    bit [15:0] final_consumer;
    int unsigned free_initial;
    int unsigned free_before;
    int unsigned free_after;
    int unsigned cancelled = 0;
    int unsigned disabled_index;
    longint unsigned victim_failures;
    knobs.watchdog_cycles = 40000;
    setup_queues(Initiator, Victim, 1);
    software.set_counter(ListCounter, 0, 0);
    software.set_counter(Completion, 0, 0);
    software.set_counter(VictimCompletion, 0, 0);
    software.set_counter(NewCompletion, 0, 0);
    read_trigger_free(Initiator, free_initial);

    // The list, appended at its tail
    for (int unsigned k = 0; k < ListPosts; k++) begin
      post_triggered(Initiator, Keep, 1 + k % 3, 8, ListCounter, 2 * (k + 1), Completion, op);
      kept.push_back(op);
    end
    software.ring(Keep);
    wait_consumer(Initiator, Keep, ListPosts, 10000, reached);
    wait_cycles(200);
    read_trigger_free(Initiator, free_before);
    tb_info($sformatf("TRIGGER_FREE %0d before any post, %0d with the list of %0d stored",
                      free_initial, free_before, ListPosts));
    if (free_before != free_initial - ListPosts) begin
      tb_error($sformatf("TRIGGER_FREE reads %0d with %0d posts stored, expected %0d",
                         free_before, ListPosts, free_initial - ListPosts));
    end

    // The victim's posts, with odd thresholds so that each is linked inside the list
    for (int unsigned k = 0; k < VictimPosts; k++) begin
      longint unsigned threshold = own_walk ? 2 * (ListPosts - VictimPosts + k) + 1 : 6 * k + 3;
      post_triggered(Initiator, Victim, 1 + k % 3, 8, ListCounter, threshold, VictimCompletion,
                     op);
      victims.push_back(op);
    end
    if (own_walk) begin
      software.ring(Victim);
      wait_consumer(Initiator, Victim, 1, 5000, reached);
      read_consumer(Initiator, Victim, consumer);
      tb_info($sformatf("victim's posts walking, %0d taken, disabling queue %0d", consumer,
                        Victim));
    end else begin
      software.ring(Victim);
      wait_consumer(Initiator, Victim, VictimPosts, 10000, reached);
      wait_cycles(200);
      for (int unsigned k = 0; k < WalkerPosts; k++) begin
        post_triggered(Initiator, Walker, 1 + k % 3, 8, ListCounter, 2 * ListPosts - 1 - k,
                       Completion, op);
        walkers.push_back(op);
      end
      software.ring(Walker);
      wait_consumer(Initiator, Walker, 1, 5000, reached);
      read_consumer(Initiator, Walker, consumer);
      tb_info($sformatf("%0d posts of queue %0d walking past the victim's, disabling queue %0d",
                        consumer, Walker, Victim));
    end

    // Every victim post that took effect is cancelled before the disabled event
    model.disable_queue(Initiator, Victim);
    foreach (victims[k]) model.expect_swept(victims[k]);
    foreach (victims[k]) victims[k].optional = 1'b1;
    disable_and_wait(Initiator, Victim, 20000, final_consumer);
    disabled_index = model.disabled_event_index[Initiator][Victim];
    foreach (victims[k]) begin
      if (!model.unfetched(victims[k], final_consumer)) begin
        victims[k].optional = 1'b0;
        if (!victims[k].completed) continue;
        cancelled++;
        expect_untouched(victims[k]);
        if (victims[k].event_index >= disabled_index) begin
          tb_error($sformatf("%s: completed after its queue's disabled event",
                             victims[k].describe()));
        end
      end
    end
    tb_info($sformatf("%0d of %0d victim posts took effect and %0d completed as cancelled",
                      final_consumer, VictimPosts, cancelled));
    if (cancelled != final_consumer) begin
      tb_error($sformatf("%0d victim posts took effect but %0d completed before the disabled event",
                         final_consumer, cancelled));
    end
    model.queue_disabled(Initiator, Victim, final_consumer);
    victim_failures = cancelled;

    // The victim's slots are free again once the walker's posts are stored
    if (!own_walk) begin
      wait_consumer(Initiator, Walker, WalkerPosts, 10000, reached);
      wait_cycles(200);
    end
    read_trigger_free(Initiator, free_after);
    tb_info($sformatf("TRIGGER_FREE %0d after the sweep, expected %0d", free_after,
                      free_before - walkers.size()));
    if (free_after != free_before - walkers.size()) begin
      tb_error($sformatf("TRIGGER_FREE reads %0d after the sweep, expected %0d", free_after,
                         free_before - walkers.size()));
    end

    // Enabled again under a new ring: one put and one post past every old threshold
    software.setup_queue(Victim, NewRingArea, RingLog2, 0);
    put(Initiator, Victim, 2, random_range(64, 512), op, NewCompletion);
    fresh.push_back(op);
    post_triggered(Initiator, Victim, 3, 8, ListCounter, 2 * ListPosts + 1, NewCompletion, op);
    fresh.push_back(op);
    software.ring(Victim);

    // Thresholds past every stored post release the list alone
    counter_add(Initiator, AddQueue, ListCounter, 2 * ListPosts + 1, op);
    software.ring(AddQueue);
    wait_ops_within(kept, "the list", 20000);
    wait_ops_within(walkers, "the walker's posts", 20000);
    wait_ops_within(fresh, "the victim's new put and post", 20000);
    wait_cycles(1000);
    foreach (victims[k]) begin
      if (request_cycle(victims[k]) >= 0) begin
        tb_error($sformatf("%s: sent after its queue was disabled", victims[k].describe()));
      end
    end
    foreach (kept[k]) begin
      if (requests_of(kept[k]) != 1) begin
        tb_error($sformatf("%s: sent %0d requests", kept[k].describe(), requests_of(kept[k])));
      end
    end
    expect_counter(Initiator, VictimCompletion, 0, victim_failures, "the victim's old posts");
    expect_counter(Initiator, NewCompletion, fresh.size(), 0, "the victim's new ring");
    read_trigger_free(Initiator, free_after);
    tb_info($sformatf("TRIGGER_FREE %0d once every post is released, %0d before any post",
                      free_after, free_initial));
    if (free_after != free_initial) begin
      tb_error($sformatf("TRIGGER_FREE reads %0d once every post is released, expected %0d",
                         free_after, free_initial));
    end
    wait_done("disable during a walk");
  endtask

  // -------------------------------------------------------------------------------------------
  // Walks of a long list beside counter updates

  // Poll the consumer indexes of a set of queues until each reaches its producer, and return
  // the cycle in which the last one was seen there
  task automatic wait_queues_taken(int unsigned engine, int unsigned first_queue,
                                   int unsigned queues, int unsigned limit,
                                   output longint unsigned done);
    bit finished[int unsigned];
    int unsigned left = queues;
    longint unsigned started = cycle;
    while (left != 0 && cycle - started < limit) begin
      for (int unsigned queue = first_queue; queue < first_queue + queues; queue++) begin
        bit [15:0] consumer;
        if (finished.exists(queue)) continue;
        read_consumer(engine, queue, consumer);
        if (consumer == sw[engine].producer[queue]) begin
          finished[queue] = 1'b1;
          left--;
        end
      end
    end
    done = cycle;
    if (left != 0) begin
      tb_error($sformatf("%0d of %0d counter queues not taken within %0d cycles", left, queues,
                         limit));
    end
  endtask

  // Counter adds and sets, each queue on its own counter, and their rate from the doorbells
  task automatic counter_stream(int unsigned engine, int unsigned first_queue, int unsigned queues,
                                int unsigned per_queue, int unsigned first_counter,
                                output real rate);
    tb_op op;
    longint unsigned rung;
    longint unsigned done;
    for (int unsigned k = 0; k < per_queue; k++) begin
      for (int unsigned q = 0; q < queues; q++) begin
        if (k % 4 == 3) counter_set(engine, first_queue + q, first_counter + q, k, op);
        else counter_add(engine, first_queue + q, first_counter + q, 1 + k % 3, op);
      end
    end
    rung = cycle;
    for (int unsigned q = 0; q < queues; q++) sw[engine].ring(first_queue + q);
    wait_queues_taken(engine, first_queue, queues, 20000, done);
    rate = (done > rung) ? real'(queues * per_queue) / real'(done - rung) : 0.0;
    tb_info($sformatf("%0d counter adds and sets from %0d queues taken in %0d cycles: %.4f per cycle",
                      queues * per_queue, queues, done - rung, rate));
    for (int unsigned q = 0; q < queues; q++) begin
      expect_counter(engine, first_counter + q, model.success[engine][first_counter + q], 0,
                     "counter stream");
    end
  endtask

  // At full size, a list of 600 posts on one counter. One add crosses 100 thresholds while
  // another queue posts into the middle of the list, and 15 queues run counter adds and sets.
  // Every due release leaves within the walk bound, and the counter commands keep their rate.
  task automatic walk_bound_full();
    localparam int unsigned Initiator = 0;
    localparam int unsigned ListQueue = 16;
    localparam int unsigned MidQueue = 17;
    localparam int unsigned UpdateQueue = 18;
    localparam int unsigned FirstCounterQueue = 19;
    localparam int unsigned CounterQueues = 15;
    localparam int unsigned ListCounter = 100;
    localparam int unsigned FirstStreamCounter = 200;
    localparam int unsigned Completion = 6;
    localparam int unsigned ListPosts = 600;
    localparam int unsigned MidPosts = 12;
    localparam int unsigned Crossed = 100;
    localparam int unsigned PerQueue = 128;
    localparam int unsigned ListRingLog2 = 10;

    // Test allowances, not figures of the specification: the add's fetch and decode and the
    // request path after the counter unit, and the spacing of releases in one run
    localparam int unsigned PathCycles = 200;
    localparam int unsigned ReleaseSpacing = 2;
    tb_op list[$];
    tb_op due[$];
    tb_op mids[$];
    tb_op op;
    real alone;
    real beside;
    bit reached;
    bit mid_posting = 1'b1;
    longint unsigned rung;
    longint unsigned walk_limit;
    longint latest = -1;
    int unsigned late = 0;
    bit [15:0] mid_taken;
    if (!full_size("walk_bound_full")) return;
    knobs.watchdog_cycles = 60000;
    steady_timing();
    widen_event_rings(Initiator);
    sw[Initiator].setup_queue(ListQueue, RingArea + ListQueue * AreaStride, ListRingLog2, 0);
    setup_queues(Initiator, MidQueue, 2 + CounterQueues);
    sw[Initiator].set_counter(ListCounter, 0, 0);
    sw[Initiator].set_counter(Completion, 0, 0);
    for (int unsigned q = 0; q < CounterQueues; q++) begin
      sw[Initiator].set_counter(FirstStreamCounter + q, 0, 0);
    end

    // The list, thresholds 1 to 600 appended at its tail
    tb_info($sformatf("storing %0d posts on counter %0d", ListPosts, ListCounter));
    for (int unsigned k = 0; k < ListPosts; k++) begin
      post_inline(Initiator, ListQueue, 1 + k % 3, ListCounter, k + 1, Completion, 1'b1, op);
      list.push_back(op);
      if (k % 64 == 63) sw[Initiator].ring(ListQueue);
    end
    sw[Initiator].ring(ListQueue);
    wait_consumer(Initiator, ListQueue, ListPosts, 20000, reached);
    wait_cycles(300);
    if (count_completed(list) != 0) tb_error("a post of the list completed before its threshold");

    tb_info($sformatf("phase 1: %0d queues of counter commands alone", CounterQueues));
    counter_stream(Initiator, FirstCounterQueue, CounterQueues, PerQueue, FirstStreamCounter,
                   alone);

    // Posts into the middle of the list, one after another, each walking about 300 nodes or more
    tb_info($sformatf("phase 2: %0d posts into the middle of the list", MidPosts));
    for (int unsigned k = 0; k < MidPosts; k++) begin
      post_inline(Initiator, MidQueue, 1 + k % 3, ListCounter, 300 + 25 * k, Completion, 1'b1, op);
      mids.push_back(op);
    end
    sw[Initiator].ring(MidQueue);
    wait_consumer(Initiator, MidQueue, 1, 5000, reached);

    // The update that crosses 100 thresholds, with the counter commands beside it
    counter_add(Initiator, UpdateQueue, ListCounter, Crossed, op);
    rung = cycle;
    sw[Initiator].ring(UpdateQueue);
    counter_stream(Initiator, FirstCounterQueue, CounterQueues, PerQueue, FirstStreamCounter,
                   beside);
    read_consumer(Initiator, MidQueue, mid_taken);
    tb_info($sformatf("%0d of %0d middle posts taken by the end of the counter stream", mid_taken,
                      MidPosts));
    expect_rate(beside, alone, "counter adds and sets");

    // Every due release leaves within the longest walk of the list, one run behind another
    for (int unsigned k = 0; k < Crossed; k++) due.push_back(list[k]);
    wait_ops_within(due, "the due releases", 20000);
    walk_limit = walk_bound(ListPosts + MidPosts);
    for (int unsigned k = 0; k < Crossed; k++) begin
      longint sent = request_cycle(list[k]);
      longint unsigned bound = rung + PathCycles + walk_limit + ReleaseSpacing * k;
      if (sent > latest) latest = sent;
      if (sent < 0 || (walk_limit != 0 && sent > longint'(bound))) late++;
    end
    tb_info($sformatf(
            "update rung in cycle %0d, last of %0d due releases sent in cycle %0d (%0d cycles), walk bound %0d",
            rung, Crossed, latest, latest - longint'(rung), walk_limit));
    if (late != 0) begin
      tb_error($sformatf("%0d of %0d due releases left later than %0d + %0d + %0d per release",
                         late, Crossed, walk_limit, PathCycles, ReleaseSpacing));
    end
    foreach (list[k]) begin
      if (k >= Crossed && request_cycle(list[k]) >= 0) begin
        tb_error($sformatf("%s: sent before its threshold", list[k].describe()));
        break;
      end
    end

    // Release the rest
    wait_consumer(Initiator, MidQueue, MidPosts, 20000, reached);
    counter_add(Initiator, UpdateQueue, ListCounter, ListPosts, op);
    sw[Initiator].ring(UpdateQueue);
    wait_ops_within(list, "the rest of the list", 40000);
    wait_ops_within(mids, "the middle posts", 20000);
    expect_counter(Initiator, Completion, ListPosts + MidPosts, 0, "completions of the posts");
    wait_done("walks of a long list beside counter commands");
  endtask

  // -------------------------------------------------------------------------------------------
  // Releases of one queue leave in any order

  // One add releases, in list order, a post P1 to a fenced node, eight posts to a free node and
  // seven more to the fenced node, with one parking slot free. The free ones leave before the
  // fence's put is acknowledged, the fenced ones after it, and the queue parks one at most.
  task automatic release_order_free();
    localparam int unsigned Initiator = 0;
    localparam int unsigned AddQueue = 0;
    localparam int unsigned Queue = 4;
    localparam int unsigned FirstFiller = 8;
    localparam int unsigned FillTarget = 3;
    localparam int unsigned Fenced = 2;
    localparam int unsigned Free = 1;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 6;
    localparam int unsigned AheadWrite = 2500;
    localparam int unsigned PerNode = 8;
    tb_op fillers[$];
    tb_op fenced_posts[$];
    tb_op free_posts[$];
    tb_op all[$];
    tb_op ahead;
    tb_op fence_op;
    tb_op op;
    bit reached;
    int unsigned parked;
    int unsigned most_parked = 0;
    int unsigned waited = 0;
    longint first_fenced = -1;
    longint last_free = -1;
    knobs.watchdog_cycles = 40000;
    setup_queues(Initiator, Queue, 1);
    setup_queues(Initiator, FirstFiller, Fillers);
    sw[Initiator].set_counter(TriggerCounter, 0, 0);
    sw[Initiator].set_counter(Completion, 0, 0);

    fill_parking(Initiator, FirstFiller, FillTarget, Completion, fillers);
    if (parked_full != NumParking - 1) begin
      tb_error($sformatf("%0d parking slots in use, the case needs exactly one free",
                         parked_full));
    end

    // A to the fenced node, the fence, then the posts in threshold order
    slow_put(Initiator, Queue, Fenced, random_range(64, 1024), ahead, Completion, AheadWrite,
             AheadWrite + 100);
    fence(Initiator, Queue, fence_op);
    for (int unsigned k = 0; k < 2 * PerNode; k++) begin
      bit to_free = k >= 1 && k <= PerNode;
      post_inline(Initiator, Queue, to_free ? Free : Fenced, TriggerCounter, k + 1, Completion,
                  1'b1, op);
      if (to_free) free_posts.push_back(op);
      else fenced_posts.push_back(op);
      all.push_back(op);
    end
    sw[Initiator].ring(Queue);
    wait_consumer(Initiator, Queue, sw[Initiator].producer[Queue], 10000, reached);
    wait_cycles(200);

    // The fence has taken effect, so every release follows it
    foreach (all[k]) model.released_from_list(all[k]);
    counter_add(Initiator, AddQueue, TriggerCounter, 2 * PerNode, op);
    sw[Initiator].ring(AddQueue);
    tb_info("one add releases the sixteen posts");

    // Watch the parking slots until A is acknowledged
    while (acked(ahead) < 0 && waited < 10000) begin
      read_parked(Initiator, parked);
      if (parked > most_parked) most_parked = parked;
      wait_cycles(10);
      waited += 10;
    end
    tb_info($sformatf("A acknowledged in cycle %0d, at most %0d parking slots in use before",
                      acked(ahead), most_parked));
    if (most_parked > parked_full + 1) begin
      tb_error($sformatf("%0d parking slots in use, so the queue kept more than one",
                         most_parked));
    end
    if (most_parked < parked_full + 1) begin
      tb_error("no release of the queue parked while the fence waited");
    end

    all.push_back(ahead);
    all.push_back(fence_op);
    wait_ops_within(all, "the released posts", 20000);
    foreach (free_posts[k]) begin
      longint sent = request_cycle(free_posts[k]);
      if (sent > last_free) last_free = sent;
      if (sent < 0 || sent >= acked(ahead)) begin
        tb_error($sformatf("%s: to a free node but sent in cycle %0d, after the fence's put",
                           free_posts[k].describe(), sent));
      end
    end
    foreach (fenced_posts[k]) begin
      longint sent = request_cycle(fenced_posts[k]);
      if (first_fenced < 0 || (sent >= 0 && sent < first_fenced)) first_fenced = sent;
      if (sent <= acked(ahead)) begin
        tb_error($sformatf("%s: sent in cycle %0d, before the fence's put was acknowledged",
                           fenced_posts[k].describe(), sent));
      end
    end
    tb_info($sformatf(
            "free posts sent by cycle %0d, fenced posts from cycle %0d, A acknowledged in cycle %0d",
            last_free, first_fenced, acked(ahead)));
    wait_done("releases of one queue to a fenced and a free node");
  endtask

  // -------------------------------------------------------------------------------------------
  // Releases beside a fence on an overflowed table

  // One queue takes, in five rounds, 20 posts, puts to every node with a slow one among them,
  // and a fence on its overflowed table. Each round's 20 posts are released while that fence
  // waits, 100 in all, together with two stored posts of each of the 15 other queues. The
  // other queues' releases must keep 90% of their rate without the fence. The reduced
  // configuration's 64 trigger slots hold one round and the others' posts, not all 100.
  task automatic fence_overflow_many_releases();
    localparam int unsigned Initiator = 0;
    localparam int unsigned AddQueue = 0;
    localparam int unsigned FenceQueue = 1;
    localparam int unsigned Slow = 3;
    localparam int unsigned Rounds = 5;
    localparam int unsigned PerRound = 20;
    localparam int unsigned PerOther = 2;
    localparam int unsigned FenceCounter = 12;
    localparam int unsigned OtherCounter = 13;
    localparam int unsigned Completion = 6;
    localparam int unsigned SlowWrite = 2500;
    tb_op rounds_ahead[Rounds][$];
    tb_op fences[Rounds];
    tb_op released[Rounds][$];
    tb_op all[$];
    tb_op op;
    real alone;
    real beside[Rounds];
    real beside_total = 0.0;
    bit reached;
    if (NumEngines <= DestEntries) begin
      tb_error($sformatf("%0d nodes do not overflow a table of %0d entries", NumEngines,
                         DestEntries));
      return;
    end
    knobs.watchdog_cycles = 40000;
    steady_timing();
    widen_event_rings(Initiator);
    setup_queues(Initiator, TestQueues, NumQueues - TestQueues);
    sw[Initiator].set_counter(FenceCounter, 0, 0);
    sw[Initiator].set_counter(OtherCounter, 0, 0);
    sw[Initiator].set_counter(Completion, 0, 0);

    tb_info("phase 1: the other queues' releases with no fence waiting");
    other_release_round(Initiator, AddQueue, FenceQueue, OtherCounter, PerOther, Completion, -1,
                        0, alone);

    for (int unsigned round = 0; round < Rounds; round++) begin
      longint last_ack = -1;

      // Write the round once the last one has drained, so that one round holds trigger slots
      for (int unsigned k = 0; k < PerRound; k++) begin
        int unsigned target = (k % (NumEngines - 1) >= Slow) ? k % (NumEngines - 1) + 1 :
            k % (NumEngines - 1);
        post_inline(Initiator, FenceQueue, target, FenceCounter, PerRound * round + k + 1,
                    Completion, 1'b1, op);
        released[round].push_back(op);
        all.push_back(op);
      end
      for (int unsigned target = 0; target < NumEngines; target++) begin
        if (target == Slow) begin
          slow_put(Initiator, FenceQueue, Slow, random_range(64, 512), op, Completion, SlowWrite,
                   SlowWrite + 100);
        end else begin
          put(Initiator, FenceQueue, target, random_range(64, 512), op, Completion);
        end
        rounds_ahead[round].push_back(op);
        all.push_back(op);
      end
      fence(Initiator, FenceQueue, fences[round]);
      all.push_back(fences[round]);
      sw[Initiator].ring(FenceQueue);

      wait_consumer(Initiator, FenceQueue, fences[round].ring_index + 1, 20000, reached);
      tb_info($sformatf("round %0d: fence taken, releasing its %0d posts beside the others'",
                        round, PerRound));
      for (int k = 0; k < released[round].size(); k++) begin
        model.released_from_list(released[round][k]);
      end
      other_release_round(Initiator, AddQueue, FenceQueue, OtherCounter, PerOther, Completion,
                          FenceCounter, PerRound, beside[round]);
      beside_total += beside[round];
      for (int k = 0; k < rounds_ahead[round].size(); k++) begin
        tb_op ahead = rounds_ahead[round][k];
        if (ahead.cmd.dest == node_of(Slow) && ahead.completed) begin
          tb_error($sformatf("round %0d: the slow put completed during the releases", round));
        end
      end
      wait_ops_within(released[round], "the fenced queue's releases", 20000);
      for (int k = 0; k < rounds_ahead[round].size(); k++) begin
        if (acked(rounds_ahead[round][k]) > last_ack) last_ack = acked(rounds_ahead[round][k]);
      end
      for (int k = 0; k < released[round].size(); k++) begin
        if (request_cycle(released[round][k]) <= last_ack) begin
          tb_error($sformatf("%s: sent before the last acknowledgement ahead of its fence",
                             released[round][k].describe()));
          break;
        end
      end
    end
    expect_rate(beside_total / Rounds, alone, "other queues' releases");
    wait_ops_within(all, "the fenced queue", 20000);
    wait_done("releases beside a fence on an overflowed table");
  endtask

  // Two stored posts of each queue but the fenced one, released by one add, with the fenced
  // queue's round released by the same doorbell when fence_counter is not negative. The rate
  // runs from the doorbell to the last acknowledgement of the other queues' releases.
  task automatic other_release_round(int unsigned engine, int unsigned add_queue,
                                     int unsigned fence_queue, int unsigned other_counter,
                                     int unsigned per_queue, int counter, int fence_counter,
                                     int unsigned fence_amount, output real rate);
    tb_op others[$];
    tb_op op;
    bit reached;
    longint unsigned rung;
    for (int unsigned queue = 0; queue < NumQueues; queue++) begin
      if (queue == fence_queue) continue;
      for (int unsigned k = 0; k < per_queue; k++) begin
        post_inline(engine, queue, 1 + (queue + k) % 2, other_counter,
                    model.success[engine][other_counter] + 1, counter, 1'b1, op);
        others.push_back(op);
      end
      sw[engine].ring(queue);
    end
    for (int unsigned queue = 0; queue < NumQueues; queue++) begin
      if (queue == fence_queue) continue;
      wait_consumer(engine, queue, sw[engine].producer[queue], 10000, reached);
    end
    wait_cycles(100);
    foreach (others[k]) model.released_from_list(others[k]);
    if (fence_counter >= 0) counter_add(engine, add_queue, fence_counter, fence_amount, op);
    counter_add(engine, add_queue, other_counter, 1, op);
    rung = cycle;
    sw[engine].ring(add_queue);
    wait_ops_within(others, "the other queues' releases", 20000);
    rate = rate_from(others, rung);
    tb_info($sformatf("%0d releases of %0d queues from cycle %0d: %.4f per cycle", others.size(),
                      NumQueues - 1, rung, rate));
  endtask
endclass
