// Corner-case scenarios

class tb_corner_test extends tb_test;
  tb_op boundary_ops[$];

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "put_signal": put_signal();
      "fence_release_race": fence_release_race();
      "dest_failure_many": dest_failure_many();
      "multibeat_put_slverr_target": multibeat_put_slverr_target();
      "atomic_cas_evict": atomic_cas_evict();
      "atomic_fill_put_race": atomic_fill_put_race();
      "put_inline_page_cross": put_inline_page_cross();
      default: found = 1'b0;
    endcase
  endtask

  // Wait for operations that may never complete, and report those that did not
  task automatic wait_ops_within(tb_op list[$], string what, int unsigned limit);
    int unsigned waited = 0;
    bit open_left;
    tb_info($sformatf("waiting up to %0d cycles for %0d operations: %s", limit, list.size(), what));
    do begin
      open_left = 1'b0;
      foreach (list[k]) begin
        if (!list[k].completed) open_left = 1'b1;
      end
      if (open_left) begin
        wait_cycles(50);
        waited += 50;
      end
    end while (open_left && waited < limit);
    foreach (list[k]) begin
      if (!list[k].completed) begin
        tb_error($sformatf("%s: no completion within %0d cycles", list[k].describe(), limit));
      end
    end
    tb_info($sformatf("done: %s", what));
  endtask

  // Send an inline put of random data to a given remote address
  task automatic inline_put_at(int unsigned engine, int unsigned queue, int unsigned target,
                               addr_t remote, int unsigned length, output tb_op op,
                               input int counter, input bit want_event = 1'b1,
                               input int unsigned region = RegionMain);
    trm_cmd_t cmd = command(
        OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter, want_event
    );
    model.fill_random(target, remote, length);
    cmd.length = length;
    cmd.remote_addr = remote;
    cmd.rkey = sw[target].rkey(region);
    for (int unsigned k = 0; k < length; k++) cmd.payload[8*k+:8] = 8'($urandom);
    sw[engine].post(queue, cmd, op);
  endtask

  // Pick a fresh target address that lies the given number of bytes before a boundary
  function automatic addr_t before_boundary(int unsigned target, addr_t boundary_bytes,
                                            int unsigned bytes_before);
    addr_t base = allocate(AreaTarget, target, 2 * boundary_bytes + 2 * InlineBytes, 0);
    addr_t boundary = (base + InlineBytes + boundary_bytes - 1) & ~(boundary_bytes - 1);

    // Move a 256-byte boundary off a 4 KB one
    if (boundary_bytes < PageBytes && boundary % PageBytes == 0) boundary += boundary_bytes;
    return boundary - bytes_before;
  endfunction

  // Send an inline put of random length that stays inside one 4 KB page. The target still wraps
  // the bytes of an inline put that crosses a page, which would hide the failure handling here.
  task automatic inline_put_in_page(int unsigned engine, int unsigned queue, int unsigned target,
                                    output tb_op op, input int counter);
    int unsigned length = random_range(1, InlineBytes);
    addr_t remote = allocate(AreaTarget, target, 2 * InlineBytes, 255);
    if (remote % PageBytes + length > PageBytes) remote += PageBytes - remote % PageBytes;
    inline_put_at(engine, queue, target, remote, length, op, counter);
  endtask

  // Build a put with signal from a fresh source buffer
  function automatic trm_cmd_t prepare_put_signal(
      int unsigned engine, int unsigned queue, int unsigned target, int unsigned length, bit add,
      addr_t signal, longint unsigned value, int counter);
    trm_cmd_t cmd = prepare_put(engine, queue, target, length, counter);
    cmd.opcode = OP_PUT_SIGNAL;
    cmd.flags.signal_add = add;
    cmd.payload[PaySignalAddrLsb+:64] = signal;
    cmd.payload[PaySignalValueLsb+:64] = value;
    return cmd;
  endfunction

  function automatic addr_t signal_of(tb_op op);
    return op.cmd.payload[PaySignalAddrLsb+:64];
  endfunction

  // Find the start of the last segment of a put
  function automatic addr_t last_segment(trm_cmd_t cmd);
    addr_t last_byte = cmd.remote_addr + cmd.length - 1;
    addr_t page = last_byte & ~addr_t'(PageBytes - 1);
    return (page > cmd.remote_addr) ? page : cmd.remote_addr;
  endfunction

  // Check that the signal write went out after the responses of all data writes
  function automatic void check_signal_order(tb_op op);
    tb_memory memory = host_memory[op.target];
    addr_t signal = signal_of(op);
    longint unsigned data_issued;
    longint unsigned data_answered;
    longint unsigned signal_issued;
    longint unsigned signal_answered;
    bit data_done;
    bit signal_done;
    if (!memory.landing_handshakes(
            op.cmd.remote_addr, op.cmd.length, data_issued, data_answered, data_done
        )) begin
      tb_error($sformatf("%s: no data write landed", op.describe()));
      return;
    end
    if (!memory.landing_handshakes(signal, 8, signal_issued, signal_answered, signal_done)) begin
      tb_error($sformatf("%s: the signal word 0x%0h was never written", op.describe(), signal));
      return;
    end
    if (!data_done || !signal_done) begin
      tb_error($sformatf(
               "%s: a data or signal write was not answered before completion", op.describe()));
    end
    if (signal_issued <= data_answered) begin
      tb_error($sformatf(
               {
                 "%s: signal write issued in cycle %0d, before the last data write response in ",
                 "cycle %0d"
               },
               op.describe(),
               signal_issued,
               data_answered
               ));
    end else if (signal_answered >= op.completed_cycle) begin
      tb_error($sformatf(
               "%s: completed in cycle %0d, before its signal write response in cycle %0d",
               op.describe(),
               op.completed_cycle,
               signal_answered
               ));
    end else begin
      tb_info($sformatf(
              "%s: signal write issued %0d cycles after the last data write response",
              op.describe(),
              signal_issued - data_answered
              ));
    end
  endfunction

  // Check that a failed put left its signal word alone
  function automatic void check_signal_untouched(tb_op op, longint unsigned original);
    tb_memory memory = host_memory[op.target];
    addr_t signal = signal_of(op);
    longint unsigned first;
    longint unsigned last;
    if (memory.landing_span(
            signal, 8, first, last
        ) || memory.read_word(
            signal, 8
        ) != original) begin
      tb_error($sformatf(
               "%s: failed with %s but its signal word 0x%0h was written (0x%0h, was 0x%0h)",
               op.describe(),
               op.status.name(),
               signal,
               memory.read_word(
                   signal, 8
               ),
               original
               ));
    end else begin
      tb_info($sformatf(
              "%s: failed with %s and left its signal word alone", op.describe(), op.status.name()
              ));
    end
  endfunction

  // Multi-segment puts with signal beside plain puts, then poisoned sources, then a destination
  // that fails while a last segment is held
  task automatic put_signal();
    localparam int unsigned SignalCounter = 7;
    localparam int unsigned PlainCounter = 8;
    localparam int unsigned Failed = 3;
    tb_op ordered[$];
    tb_op poisoned[$];
    longint unsigned poisoned_before[$];
    tb_op held[$];
    tb_op op;
    trm_cmd_t cmd;
    addr_t shared_word;
    longint unsigned shared_initial;
    longint unsigned shared_sum = 0;
    addr_t signal;

    // Post stored and added signals on words of their own, from every engine
    tb_info("phase 1: puts with signal beside 4 KB puts");
    for (int engine = 0; engine < NumEngines; engine++) begin
      int unsigned target = (engine + 1) % NumEngines;
      bit add = engine % 2;
      signal = atomic_word(target, {$urandom, $urandom});
      cmd = prepare_put_signal(
          engine,
          0,
          target,
          random_range(
              4500, 13000
          ),
          add,
          signal,
          {
            $urandom, $urandom
          },
          SignalCounter
      );
      sw[engine].post(0, cmd, op);
      ordered.push_back(op);
    end

    // Add three signals to one word, one of them from a single segment
    shared_initial = {$urandom, $urandom};
    shared_word = atomic_word(2, shared_initial);
    for (int engine = 0; engine < NumEngines; engine++) begin
      longint unsigned value = {$urandom, $urandom};
      if (engine == 2) continue;
      cmd = prepare_put_signal(
          engine,
          2,
          2,
          (engine == 0) ? 300 : random_range(
              5000, 9000
          ),
          1'b1,
          shared_word,
          value,
          SignalCounter
      );
      sw[engine].post(2, cmd, op);
      shared_sum += value;
    end

    // Store a signal behind one whole page
    signal = atomic_word(3, {$urandom, $urandom});
    cmd = prepare_put_signal(1, 0, 3, 2 * PageBytes, 1'b0, signal, {$urandom, $urandom},
                             SignalCounter);
    cmd.remote_addr = (cmd.remote_addr + PageBytes - 1) & ~addr_t'(PageBytes - 1);
    cmd.length = PageBytes;
    sw[1].post(0, cmd, op);
    ordered.push_back(op);

    // Send plain 4 KB puts on another queue of every engine
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        put(engine, 1, random_range(0, NumEngines - 1), PageBytes, op, PlainCounter, chance(70));
      end
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned queue = 0; queue < 3; queue++) sw[engine].ring(queue);
    end
    wait_done("puts with signal beside plain puts");
    foreach (ordered[k]) check_signal_order(ordered[k]);
    if (host_memory[2].read_word(shared_word, 8) != shared_initial + shared_sum) begin
      tb_error($sformatf(
               "node3 signal word 0x%0h holds 0x%0h after three adds, expected 0x%0h",
               shared_word,
               host_memory[2].read_word(
                   shared_word, 8
               ),
               shared_initial + shared_sum
               ));
    end else begin
      tb_info("three signal adds to one word summed correctly");
    end

    // Poison one source beat, so the put fails with POISON and writes no signal
    tb_info("phase 2: puts with signal whose source data is poisoned");
    for (int unsigned variant = 0; variant < 3; variant++) begin
      int unsigned engine = variant + 1;
      int unsigned target = (variant + 3) % NumEngines;
      longint unsigned original = {$urandom, $urandom};
      addr_t bad_line;
      signal = atomic_word(target, original);
      cmd = prepare_put_signal(engine, 0, target, 9000, variant == 2, signal, {$urandom, $urandom},
                               SignalCounter);
      case (variant)
        0: bad_line = cmd.local_addr + second_segment_offset(cmd, 640);
        1: begin
          addr_t last_length = cmd.remote_addr + cmd.length - last_segment(cmd);
          bad_line = cmd.local_addr + (last_segment(cmd) - cmd.remote_addr) + last_length / 2;
        end
        default: bad_line = cmd.local_addr + 100;
      endcase
      host_memory[engine].add_error(bad_line & ~addr_t'(LineBytes - 1), LineBytes,
                                    (variant == 2) ? AxiDecErr : AxiSlvErr, 1'b1, 1'b0);
      sw[engine].post(0, cmd, op);
      sw[engine].ring(0);
      poisoned.push_back(op);
      poisoned_before.push_back(original);
    end
    wait_ops_within(poisoned, "puts with signal and poisoned source data", 10000);
    wait_cycles(1500);
    foreach (poisoned[k]) begin
      if (poisoned[k].status != ST_POISON) begin
        tb_error($sformatf(
                 "%s: completed with %s, expected POISON",
                 poisoned[k].describe(),
                 poisoned[k].status.name()
                 ));
      end
      check_signal_untouched(poisoned[k], poisoned_before[k]);
    end

    // Fail the destination while the last segments wait for slow first-segment writes
    tb_info("phase 3: the destination fails while last segments are held");
    for (int engine = 0; engine < NumEngines; engine += 2) begin
      addr_t first_end;
      signal = atomic_word(Failed, {$urandom, $urandom});
      cmd = prepare_put_signal(engine, 3, Failed, 9000, engine == 2, signal, {$urandom, $urandom},
                               SignalCounter);
      first_end = (cmd.remote_addr + PageBytes) & ~addr_t'(PageBytes - 1);
      host_memory[Failed].add_slow(cmd.remote_addr, first_end - cmd.remote_addr, 0, 0, 3000, 3500);
      sw[engine].post(3, cmd, op);
      sw[engine].ring(3);
      held.push_back(op);
    end
    foreach (held[k]) begin
      int unsigned waited = 0;
      while (monitor.first_request(
          node_of(held[k].engine), node_of(Failed), held[k].cmd.remote_addr, 1
      ) < 0 && waited < 5000) begin
        wait_cycles(10);
        waited += 10;
      end
    end
    wait_cycles(400);
    foreach (held[k]) begin
      if (monitor.first_request(
              node_of(held[k].engine), node_of(Failed), held[k].cmd.remote_addr, 1
          ) < 0) begin
        tb_error($sformatf(
                 "%s: first segment never left, so no last segment was held", held[k].describe()));
      end
      if (monitor.first_request(
              node_of(held[k].engine), node_of(Failed), last_segment(held[k].cmd), 1
          ) >= 0) begin
        tb_error($sformatf(
                 "%s: last segment left before the first was acknowledged", held[k].describe()));
      end
    end
    tb_info($sformatf("failing node%0d", node_of(Failed)));
    sw[Failed].halt();
    model.isolate(Failed);
    fabric_fail_requests.push_back(Failed);
    wait_ops_within(held, "puts with signal whose destination failed", 10000);
    wait_cycles(1000);
    foreach (held[k]) begin
      if (held[k].status != ST_DEST_FAILED) begin
        tb_error(
            $sformatf(
            "%s: completed with %s, expected DEST_FAILED", held[k].describe(), held[k].status.name()
            ));
      end
    end
  endtask

  // A triggered put released at its post, a fence and a put to the same node, while many other
  // releases fill the release path and the tags
  task automatic fence_release_race();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Target = 1;
    localparam int unsigned LoadCounter = 13;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned BurstCounter = 9;
    localparam int unsigned RaceCounter = 10;
    localparam int unsigned Rounds = 8;
    int unsigned burst_sizes[Rounds] = '{0, 8, 24, 48, 56, 40, 56, 16};
    int unsigned default_read_min = knobs.read_latency_min;
    int unsigned default_read_max = knobs.read_latency_max;
    sw[Initiator].set_counter(LoadCounter, 0, 0);
    sw[Initiator].set_counter(TriggerCounter, 1000, 0);
    for (int unsigned round = 0; round < Rounds; round++) begin
      bit slow_fetch = round % 2;
      int unsigned burst = burst_sizes[round];
      longint unsigned base = model.success[Initiator][LoadCounter];
      tb_op waited[$];
      tb_op trigger_op;
      tb_op fence_op;
      tb_op after_op;
      tb_op op;
      trm_cmd_t cmd;
      longint unsigned trigger_first;
      longint unsigned trigger_last;
      longint unsigned after_first;
      longint unsigned after_last;

      knobs.read_latency_min = slow_fetch ? 200 : default_read_min;
      knobs.read_latency_max = slow_fetch ? 400 : default_read_max;
      tb_info($sformatf(
              "round %0d: %0d releases ahead, %s host reads",
              round,
              burst,
              slow_fetch ? "slow" : "normal"
              ));

      // Store posts on two other queues and make them all due with one counter add
      for (int unsigned k = 0; k < burst; k++) begin
        int unsigned queue = 1 + k % 2;
        cmd = prepare_put(Initiator, queue, 2 + k % 2, random_range(1024, 8192), BurstCounter);
        cmd.flags.triggered = 1'b1;
        cmd.payload[PayThresholdLsb+:64] = base + 1 + k;
        cmd.payload[PayTriggerCounterLsb+:16] = 16'(LoadCounter);
        sw[Initiator].post(queue, cmd, op);
        waited.push_back(op);
      end
      sw[Initiator].ring(1);
      sw[Initiator].ring(2);
      wait_cycles(slow_fetch ? 1500 : 400);
      if (burst != 0) begin
        cmd = command(OP_CTR_ADD, 0, 3, LoadCounter, 1'b0);
        cmd.payload[63:0] = burst;
        sw[Initiator].post(3, cmd, op);
      end

      // Post T with its threshold passed, the fence, then P to the same node
      cmd = prepare_put(Initiator, 0, Target, random_range(64, 3000), RaceCounter);
      cmd.flags.triggered = 1'b1;
      cmd.payload[PayThresholdLsb+:64] = model.success[Initiator][TriggerCounter] -
          random_range(0, 3);
      cmd.payload[PayTriggerCounterLsb+:16] = 16'(TriggerCounter);
      sw[Initiator].post(0, cmd, trigger_op);
      fence(Initiator, 0, fence_op);
      if (round % 3 == 2) put(Initiator, 0, Target, random_range(64, 512), after_op, RaceCounter);
      else inline_put(Initiator, 0, Target, 8, after_op, RaceCounter);
      waited.push_back(trigger_op);
      waited.push_back(fence_op);
      waited.push_back(after_op);
      // Ring T's queue once the release run has begun, or a few cycles after the add
      if (burst != 0) begin
        int unsigned sent_before = monitor.requests_seen;
        int unsigned polls = 0;
        sw[Initiator].ring(3);
        if (round % 2 == 0) begin
          while (monitor.requests_seen == sent_before && polls < 5000) begin
            wait_cycles(1);
            polls++;
          end
        end else begin
          wait_cycles(random_range(0, 40));
        end
      end
      sw[Initiator].ring(0);
      wait_ops(waited, $sformatf("round %0d", round));

      // Count the released operations that left ahead of T
      begin
        longint trigger_sent = monitor.first_request(
            node_of(Initiator), node_of(Target), trigger_op.cmd.remote_addr, 1
        );
        int unsigned ahead = 0;
        for (int unsigned k = 0; k < burst; k++) begin
          longint sent = monitor.first_request(
              node_of(Initiator), waited[k].cmd.dest, waited[k].cmd.remote_addr, 1
          );
          if (sent >= 0 && sent < trigger_sent) ahead++;
        end
        tb_info($sformatf(
                "round %0d: %0d of %0d released operations left before T", round, ahead, burst));
      end

      // Check that T's write landed at the target before P's
      if (trigger_op.status != ST_OK || after_op.status != ST_OK) begin
        tb_error($sformatf(
                 "round %0d: T completed with %s and P with %s",
                 round,
                 trigger_op.status.name(),
                 after_op.status.name()
                 ));
      end else if (!model.write_span(
              trigger_op, trigger_first, trigger_last
          ) || !model.write_span(
              after_op, after_first, after_last
          )) begin
        tb_error($sformatf("round %0d: the writes of T or P were not seen at the target", round));
      end else if (after_first <= trigger_last) begin
        tb_error($sformatf(
                 "round %0d: P landed in cycle %0d, before T finished landing in cycle %0d",
                 round,
                 after_first,
                 trigger_last
                 ));
      end else begin
        tb_info(
            $sformatf(
            "round %0d: T landed by cycle %0d, P from cycle %0d", round, trigger_last, after_first
            ));
      end
    end
    knobs.read_latency_min = default_read_min;
    knobs.read_latency_max = default_read_max;
  endtask

  // A destination fails with the initiator's tags full of operations to it and a quiet behind
  // them, on a queue that also serves other destinations
  task automatic dest_failure_many();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Failed = 3;
    localparam int unsigned Queue = 4;
    localparam int unsigned FailedCounter = 13;
    localparam int unsigned OtherCounter = 14;
    int unsigned to_failed = NumTags + NumTags / 8;
    int unsigned to_others = NumTags / 4;
    int unsigned later_others = NumTags / 8;
    int unsigned ring_log2 = $clog2(4 * NumTags);
    int unsigned slow_min = 6000 + 12 * NumTags;
    tb_op failed_ops[$];
    tb_op later_failed[$];
    tb_op op;
    tb_op first_quiet;
    bit [31:0] active;
    int unsigned waited = 0;
    int unsigned issued = 0;
    int unsigned accepted_before;
    int unsigned dest_failed = 0;
    int unsigned succeeded = 0;
    int unsigned others_posted = 0;

    // Slow the failing node's host memory, so requests to it stay outstanding
    host_memory[Failed].add_slow(TargetArea, TargetLength, slow_min, slow_min + 2000, slow_min,
                                 slow_min + 2000);
    sw[Initiator].setup_queue(Queue, RingArea + Queue * AreaStride, ring_log2, 0);

    // Post operations to the failing node, with traffic to two others mixed in, then a quiet
    for (int unsigned k = 0; k < to_failed + to_others; k++) begin
      if (others_posted < to_others && k % 5 == 2) begin
        int unsigned target = 1 + others_posted % 2;
        if (chance(60)) put(Initiator, Queue, target, random_length(4000), op, OtherCounter);
        else get(Initiator, Queue, target, random_length(4000), op, OtherCounter);
        others_posted++;
      end else begin
        int unsigned pick = random_range(0, 99);
        if (pick < 50) inline_put_in_page(Initiator, Queue, Failed, op, FailedCounter);
        else if (pick < 75) put(Initiator, Queue, Failed, random_range(1, 256), op, FailedCounter);
        else get(Initiator, Queue, Failed, random_range(1, 1024), op, FailedCounter);
        failed_ops.push_back(op);
      end
      if (k % 16 == 15) sw[Initiator].ring(Queue);
    end
    quiet(Initiator, Queue, first_quiet);
    sw[Initiator].ring(Queue);

    // Wait for the tags to fill
    do begin
      wait_cycles(100);
      waited += 100;
      sw[Initiator].read_reg(sw[Initiator].window_addr(WIN_TRACKER, TrkRegActive), active);
    end while (active < NumTags && waited < 5000 + 8 * NumTags);
    foreach (failed_ops[k]) begin
      if (monitor.first_request(
              node_of(
                  Initiator
              ),
              node_of(
                  Failed
              ),
              failed_ops[k].cmd.remote_addr,
              failed_ops[k].cmd.length
          ) >= 0) begin
        issued++;
      end
    end
    tb_info($sformatf(
            "%0d of %0d tags in use, %0d operations to node%0d sent",
            active,
            NumTags,
            issued,
            node_of(
                Failed
            )
            ));
    if (active < NumTags - 4) begin
      tb_error($sformatf("only %0d of %0d tags in use before the failure", active, NumTags));
    end

    // Fail the node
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

    // Keep the queue going with traffic to the others, operations to the failed node and a quiet
    for (int unsigned k = 0; k < later_others; k++) begin
      put(Initiator, Queue, 1 + k % 2, random_length(4000), op, OtherCounter);
      if (k % 4 == 1) begin
        put(Initiator, Queue, Failed, random_range(1, 512), op, FailedCounter);
        later_failed.push_back(op);
      end
    end
    quiet(Initiator, Queue, op);
    sw[Initiator].ring(Queue);
    wait_done("operations around the failed node");

    // Check the outcomes, and that the later operations sent nothing
    foreach (failed_ops[k]) begin
      if (failed_ops[k].status == ST_DEST_FAILED) dest_failed++;
      else if (failed_ops[k].status == ST_OK) succeeded++;
    end
    tb_info($sformatf(
            "operations to node%0d outstanding at the failure: %0d failed, %0d acknowledged",
            node_of(
                Failed
            ),
            dest_failed,
            succeeded
            ));
    foreach (later_failed[k]) begin
      if (later_failed[k].status != ST_DEST_FAILED) begin
        tb_error($sformatf(
                 "%s: completed with %s after the failure",
                 later_failed[k].describe(),
                 later_failed[k].status.name()
                 ));
      end
      if (monitor.first_request(
              node_of(
                  Initiator
              ),
              node_of(
                  Failed
              ),
              later_failed[k].cmd.remote_addr,
              later_failed[k].cmd.length
          ) >= 0) begin
        tb_error($sformatf("%s: sent a request to the failed node", later_failed[k].describe()));
      end
    end
    foreach (failed_ops[k]) begin
      if (failed_ops[k].completed_cycle > first_quiet.completed_cycle) begin
        tb_error($sformatf("%s: completed after the quiet behind it", failed_ops[k].describe()));
      end
    end
  endtask

  // SLVERR or DECERR on exactly one beat of a multi-beat target write
  task automatic multibeat_put_slverr_target();
    localparam int unsigned Target = 2;
    localparam int unsigned FirstCounter = 1;
    tb_op failing[$];
    tb_op clean[$];
    tb_op op;
    trm_cmd_t cmd;
    longint unsigned success_before[$];
    longint unsigned failure_before[$];
    int unsigned error_bursts_before = host_write_error_bursts[Target];

    // Fault beat 0, 1, 2 or 3 of one 256-byte burst each
    for (int unsigned beat = 0; beat < 4; beat++) begin
      cmd = prepare_put(1, beat % 3, Target, 8 * LineBytes, FirstCounter + beat, 1'b0);
      cmd.remote_addr = (cmd.remote_addr + 255) & ~addr_t'(255);
      cmd.length = 4 * LineBytes;
      host_memory[Target].add_error(cmd.remote_addr + beat * LineBytes, LineBytes, AxiSlvErr, 1'b0,
                                    1'b1);
      sw[1].post(beat % 3, cmd, op);
      failing.push_back(op);
    end

    // Fault the last beat of a long put, and the first beat of a second segment
    cmd = prepare_put(3, 0, Target, 9000, FirstCounter + 4, 1'b0);
    host_memory[Target].add_error((cmd.remote_addr + cmd.length - 1) & ~addr_t'(LineBytes - 1),
                                  LineBytes, AxiSlvErr, 1'b0, 1'b1);
    sw[3].post(0, cmd, op);
    failing.push_back(op);
    cmd = prepare_put(0, 0, Target, 6000, FirstCounter + 5, 1'b0);
    host_memory[Target].add_error(cmd.remote_addr + second_segment_offset(cmd, 0), LineBytes,
                                  AxiDecErr, 1'b0, 1'b1);
    sw[0].post(0, cmd, op);
    failing.push_back(op);

    // Send clean puts to the same target beside them
    for (int engine = 0; engine < NumEngines; engine++) begin
      put(engine, 3, Target, random_range(3000, 9000), op, FirstCounter + 6);
      clean.push_back(op);
    end

    // Read the counters before
    foreach (failing[k]) begin
      longint unsigned success_value;
      longint unsigned failure_value;
      sw[failing[k].engine].read_counter(failing[k].cmd.counter.index, success_value,
                                         failure_value);
      success_before.push_back(success_value);
      failure_before.push_back(failure_value);
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int unsigned queue = 0; queue < TestQueues; queue++) sw[engine].ring(queue);
    end

    // Wait for the error events, which come although no put asked for one
    wait_ops_within(failing, "puts with one faulting target write beat", 10000);
    wait_ops(clean, "clean puts beside them");
    wait_cycles(2000);
    foreach (failing[k]) begin
      longint unsigned success_value;
      longint unsigned failure_value;
      if (failing[k].status != ST_TARGET_WRITE) begin
        tb_error($sformatf(
                 "%s: completed with %s, expected TARGET_WRITE",
                 failing[k].describe(),
                 failing[k].status.name()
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
      end else begin
        tb_info($sformatf(
                "%s: one TARGET_WRITE completion, one failure count", failing[k].describe()));
      end
    end
    if (host_write_error_bursts[Target] - error_bursts_before != failing.size()) begin
      tb_error($sformatf(
               "node%0d answered %0d write bursts with an error, expected %0d",
               node_of(
                   Target
               ),
               host_write_error_bursts[Target] - error_bursts_before,
               failing.size()
               ));
    end
  endtask

  // Compare-swaps from every node on a few words, with fetch-adds on more lines than the cache
  // holds, while slow write-throughs keep lines busy
  task automatic atomic_cas_evict();
    localparam int unsigned Target = 1;
    localparam int unsigned Steps = 12;
    localparam int unsigned SwapWords = 3;
    localparam int unsigned EvictWords = 2 * CacheLines;
    addr_t swap_words[SwapWords + 1];
    addr_t evict_words[EvictWords];
    bit [31:0] status;
    tb_op swaps[$];

    // Count up from zero on three 64-bit words and one 32-bit word
    for (int unsigned k = 0; k < SwapWords; k++) swap_words[k] = atomic_word(Target, 0);
    swap_words[SwapWords] = atomic_word(Target, 0) + 4;
    for (int unsigned k = 0; k < EvictWords; k++) begin
      evict_words[k] = atomic_word(Target, {$urandom, $urandom});
    end
    host_memory[Target].add_slow(AtomicArea, AreaStride, 0, 100, 150, 400);
    invalidate_atomic_cache(Target);

    // Race every node through every step on every word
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
            for (int unsigned k = 0; k < 2; k++) begin
              atomic(index, k, Target, evict_words[random_range(0, EvictWords-1)], AOP_ADD, 1'b1,
                     chance(70), {$urandom, $urandom}, 0, op, 12);
            end
            for (int unsigned queue = 0; queue < 3; queue++) sw[index].ring(queue);
            wait_cycles(random_range(0, 80));
          end
          running--;
        end
      join_none
    end
    wait_all();
    wait_done("compare-swaps racing with evicting fetch-adds");

    // Check each step won once and each word ends at its count of wins
    for (int unsigned k = 0; k <= SwapWords; k++) begin
      int unsigned width = (k < SwapWords) ? 8 : 4;
      bit won[Steps];
      int unsigned successes = 0;
      longint unsigned final_value = host_memory[Target].read_word(swap_words[k], width);
      foreach (swaps[s]) begin
        if (swaps[s].cmd.remote_addr != swap_words[k] || swaps[s].status != ST_OK) continue;
        if (swaps[s].fetched == swaps[s].cmd.payload[64+:32]) begin
          if (won[swaps[s].cmd.payload[64+:32]]) begin
            tb_error($sformatf(
                     "word 0x%0h: two compare-swaps succeeded at step %0d",
                     swap_words[k],
                     swaps[s].cmd.payload[64+:32]
                     ));
          end
          won[swaps[s].cmd.payload[64+:32]] = 1'b1;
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
                 "word 0x%0h ends at %0d after %0d successful compare-swaps",
                 swap_words[k],
                 final_value,
                 successes
                 ));
      end else begin
        tb_info($sformatf("word 0x%0h: %0d compare-swaps succeeded", swap_words[k], successes));
      end
    end
    sw[Target].read_reg(sw[Target].window_addr(WIN_ATOMIC, AtoRegStatus), status);
    tb_info($sformatf(
            "node%0d atomic cache: %0d valid lines of %0d, %0d lines touched",
            node_of(
                Target
            ),
            status[7:0],
            CacheLines,
            SwapWords + EvictWords
            ));
  endtask

  // A fetch-add whose fill is slow, a put to the line meanwhile, then a fetch-add after the put
  // has completed, which must see the put's data
  task automatic atomic_fill_put_race();
    localparam int unsigned Target = 2;
    localparam int unsigned Rounds = 4;
    for (int unsigned round = 0; round < Rounds; round++) begin
      longint unsigned initial_value = {$urandom, $urandom};
      longint unsigned first_operand = {$urandom, $urandom};
      longint unsigned second_operand = {$urandom, $urandom};
      longint unsigned put_value;
      longint unsigned round_start = cycle;
      addr_t word = atomic_word(Target, initial_value);
      int unsigned first_engine = round % 2;
      int unsigned put_engine = 2 + round % 2;
      int fill = -1;
      int unsigned waited = 0;
      longint delivered;
      tb_op first_add;
      tb_op put_op;
      tb_op second_add;
      tb_op list[$];
      trm_cmd_t cmd;
      bit before_put;
      bit after_put;

      host_memory[Target].add_slow(word, LineBytes, 300, 500, 0, 0);
      if (round == 0) invalidate_atomic_cache(Target);
      tb_info($sformatf("round %0d: word 0x%0h", round, word));

      // Miss with the first fetch-add and hold its fill at the host
      atomic(first_engine, 0, Target, word, AOP_ADD, 1'b1, 1'b1, first_operand, 0, first_add, 3);
      sw[first_engine].ring(0);
      while (waited < 5000) begin
        fill = host_memory[Target].last_read_of(word);
        if (fill >= 0 && host_memory[Target].reads[fill].accepted >= round_start) break;
        fill = -1;
        wait_cycles(1);
        waited++;
      end
      if (fill < 0) begin
        tb_error($sformatf("round %0d: the fetch-add never read its line", round));
        return;
      end

      // Put 16 bytes over the word while the fill is out
      cmd = command(OP_PUT_INLINE, node_of(Target), 1, 4, 1'b1);
      cmd.length = 16;
      cmd.remote_addr = word;
      cmd.rkey = sw[Target].rkey(RegionMain);
      for (int unsigned k = 0; k < 16; k++) cmd.payload[8*k+:8] = 8'($urandom);
      put_value = cmd.payload[63:0];
      sw[put_engine].post(1, cmd, put_op);
      sw[put_engine].ring(1);
      model.expected[Target].mark_unknown(word, 8);
      list = '{put_op};
      wait_ops(list, "the put to the line being filled");
      delivered = monitor.first_delivery(node_of(put_engine), node_of(Target), word, 16);
      tb_info($sformatf(
              "round %0d: fill read from cycle %0d to %0d, put delivered in cycle %0d",
              round,
              host_memory[Target].reads[fill].accepted,
              host_memory[Target].reads[fill].returned,
              delivered
              ));
      if (delivered < 0 || (host_memory[Target].reads[fill].returned != 0 &&
                            delivered >= longint'(host_memory[Target].reads[fill].returned))) begin
        tb_error($sformatf("round %0d: the put did not arrive while the fill was out", round));
      end

      // Send the next fetch-add after the put has completed
      atomic(3, 2, Target, word, AOP_ADD, 1'b1, 1'b1, second_operand, 0, second_add, 3);
      sw[3].ring(2);
      list = '{first_add, second_add};
      wait_ops(list, "both fetch-adds");

      // Accept the first add before or after the put, never across it
      before_put = first_add.fetched == initial_value && second_add.fetched == put_value;
      after_put = first_add.fetched == put_value && second_add.fetched == put_value + first_operand;
      if (first_add.status != ST_OK || second_add.status != ST_OK) begin
        tb_error($sformatf(
                 "round %0d: fetch-adds completed with %s and %s",
                 round,
                 first_add.status.name(),
                 second_add.status.name()
                 ));
      end else if (!before_put && !after_put) begin
        tb_error($sformatf(
                 {
                   "round %0d: fetched 0x%0h then 0x%0h around a put of 0x%0h to a word ",
                   "that held 0x%0h"
                 },
                 round,
                 first_add.fetched,
                 second_add.fetched,
                 put_value,
                 initial_value
                 ));
      end else begin
        tb_info(
            $sformatf(
            "round %0d: the first fetch-add came %s the put", round, before_put ? "before" : "after"
            ));
      end

      // Hand the word's final value to the model
      model.atomic_words.delete({8'(Target), word});
      model.expected[Target].write_word(word, second_add.fetched + second_operand, 8);
    end
  endtask

  // Send inline puts of every length across a 4 KB and a 256-byte boundary of other nodes
  task automatic boundary_inline_puts(int unsigned engine, int unsigned first_counter);
    for (int unsigned length = 1; length <= InlineBytes; length++) begin
      for (int unsigned kind = 0; kind < 2; kind++) begin
        addr_t boundary_bytes = (kind == 0) ? PageBytes : 256;
        int unsigned target = (engine + 1 + (length + kind) % (NumEngines - 1)) % NumEngines;
        int unsigned queue = (length + kind) % TestQueues;
        int unsigned bytes_before;
        tb_op op;

        // Split at the first byte, the last byte or at random
        case (engine % 3)
          0: bytes_before = 1;
          1: bytes_before = length - 1;
          default: bytes_before = random_range(1, length - 1);
        endcase
        if (length == 1) bytes_before = engine % 2;

        inline_put_at(engine, queue, target, before_boundary(target, boundary_bytes, bytes_before),
                      length, op, first_counter + queue, chance(75));
        boundary_ops.push_back(op);
        if (chance(30)) sw[engine].ring(queue);
      end
    end
    for (int unsigned queue = 0; queue < TestQueues; queue++) sw[engine].ring(queue);
  endtask

  // Inline puts whose bytes cross a 4 KB or a 256-byte boundary of the target, from every node,
  // then ones that fail on one side of a 4 KB boundary
  task automatic put_inline_page_cross();
    localparam int unsigned FirstCounter = 8;
    localparam int unsigned FailCounter = 12;
    localparam int unsigned FaultTarget = 2;
    tb_op failing[$];
    tb_op op;
    int unsigned crossing_pages = 0;
    int unsigned crossing_lines = 0;
    int unsigned error_bursts_before = host_write_error_bursts[FaultTarget];
    int unsigned faults = 0;
    addr_t remote;

    // Send from every node at once
    tb_info("phase 1: inline puts of 1 to 32 bytes across 4 KB and 256-byte boundaries");
    boundary_ops.delete();
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          boundary_inline_puts(index, FirstCounter);
          running--;
        end
      join_none
    end
    wait_all();
    wait_done("inline puts across boundaries");

    // Check that each put went in exactly one packet, and that those with an event succeeded
    foreach (boundary_ops[k]) begin
      trm_cmd_t cmd = boundary_ops[k].cmd;
      int unsigned packets = monitor.requests_within(
          node_of(boundary_ops[k].engine), cmd.dest, cmd.remote_addr, cmd.length
      );
      if (boundary_ops[k].completed && boundary_ops[k].status != ST_OK) begin
        tb_error($sformatf(
                 "%s: completed with %s", boundary_ops[k].describe(), boundary_ops[k].status.name()
                 ));
      end
      if (packets != 1) begin
        tb_error($sformatf("%s: sent in %0d request packets", boundary_ops[k].describe(), packets));
      end
      if (cmd.remote_addr % PageBytes + cmd.length > PageBytes) crossing_pages++;
      else if (cmd.remote_addr % 256 + cmd.length > 256) crossing_lines++;
    end
    tb_info($sformatf(
            "%0d inline puts across 4 KB and %0d across 256 bytes only, monitor saw %0d across 4 KB",
            crossing_pages,
            crossing_lines,
            monitor.inline_page_crossings
            ));
    if (monitor.inline_page_crossings != crossing_pages) begin
      tb_error($sformatf(
               "monitor saw %0d inline put packets across 4 KB, expected %0d",
               monitor.inline_page_crossings,
               crossing_pages
               ));
    end

    // Start before a small region and end inside it
    tb_info("phase 2: inline puts across 4 KB that fail on one side");
    for (int unsigned target = 1; target < NumEngines; target++) begin
      int unsigned length = 2 + 15 * (target - 1);
      int unsigned bytes_before = (target == 2) ? length - 1 : 1;
      inline_put_at(0, 3, target, SmallArea - bytes_before, length, op, FailCounter, chance(50),
                    RegionSmall);
      failing.push_back(op);
    end

    // Fault the target write on the line after the boundary, then on the line before it
    for (int unsigned side = 0; side < 2; side++) begin
      int unsigned length = (side == 0) ? 32 : 9;
      int unsigned bytes_before = (side == 0) ? 31 : 4;
      remote = before_boundary(FaultTarget, PageBytes, bytes_before);
      host_memory[FaultTarget].add_error(
          (side == 0) ? remote + bytes_before : remote - remote % LineBytes, LineBytes,
          (side == 0) ? AxiSlvErr : AxiDecErr, 1'b0, 1'b1);
      inline_put_at(1, 3, FaultTarget, remote, length, op, FailCounter, 1'b0);
      failing.push_back(op);
      faults++;
    end
    sw[0].ring(3);
    sw[1].ring(3);
    wait_ops_within(failing, "inline puts failing on one side of a 4 KB boundary", 10000);

    // Check that each failed whole, in one packet
    foreach (failing[k]) begin
      trm_cmd_t cmd = failing[k].cmd;
      trm_status_e expected_status = (k < NumEngines - 1) ? ST_BOUNDS : ST_TARGET_WRITE;
      int unsigned packets = monitor.requests_within(
          node_of(failing[k].engine), cmd.dest, cmd.remote_addr, cmd.length
      );
      if (failing[k].status != expected_status) begin
        tb_error($sformatf(
                 "%s: completed with %s, expected %s",
                 failing[k].describe(),
                 failing[k].status.name(),
                 expected_status.name()
                 ));
      end
      if (packets != 1) begin
        tb_error($sformatf("%s: sent in %0d request packets", failing[k].describe(), packets));
      end
    end
    if (host_write_error_bursts[FaultTarget] - error_bursts_before < faults) begin
      tb_error($sformatf(
               "node%0d answered %0d write bursts with an error, expected at least %0d",
               node_of(
                   FaultTarget
               ),
               host_write_error_bursts[FaultTarget] - error_bursts_before,
               faults
               ));
    end
  endtask
endclass
