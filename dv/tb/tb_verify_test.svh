// Tests written from the specification

class tb_verify_test extends tb_directed_test;
  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "fetch_error": fetch_error();
      "atomic_fill_error": atomic_fill_error();
      "atomic_write_error": atomic_write_error();
      "giveback_consumer": giveback_consumer();
      "giveback_rewrite": giveback_rewrite();
      "giveback_full_ring": giveback_full_rings(1);
      "giveback_many_full_rings": giveback_full_rings(12);
      "giveback_disable": giveback_disable();
      "giveback_refetch_error": giveback_refetch_error();
      "giveback_dest_failure": giveback_dest_failure();
      "register_map": register_map();
      "counter_registers": counter_registers();
      "event_queue_control": event_queue_control();
      "gate_control": gate_control();
      "ring_two_slots": ring_two_slots();
      "queue_enable_draining": queue_enable_draining();
      "atomic_invalidate": atomic_invalidate();
      "counter_command_flags": counter_command_flags();
      "error_capture": error_capture();
      "reset_values": reset_values();
      "trigger_slots_full": trigger_slots_full();
      "atomic_local_write_error": atomic_local_write_error();
      "signal_write_error": signal_write_error();
      "protection_order": protection_order();
      "quiet_source_read": quiet_source_read();
      "giveback_stale_fetch": giveback_stale_fetch();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // Write a command into a ring slot without telling the model, so that any effect it has is
  // found as a stray completion, request or write
  task automatic post_unmodelled(int unsigned engine, int unsigned queue, trm_cmd_t cmd);
    tb_software software = sw[engine];
    bit [15:0] size = 16'(1 << software.ring_log2[queue]);
    addr_t slot = software.ring_base[queue] + addr_t'(software.producer[queue] % size) * LineBytes;
    model.host_store_line(engine, slot, line_t'(cmd));
    software.producer[queue]++;
  endtask

  function automatic addr_t ring_slot(int unsigned engine, int unsigned queue, int unsigned index);
    return sw[engine].ring_base[queue] +
        addr_t'(index % (1 << sw[engine].ring_log2[queue])) * LineBytes;
  endfunction

  // Take error ranges that start at a base out of a host memory
  function automatic void clear_error(int unsigned engine, addr_t base);
    for (int k = host_memory[engine].error_ranges.size() - 1; k >= 0; k--) begin
      if (host_memory[engine].error_ranges[k].base == base)
        host_memory[engine].error_ranges.delete(k);
    end
  endfunction

  // Wait for a queue event other than a completion, and return the first one
  task automatic wait_queue_event(int unsigned engine, int unsigned queue, trm_event_type_e kind,
                                  int unsigned limit, output bit seen, output trm_event_t entry);
    int unsigned waited = 0;
    seen = 1'b0;
    while (!seen && waited < limit) begin
      for (int k = 0; k < model.other_events[engine].size(); k++) begin
        if (!seen && model.other_events[engine][k].event_type == kind &&
            model.other_events[engine][k].queue == queue) begin
          entry = model.other_events[engine][k];
          seen  = 1'b1;
        end
      end
      if (!seen) begin
        wait_cycles(50);
        waited += 50;
      end
    end
  endtask

  function automatic int unsigned count_queue_events(int unsigned engine, int unsigned queue,
                                                     trm_event_type_e kind);
    int unsigned count = 0;
    for (int k = 0; k < model.other_events[engine].size(); k++) begin
      if (model.other_events[engine][k].event_type == kind &&
          model.other_events[engine][k].queue == queue) begin
        count++;
      end
    end
    return count;
  endfunction

  // Error capture registers
  task automatic clear_error_status(int unsigned engine);
    sw[engine].write_reg(sw[engine].window_addr(WIN_GLOBAL, RegErrStatus), 32'd1);
    sw[engine].expect_reg(sw[engine].window_addr(WIN_GLOBAL, RegErrStatus), 32'd0,
                          "ERR_STATUS after clearing");
  endtask

  task automatic read_error_count(int unsigned engine, output bit [31:0] count);
    sw[engine].read_reg(sw[engine].window_addr(WIN_GLOBAL, RegErrCount), count);
  endtask

  task automatic expect_error_capture(int unsigned engine, trm_unit_e unit, trm_status_e status,
                                      bit check_info, bit [31:0] info, bit [31:0] count_before);
    bit [31:0] value;
    bit [31:0] detail;
    bit [31:0] count;
    sw[engine].read_reg(sw[engine].window_addr(WIN_GLOBAL, RegErrStatus), value);
    sw[engine].read_reg(sw[engine].window_addr(WIN_GLOBAL, RegErrInfo), detail);
    read_error_count(engine, count);
    tb_info($sformatf(
            "node%0d: ERR_STATUS 0x%08h ERR_INFO 0x%08h ERR_COUNT %0d (was %0d)",
            node_of(
                engine
            ),
            value,
            detail,
            count,
            count_before
            ));
    if (!value[0] || value[11:8] != unit || value[23:16] != status) begin
      tb_error($sformatf(
               "node%0d: ERR_STATUS 0x%08h, expected unit %0d (%s) and status %0d (%s)",
               node_of(
                   engine
               ),
               value,
               unit,
               unit.name(),
               status,
               status.name()
               ));
    end
    if (check_info && detail != info) begin
      tb_error($sformatf("node%0d: ERR_INFO 0x%08h, expected 0x%08h", node_of(engine), detail, info
               ));
    end
    if (count <= count_before) begin
      tb_error($sformatf("node%0d: ERR_COUNT stayed at %0d after an error", node_of(engine), count
               ));
    end
  endtask

  // Last landing of the event writes to the first slots of an event ring
  function automatic longint unsigned last_event_landing(int unsigned engine, addr_t ring,
                                                         int unsigned slots);
    longint unsigned latest = 0;
    for (int unsigned slot = 0; slot < slots; slot++) begin
      longint unsigned first;
      longint unsigned last;
      if (host_memory[engine].landing_span(
              ring + slot * LineBytes, LineBytes, first, last
          ) && last > latest) begin
        latest = last;
      end
    end
    return latest;
  endfunction

  function automatic longint unsigned first_event_landing(int unsigned engine, addr_t ring,
                                                          int unsigned slots);
    longint unsigned earliest = '1;
    for (int unsigned slot = 0; slot < slots; slot++) begin
      longint unsigned first;
      longint unsigned last;
      if (host_memory[engine].landing_span(
              ring + slot * LineBytes, LineBytes, first, last
          ) && first < earliest) begin
        earliest = first;
      end
    end
    return earliest;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Command fetch errors

  // One queue whose ring slot at an index answers reads with an error. Commands before it issue,
  // it and the commands after it are dropped, and a queue error event follows the completions.
  task automatic fetch_error_queue(int unsigned engine, int unsigned queue,
                                   int unsigned error_event_queue, int unsigned ops_event_queue,
                                   int unsigned leading, axi_resp_t resp);
    localparam int unsigned Counter = 7;
    localparam int unsigned After = 6;
    tb_software software = sw[engine];
    addr_t error_ring = EventArea + error_event_queue * AreaStride;
    addr_t ops_ring = EventArea + ops_event_queue * AreaStride;
    int unsigned faulted = leading;
    addr_t faulted_slot;
    tb_op issued[$];
    trm_cmd_t dropped[$];
    trm_event_t entry;
    bit [31:0] value;
    bit [31:0] count_before;
    bit seen;
    int unsigned errors_before;
    longint unsigned status_cycle;
    longint unsigned error_landing;
    longint unsigned completion_landing;
    longint unsigned first;
    int unsigned polls = 0;

    tb_info($sformatf(
            "node%0d queue %0d: %0d commands, then a %s on the fetch of index %0d",
            node_of(
                engine
            ),
            queue,
            leading,
            (resp == AxiSlvErr) ? "SLVERR" : "DECERR",
            leading
            ));
    software.setup_event_queue(error_event_queue, error_ring, 4, 1, 0, 1'b1);
    software.setup_event_queue(ops_event_queue, ops_ring, 5, 1, 0, 1'b1);
    software.setup_queue(queue, RingArea + queue * AreaStride, RingLog2, error_event_queue);
    clear_error_status(engine);
    read_error_count(engine, count_before);

    // Slow puts that are still open when the fetch fails
    for (int unsigned k = 0; k < leading; k++) begin
      trm_cmd_t cmd = prepare_put(engine, queue, 1 + k % 3, random_range(64, 3000), Counter);
      tb_op op;
      cmd.event_queue = 8'(ops_event_queue);
      host_memory[1+k%3].add_slow(cmd.remote_addr, cmd.length, 0, 0, 1500, 2000);
      software.post(queue, cmd, op);
      issued.push_back(op);
    end

    // Commands from the faulted slot on, which must never take effect
    for (int unsigned k = 0; k < After; k++) begin
      trm_cmd_t cmd = prepare_put(engine, queue, 1 + k % 3, random_range(64, 2000), Counter);
      cmd.event_queue = 8'(ops_event_queue);
      if (k == After - 1) begin
        cmd = command(OP_NOP, 0, ops_event_queue, Counter, 1'b1);
      end
      post_unmodelled(engine, queue, cmd);
      dropped.push_back(cmd);
    end
    faulted_slot = ring_slot(engine, queue, faulted);
    host_memory[engine].add_error(faulted_slot, LineBytes, resp, 1'b1, 1'b0);
    errors_before = host_read_error_beats[engine];
    software.ring(queue);

    // Read the state once the fault has answered, while the slow puts are surely open
    while (host_read_error_beats[engine] == errors_before) wait_cycles(1);
    wait_cycles(20);
    software.read_reg(software.queue_reg(queue, QRegStatus), value);
    status_cycle = cycle;

    // The queue error event comes once nothing of the queue is in flight
    wait_queue_event(engine, queue, EV_QUEUE_ERROR, 20000, seen, entry);
    if (!seen) begin
      tb_error($sformatf(
               "node%0d queue %0d: no queue error event after a fetch error", node_of(engine), queue
               ));
      return;
    end
    if (entry.status != ST_FETCH || entry.ring_index != faulted || entry.opcode != 0 ||
        entry.dest != 0 || entry.counter != 0 || entry.length != 0 || entry.local_addr != 0 ||
        entry.remote_addr != 0) begin
      tb_error($sformatf(
               {
                 "node%0d queue %0d: queue error event with status %s, ring index %0d, ",
                 "opcode %0h, dest %0d, length %0d, expected FETCH at %0d and zeros"
               },
               node_of(
                   engine
               ),
               queue,
               entry.status.name(),
               entry.ring_index,
               entry.opcode,
               entry.dest,
               entry.length,
               faulted
               ));
    end

    // Every completion ahead of the fault landed before the queue error event
    wait_ops_within(issued, "commands ahead of the fetch error", 20000);
    void'(host_memory[engine].landing_span(error_ring, LineBytes, first, error_landing));
    completion_landing = last_event_landing(engine, ops_ring, leading);
    tb_info($sformatf(
            "last completion event landed in cycle %0d, queue error event in %0d",
            completion_landing,
            error_landing
            ));
    if (completion_landing >= error_landing) begin
      tb_error(
          "a completion of a command before the fetch error landed after the queue error event");
    end

    // Bit 8 was set while the puts were in flight
    if (first_event_landing(engine, ops_ring, leading) > status_cycle) begin
      tb_info(
          $sformatf(
          "STATUS 0x%0h in cycle %0d, with every put ahead of the fault open", value, status_cycle
          ));
      if (!value[8]) begin
        tb_error($sformatf(
                 "node%0d queue %0d: STATUS 0x%0h with puts of the queue in flight",
                 node_of(
                     engine
                 ),
                 queue,
                 value
                 ));
      end
    end else begin
      tb_error(
          "a put ahead of the fault completed before STATUS was read, so bit 8 went unchecked");
    end

    // State error, nothing buffered, and the consumer index at the faulted command
    wait_cycles(500);
    software.poll_once();
    software.read_reg(software.queue_reg(queue, QRegStatus), value);
    if (value[1:0] != QST_ERROR || value[8]) begin
      tb_error($sformatf(
               "node%0d queue %0d: STATUS 0x%0h after the fetch error, expected error and idle",
               node_of(
                   engine
               ),
               queue,
               value
               ));
    end
    software.expect_reg(software.queue_reg(queue, QRegConsumer), faulted,
                        "CONSUMER after the fetch error");
    software.expect_reg(software.queue_reg(queue, QRegProducer), leading + After,
                        "PRODUCER after the fetch error");
    if (count_queue_events(engine, queue, EV_QUEUE_ERROR) != 1) begin
      tb_error($sformatf(
               "node%0d queue %0d: %0d queue error events, expected 1",
               node_of(
                   engine
               ),
               queue,
               count_queue_events(
                   engine, queue, EV_QUEUE_ERROR
               )
               ));
    end
    foreach (dropped[k]) begin
      if (dropped[k].opcode != OP_PUT) continue;
      if (monitor.first_request(
              node_of(engine), dropped[k].dest, dropped[k].remote_addr, dropped[k].length
          ) >= 0) begin
        tb_error($sformatf(
                 "node%0d queue %0d: the dropped put at index %0d sent a request",
                 node_of(
                     engine
                 ),
                 queue,
                 faulted + k
                 ));
      end
    end
    expect_error_capture(engine, UNIT_FRONTEND, ST_FETCH, 1'b1, queue, count_before);

    // Disable the failed queue, then enable it again without the fault and use it
    software.write_reg(software.queue_reg(queue, QRegControl), {16'd0, 8'(error_event_queue), 8'd0
                       });
    do begin
      wait_cycles(20);
      software.read_reg(software.queue_reg(queue, QRegStatus), value);
      polls++;
    end while ((value[1:0] != QST_DISABLED || value[8]) && polls < 500);
    if (value[1:0] != QST_DISABLED || value[8]) begin
      tb_error($sformatf(
               "node%0d queue %0d: STATUS 0x%0h after clearing the enable of a failed queue",
               node_of(
                   engine
               ),
               queue,
               value
               ));
    end
    wait_queue_event(engine, queue, EV_QUEUE_DISABLED, 3000, seen, entry);
    if (!seen) begin
      tb_error($sformatf(
               "node%0d queue %0d: no queue disabled event after disabling a failed queue",
               node_of(
                   engine
               ),
               queue
               ));
    end
    clear_error(engine, faulted_slot);
    software.setup_queue(queue, RingArea + queue * AreaStride, RingLog2, error_event_queue);
    issued.delete();
    for (int unsigned k = 0; k < 6; k++) begin
      tb_op op;
      put(engine, queue, 1 + k % 3, random_range(64, 3000), op, Counter);
      issued.push_back(op);
    end
    software.ring(queue);
    wait_ops_within(issued, $sformatf("puts on queue %0d enabled again", queue), 20000);
  endtask

  task automatic fetch_error();
    localparam int unsigned Initiator = 0;
    tb_op background[$];
    tb_op op;

    // Other queues keep working through both faults
    for (int unsigned k = 0; k < 8; k++) begin
      put(Initiator, 0, 1 + k % 3, random_range(64, 4000), op, 3);
      background.push_back(op);
    end
    sw[Initiator].ring(0);
    fetch_error_queue(Initiator, 5, 6, 7, 6, AxiSlvErr);
    fetch_error_queue(Initiator, 8, 9, 10, 9, AxiDecErr);
    for (int unsigned k = 0; k < 4; k++) begin
      put(Initiator, 0, 1 + k % 3, random_range(64, 4000), op, 3);
      background.push_back(op);
    end
    sw[Initiator].ring(0);
    wait_ops_within(background, "puts of a queue beside the failed ones", 20000);
    wait_done("fetch errors on two queues");
  endtask

  // -------------------------------------------------------------------------------------------
  // Atomic unit host errors at the target

  // The first fill of a line fails: the oldest atomic waiting for it fails, and the atomics that
  // arrived during the fill refill the line and succeed
  task automatic atomic_fill_error();
    localparam int unsigned Target = 2;
    localparam int unsigned Counter = 5;
    longint unsigned initial_value = {$urandom, $urandom};
    addr_t word = atomic_word(Target, initial_value);
    addr_t line = word & ~addr_t'(LineBytes - 1);
    int unsigned errors_before;
    bit [31:0] count_before;
    longint unsigned start;
    int fill = -1;
    int unsigned waited = 0;
    int unsigned line_reads = 0;
    bit cleared = 1'b0;
    tb_op first_op;
    tb_op waiting[$];
    tb_op op;
    tb_op list[$];

    invalidate_atomic_cache(Target);
    clear_error_status(Target);
    read_error_count(Target, count_before);

    // Predict every atomic before the fault exists, then require the first one to fail
    atomic(0, 0, Target, word, AOP_ADD, 1'b1, 1'b0, {$urandom, $urandom}, 0, first_op, Counter);
    first_op.allowed = '{ST_ATOMIC_HOST};
    atomic(1, 0, Target, word, AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom}, 0, op, Counter);
    waiting.push_back(op);
    atomic(3, 1, Target, word, AOP_XOR, 1'b1, 1'b1, {$urandom, $urandom}, 0, op, Counter);
    waiting.push_back(op);
    atomic(1, 2, Target, word, AOP_MAX_U, 1'b1, 1'b1, {$urandom, $urandom}, 0, op, Counter);
    waiting.push_back(op);
    host_memory[Target].add_error(line, LineBytes, AxiSlvErr, 1'b1, 1'b0);
    host_memory[Target].add_slow(line, LineBytes, 800, 1000, 0, 0);
    errors_before = host_read_error_beats[Target];

    // Take the fault away once it has answered one read
    fork
      begin
        while (host_read_error_beats[Target] == errors_before) wait_cycles(1);
        clear_error(Target, line);
        cleared = 1'b1;
        tb_info("the fill read failed, and the line reads cleanly from now on");
      end
    join_none

    // The first atomic misses and starts the fill, then the others arrive while it is out
    start = cycle;
    sw[0].ring(0);
    while (waited < 5000) begin
      fill = host_memory[Target].last_read_of(word);
      if (fill >= 0 && host_memory[Target].reads[fill].accepted >= start) break;
      fill = -1;
      wait_cycles(1);
      waited++;
    end
    if (fill < 0) begin
      tb_error("the first atomic never read its line");
      return;
    end
    sw[1].ring(0);
    sw[3].ring(1);
    sw[1].ring(2);
    list = '{first_op};
    foreach (waiting[k]) list.push_back(waiting[k]);
    wait_ops_within(list, "atomics around a failed fill", 20000);

    // The later atomics arrived before the failed fill returned
    foreach (waiting[k]) begin
      longint delivered = monitor.first_delivery(
          node_of(waiting[k].engine), node_of(Target), word, 8
      );
      if (delivered < 0 || delivered >= longint'(host_memory[Target].reads[fill].returned)) begin
        tb_error($sformatf(
                 "%s: delivered in cycle %0d, not during the fill (cycles %0d to %0d)",
                 waiting[k].describe(),
                 delivered,
                 host_memory[Target].reads[fill].accepted,
                 host_memory[Target].reads[fill].returned
                 ));
      end
    end
    foreach (host_memory[Target].reads[k]) begin
      if (k > fill && host_memory[Target].reads[k].addr <= line &&
          line < host_memory[Target].reads[k].addr + host_memory[Target].reads[k].beats * LineBytes) begin
        line_reads++;
      end
    end
    tb_info($sformatf("%0d reads of the line after the failed fill", line_reads));
    if (!cleared) tb_error("the fill never met its read error");
    if (line_reads == 0) tb_error("the line was not filled again after the failed fill");
    expect_error_capture(Target, UNIT_ATOMIC, ST_ATOMIC_HOST, 1'b0, 0, count_before);
    wait_done("atomics around a failed fill");
  endtask

  // A write-through fails: its atomic fails, its update is lost, and a later atomic on the word
  // reads the value from before it
  task automatic atomic_write_error();
    localparam int unsigned Target = 1;
    localparam int unsigned Counter = 6;
    longint unsigned initial_value = {$urandom, $urandom};
    addr_t word = atomic_word(Target, initial_value);
    addr_t narrow_word = atomic_word(Target, {$urandom, $urandom});
    addr_t line = word & ~addr_t'(LineBytes - 1);
    addr_t narrow_line = narrow_word & ~addr_t'(LineBytes - 1);
    longint unsigned narrow_value;
    bit [31:0] count_before;
    tb_op failed_ops[$];
    tb_op later[$];
    tb_op op;

    invalidate_atomic_cache(Target);
    clear_error_status(Target);
    read_error_count(Target, count_before);

    // A 64-bit fetch-add and a 32-bit swap whose write-throughs fail
    host_memory[Target].add_error(line, LineBytes, AxiDecErr, 1'b0, 1'b1);
    host_memory[Target].add_error(narrow_line, LineBytes, AxiSlvErr, 1'b0, 1'b1);
    atomic(0, 0, Target, word, AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom}, 0, op, Counter);
    failed_ops.push_back(op);
    narrow_value = host_memory[Target].read_word(narrow_word, 4);
    atomic(2, 1, Target, narrow_word, AOP_SWAP, 1'b0, 1'b0, $urandom, 0, op, Counter);
    failed_ops.push_back(op);
    foreach (failed_ops[k]) begin
      if (!failed_ops[k].allows(ST_ATOMIC_HOST) || failed_ops[k].allowed.size() != 1) begin
        tb_error($sformatf(
                 "%s: the model does not predict ATOMIC_HOST alone", failed_ops[k].describe()));
      end
    end
    sw[0].ring(0);
    sw[2].ring(1);
    wait_ops_within(failed_ops, "atomics whose write-throughs fail", 20000);
    expect_error_capture(Target, UNIT_ATOMIC, ST_ATOMIC_HOST, 1'b0, 0, count_before);
    if (host_memory[Target].read_word(
            word, 8
        ) != initial_value || host_memory[Target].read_word(
            narrow_word, 4
        ) != narrow_value) begin
      tb_error("a failed write-through changed its word in host memory");
    end

    // The faults are gone, and later atomics see the words as they were before
    clear_error(Target, line);
    clear_error(Target, narrow_line);
    atomic(3, 0, Target, word, AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom}, 0, op, Counter);
    later.push_back(op);
    atomic(3, 1, Target, narrow_word, AOP_ADD, 1'b0, 1'b1, $urandom, 0, op, Counter);
    later.push_back(op);
    sw[3].ring(0);
    sw[3].ring(1);
    wait_ops_within(later, "atomics after the failed write-throughs", 20000);
    if (later[0].status == ST_OK && later[0].fetched != initial_value) begin
      tb_error($sformatf(
               "fetched 0x%0h after a failed write-through, expected the old 0x%0h",
               later[0].fetched,
               initial_value
               ));
    end
    if (later[1].status == ST_OK && later[1].fetched != narrow_value) begin
      tb_error($sformatf(
               "fetched 0x%0h after a failed 32-bit write-through, expected 0x%0h",
               later[1].fetched,
               narrow_value
               ));
    end
    wait_done("atomics after failed write-throughs");
  endtask
  // -------------------------------------------------------------------------------------------
  // Waiting queues give back their commands

  task automatic read_consumer(int unsigned engine, int unsigned queue, output bit [15:0] index);
    bit [31:0] value;
    sw[engine].read_reg(sw[engine].queue_reg(queue, QRegConsumer), value);
    index = value[15:0];
  endtask

  // Whether one ring index lies after another, with wrap
  function automatic bit index_after(bit [15:0] index, bit [15:0] limit);
    return index != limit && 16'(index - limit) < 16'h8000;
  endfunction

  // Wait until the parking slots in use reach a count
  task automatic wait_parked(int unsigned engine, int unsigned count, int unsigned limit,
                             output bit reached);
    int unsigned parked = 0;
    int unsigned waited = 0;
    read_parked(engine, parked);
    while (parked < count && waited < limit) begin
      wait_cycles(20);
      waited += 20;
      read_parked(engine, parked);
    end
    reached = parked >= count;
  endtask

  // Sample a waiting queue's consumer index until the first acknowledgement of the operation it
  // waits for arrives. It must sit exactly at the first command not taken. A sample whose read
  // overlaps that arrival is dropped, because the queue may move on at once.
  task automatic watch_consumer(int unsigned engine, int unsigned queue, bit [15:0] untaken,
                                tb_op until_op, string what);
    bit [15:0] index;
    int unsigned samples = 0;
    int unsigned wrong = 0;
    while (acknowledged(
        engine, until_op
    ) < 0) begin
      read_consumer(engine, queue, index);
      if (acknowledged(engine, until_op) >= 0) break;
      samples++;
      if (index != untaken) begin
        if (wrong == 0) begin
          tb_error($sformatf(
                   "node%0d queue %0d: CONSUMER %0d while %s, expected %0d",
                   node_of(
                       engine
                   ),
                   queue,
                   index,
                   what,
                   untaken
                   ));
        end
        wrong++;
      end
      wait_cycles(100);
    end
    tb_info($sformatf(
            "node%0d queue %0d: %0d samples of CONSUMER while %s, %0d of them wrong",
            node_of(
                engine
            ),
            queue,
            samples,
            what,
            wrong
            ));
    if (samples < 3)
      tb_error($sformatf("the wait was too short to sample CONSUMER while %s", what));
  endtask

  // Cycle of the first acknowledgement of an operation, or -1
  function automatic longint acknowledged(int unsigned engine, tb_op op);
    longint first = -1;
    foreach (monitor.responses_delivered_at[k]) begin
      if (monitor.responses_delivered_at[k].initiator == node_of(
              engine
          ) && monitor.responses_delivered_at[k].target == op.cmd.dest &&
              monitor.responses_delivered_at[k].remote >= op.cmd.remote_addr &&
              monitor.responses_delivered_at[k].remote < op.cmd.remote_addr + op.cmd.length &&
              (first < 0 || longint'(monitor.responses_delivered_at[k].cycle) < first)) begin
        first = monitor.responses_delivered_at[k].cycle;
      end
    end
    return first;
  endfunction

  // Fail if any of the operations sent a request before a cycle
  function automatic void expect_sent_after(tb_op list[$], longint after, string what);
    foreach (list[k]) begin
      longint sent;
      if (!(list[k].cmd.opcode inside {OP_PUT, OP_PUT_INLINE, OP_GET})) continue;
      sent = monitor.first_request(node_of(list[k].engine), list[k].cmd.dest,
                                   list[k].cmd.remote_addr, list[k].cmd.length);
      if (after < 0) begin
        tb_error($sformatf("no acknowledgement seen to time %s against", what));
        return;
      end
      if (sent >= 0 && sent <= after) begin
        tb_error($sformatf(
                 "%s: request in cycle %0d, before %s in cycle %0d",
                 list[k].describe(),
                 sent,
                 what,
                 after
                 ));
      end
    end
  endfunction

  // Commands of several kinds behind a wait, to fast destinations
  task automatic post_behind(int unsigned engine, int unsigned queue, int unsigned count,
                             int unsigned counter, ref tb_op list[$]);
    for (int unsigned k = 0; k < count; k++) begin
      tb_op op;
      case (k % 5)
        0, 3: put(engine, queue, 1 + k % 2, random_range(64, 3000), op, counter);
        1: inline_put(engine, queue, 2, random_range(1, InlineBytes), op, counter);
        2: begin
          counter_add(engine, queue, counter + 1, random_range(1, 100), op);
          continue;
        end
        default:
        sw[engine].post(queue, command(OP_NOP, 0, queue % TestEventQueues, counter, 1'b1), op);
      endcase
      list.push_back(op);
    end
  endtask

  // A parked put, a parked quiet, a blocked put and a blocked quiet, each with commands behind
  // it: the consumer index stops at the first command not taken
  task automatic giveback_consumer();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4;
    localparam int unsigned Counter = 4;
    localparam int unsigned FillCounter = 1;
    tb_op ahead;
    tb_op waiting;
    tb_op behind[$];
    tb_op fillers[$];
    tb_op op;
    bit [15:0] untaken;
    bit reached;
    knobs.watchdog_cycles = 60000;
    setup_queues(Initiator, Queue, 1 + Fillers);

    // Parked put: taken, so the index stops right after it
    tb_info("phase 1: a put parked behind a fence");
    slow_put(Initiator, Queue, Slow, random_range(64, 2000), ahead, Counter);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, Slow, random_range(64, 2000), waiting, Counter);
    untaken = 16'(waiting.ring_index + 1);
    post_behind(Initiator, Queue, 14, Counter, behind);
    sw[Initiator].ring(Queue);
    wait_parked(Initiator, 1, 3000, reached);
    if (!reached) tb_error("the put behind the fence never parked");
    wait_cycles(500);
    watch_consumer(Initiator, Queue, untaken, ahead, "a put waits in a parking slot");
    expect_sent_after(behind, monitor.last_response(
                      node_of(Initiator), ahead.cmd.dest, ahead.cmd.remote_addr, ahead.cmd.length),
                      "the acknowledgement that ends the wait");
    wait_ops_within(behind, "commands behind the parked put", 20000);
    wait_cycles(200);
    sw[Initiator].expect_reg(sw[Initiator].queue_reg(Queue, QRegConsumer),
                             sw[Initiator].producer[Queue], "CONSUMER after the wait");

    // Parked quiet: taken, and the commands behind it are read again after it completes
    tb_info("phase 2: a quiet that waits");
    behind.delete();
    slow_put(Initiator, Queue, 1, random_range(64, 2000), ahead, Counter);
    quiet(Initiator, Queue, waiting);
    untaken = 16'(waiting.ring_index + 1);
    post_behind(Initiator, Queue, 14, Counter, behind);
    sw[Initiator].ring(Queue);
    wait_parked(Initiator, 1, 3000, reached);
    if (!reached) tb_error("the quiet never parked");
    wait_cycles(500);
    watch_consumer(Initiator, Queue, untaken, ahead, "a quiet waits");
    wait_ops_within(behind, "commands behind the quiet", 20000);

    // Blocked put: not taken, so the index stops at it
    tb_info("phase 3: a put blocked with every parking slot taken");
    behind.delete();
    fill_parking(Initiator, Queue + 1, Slow, FillCounter, fillers, 15000, 16000);
    slow_put(Initiator, Queue, 2, random_range(64, 2000), ahead, Counter, 3000, 3500);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, 2, random_range(64, 2000), waiting, Counter);
    untaken = 16'(waiting.ring_index);
    post_behind(Initiator, Queue, 14, Counter, behind);
    sw[Initiator].ring(Queue);
    wait_cycles(1500);
    expect_slots_full(Initiator, "while the put is blocked");
    watch_consumer(Initiator, Queue, untaken, ahead, "a put is blocked");
    wait_ops_within(behind, "commands behind the blocked put", 20000);

    // Blocked quiet, while the fillers still hold every slot: not taken either
    tb_info("phase 4: a quiet blocked with every parking slot taken");
    behind.delete();
    slow_put(Initiator, Queue, 1, random_range(64, 2000), ahead, Counter, 2000, 2500);
    quiet(Initiator, Queue, waiting);
    untaken = 16'(waiting.ring_index);
    post_behind(Initiator, Queue, 14, Counter, behind);
    sw[Initiator].ring(Queue);
    wait_cycles(1000);
    expect_slots_full(Initiator, "while the quiet is blocked");
    watch_consumer(Initiator, Queue, untaken, ahead, "a quiet is blocked");
    wait_ops_within(behind, "commands behind the blocked quiet", 20000);
    wait_done("waiting queues with commands behind them");
  endtask

  // Software rewrites each slot of a small ring as soon as the consumer index passes it, while
  // the queue waits for fences, parked and blocked, and gives back what it has read
  task automatic giveback_rewrite();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4;
    localparam int unsigned SmallRingLog2 = 3;
    localparam int unsigned Counter = 4;
    localparam int unsigned FillCounter = 1;
    localparam int unsigned Rounds = 12;
    tb_op fillers[$];
    tb_op op;
    knobs.watchdog_cycles = 60000;
    setup_queues(Initiator, Queue + 1, Fillers);
    sw[Initiator].setup_queue(Queue, RingArea + Queue * AreaStride, SmallRingLog2, 0);
    for (int unsigned round = 0; round < Rounds; round++) begin
      tb_op behind[$];
      if (round == Rounds / 2) begin
        tb_info("taking every parking slot, so that the later rounds block");
        fill_parking(Initiator, Queue + 1, Slow, FillCounter, fillers, 30000, 31000);
      end
      slow_put(Initiator, Queue, Slow, random_range(64, 2000), op, Counter, 1500, 2500);
      fence(Initiator, Queue, op);
      put(Initiator, Queue, Slow, random_range(64, 2000), op, Counter);
      post_behind(Initiator, Queue, 10, Counter, behind);
      if (round % 3 == 2) quiet(Initiator, Queue, op);
      sw[Initiator].ring(Queue);
    end
    wait_done("rounds through a ring of eight slots");
    check_counters(Initiator);
  endtask

  // Queues with full rings wait behind fences while other queues stream puts, whose rate must
  // stay within 10% of their rate alone
  task automatic giveback_full_rings(int unsigned waiting_queues);
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned FirstWaiting = 4;
    localparam int unsigned FullRingLog2 = 5;
    localparam int unsigned StreamQueues = 3;
    localparam int unsigned PerQueue = 50;
    localparam int unsigned Rounds = 4;
    localparam int unsigned WaitCounter = 1;
    localparam int unsigned StreamCounter = 2;
    localparam real Margin = 0.9;
    tb_op ahead[$];
    tb_op op;
    real alone;
    real beside;
    int unsigned waited = 0;
    int unsigned parked;
    int unsigned at_parked = 0;
    if (FirstWaiting + waiting_queues > NumQueues) begin
      tb_error(
          $sformatf(
          "this build has %0d queues, the test needs %0d", NumQueues, FirstWaiting + waiting_queues
          ));
      return;
    end
    knobs.watchdog_cycles = 80000;
    for (int unsigned queue = FirstWaiting; queue < FirstWaiting + waiting_queues; queue++) begin
      sw[Initiator].setup_queue(queue, RingArea + queue * AreaStride, FullRingLog2, 0);
    end

    tb_info("phase 1: streaming queues alone");
    stream_puts(Initiator, 0, StreamQueues, PerQueue, StreamCounter, alone, Rounds);

    // Fill every waiting queue's ring: a slow put, a fence and puts to the fenced node
    tb_info($sformatf(
            "phase 2: streaming beside %0d queues with full rings that wait", waiting_queues));
    for (int unsigned queue = FirstWaiting; queue < FirstWaiting + waiting_queues; queue++) begin
      slow_put(Initiator, queue, Slow, random_range(64, 512), op, WaitCounter, 20000, 21000);
      ahead.push_back(op);
      fence(Initiator, queue, op);
      for (int unsigned k = 2; k < (1 << FullRingLog2); k++) begin
        put(Initiator, queue, Slow, random_range(64, 512), op, WaitCounter);
      end
      sw[Initiator].ring(queue);
    end
    while (monitor.requests_sent(
        node_of(Initiator), node_of(Slow)
    ) < waiting_queues && waited < 10000) begin
      wait_cycles(50);
      waited += 50;
    end
    if (monitor.requests_sent(node_of(Initiator), node_of(Slow)) < waiting_queues) begin
      tb_error($sformatf(
               "only %0d of %0d waiting queues issued their first put",
               monitor.requests_sent(
                   node_of(Initiator), node_of(Slow)
               ),
               waiting_queues
               ));
    end
    wait_cycles(1000);

    // Each waiting queue stops at its put behind the fence, taken if it parked
    read_parked(Initiator, parked);
    for (int unsigned queue = FirstWaiting; queue < FirstWaiting + waiting_queues; queue++) begin
      bit [15:0] index;
      read_consumer(Initiator, queue, index);
      if (index == 3) at_parked++;
      else if (index != 2) begin
        tb_error($sformatf(
                 "node%0d queue %0d: CONSUMER %0d while it waits, expected 2 or 3",
                 node_of(
                     Initiator
                 ),
                 queue,
                 index
                 ));
      end
    end
    tb_info($sformatf(
            "%0d waiting queues have their put parked, %0d parking slots in use", at_parked, parked
            ));
    if (at_parked != parked) begin
      tb_error(
          $sformatf(
          "%0d waiting queues count their put as taken, but %0d slots are in use", at_parked, parked
          ));
    end

    stream_puts(Initiator, 0, StreamQueues, PerQueue, StreamCounter, beside, Rounds);
    foreach (ahead[k]) begin
      if (ahead[k].completed) begin
        tb_error("a put to the slow node completed during the second stream");
        break;
      end
    end
    tb_info($sformatf(
            "streaming rate %.4f puts per cycle beside the waiting queues, %.4f alone (%.1f%%)",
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
    wait_done("waiting queues after their destination answered");
  endtask

  // Disable a queue that waits. Its parked put completes as issued, and its head (the oldest
  // command not taken: the blocked put, or the first command behind the parked one) is cancelled
  // if the queue kept it. Nothing that the queue gave back takes effect.
  task automatic giveback_disable_phase(int unsigned engine, int unsigned queue, bit blocked);
    localparam int unsigned Slow = 3;
    localparam int unsigned Counter = 4;
    localparam int unsigned Behind = 10;
    localparam int unsigned ErrorEventQueue = 0;
    tb_software software = sw[engine];
    tb_op ahead;
    tb_op waiting;
    tb_op head;
    tb_op list[$];
    tb_op op;
    trm_cmd_t given_back[$];
    bit [15:0] untaken;
    bit [15:0] index;
    bit [31:0] value;
    bit reached;
    bit seen;
    trm_event_t entry;
    int unsigned polls = 0;

    slow_put(engine, queue, Slow, random_range(64, 2000), ahead, Counter, 4000, 4500);
    fence(engine, queue, op);
    put(engine, queue, Slow, random_range(64, 2000), waiting, Counter);
    if (blocked) begin
      head = waiting;
    end else begin
      put(engine, queue, 1, random_range(64, 2000), head, Counter);
    end
    untaken = 16'(head.ring_index);
    for (int unsigned k = 0; k < Behind; k++) begin
      trm_cmd_t cmd = prepare_put(engine, queue, 1 + k % 2, random_range(64, 2000), Counter);
      post_unmodelled(engine, queue, cmd);
      given_back.push_back(cmd);
    end
    software.ring(queue);
    if (blocked) begin
      wait_cycles(1500);
      expect_slots_full(engine, "while the put is blocked");
    end else begin
      wait_parked(engine, 1, 3000, reached);
      if (!reached) tb_error("the put behind the fence never parked");
      wait_cycles(500);
    end
    read_consumer(engine, queue, index);
    if (index != untaken) begin
      tb_error($sformatf(
               "node%0d queue %0d: CONSUMER %0d before the disable, expected %0d",
               node_of(
                   engine
               ),
               queue,
               index,
               untaken
               ));
    end

    // The head can only be cancelled now, and has written nothing
    model.predict_rejected(head);
    head.any_error = 1'b0;
    head.allowed   = '{ST_CANCELLED};
    tb_info($sformatf(
            "node%0d: disabling queue %0d while its put %s",
            node_of(
                engine
            ),
            queue,
            blocked ? "is blocked" : "is parked"
            ));
    software.write_reg(software.queue_reg(queue, QRegControl), 32'd0);
    do begin
      wait_cycles(50);
      software.read_reg(software.queue_reg(queue, QRegStatus), value);
      polls++;
    end while ((value[1:0] != QST_DISABLED || value[8]) && polls < 400);
    if (value[1:0] != QST_DISABLED || value[8]) begin
      tb_error(
          $sformatf(
          "node%0d queue %0d: STATUS 0x%0h long after the disable", node_of(engine), queue, value));
    end
    wait_queue_event(engine, queue, EV_QUEUE_DISABLED, 3000, seen, entry);
    if (!seen) tb_error("no queue disabled event");
    software.poll_once();

    // A kept head is taken by its cancellation, a head given back is not
    read_consumer(engine, queue, index);
    tb_info($sformatf(
            "node%0d queue %0d: CONSUMER %0d after the disable, head at %0d",
            node_of(
                engine
            ),
            queue,
            index,
            untaken
            ));
    list = '{ahead};
    if (!blocked) list.push_back(waiting);
    if (index == untaken + 1) list.push_back(head);
    else if (index != untaken) begin
      tb_error($sformatf(
               "node%0d queue %0d: CONSUMER %0d after the disable, expected %0d or %0d",
               node_of(
                   engine
               ),
               queue,
               index,
               untaken,
               untaken + 1
               ));
    end
    foreach (list[k]) begin
      if (!list[k].completed) begin
        tb_error($sformatf("%s: open when the queue read disabled", list[k].describe()));
      end
    end
    wait_ops_within(list, "the commands taken before the disable", 10000);
    if (index == untaken) begin
      if (head.completed) begin
        tb_error($sformatf("%s: completed, but CONSUMER stayed at it", head.describe()));
      end
      model.retire(head);
    end
    if (!blocked) expect_status(waiting, ST_OK);
    if (monitor.first_request(
            node_of(engine), head.cmd.dest, head.cmd.remote_addr, head.cmd.length
        ) >= 0) begin
      tb_error($sformatf("%s: the head of the disabled queue sent a request", head.describe()));
    end

    // Given-back commands sent nothing; their memory is checked at the end
    wait_cycles(2000);
    foreach (given_back[k]) begin
      if (monitor.first_request(
              node_of(engine), given_back[k].dest, given_back[k].remote_addr, given_back[k].length
          ) >= 0) begin
        tb_error($sformatf(
                 "node%0d queue %0d: the given-back put at index %0d sent a request",
                 node_of(
                     engine
                 ),
                 queue,
                 untaken + 1 + k
                 ));
      end
    end
    for (int k = model.other_events[engine].size() - 1; k >= 0; k--) begin
      if (model.other_events[engine][k].queue == queue) model.other_events[engine].delete(k);
    end

    // The queue works again once enabled
    software.setup_queue(queue, RingArea + queue * AreaStride, ExtraRingLog2, ErrorEventQueue);
    list.delete();
    for (int unsigned k = 0; k < 4; k++) begin
      put(engine, queue, 1 + k % 3, random_range(64, 2000), op, Counter);
      list.push_back(op);
    end
    software.ring(queue);
    wait_ops_within(list, "puts on the queue enabled again", 20000);
  endtask

  task automatic giveback_disable();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 4;
    localparam int unsigned FillCounter = 1;
    tb_op fillers[$];
    knobs.watchdog_cycles = 60000;
    setup_queues(Initiator, Queue, 1 + Fillers);
    tb_info("phase 1: disable a queue whose put is parked");
    giveback_disable_phase(Initiator, Queue, 1'b0);
    tb_info("phase 2: disable a queue whose put is blocked");
    fill_parking(Initiator, Queue + 1, 3, FillCounter, fillers, 15000, 16000);
    giveback_disable_phase(Initiator, Queue, 1'b1);
    wait_done("fillers after the disables");
  endtask
  // -------------------------------------------------------------------------------------------
  // Registers and queue control

  // Access an address that holds no register: SLVERR, read data zero
  task automatic expect_no_register(int unsigned engine, bit [RegAddrW-1:0] addr, string what);
    bit [31:0] data;
    axi_resp_t resp;
    sw[engine].axil_read(addr, data, resp);
    if (resp != AxiSlvErr || data != 0) begin
      tb_error($sformatf(
               "node%0d: read of %s (0x%06h) returned 0x%08h with response %0d",
               node_of(
                   engine
               ),
               what,
               addr,
               data,
               resp
               ));
    end
    sw[engine].axil_write(addr, 32'hFFFF_FFFF, resp);
    if (resp != AxiSlvErr) begin
      tb_error($sformatf(
               "node%0d: write of %s (0x%06h) got response %0d", node_of(engine), what, addr, resp
               ));
    end
  endtask

  // Registers of one queue, as a list of values
  task automatic read_queue_regs(int unsigned engine, int unsigned queue,
                                 output bit [31:0] values[7]);
    for (int unsigned k = 0; k < 7; k++) begin
      sw[engine].read_reg(sw[engine].queue_reg(queue, 6'(4 * k)), values[k]);
    end
  endtask

  // Addresses without registers, read-only and write-only registers, and configuration writes
  // to an enabled queue
  task automatic register_map();
    localparam int unsigned Engine = 1;
    localparam int unsigned FreeQueue = 12;
    localparam int unsigned Counter = 3;
    tb_software software = sw[Engine];
    bit [31:0] original[7];
    bit [31:0] after[7];
    bit [31:0] value;
    axi_resp_t resp;
    tb_op op;

    // No register at these addresses, in every window
    read_queue_regs(Engine, 0, original);
    expect_no_register(Engine, software.window_addr(WIN_GLOBAL, 'h2C), "global offset 0x2C");
    expect_no_register(Engine, software.window_addr(WIN_GLOBAL, 'h400), "global offset 0x400");
    expect_no_register(Engine, software.queue_reg(0, 6'h1C), "queue 0 offset 0x1C");
    expect_no_register(Engine, software.queue_reg(0, 6'h3C), "queue 0 offset 0x3C");
    expect_no_register(Engine, software.window_addr(WIN_QUEUE, NumQueues * QueueStride),
                       "the queue past the last");
    expect_no_register(Engine, software.region_reg(0, 5'h18), "region entry offset 0x18");
    expect_no_register(Engine, software.window_addr(WIN_COUNTER, NumCounters * CounterStride),
                       "the counter past the last");
    expect_no_register(Engine, software.event_reg(0, 6'h28), "event queue offset 0x28");
    expect_no_register(Engine, software.window_addr(WIN_EVENT, NumEventQueues * EventQueueStride),
                       "the event queue past the last");
    expect_no_register(Engine, software.window_addr(WIN_TRACKER, 'hC), "tracker offset 0xC");
    expect_no_register(Engine, software.window_addr(WIN_TRACKER, TrkRegFailMap + FailMapBits / 8),
                       "the failed-node map word past the last");
    expect_no_register(Engine, software.window_addr(WIN_ATOMIC, 'h8), "atomic unit offset 0x8");
    expect_no_register(Engine, software.window_addr(WIN_HOST, 'h10), "host port offset 0x10");
    expect_no_register(Engine, {4'd9, 20'h0}, "window 9");
    expect_no_register(Engine, software.window_addr(WIN_ORDERING, 'h8), "ordering offset 0x8");
    for (int unsigned window = 11; window < 16; window++) begin
      expect_no_register(Engine, {4'(window), 20'h0}, $sformatf("window %0d", window));
    end
    read_queue_regs(Engine, 0, after);
    if (after != original) tb_error("an access without a register changed queue 0");

    // Read-only registers keep their value, and write-only ones read zero
    software.axil_write(software.window_addr(WIN_GLOBAL, RegId), 32'h1234_5678, resp);
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegId), IdValue, "ID after a write");
    software.axil_write(software.window_addr(WIN_GLOBAL, RegNodeId), 32'h0000_0777, resp);
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegNodeId), node_of(Engine),
                        "NODE_ID after a write");
    software.axil_write(software.window_addr(WIN_ORDERING, OrdRegTriggerFree), 32'h0000_0003, resp);
    software.expect_reg(software.window_addr(WIN_ORDERING, OrdRegTriggerFree), NumTriggered,
                        "TRIGGER_FREE with no post stored, after a write");
    software.expect_reg(software.window_addr(WIN_TRACKER, TrkRegFailSet), 0, "FAIL_SET");
    software.expect_reg(software.window_addr(WIN_TRACKER, TrkRegFailClear), 0, "FAIL_CLEAR");
    software.expect_reg(software.window_addr(WIN_DOORBELL, 0), 0, "queue 0 doorbell");
    for (int unsigned offset = 0; offset < 16; offset += 4) begin
      software.axil_write(software.window_addr(WIN_HOST, offset), 32'h0000_0055, resp);
    end
    check_host_port(Engine);

    // The ring base drops its low six bits
    software.write_reg(software.queue_reg(FreeQueue, QRegRingBaseLo), 32'h1234_567F);
    software.expect_reg(software.queue_reg(FreeQueue, QRegRingBaseLo), 32'h1234_5640,
                        "RING_BASE_LO of a disabled queue");

    // Configuration writes to an enabled queue are ignored, and so are writes to its indexes
    put(Engine, 0, 2, 500, op, Counter);
    software.ring(0);
    wait_done("a put before the configuration writes");
    read_queue_regs(Engine, 0, original);
    software.write_reg(software.queue_reg(0, QRegRingBaseLo), 32'h0BAD_0000);
    software.write_reg(software.queue_reg(0, QRegRingBaseHi), 32'h0000_0BAD);
    software.write_reg(software.queue_reg(0, QRegRingSize), 32'd2);
    software.axil_write(software.queue_reg(0, QRegProducer), 32'd40, resp);
    software.axil_write(software.queue_reg(0, QRegConsumer), 32'd40, resp);
    software.axil_write(software.queue_reg(0, QRegStatus), 32'd0, resp);
    read_queue_regs(Engine, 0, after);
    for (int unsigned k = 0; k < 7; k++) begin
      if (after[k] != original[k]) begin
        tb_error($sformatf(
                 "queue 0 register at offset 0x%0h changed from 0x%0h to 0x%0h",
                 4 * k,
                 original[k],
                 after[k]
                 ));
      end
    end

    // The queue still fetches from its own ring
    for (int unsigned k = 0; k < 5; k++) begin
      put(Engine, 0, (Engine + 1 + k % 3) % NumEngines, random_range(64, 3000), op, Counter);
    end
    software.ring(0);
    wait_done("puts after the ignored configuration writes");
  endtask

  // Counter halves: a low read captures the high half for one read, a low write waits for the
  // high write, and a high write alone changes only the high half
  task automatic counter_registers();
    localparam int unsigned Engine = 2;
    localparam int unsigned Queue = 1;
    localparam int unsigned Counter = 9;
    tb_software software = sw[Engine];
    longint unsigned failure_value = {$urandom, $urandom};
    bit [31:0] low;
    bit [31:0] high;
    tb_op op;

    software.set_counter(Counter, 64'h0000_0005_FFFF_FFF0, failure_value);
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h5,
                        "SUCCESS_HI without a low read");
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessLo), 32'hFFFF_FFF0,
                        "SUCCESS_LO");

    // An add carries into the high half between the low and the high read
    counter_add(Engine, Queue, Counter, 64'h20, op);
    software.ring(Queue);
    wait_cycles(1500);
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h5,
                        "SUCCESS_HI captured by the low read before the add");
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h6,
                        "SUCCESS_HI read a second time");
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessLo), 32'h10,
                        "SUCCESS_LO after the add");
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h6,
                        "SUCCESS_HI after the add");

    // A high write alone changes the high half only
    software.write_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h0000_ABCD);
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessLo), 32'h10,
                        "SUCCESS_LO after a high write alone");
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h0000_ABCD,
                        "SUCCESS_HI after a high write alone");

    // A low write is held until the high write stores both
    software.write_reg(software.counter_reg(Counter, CtrRegSuccessLo), 32'h3333_0000);
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessLo), 32'h10,
                        "SUCCESS_LO after a low write alone");
    software.write_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h4444_0000);
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessLo), 32'h3333_0000,
                        "SUCCESS_LO after the high write");
    software.expect_reg(software.counter_reg(Counter, CtrRegSuccessHi), 32'h4444_0000,
                        "SUCCESS_HI after the high write");

    // The failure count kept its value through all of it
    software.read_reg(software.counter_reg(Counter, CtrRegFailureLo), low);
    software.read_reg(software.counter_reg(Counter, CtrRegFailureHi), high);
    if ({high, low} != failure_value) begin
      tb_error($sformatf("FAILURE reads 0x%016h, expected 0x%016h", {high, low}, failure_value));
    end

    // An add after the stores counts from the stored value
    model.success[Engine][Counter] = 64'h4444_0000_3333_0000;
    counter_add(Engine, Queue, Counter, 64'hFFFF_FFFF, op);
    software.ring(Queue);
    wait_cycles(1500);
    check_counters(Engine);
  endtask

  // Events for a disabled event queue are dropped, enabling restarts the ring at phase 1, and a
  // control write with both bits clear drops the pending interrupt count
  task automatic event_queue_control();
    localparam int unsigned Engine = 3;
    localparam int unsigned Queue = 2;
    localparam int unsigned EventQueue = 11;
    localparam int unsigned Threshold = 3;
    tb_software software = sw[Engine];
    addr_t base = EventArea + EventQueue * AreaStride;
    tb_op dropped[$];
    tb_op list[$];
    tb_op op;
    int unsigned pulses;

    // A ring of two events that wraps once, read by software
    software.setup_event_queue(EventQueue, base, 1, 1, 0, 1'b1);
    for (int unsigned k = 0; k < 3; k++) begin
      software.post(Queue, command(OP_NOP, 0, EventQueue, -1, 1'b1), op);
      list.push_back(op);
      software.ring(Queue);
      wait_ops_within(list, "events around a ring of two", 5000);
    end
    software.expect_reg(software.event_reg(EventQueue, EqRegProducer), 3, "PRODUCER after three");

    // Disabled: events are dropped and not counted
    software.write_reg(software.event_reg(EventQueue, EqRegControl), 32'd0);
    software.event_enabled[EventQueue] = 1'b0;
    for (int unsigned k = 0; k < 4; k++) begin
      software.post(Queue, command(OP_NOP, 0, EventQueue, -1, 1'b1), op, 1'b1);
      dropped.push_back(op);
    end
    software.ring(Queue);
    wait_cycles(2000);
    software.expect_reg(software.event_reg(EventQueue, EqRegProducer), 3,
                        "PRODUCER after events to the disabled queue");
    software.expect_reg(software.event_reg(EventQueue, EqRegOverflowCount), 0,
                        "OVERFLOW_COUNT after events to the disabled queue");
    for (int unsigned slot = 0; slot < 2; slot++) begin
      trm_event_t entry = trm_event_t'(host_memory[Engine].read_line(base + slot * LineBytes));
      if (entry.ring_index >= dropped[0].ring_index) begin
        tb_error($sformatf(
                 "event slot %0d holds index %0d, written while the queue was disabled",
                 slot,
                 entry.ring_index
                 ));
      end
    end
    foreach (dropped[k]) model.retire(dropped[k]);

    // Enabled again: producer zero, phase 1, and threshold interrupts
    software.setup_event_queue(EventQueue, base, 3, Threshold, 0, 1'b1);
    software.expect_reg(software.event_reg(EventQueue, EqRegProducer), 0,
                        "PRODUCER after enabling");
    pulses = software.irq_pulses(EventQueue);
    list.delete();
    for (int unsigned k = 0; k < Threshold - 1; k++) begin
      software.post(Queue, command(OP_NOP, 0, EventQueue, -1, 1'b1), op);
      list.push_back(op);
    end
    software.ring(Queue);
    wait_ops_within(list, "events below the threshold", 5000);
    wait_cycles(200);

    // Both bits clear drops the pending count, so the next events start it again
    // Clear the ring before software reads from slot 0 again, so that no old event is read
    for (int unsigned slot = 0; slot < 8; slot++) begin
      host_memory[Engine].write_line(base + slot * LineBytes, '0, '1);
    end
    software.event_consumer[EventQueue] = 0;
    software.event_phase[EventQueue] = 1'b1;
    software.write_reg(software.event_reg(EventQueue, EqRegControl), 32'd0);
    software.write_reg(software.event_reg(EventQueue, EqRegControl), 32'd3);
    software.write_reg(software.event_reg(EventQueue, EqRegConsumer), 32'd0);
    software.expect_reg(software.event_reg(EventQueue, EqRegProducer), 0,
                        "PRODUCER after the control writes");
    list.delete();
    for (int unsigned k = 0; k < Threshold - 1; k++) begin
      software.post(Queue, command(OP_NOP, 0, EventQueue, -1, 1'b1), op);
      list.push_back(op);
    end
    software.ring(Queue);
    wait_ops_within(list, "events after the control write", 5000);
    wait_cycles(200);
    if (software.irq_pulses(EventQueue) != pulses) begin
      tb_error($sformatf(
               "%0d interrupts for %0d events on each side of a control write with threshold %0d",
               software.irq_pulses(
                   EventQueue
               ) - pulses,
               Threshold - 1,
               Threshold
               ));
    end
    software.post(Queue, command(OP_NOP, 0, EventQueue, -1, 1'b1), op);
    list = '{op};
    software.ring(Queue);
    wait_ops_within(list, "the event that reaches the threshold", 5000);
    wait_cycles(200);
    if (software.irq_pulses(EventQueue) != pulses + 1) begin
      tb_error($sformatf(
               "%0d interrupts once the threshold was reached, expected 1",
               software.irq_pulses(
                   EventQueue
               ) - pulses
               ));
    end
    // With interrupts off, events are written and no pulse comes
    software.setup_event_queue(EventQueue, base, 3, 1, 0, 1'b0);
    pulses = software.irq_pulses(EventQueue);
    list.delete();
    for (int unsigned k = 0; k < 3; k++) begin
      software.post(Queue, command(OP_NOP, 0, EventQueue, -1, 1'b1), op);
      list.push_back(op);
    end
    software.ring(Queue);
    wait_ops_within(list, "events with interrupts off", 5000);
    wait_cycles(300);
    if (software.irq_pulses(EventQueue) != pulses) begin
      tb_error($sformatf(
               "%0d interrupts with interrupts off", software.irq_pulses(EventQueue) - pulses));
    end
  endtask

  // With gating off every enable stays high, with it on an idle engine drops them all
  task automatic gate_control();
    localparam int unsigned Engine = 1;
    localparam int unsigned IdleCycles = 600;
    tb_software software = sw[Engine];
    logic [NumGatedUnits-1:0] low_seen;
    bit [31:0] value;
    tb_op op;

    put(Engine, 0, 2, 1000, op, 3);
    software.ring(0);
    wait_done("a put before the gating checks");
    software.write_reg(software.window_addr(WIN_GLOBAL, RegGateControl), 32'd0);
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegGateControl), 32'd0, "GATE_CONTROL");
    low_seen = '0;
    for (int unsigned k = 0; k < IdleCycles; k++) begin
      wait_cycles(1);
      low_seen |= ~clock_enables[Engine];
    end
    if (low_seen != '0) begin
      tb_error($sformatf("enables %b dropped while gating was not allowed", low_seen));
    end
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegClockEnable), (1 << NumGatedUnits) - 1,
                        "CLOCK_ENABLE with gating not allowed");

    // Work still completes with every enable high
    put(Engine, 1, 3, 2000, op, 3);
    get(Engine, 1, 0, 2000, op, 3);
    software.ring(1);
    wait_done("work with gating not allowed");

    // Allowed again: an idle engine drops every enable and reports every unit idle
    software.write_reg(software.window_addr(WIN_GLOBAL, RegGateControl), 32'd1);
    wait_cycles(IdleCycles);
    software.read_reg(software.window_addr(WIN_GLOBAL, RegUnitIdle), value);
    if (value[NumGatedUnits-1:0] != (1 << NumGatedUnits) - 1) begin
      tb_error($sformatf("UNIT_IDLE reads 0x%0h on an idle engine", value));
    end
    software.read_reg(software.window_addr(WIN_GLOBAL, RegClockEnable), value);
    tb_info($sformatf(
            "node%0d: CLOCK_ENABLE 0x%0h and clk_en_o %b after %0d idle cycles",
            node_of(
                Engine
            ),
            value,
            clock_enables[Engine],
            IdleCycles
            ));
    if (value[NumGatedUnits-1:0] != '0 || clock_enables[Engine] != '0) begin
      tb_error($sformatf("enables 0x%0h remain on an idle engine with gating allowed", value));
    end
    put(Engine, 2, 1, 500, op, 3);
    software.ring(2);
    wait_done("a put after gating is allowed again");

    // An idle limit above 64 is clamped, so the enables still drop within a few hundred cycles
    software.write_reg(software.window_addr(WIN_GLOBAL, RegIdleLimit), 32'd5000);
    put(Engine, 3, 2, 500, op, 3);
    software.ring(3);
    wait_done("a put with the idle limit written as 5000");
    wait_cycles(IdleCycles);
    tb_info($sformatf(
            "node%0d: clk_en_o %b %0d cycles after the put with the limit at 5000",
            node_of(
                Engine
            ),
            clock_enables[Engine],
            IdleCycles
            ));
    if (clock_enables[Engine] != '0) begin
      tb_error($sformatf(
               "enables %b still high, so an idle limit of 5000 was not clamped to 64",
               clock_enables[Engine]
               ));
    end
    software.write_reg(software.window_addr(WIN_GLOBAL, RegIdleLimit), 32'd40);
  endtask

  // A ring of two slots, the smallest size, wrapped many times by mixed commands, and a doorbell
  // with its upper bits set
  task automatic ring_two_slots();
    localparam int unsigned Engine = 0;
    localparam int unsigned Queue = 9;
    localparam int unsigned Counter = 5;
    localparam int unsigned Commands = 24;
    tb_op op;
    sw[Engine].setup_queue(Queue, RingArea + Queue * AreaStride, 1, 0);
    for (int unsigned k = 0; k < Commands; k++) begin
      case (k % 4)
        0: put(Engine, Queue, 1 + k % 3, random_range(1, 5000), op, Counter);
        1: get(Engine, Queue, 1 + k % 3, random_range(1, 5000), op, Counter);
        2: inline_put(Engine, Queue, 1 + k % 3, random_range(1, InlineBytes), op, Counter);
        default: sw[Engine].post(Queue, command(OP_NOP, 0, 1, Counter, 1'b1), op);
      endcase
      if (k % 3 == 2) sw[Engine].ring(Queue);
    end
    sw[Engine].ring(Queue);
    wait_done("commands through a ring of two slots");
    sw[Engine].expect_reg(sw[Engine].queue_reg(Queue, QRegConsumer), Commands,
                          "CONSUMER after the last command");

    // A doorbell uses only bits 15:0 of the write
    sw[Engine].post(Queue, command(OP_NOP, 0, 1, Counter, 1'b1), op);
    sw[Engine].doorbell_value[Queue] = sw[Engine].producer[Queue];
    sw[Engine].write_reg(sw[Engine].window_addr(WIN_DOORBELL, Queue * PageBytes), {
                         16'hA5C3, sw[Engine].producer[Queue]});
    wait_done("a command rung with the upper doorbell bits set");
    sw[Engine].expect_reg(sw[Engine].queue_reg(Queue, QRegProducer), Commands + 1,
                          "PRODUCER after a doorbell with the upper bits set");
  endtask

  // Setting the enable bit of a queue that is still draining is ignored
  task automatic queue_enable_draining();
    localparam int unsigned Engine = 0;
    localparam int unsigned Queue = 10;
    localparam int unsigned ErrorEventQueue = 12;
    localparam int unsigned Counter = 6;
    tb_software software = sw[Engine];
    tb_op list[$];
    tb_op op;
    trm_event_t entry;
    bit [31:0] value;
    bit [31:0] consumer;
    bit seen;
    bit sent;
    int unsigned polls = 0;

    software.setup_event_queue(ErrorEventQueue, EventArea + ErrorEventQueue * AreaStride, 4, 1, 0,
                               1'b1);
    software.setup_queue(Queue, RingArea + Queue * AreaStride, RingLog2, ErrorEventQueue);
    slow_put(Engine, Queue, 3, 2000, op, Counter, 3000, 3500);
    list.push_back(op);
    software.ring(Queue);
    wait_request(op, 3000, sent);
    if (!sent) tb_error("the slow put never left");

    // Disable, then set the enable bit again while the put is in flight
    software.write_reg(software.queue_reg(Queue, QRegControl), {16'd0, 8'(ErrorEventQueue), 8'd0});
    software.write_reg(software.queue_reg(Queue, QRegControl), {16'd0, 8'(ErrorEventQueue), 8'd1});
    software.read_reg(software.queue_reg(Queue, QRegStatus), value);
    if (value[1:0] != QST_DRAINING || !value[8]) begin
      tb_error($sformatf("STATUS 0x%0h after setting the enable bit of a draining queue", value));
    end
    software.read_reg(software.queue_reg(Queue, QRegConsumer), consumer);

    // A doorbell now is ignored, and the drain ends in the disabled state
    put(Engine, Queue, 1, 300, op, Counter, 1'b1, RegionMain, 1'b1);
    software.write_reg(software.window_addr(WIN_DOORBELL, Queue * PageBytes),
                       32'(software.producer[Queue]));
    do begin
      wait_cycles(50);
      software.read_reg(software.queue_reg(Queue, QRegStatus), value);
      polls++;
    end while ((value[1:0] != QST_DISABLED || value[8]) && polls < 400);
    if (value[1:0] != QST_DISABLED || value[8]) begin
      tb_error($sformatf("STATUS 0x%0h after the drain, expected disabled", value));
    end
    wait_queue_event(Engine, Queue, EV_QUEUE_DISABLED, 3000, seen, entry);
    if (!seen) tb_error("no queue disabled event after the drain");
    software.expect_reg(software.queue_reg(Queue, QRegConsumer), consumer,
                        "CONSUMER after the ignored enable and doorbell");
    wait_ops_within(list, "the put in flight", 10000);
    wait_cycles(1000);
    if (op.completed || monitor.first_request(
            node_of(Engine), op.cmd.dest, op.cmd.remote_addr, op.cmd.length
        ) >= 0) begin
      tb_error("the put rung while the queue drained was fetched");
    end
    model.predict_rejected(op);
    model.retire(op);
  endtask
  // A queue waits after reading the commands behind its parked put, and the slot after its head
  // then faults. The head may be kept, but the queue reads the rest again after the wait and
  // meets the fault there.
  task automatic giveback_refetch_error();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4;
    localparam int unsigned ErrorEventQueue = 13;
    localparam int unsigned Counter = 4;
    localparam int unsigned Faulted = 6;
    tb_software software = sw[Initiator];
    addr_t error_ring = EventArea + ErrorEventQueue * AreaStride;
    addr_t faulted_slot;
    tb_op ahead;
    tb_op waiting;
    tb_op issued[$];
    tb_op op;
    trm_cmd_t dropped[$];
    trm_event_t entry;
    bit [15:0] faulted_index;
    bit [31:0] value;
    int read;
    bit reached;
    bit seen;
    knobs.watchdog_cycles = 60000;
    software.setup_event_queue(ErrorEventQueue, error_ring, 4, 1, 0, 1'b1);
    software.setup_queue(Queue, RingArea + Queue * AreaStride, ExtraRingLog2, ErrorEventQueue);

    // A parked put with commands behind it, the last of them never to run
    slow_put(Initiator, Queue, Slow, random_range(64, 2000), ahead, Counter, 4000, 4500);
    issued.push_back(ahead);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, Slow, random_range(64, 2000), waiting, Counter);
    issued.push_back(waiting);
    put(Initiator, Queue, 1, random_range(64, 2000), op, Counter);
    issued.push_back(op);
    faulted_index = 16'(software.producer[Queue]);
    for (int unsigned k = 0; k < Faulted; k++) begin
      trm_cmd_t cmd = prepare_put(Initiator, Queue, 1 + k % 2, random_range(64, 2000), Counter);
      post_unmodelled(Initiator, Queue, cmd);
      dropped.push_back(cmd);
    end
    software.ring(Queue);
    wait_parked(Initiator, 1, 3000, reached);
    if (!reached) tb_error("the put behind the fence never parked");
    wait_cycles(500);

    // Fault a slot that was read before the wait
    faulted_slot = ring_slot(Initiator, Queue, faulted_index);
    read = host_memory[Initiator].last_read_of(faulted_slot);
    if (read < 0 || host_memory[Initiator].reads[read].returned == 0) begin
      tb_error("the faulted slot was not read before the wait, so no refetch is tested");
    end
    host_memory[Initiator].add_error(faulted_slot, LineBytes, AxiSlvErr, 1'b1, 1'b0);
    tb_info($sformatf("ring index %0d faults from cycle %0d", faulted_index, cycle));

    // After the wait the commands ahead of the fault run and the queue enters the error state
    wait_queue_event(Initiator, Queue, EV_QUEUE_ERROR, 20000, seen, entry);
    if (!seen) begin
      tb_error("no queue error event after the refetch met the fault");
    end else if (entry.status != ST_FETCH || entry.ring_index != faulted_index) begin
      tb_error($sformatf(
               "queue error event with %s at index %0d, expected FETCH at %0d",
               entry.status.name(),
               entry.ring_index,
               faulted_index
               ));
    end
    wait_ops_within(issued, "commands ahead of the faulted slot", 20000);
    wait_cycles(500);
    software.read_reg(software.queue_reg(Queue, QRegStatus), value);
    if (value[1:0] != QST_ERROR || value[8]) begin
      tb_error($sformatf("STATUS 0x%0h after the refetch error, expected error and idle", value));
    end
    software.expect_reg(software.queue_reg(Queue, QRegConsumer), faulted_index,
                        "CONSUMER after the refetch error");
    foreach (dropped[k]) begin
      if (monitor.first_request(
              node_of(Initiator), dropped[k].dest, dropped[k].remote_addr, dropped[k].length
          ) >= 0) begin
        tb_error($sformatf(
                 "the put at index %0d, at or after the fault, sent a request", faulted_index + k));
      end
    end
    clear_error(Initiator, faulted_slot);
    wait_done("the queue that met a fault on its refetch");
  endtask

  // A queue waits behind a fence to a node that software then marks failed: the wait ends with
  // DEST_FAILED, and the queue reads its commands again and goes on
  task automatic giveback_dest_failure();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Failed = 3;
    localparam int unsigned Queue = 4;
    localparam int unsigned Counter = 4;
    tb_software software = sw[Initiator];
    tb_op ahead;
    tb_op waiting;
    tb_op behind[$];
    tb_op op;
    bit [15:0] untaken;
    bit [15:0] index;
    bit reached;
    knobs.watchdog_cycles = 60000;
    setup_queues(Initiator, Queue, 1);

    // Parked put to the node, with commands to it and to live nodes behind
    slow_put(Initiator, Queue, Failed, random_range(64, 2000), ahead, Counter, 15000, 16000);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, Failed, random_range(64, 2000), waiting, Counter);
    untaken = 16'(waiting.ring_index + 1);
    for (int unsigned k = 0; k < 12; k++) begin
      if (k % 4 == 3) put(Initiator, Queue, Failed, random_range(64, 2000), op, Counter);
      else put(Initiator, Queue, 1 + k % 2, random_range(64, 2000), op, Counter);
      behind.push_back(op);
    end
    software.ring(Queue);
    wait_parked(Initiator, 1, 3000, reached);
    if (!reached) tb_error("the put behind the fence never parked");
    wait_cycles(500);
    read_consumer(Initiator, Queue, index);
    if (index != untaken) begin
      tb_error($sformatf("CONSUMER %0d while the put is parked, expected %0d", index, untaken));
    end

    // Mark the node failed: the wait ends and the queue goes on
    tb_info($sformatf("marking node%0d failed while queue %0d waits", node_of(Failed), Queue));
    software.fail_set(node_of(Failed));
    wait_ops_within(behind, "commands behind the wait on the failed node", 10000);
    foreach (behind[k]) begin
      if (behind[k].target == int'(Failed)) expect_status(behind[k], ST_DEST_FAILED);
      else expect_status(behind[k], ST_OK);
    end
    expect_status(ahead, ST_DEST_FAILED);
    expect_status(waiting, ST_DEST_FAILED);
    software.expect_reg(software.queue_reg(Queue, QRegConsumer), software.producer[Queue],
                        "CONSUMER after the queue went on");

    // The node's answers still come back; then it is marked live again
    wait_cycles(20000);
    software.fail_clear(node_of(Failed));
    put(Initiator, Queue, Failed, random_range(64, 2000), op, Counter);
    software.ring(Queue);
    wait_done("a put to the node marked live again");
  endtask
  // An invalidation requested while a fill is out marks the filling line. It stays pending
  // until the fill returns, the line is read again for its atomic, and an atomic to another
  // line goes on meanwhile.
  task automatic atomic_invalidate();
    localparam int unsigned Target = 2;
    localparam int unsigned Counter = 8;
    tb_software software = sw[Target];
    addr_t word = atomic_word(Target, {$urandom, $urandom});
    addr_t other_word = atomic_word(Target, {$urandom, $urandom});
    addr_t line = word & ~addr_t'(LineBytes - 1);
    addr_t other_line = other_word & ~addr_t'(LineBytes - 1);
    longint unsigned start;
    longint unsigned first;
    longint unsigned write_through;
    int fill = -1;
    int other_fill;
    int refill;
    int unsigned waited = 0;
    int unsigned polls = 0;
    bit [31:0] value;
    tb_op slow_op;
    tb_op later_op;
    tb_op list[$];

    invalidate_atomic_cache(Target);
    host_memory[Target].add_slow(line, LineBytes, 1500, 1600, 0, 0);
    atomic(0, 0, Target, word, AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom}, 0, slow_op, Counter);
    atomic(1, 0, Target, other_word, AOP_XOR, 1'b1, 1'b1, {$urandom, $urandom}, 0, later_op,
           Counter);
    start = cycle;
    sw[0].ring(0);
    while (waited < 5000) begin
      fill = host_memory[Target].last_read_of(word);
      if (fill >= 0 && host_memory[Target].reads[fill].accepted >= start) break;
      fill = -1;
      wait_cycles(1);
      waited++;
    end
    if (fill < 0) begin
      tb_error("the first atomic never read its line");
      return;
    end

    // One fill out, then an invalidation that must wait for it
    software.read_reg(software.window_addr(WIN_ATOMIC, AtoRegStatus), value);
    if (value[11:8] != 1) tb_error($sformatf("atomic STATUS 0x%0h with one fill out", value));
    software.write_reg(software.window_addr(WIN_ATOMIC, AtoRegInvalidate), 32'd1);
    software.read_reg(software.window_addr(WIN_ATOMIC, AtoRegInvalidate), value);
    if (!value[0]) tb_error("INVALIDATE reads 0 while a fill is out");

    // An atomic to another line arrives while the invalidation is pending
    sw[1].ring(0);
    do begin
      wait_cycles(20);
      software.read_reg(software.window_addr(WIN_ATOMIC, AtoRegInvalidate), value);
      polls++;
    end while (value[0] && polls < 500);
    if (value[0]) tb_error("the invalidation never finished");
    tb_info($sformatf(
            "invalidation done by cycle %0d, fill returned in cycle %0d",
            cycle,
            host_memory[Target].reads[fill].returned
            ));
    if (host_memory[Target].reads[fill].returned == 0) begin
      tb_error("the invalidation finished while the fill was still out");
    end
    list = '{slow_op, later_op};
    wait_ops_within(list, "atomics around an invalidation", 10000);

    // The later atomic read its own line while the marked fill was out, and the marked line
    // was read again after its fill returned, before the first atomic wrote through
    other_fill = host_memory[Target].last_read_of(other_word);
    refill = host_memory[Target].last_read_of(word);
    if (!host_memory[Target].landing_span(word, 8, first, write_through)) begin
      tb_error("the write-through of the first atomic was not seen");
    end else if (other_fill < 0) begin
      tb_error("the later atomic never read its line");
    end else begin
      tb_info($sformatf(
              "later fill accepted in cycle %0d, marked line read again in cycle %0d, first write-through landed in cycle %0d",
              host_memory[Target].reads[other_fill].accepted,
              host_memory[Target].reads[refill].accepted,
              write_through
              ));
      if (host_memory[Target].reads[other_fill].accepted >= host_memory[Target].reads[fill].returned) begin
        tb_error("the later atomic waited for the marked line");
      end
      if (refill == fill || host_memory[Target].reads[refill].accepted < host_memory[Target].reads[fill].returned) begin
        tb_error("the marked line was not read again after its fill returned");
      end else if (write_through <= host_memory[Target].reads[refill].accepted) begin
        tb_error("the first atomic wrote through before its line was read again");
      end
    end
    foreach (host_memory[Target].reads[k]) begin
      if (host_memory[Target].reads[k].addr == line || host_memory[Target].reads[k].addr == other_line) begin
        tb_info($sformatf(
                "read of line 0x%0h from cycle %0d to %0d",
                host_memory[Target].reads[k].addr,
                host_memory[Target].reads[k].accepted,
                host_memory[Target].reads[k].returned
                ));
      end
    end
    software.read_reg(software.window_addr(WIN_ATOMIC, AtoRegStatus), value);
    if (value[11:8] != 0) tb_error($sformatf("atomic STATUS 0x%0h with no fill out", value));
    wait_done("atomics around an invalidation");
  endtask
  // Counter commands write no event and no completion count of their own, even when asked,
  // and use their counter whatever its enable bit
  task automatic counter_command_flags();
    localparam int unsigned Engine = 2;
    localparam int unsigned Queue = 3;
    localparam int unsigned EventQueue = 3;
    localparam int unsigned AddCounter = 10;
    localparam int unsigned SetCounter = 11;
    tb_software software = sw[Engine];
    int unsigned events_before = model.events_seen[Engine];
    trm_cmd_t cmd;
    tb_op list[$];
    tb_op op;

    for (int unsigned k = 0; k < 4; k++) begin
      bit enable = k % 2;
      cmd = command((k < 2) ? OP_CTR_ADD : OP_CTR_SET, 0, EventQueue, -1, 1'b1);
      cmd.counter.index = 11'((k < 2) ? AddCounter : SetCounter);
      cmd.counter.enable = enable;
      cmd.payload[63:0] = {$urandom, $urandom};
      software.post(Queue, cmd, op);
      op.silent = 1'b1;
      list.push_back(op);
    end
    put(Engine, Queue, 0, 700, op, AddCounter);
    software.ring(Queue);
    wait_done("counter commands that ask for events");
    wait_cycles(1000);
    software.poll_once();
    check_counters(Engine);
    tb_info($sformatf(
            "node%0d: %0d events since the counter commands",
            node_of(
                Engine
            ),
            model.events_seen[Engine] - events_before
            ));
    if (model.events_seen[Engine] - events_before != 1) begin
      tb_error($sformatf(
               "%0d events for four counter commands and one put, expected 1",
               model.events_seen[Engine] - events_before
               ));
    end
  endtask
  // Atomic whose write-through at the target fails, and wait for its completion
  task automatic failing_atomic(int unsigned initiator, int unsigned queue, int unsigned target);
    addr_t word = atomic_word(target, {$urandom, $urandom});
    addr_t line = word & ~addr_t'(LineBytes - 1);
    tb_op list[$];
    tb_op op;
    host_memory[target].add_error(line, LineBytes, AxiSlvErr, 1'b0, 1'b1);
    atomic(initiator, queue, target, word, AOP_ADD, 1'b1, 1'b0, {$urandom, $urandom}, 0, op, 3);
    sw[initiator].ring(queue);
    list = '{op};
    wait_ops_within(list, "an atomic whose write-through fails", 10000);
    expect_status(op, ST_ATOMIC_HOST);
    clear_error(target, line);
  endtask

  // ERR_STATUS keeps the first error until software clears it, and ERR_COUNT counts them all
  task automatic error_capture();
    localparam int unsigned Engine = 0;
    localparam int unsigned Queue = 11;
    localparam int unsigned ErrorEventQueue = 14;
    tb_software software = sw[Engine];
    bit [RegAddrW-1:0] status_addr = software.window_addr(WIN_GLOBAL, RegErrStatus);
    bit [RegAddrW-1:0] info_addr = software.window_addr(WIN_GLOBAL, RegErrInfo);
    bit [31:0] count_before;
    bit [31:0] count;
    bit [31:0] value;
    trm_event_t entry;
    bit seen;

    invalidate_atomic_cache(Engine);
    clear_error_status(Engine);
    read_error_count(Engine, count_before);

    // A fetch error first: the front end, with the queue number
    software.setup_event_queue(ErrorEventQueue, EventArea + ErrorEventQueue * AreaStride, 4, 1, 0,
                               1'b1);
    software.setup_queue(Queue, RingArea + Queue * AreaStride, RingLog2, ErrorEventQueue);
    post_unmodelled(Engine, Queue, command(OP_NOP, 0, 0, -1, 1'b1));
    host_memory[Engine].add_error(ring_slot(Engine, Queue, 0), LineBytes, AxiDecErr, 1'b1, 1'b0);
    software.ring(Queue);
    wait_queue_event(Engine, Queue, EV_QUEUE_ERROR, 5000, seen, entry);
    if (!seen) tb_error("no queue error event for a fetch error at index 0");
    expect_error_capture(Engine, UNIT_FRONTEND, ST_FETCH, 1'b1, Queue, count_before);

    // A second error from another unit leaves the capture alone but counts
    failing_atomic(1, 0, Engine);
    wait_cycles(200);
    software.expect_reg(status_addr, {8'd0, 8'(ST_FETCH), 4'd0, 4'(UNIT_FRONTEND), 8'd1},
                        "ERR_STATUS after a second error");
    software.expect_reg(info_addr, Queue, "ERR_INFO after a second error");
    read_error_count(Engine, count);
    if (count != count_before + 2) begin
      tb_error($sformatf("ERR_COUNT %0d after two errors, was %0d", count, count_before));
    end

    // Writing 0 keeps the capture, writing 1 clears it, and the count stays
    software.write_reg(status_addr, 32'd0);
    software.expect_reg(status_addr, {8'd0, 8'(ST_FETCH), 4'd0, 4'(UNIT_FRONTEND), 8'd1},
                        "ERR_STATUS after writing 0");
    clear_error_status(Engine);
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegErrCount), count,
                        "ERR_COUNT after clearing ERR_STATUS");

    // The next error is captured afresh
    failing_atomic(2, 1, Engine);
    expect_error_capture(Engine, UNIT_ATOMIC, ST_ATOMIC_HOST, 1'b0, 0, count);
    clear_error(Engine, ring_slot(Engine, Queue, 0));
  endtask
  // Every register with a reset value holds it after a reset that follows traffic
  task automatic reset_values();
    localparam int unsigned Victim = 3;
    tb_software software = sw[Victim];
    int unsigned queues[2] = '{0, NumQueues - 1};
    int unsigned event_queues[2] = '{0, NumEventQueues - 1};
    bit [31:0] queue_values[7];
    bit [31:0] expected_event[10] = '{0, 0, 0, 0, 0, 1, 0, 0, 0, 0};
    tb_op op;

    // Leave state behind in every unit that keeps some
    put(Victim, 0, 1, 3000, op, 3);
    get(Victim, 1, 2, 3000, op, 3);
    atomic(Victim, 2, 0, atomic_word(0, 77), AOP_ADD, 1'b1, 1'b1, 5, 0, op, 3);
    for (int unsigned queue = 0; queue < 3; queue++) software.ring(queue);
    software.setup_queue(NumQueues - 1, RingArea + 12 * AreaStride, 3, 1);
    software.setup_event_queue(NumEventQueues - 1, EventArea + 12 * AreaStride, 2, 7, 9, 1'b1);
    software.write_reg(software.window_addr(WIN_GLOBAL, RegGateControl), 32'd0);
    wait_done("traffic before the reset");
    software.fail_set(FailMapBits - 1);

    tb_info($sformatf("resetting node%0d", node_of(Victim)));
    software.halt();
    reset_engines(1 << Victim);

    // Global, queue, event queue, tracker, atomic, host port and ordering registers
    software.check_identity();
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegGateControl), 1, "GATE_CONTROL");
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegErrStatus), 0, "ERR_STATUS");
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegErrInfo), 0, "ERR_INFO");
    software.expect_reg(software.window_addr(WIN_GLOBAL, RegErrCount), 0, "ERR_COUNT");
    foreach (queues[k]) begin
      read_queue_regs(Victim, queues[k], queue_values);
      foreach (queue_values[offset]) begin
        if (queue_values[offset] != 0) begin
          tb_error($sformatf(
                   "queue %0d register at 0x%0h reads 0x%0h after reset",
                   queues[k],
                   4 * offset,
                   queue_values[offset]
                   ));
        end
      end
    end
    foreach (event_queues[k]) begin
      foreach (expected_event[offset]) begin
        software.expect_reg(software.event_reg(event_queues[k], 6'(4 * offset)),
                            expected_event[offset], $sformatf(
                            "event queue %0d register at 0x%0h", event_queues[k], 4 * offset));
      end
    end
    software.expect_reg(software.window_addr(WIN_TRACKER, TrkRegActive), 0, "ACTIVE");
    // Read the first words, every 64th and the last, which held the node marked before the reset,
    // because reading all 2,048 words would outlast the watchdog
    for (int unsigned word = 0; word < FailMapBits / 32; word++) begin
      if (word < 32 || word % 64 == 0 || word == FailMapBits / 32 - 1) begin
        software.expect_reg(software.window_addr(WIN_TRACKER, TrkRegFailMap + 4 * word), 0,
                            $sformatf("FAIL_MAP word %0d", word));
      end
    end
    software.expect_reg(software.window_addr(WIN_ATOMIC, AtoRegInvalidate), 0, "INVALIDATE");
    software.expect_reg(software.window_addr(WIN_ATOMIC, AtoRegStatus), 0, "atomic STATUS");
    for (int unsigned offset = 0; offset < 16; offset += 4) begin
      software.expect_reg(software.window_addr(WIN_HOST, offset), 0, $sformatf(
                          "host port register 0x%0h", offset));
    end
    software.expect_reg(software.window_addr(WIN_ORDERING, OrdRegParked), 0, "PARKED");

    // The engine works again once set up, and the others take it back
    bring_up(Victim);
    for (int engine = 0; engine < NumEngines; engine++) begin
      int unsigned waited = 0;
      if (engine == Victim) continue;
      while (pending_fail_notices(
          engine
      ) != 0 && waited < 5000) begin
        wait_cycles(10);
        waited += 10;
      end
      sw[engine].fail_clear(node_of(Victim));
    end
    put(Victim, 0, 1, 1000, op, 3);
    put(1, 0, Victim, 1000, op, 3);
    software.ring(0);
    sw[1].ring(0);
    wait_done("traffic after the reset");
  endtask
  // Posts beyond the trigger slots fail at once with NO_TRIGGER_SLOT and their queue goes on.
  // A counter add then releases every stored post, and the freed slots take new posts.
  task automatic trigger_slots_full();
    localparam int unsigned Initiator = 0;
    localparam int unsigned PostQueue = 1;
    localparam int unsigned OtherQueue = 2;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Extra = 4;
    localparam int unsigned Quiet = 3000;
    tb_software software = sw[Initiator];
    tb_op stored[$];
    tb_op failing[$];
    tb_op later[$];
    tb_op behind;
    tb_op op;
    longint unsigned success_value;
    longint unsigned failure_value;
    software.set_counter(TriggerCounter, 100, 0);

    // Every slot taken by posts that wait for one more success, then more posts and a put
    for (int unsigned k = 0; k < NumTriggered + Extra; k++) begin
      triggered_inline(Initiator, PostQueue, 1 + k % 3, TriggerCounter, 101, op);
      if (k < NumTriggered) begin
        stored.push_back(op);
      end else begin
        // The post never writes, so the target keeps its bytes
        op.allowed = '{ST_NO_TRIGGER_SLOT};
        model.forget_effects(op);
        for (int unsigned b = 0; b < op.cmd.length; b++) begin
          model.expected[op.target].write_byte(op.cmd.remote_addr + b,
                                               host_memory[op.target].read_byte(
                                                   op.cmd.remote_addr + b));
        end
        failing.push_back(op);
      end
      if (k % 16 == 15) software.ring(PostQueue);
    end
    put(Initiator, PostQueue, 2, 500, behind, 3);
    software.ring(PostQueue);
    tb_info($sformatf("%0d posts for %0d trigger slots", NumTriggered + Extra, NumTriggered));
    wait_ops_within(failing, "posts that find no trigger slot", 5000);
    failing = '{behind};
    wait_ops_within(failing, "the put behind the failed posts", 5000);
    wait_cycles(Quiet);
    foreach (stored[k]) begin
      if (request_cycle(stored[k]) >= 0 || stored[k].completed) begin
        tb_error($sformatf("%s: sent before its threshold was reached", stored[k].describe()));
        break;
      end
    end

    // A counter add from another queue releases the stored posts
    counter_add(Initiator, OtherQueue, TriggerCounter, 1, op);
    software.ring(OtherQueue);
    wait_ops_within(stored, "posts released by one success", 20000);
    software.read_counter(TriggerCounter, success_value, failure_value);
    tb_info($sformatf("counter %0d success %0d after the add", TriggerCounter, success_value));

    // The freed slots take new posts, which one more add releases
    for (int unsigned k = 0; k < Extra; k++) begin
      triggered_inline(Initiator, PostQueue, 1 + k % 3, TriggerCounter, 102, op);
      later.push_back(op);
    end
    software.ring(PostQueue);
    wait_cycles(Quiet);
    foreach (later[k]) begin
      if (later[k].completed) begin
        tb_error($sformatf("%s: completed before its threshold was reached", later[k].describe()));
      end
    end
    counter_add(Initiator, OtherQueue, TriggerCounter, 1, op);
    software.ring(OtherQueue);
    wait_ops_within(later, "posts on freed slots", 5000);
    wait_done("posts beyond the trigger slots");
  endtask
  // A fetched value whose local write fails: the atomic fails with LOCAL_WRITE, its update stays
  // at the target, and the local word is not written
  task automatic atomic_local_write_error();
    localparam int unsigned Initiator = 1;
    localparam int unsigned Target = 3;
    localparam int unsigned Counter = 7;
    longint unsigned initial_value = {$urandom, $urandom};
    longint unsigned operand = {$urandom, $urandom};
    addr_t word = atomic_word(Target, initial_value);
    longint unsigned local_before;
    addr_t local_line;
    tb_op list[$];
    tb_op op;

    invalidate_atomic_cache(Target);
    atomic(Initiator, 0, Target, word, AOP_ADD, 1'b1, 1'b1, operand, 0, op, Counter);
    local_line   = op.cmd.local_addr & ~addr_t'(LineBytes - 1);
    local_before = host_memory[Initiator].read_word(op.cmd.local_addr, 8);
    host_memory[Initiator].add_error(local_line, LineBytes, AxiDecErr, 1'b0, 1'b1);
    op.allowed = '{ST_LOCAL_WRITE};
    sw[Initiator].ring(0);
    list = '{op};
    wait_ops_within(list, "an atomic whose fetched value cannot be written", 10000);
    if (host_memory[Target].read_word(word, 8) != initial_value + operand) begin
      tb_error($sformatf(
               "the target word holds 0x%0h, expected 0x%0h after the add",
               host_memory[Target].read_word(
                   word, 8
               ),
               initial_value + operand
               ));
    end
    if (host_memory[Initiator].read_word(op.cmd.local_addr, 8) != local_before) begin
      tb_error("the local word was written although its write failed");
    end

    // Hand the word and the local buffer to the model as they must now be
    model.atomic_words.delete({8'(Target), word});
    model.expected[Target].write_word(word, initial_value + operand, 8);
    model.expected[Initiator].write_word(op.cmd.local_addr, local_before, 8);
    clear_error(Initiator, local_line);
    wait_done("an atomic whose fetched value cannot be written");
  endtask
  // Puts with signal whose signal word cannot be written: the data lands, the signal word keeps
  // its value, and the put fails with ATOMIC_HOST
  task automatic signal_write_error();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Target = 2;
    localparam int unsigned Counter = 8;
    tb_op failing[$];
    tb_op op;

    invalidate_atomic_cache(Target);
    for (int unsigned variant = 0; variant < 2; variant++) begin
      addr_t signal = atomic_word(Target, {$urandom, $urandom});
      longint unsigned original = host_memory[Target].read_word(signal, 8);
      int unsigned length = (variant == 0) ? 300 : 6000;
      trm_cmd_t cmd = prepare_put_signal(
          Initiator, variant, Target, length, variant == 1, 0, {$urandom, $urandom}, Counter
      );
      cmd.payload[PaySignalAddrLsb+:64] = signal;
      sw[Initiator].post(variant, cmd, op);

      // Fault the signal's write only after the model has predicted the put
      host_memory[Target].add_error(signal & ~addr_t'(LineBytes - 1), LineBytes,
                                    (variant == 0) ? AxiSlvErr : AxiDecErr, 1'b0, 1'b1);
      op.allowed = '{ST_ATOMIC_HOST};
      op.signal_pending = 1'b0;
      model.expected[Target].write_word(signal, original, 8);
      failing.push_back(op);
      sw[Initiator].ring(variant);
    end
    wait_ops_within(failing, "puts whose signal write fails", 20000);

    // The data of each put landed whole
    foreach (failing[k]) begin
      string difference;
      int unsigned count = model.expected[Target].compare_range(
          host_memory[Target], failing[k].cmd.remote_addr, failing[k].cmd.length, difference
      );
      if (count != 0) begin
        tb_error($sformatf(
                 "%s: %0d data bytes differ after its signal failed, first at %s",
                 failing[k].describe(),
                 count,
                 difference
                 ));
      end
      clear_error(Target, signal_of(failing[k]) & ~addr_t'(LineBytes - 1));
    end
    wait_done("puts whose signal write fails");
  endtask
  // Requests that fail several target checks get the status of the first in the order key,
  // bounds, rights, and a key index beyond the table fails the key check
  task automatic protection_order();
    localparam int unsigned Initiator = 2;
    localparam int unsigned Target = 0;
    localparam int unsigned Queue = 1;
    localparam int unsigned Counter = 9;
    localparam addr_t Outside = TargetArea + TargetLength + 64;
    tb_software software = sw[Initiator];
    trm_cmd_t cmd;
    tb_op failing[$];
    tb_op op;
    addr_t word = atomic_word(Target, {$urandom, $urandom});

    // Key index past the last entry of this build
    cmd = prepare_put(Initiator, Queue, Target, 500, Counter);
    cmd.rkey.index = 12'(NumRegions + 5);
    software.post(Queue, cmd, op);
    failing.push_back(op);

    // Invalid entry and out of bounds: key first
    cmd = prepare_get(Initiator, Queue, Target, 200, Counter, 1'b1, RegionInvalid);
    cmd.remote_addr = Outside;
    software.post(Queue, cmd, op);
    failing.push_back(op);

    // Out of bounds and without the right: bounds first
    cmd = prepare_put(Initiator, Queue, Target, 100, Counter, 1'b1, RegionReadOnly);
    cmd.remote_addr = Outside;
    software.post(Queue, cmd, op);
    failing.push_back(op);
    cmd = prepare_get(Initiator, Queue, Target, 100, Counter, 1'b1, RegionWriteOnly);
    cmd.remote_addr = Outside;
    software.post(Queue, cmd, op);
    failing.push_back(op);

    // Rights alone, for an atomic on a region without the atomic right
    cmd = command(OP_ATOMIC, node_of(Target), Queue, Counter, 1'b1);
    cmd.remote_addr = word;
    cmd.rkey = sw[Target].rkey(RegionNoAtomic);
    cmd.atomic_op.op = AOP_ADD;
    cmd.atomic_op.wide = 1'b1;
    cmd.payload[63:0] = 1;
    software.post(Queue, cmd, op);
    failing.push_back(op);

    // Each must fail with exactly the status of its first failing check
    foreach (failing[k]) begin
      if (failing[k].allowed.size() != 1) begin
        tb_error($sformatf(
                 "%s: the model allows %s", failing[k].describe(), failing[k].allowed_names()));
      end
    end
    software.ring(Queue);
    wait_ops_within(failing, "requests that fail several checks", 10000);
    expect_status(failing[0], ST_KEY);
    expect_status(failing[1], ST_KEY);
    expect_status(failing[2], ST_BOUNDS);
    expect_status(failing[3], ST_BOUNDS);
    expect_status(failing[4], ST_RIGHTS);
    wait_done("requests that fail several checks");
  endtask

  // No put after a quiet reads its source before the quiet completes
  task automatic quiet_source_read();
    localparam int unsigned Initiator = 1;
    localparam int unsigned Queue = 2;
    localparam int unsigned Counter = 10;
    tb_op ahead;
    tb_op later[$];
    tb_op op;
    longint acknowledged_cycle;
    slow_put(Initiator, Queue, 3, 2000, ahead, Counter, 2500, 3000);
    quiet(Initiator, Queue, op);
    for (int unsigned k = 0; k < 3; k++) begin
      put(Initiator, Queue, (k == 0) ? 3 : 0, 4096, op, Counter);
      later.push_back(op);
    end
    sw[Initiator].ring(Queue);
    wait_ops_within(later, "puts behind a quiet", 20000);
    acknowledged_cycle = monitor.last_response(node_of(Initiator), ahead.cmd.dest,
                                               ahead.cmd.remote_addr, ahead.cmd.length);
    if (acknowledged_cycle < 0) tb_error("the acknowledgement of the put ahead was not seen");
    foreach (later[k]) begin
      int first_read = -1;
      foreach (host_memory[Initiator].reads[r]) begin
        if (first_read < 0 && host_memory[Initiator].reads[r].addr < later[k].cmd.local_addr +
            later[k].cmd.length && later[k].cmd.local_addr < host_memory[Initiator].reads[r].addr +
            host_memory[Initiator].reads[r].beats * LineBytes) begin
          first_read = r;
        end
      end
      if (first_read < 0) begin
        tb_error($sformatf("%s: no read of its source seen", later[k].describe()));
      end else begin
        tb_info($sformatf(
                "%s: first source read in cycle %0d, quiet released by cycle %0d",
                later[k].describe(),
                host_memory[Initiator].reads[first_read].accepted,
                acknowledged_cycle
                ));
        if (longint'(host_memory[Initiator].reads[first_read].accepted) <= acknowledged_cycle) begin
          tb_error($sformatf(
                   "%s: read its source before the quiet ahead of it completed", later[k].describe()
                   ));
        end
      end
    end
    wait_done("puts behind a quiet");
  endtask
  // A fetch read still out when its queue starts to wait returns stale data. A read error on it
  // is ignored, and the commands are read again cleanly after the wait.
  task automatic giveback_stale_fetch();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4;
    localparam int unsigned ErrorEventQueue = 13;
    localparam int unsigned Counter = 4;
    localparam int unsigned Behind = 10;
    localparam int unsigned FaultedIndex = 5;
    tb_software software = sw[Initiator];
    addr_t block;
    addr_t faulted_slot;
    tb_op ahead;
    tb_op waiting;
    tb_op list[$];
    tb_op op;
    int read;
    int unsigned errors_before;
    bit reached;
    longint unsigned parked_cycle;
    knobs.watchdog_cycles = 60000;
    software.setup_event_queue(ErrorEventQueue, EventArea + ErrorEventQueue * AreaStride, 4, 1, 0,
                               1'b1);
    software.setup_queue(Queue, RingArea + Queue * AreaStride, ExtraRingLog2, ErrorEventQueue);

    // A parked put, with its next block of commands slow to read and one slot of it faulted
    slow_put(Initiator, Queue, Slow, random_range(64, 2000), ahead, Counter, 6000, 6500);
    list.push_back(ahead);
    fence(Initiator, Queue, op);
    put(Initiator, Queue, Slow, random_range(64, 2000), waiting, Counter);
    list.push_back(waiting);
    for (int unsigned k = 0; k < Behind; k++) begin
      put(Initiator, Queue, 1 + k % 2, random_range(64, 2000), op, Counter);
      list.push_back(op);
    end
    faulted_slot = ring_slot(Initiator, Queue, FaultedIndex);
    block = faulted_slot & ~addr_t'(4 * LineBytes - 1);
    host_memory[Initiator].add_slow(block, 4 * LineBytes, 2500, 2600, 0, 0);
    host_memory[Initiator].add_error(faulted_slot, LineBytes, AxiSlvErr, 1'b1, 1'b0);
    errors_before = host_read_error_beats[Initiator];
    software.ring(Queue);
    wait_parked(Initiator, 1, 2000, reached);
    parked_cycle = cycle;
    if (!reached) tb_error("the put behind the fence never parked");

    // The faulted read was out when the queue began to wait, and returns its error later
    while (host_read_error_beats[Initiator] == errors_before && cycle < parked_cycle + 5000) begin
      wait_cycles(1);
    end
    read = host_memory[Initiator].last_read_of(faulted_slot);
    if (read < 0 || host_memory[Initiator].reads[read].accepted >= parked_cycle ||
        host_read_error_beats[Initiator] == errors_before) begin
      tb_error("the faulted block was not read before the wait and answered during it");
    end else begin
      tb_info($sformatf(
              "faulted block read from cycle %0d, its error beat by cycle %0d, queue parked by cycle %0d",
              host_memory[Initiator].reads[read].accepted,
              cycle,
              parked_cycle
              ));
    end

    // The ring reads cleanly from now on, before the wait ends
    clear_error(Initiator, faulted_slot);
    host_memory[Initiator].slow_ranges.delete();
    if (ahead.completed) tb_error("the wait ended before the fault was taken away");
    wait_ops_within(list, "commands read again after the wait", 20000);
    if (count_queue_events(Initiator, Queue, EV_QUEUE_ERROR) != 0) begin
      tb_error("a read error on stale fetch data put the queue in the error state");
    end
    sw[Initiator].expect_reg(sw[Initiator].queue_reg(Queue, QRegConsumer),
                             sw[Initiator].producer[Queue], "CONSUMER after the wait");
    wait_done("commands read again after a stale fetch error");
  endtask
endclass
