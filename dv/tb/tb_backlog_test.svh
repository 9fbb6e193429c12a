// Quiet behind an event backlog

class tb_backlog_test extends tb_wrsp_test;
  localparam int unsigned BacklogEngine = 0;
  localparam int unsigned QuietQueue = 0;
  localparam int unsigned OtherQueue = 1;
  localparam int unsigned SharedEventQueue = 0;
  localparam int unsigned PutCounter = 5;
  localparam int unsigned QuietCounter = 6;
  localparam int unsigned OtherCounter = 7;
  localparam int unsigned PutsBeforeQuiet = 32;
  localparam int unsigned PutsAfterQuiet = 8;
  localparam int unsigned OtherFirstOps = 24;
  localparam int unsigned OtherLateOps = 24;
  localparam int unsigned HoldLimitCycles = 5000;
  localparam int unsigned PutBytes = 256;
  localparam int unsigned InlinePutBytes = 8;

  // Event writes that must be issued after the last pre-quiet acknowledgement and ahead of the
  // quiet's own event write
  localparam int unsigned MinBacklog = 8;
  localparam int unsigned CounterPollCycles = 20000;

  int unsigned put_targets[2] = '{1, 2};
  int unsigned other_target = 3;

  // Counter values that the quiet's counter poll saw
  bit quiet_count_seen;
  longint unsigned puts_counted_at_quiet;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "quiet_after_event_backlog": quiet_after_event_backlog();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // Host memory and fabric at full rate with short delays, so that completions bunch up
  function automatic void backlog_knobs();
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.ar_ready_percent = 100;
    knobs.b_valid_percent = 100;
    knobs.r_valid_percent = 100;
    knobs.read_latency_min = 10;
    knobs.read_latency_max = 30;
    knobs.write_latency_min = 10;
    knobs.write_latency_max = 30;
    knobs.fabric_ready_percent = 100;
    knobs.fabric_valid_percent = 100;
    knobs.fabric_delay_min = 5;
    knobs.fabric_delay_max = 20;
    knobs.poll_interval = 16;
  endfunction

  // Eight-byte inline put or 256-byte put to one of two targets, with an event and a counter
  task automatic backlog_put(output tb_op op);
    int unsigned target = put_targets[random_range(0, 1)];
    trm_cmd_t cmd;
    if (chance(50)) begin
      cmd = command(OP_PUT_INLINE, node_of(target), SharedEventQueue, PutCounter, 1'b1);
      cmd.length = InlinePutBytes;
      cmd.remote_addr = allocate(AreaTarget, target, InlinePutBytes, 255);
      cmd.rkey = sw[target].rkey(RegionMain);
      model.fill_random(target, cmd.remote_addr, InlinePutBytes);
      for (int unsigned k = 0; k < InlinePutBytes; k++) cmd.payload[8*k+:8] = 8'($urandom);
    end else begin
      cmd = prepare_put(BacklogEngine, QuietQueue, target, PutBytes, PutCounter);
      cmd.event_queue = SharedEventQueue;
    end
    sw[BacklogEngine].post(QuietQueue, cmd, op);
  endtask

  // Inline put to a third target or a no-operation, both asking for an event in the shared queue
  task automatic other_op(bit nop_only, output tb_op op);
    trm_cmd_t cmd;
    if (nop_only || chance(50)) begin
      cmd = command(OP_NOP, 0, SharedEventQueue, -1, 1'b1);
    end else begin
      cmd = command(OP_PUT_INLINE, node_of(other_target), SharedEventQueue, OtherCounter, 1'b1);
      cmd.length = InlinePutBytes;
      cmd.remote_addr = allocate(AreaTarget, other_target, InlinePutBytes, 255);
      cmd.rkey = sw[other_target].rkey(RegionMain);
      model.fill_random(other_target, cmd.remote_addr, InlinePutBytes);
      for (int unsigned k = 0; k < InlinePutBytes; k++) cmd.payload[8*k+:8] = 8'($urandom);
    end
    sw[BacklogEngine].post(OtherQueue, cmd, op);
  endtask

  // Responses that an operation gets, one for each segment of a put
  function automatic int unsigned response_count(tb_op op);
    if (op.cmd.opcode == OP_PUT) begin
      return int'((op.cmd.remote_addr + op.cmd.length - 1) / PageBytes -
                  op.cmd.remote_addr / PageBytes) + 1;
    end
    return (op.cmd.opcode == OP_PUT_INLINE) ? 1 : 0;
  endfunction

  task automatic read_success(int unsigned index, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    sw[BacklogEngine].read_reg(sw[BacklogEngine].counter_reg(index, CtrRegSuccessLo), low);
    sw[BacklogEngine].read_reg(sw[BacklogEngine].counter_reg(index, CtrRegSuccessHi), high);
    value = {high, low};
  endtask

  // Read the quiet's counter until it moves, then the puts' counter. A register access follows
  // every counter update accepted before it, so the puts ahead of the quiet must all be counted.
  task automatic watch_quiet_counter(longint unsigned quiet_start, longint unsigned put_start);
    longint unsigned started = cycle;
    longint unsigned value;
    quiet_count_seen = 1'b0;
    do begin
      read_success(QuietCounter, value);

      // Leave the bus to the event poller between reads
      wait_cycles(2);
    end while (value == quiet_start && cycle - started < CounterPollCycles);
    if (value != quiet_start + 1) begin
      tb_error($sformatf(
               "counter %0d reads %0d, expected %0d after the quiet",
               QuietCounter,
               value - quiet_start,
               1
               ));
      return;
    end
    read_success(PutCounter, value);
    quiet_count_seen = 1'b1;
    puts_counted_at_quiet = value - put_start;
    tb_info($sformatf(
            "quiet counted by cycle %0d, %0d puts counted then", cycle, puts_counted_at_quiet));
  endtask

  // Last cycle in which an acknowledgement of the put reached the engine
  function automatic longint unsigned last_ack_delivery(tb_op op);
    longint unsigned last = 0;
    foreach (monitor.responses_delivered_at[k]) begin
      tb_packet_time_t entry = monitor.responses_delivered_at[k];
      if (entry.initiator == node_of(
              op.engine
          ) && entry.target == op.cmd.dest && entry.remote >= op.cmd.remote_addr &&
              entry.remote < op.cmd.remote_addr + op.cmd.length && entry.cycle > last) begin
        last = entry.cycle;
      end
    end
    return last;
  endfunction

  // Cycle in which the write of an event slot was issued
  function automatic longint unsigned event_write_issue(int unsigned slot);
    longint unsigned first_issued;
    longint unsigned last_answered;
    bit all_answered;
    addr_t addr = sw[BacklogEngine].event_base[SharedEventQueue] + slot * LineBytes;
    if (!host_memory[BacklogEngine].landing_handshakes(
            addr, LineBytes, first_issued, last_answered, all_answered
        )) begin
      return 0;
    end
    return first_issued;
  endfunction

  // Slots of the shared event ring by command, each checked to be written once
  task automatic check_event_ring(tb_op ops[$], ref int unsigned ring_slot[int unsigned]);
    int unsigned size = 1 << sw[BacklogEngine].event_log2[SharedEventQueue];
    int unsigned count[bit [31:0]];
    tb_op by_key[bit [31:0]];
    int unsigned written = 0;
    bit [31:0] value;
    foreach (ops[k]) by_key[{16'(ops[k].queue), 16'(ops[k].ring_index)}] = ops[k];
    for (int unsigned slot = 0; slot < size; slot++) begin
      trm_event_t entry = trm_event_t'(host_memory[BacklogEngine].read_line(
          sw[BacklogEngine].event_base[SharedEventQueue] + slot * LineBytes
      ));
      bit [31:0] key = {entry.queue, entry.ring_index};
      if (!entry.phase) break;
      written++;
      if (entry.event_type != EV_COMPLETION || !by_key.exists(key)) begin
        tb_error($sformatf(
                 "event slot %0d: %s for queue %0d index %0d is no operation of the test",
                 slot,
                 entry.event_type.name(),
                 entry.queue,
                 entry.ring_index
                 ));
        continue;
      end
      count[key] = count.exists(key) ? count[key] + 1 : 1;
      ring_slot[by_key[key].serial] = slot;
    end
    foreach (by_key[key]) begin
      if (!count.exists(key) || count[key] != 1) begin
        tb_error($sformatf(
                 "%s: %0d events in the ring, expected 1",
                 by_key[key].describe(),
                 count.exists(
                     key
                 ) ? count[key] : 0
                 ));
      end
    end

    // Every event was written, none dropped
    sw[BacklogEngine].expect_reg(sw[BacklogEngine].event_reg(SharedEventQueue, EqRegProducer),
                                 ops.size(), "event PRODUCER");
    sw[BacklogEngine].expect_reg(sw[BacklogEngine].event_reg(SharedEventQueue, EqRegOverflowCount),
                                 0, "event OVERFLOW_COUNT");
    sw[BacklogEngine].read_reg(sw[BacklogEngine].event_reg(SharedEventQueue, EqRegStatus), value);
    if (value[0]) tb_error("the shared event queue has its overflow flag set");
    tb_info($sformatf("event ring: %0d slots written for %0d operations", written, ops.size()));
  endtask

  // One queue puts to two targets and quiets, while another queue fills the same event queue.
  // The quiet's event and counter update must follow those of every put ahead of it.
  task automatic quiet_after_event_backlog();
    int unsigned event_latency = 0;
    longint unsigned put_start = model.success[BacklogEngine][PutCounter];
    longint unsigned quiet_start = model.success[BacklogEngine][QuietCounter];
    longint unsigned last_ack = 0;
    longint unsigned quiet_issue;
    int unsigned backlog = 0;
    int unsigned ring_slot[int unsigned];
    tb_op puts_ahead[$];
    tb_op puts_behind[$];
    tb_op other_late[$];
    tb_op all_ops[$];
    tb_op quiet_op;
    tb_op op;
    trm_cmd_t cmd;
    int unsigned responses_due = 0;
    longint unsigned started;

    backlog_knobs();
    void'($value$plusargs("event_write_latency=%d", event_latency));
    if (event_latency != 0) begin
      host_memory[BacklogEngine].add_slow(
          sw[BacklogEngine].event_base[SharedEventQueue],
          (1 << sw[BacklogEngine].event_log2[SharedEventQueue]) * LineBytes, 0, 0, event_latency,
          event_latency + event_latency / 4);
      tb_info($sformatf(
              "event writes of node%0d take %0d more cycles", node_of(BacklogEngine), event_latency
              ));
    end

    // Hold the responses to the engine, so that the acknowledgements arrive back to back
    knobs.response_hold_engine = BacklogEngine;
    knobs.responses_held = 1'b1;

    // Queue the other queue's first batch and the quiet's queue, then ring both
    for (int unsigned k = 0; k < OtherFirstOps; k++) begin
      other_op(1'b0, op);
      all_ops.push_back(op);
      responses_due += response_count(op);
    end
    for (int unsigned k = 0; k < PutsBeforeQuiet; k++) begin
      backlog_put(op);
      puts_ahead.push_back(op);
      responses_due += response_count(op);
    end
    cmd = command(OP_QUIET, 0, SharedEventQueue, QuietCounter, 1'b1);
    sw[BacklogEngine].post(QuietQueue, cmd, quiet_op);
    for (int unsigned k = 0; k < PutsAfterQuiet; k++) begin
      backlog_put(op);
      puts_behind.push_back(op);
    end
    sw[BacklogEngine].ring(QuietQueue);
    sw[BacklogEngine].ring(OtherQueue);
    tb_info($sformatf(
            "node%0d: %0d puts, a quiet and %0d puts on queue %0d, %0d commands on %0d",
            node_of(
                BacklogEngine
            ),
            PutsBeforeQuiet,
            PutsAfterQuiet,
            QuietQueue,
            OtherFirstOps,
            OtherQueue
            ));

    // Wait until the fabric holds every acknowledgement of both queues
    started = cycle;
    while (u_fabric.pending[ClassResponse][BacklogEngine].size() < responses_due &&
           cycle - started < HoldLimitCycles) begin
      wait_cycles(1);
    end
    if (u_fabric.pending[ClassResponse][BacklogEngine].size() != responses_due) begin
      tb_error($sformatf(
               "the fabric holds %0d responses to node%0d, expected %0d",
               u_fabric.pending[ClassResponse][BacklogEngine].size(),
               node_of(
                   BacklogEngine
               ),
               responses_due
               ));
    end
    if (count_completed(puts_ahead) != 0 || quiet_op.completed) begin
      tb_error("an operation completed while its acknowledgement was held");
    end

    // Ring a run of no-operations, then let the acknowledgements go, so that both meet at the
    // event queue
    for (int unsigned k = 0; k < OtherLateOps; k++) begin
      other_op(1'b1, op);
      other_late.push_back(op);
    end
    sw[BacklogEngine].ring(OtherQueue);
    knobs.responses_held = 1'b0;
    fork
      watch_quiet_counter(quiet_start, put_start);
    join_none
    tb_info($sformatf(
            "%0d acknowledgements released and %0d no-operations rung on queue %0d",
            responses_due,
            OtherLateOps,
            OtherQueue
            ));
    wait_ops(puts_ahead, "puts ahead of the quiet");
    while (!quiet_op.completed) wait_cycles(10);
    wait_done("every operation of both queues");
    while (!quiet_count_seen && cycle < quiet_op.completed_cycle + CounterPollCycles) begin
      wait_cycles(50);
    end

    // The quiet's event follows every event of the operations ahead of it
    foreach (puts_ahead[k]) all_ops.push_back(puts_ahead[k]);
    all_ops.push_back(quiet_op);
    foreach (puts_behind[k]) all_ops.push_back(puts_behind[k]);
    foreach (other_late[k]) all_ops.push_back(other_late[k]);
    sw[BacklogEngine].poll_once();
    check_event_ring(all_ops, ring_slot);
    if (!ring_slot.exists(quiet_op.serial)) begin
      tb_error("the quiet's event is not in the ring");
      return;
    end
    foreach (puts_ahead[k]) begin
      if (ring_slot.exists(
              puts_ahead[k].serial
          ) && ring_slot[puts_ahead[k].serial] > ring_slot[quiet_op.serial]) begin
        tb_error($sformatf(
                 "%s: event in slot %0d, after the quiet's in slot %0d",
                 puts_ahead[k].describe(),
                 ring_slot[puts_ahead[k].serial],
                 ring_slot[quiet_op.serial]
                 ));
      end
      if (puts_ahead[k].event_index > quiet_op.event_index) begin
        tb_error($sformatf("%s: reported after the quiet", puts_ahead[k].describe()));
      end
    end

    // The quiet's counter update follows those of the puts ahead of it
    if (!quiet_count_seen) begin
      tb_error("the quiet's counter update was never seen");
    end else if (puts_counted_at_quiet < PutsBeforeQuiet) begin
      tb_error($sformatf(
               "counter %0d had counted %0d puts when the quiet's moved, not %0d",
               PutCounter,
               puts_counted_at_quiet,
               PutsBeforeQuiet
               ));
    end

    // Event writes issued between the last acknowledgement ahead of the quiet and the quiet's own
    foreach (puts_ahead[k]) begin
      longint unsigned delivered = last_ack_delivery(puts_ahead[k]);
      if (delivered == 0) begin
        tb_error($sformatf("%s: no acknowledgement seen", puts_ahead[k].describe()));
      end
      if (delivered > last_ack) last_ack = delivered;
    end
    quiet_issue = event_write_issue(ring_slot[quiet_op.serial]);
    foreach (ring_slot[serial]) begin
      longint unsigned issued = event_write_issue(ring_slot[serial]);
      if (serial != quiet_op.serial && issued > last_ack && issued <= quiet_issue) backlog++;
    end
    tb_info($sformatf(
            {
              "backlog: last acknowledgement ahead of the quiet in cycle %0d, quiet's event ",
              "in slot %0d written in cycle %0d, %0d event writes issued between them"
            },
            last_ack,
            ring_slot[quiet_op.serial],
            quiet_issue,
            backlog
            ));
    if (backlog < MinBacklog) begin
      tb_error($sformatf(
               "%0d event writes after the last acknowledgement, %0d needed", backlog, MinBacklog));
    end
  endtask
endclass
