// Failed-node map, drain state and cancelled counter commands

class tb_fault_test extends tb_post_cases_test;
  // A register access that no failure sweep holds, from its address handshake to its response
  localparam int unsigned RegisterAccessBound = 64;

  // A failure notice at an engine with no sweep running, from its valid to its handshake
  localparam int unsigned NoticeBound = 64;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "fail_map_high_node": fail_map_high_node();
      "status_draining_bit": status_draining_bit();
      "tracker_map_clear_gated": tracker_map_clear_gated();
      "cancelled_counter_command": cancelled_counter_command();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // -------------------------------------------------------------------------------------------
  // Helpers

  // Inline put to any node number, live or not, with no target bytes to predict
  task automatic inline_put_to_node(int unsigned engine, int unsigned queue, int unsigned node,
                                    int counter, output tb_op op);
    trm_cmd_t cmd = command(OP_PUT_INLINE, node, queue % TestEventQueues, counter, 1'b1);
    cmd.length = 8;
    cmd.remote_addr = TargetArea + 64'h100;
    cmd.payload[63:0] = {$urandom, $urandom};
    sw[engine].post(queue, cmd, op);
  endtask

  // Inline put whose target write answers late, so its acknowledgement is held
  task automatic held_inline_put(int unsigned engine, int unsigned queue, int unsigned target,
                                 int counter, int unsigned hold, output tb_op op);
    trm_cmd_t cmd = command(OP_PUT_INLINE, node_of(target), queue % TestEventQueues, counter, 1'b1);
    cmd.length = 8;
    cmd.remote_addr = allocate(AreaTarget, target, 8, 0);
    cmd.rkey = sw[target].rkey(RegionMain);
    cmd.payload[63:0] = {$urandom, $urandom};
    model.fill_random(target, cmd.remote_addr, 8);
    host_memory[target].add_slow(cmd.remote_addr, 8, 0, 0, hold, hold + 100);
    sw[engine].post(queue, cmd, op);
  endtask

  task automatic expect_fail_word(int unsigned engine, int unsigned word, bit [31:0] value,
                                  string what);
    sw[engine].expect_reg(sw[engine].window_addr(WIN_TRACKER, TrkRegFailMap + 4 * word), value,
                          $sformatf("FAIL_MAP word %0d %s", word, what));
  endtask

  // One register read from the first cycle it is offered, with the cycles until its response
  task automatic timed_read(int unsigned engine, bit [RegAddrW-1:0] addr, output bit [31:0] data,
                            output axi_resp_t resp, output longint unsigned cycles);
    longint unsigned started = cycle;
    sw[engine].axil_read(addr, data, resp, 1'b1);
    cycles = cycle - started;
  endtask

  // Reset one engine alone and write IDLE_LIMIT in its first access, or leave it at its reset
  // value when the limit is 0. Nothing else is set up.
  task automatic reset_bare(int unsigned engine, int unsigned idle_limit);
    axi_resp_t resp;
    sw[engine].halt();
    sw[engine].bus_idle();
    @(posedge ctrl.clk_i);
    ctrl.rst_n <= ctrl.rst_n & ~(NumEngines'(1) << engine);
    wait_cycles(ResetCycles);
    sw[engine].forget();
    ctrl.rst_n <= ctrl.rst_n | (NumEngines'(1) << engine);
    if (idle_limit != 0) begin
      sw[engine].axil_write(sw[engine].window_addr(WIN_GLOBAL, RegIdleLimit), idle_limit, resp,
                            1'b1);
      if (resp != AxiOkay) tb_error($sformatf("IDLE_LIMIT write got response %0d", resp));
    end else begin
      @(posedge ctrl.clk_i);
    end
    tb_info($sformatf("node%0d reset, IDLE_LIMIT %0s", node_of(engine),
                      (idle_limit != 0) ? $sformatf("%0d", idle_limit) : "at its reset value"));
  endtask

  // Read STATUS back to back from a CONTROL write of 0 until the queue reads disabled, and
  // check that every draining read has bit 8 set
  task automatic disable_reading_status(int unsigned engine, int unsigned queue,
                                        int unsigned limit, output int unsigned bad_reads);
    tb_software software = sw[engine];
    axi_resp_t resp;
    bit [31:0] status;
    int unsigned reads = 0;
    int unsigned draining = 0;
    string shown = "";
    bad_reads = 0;
    software.axil_write(software.queue_reg(queue, QRegControl), 32'd0, resp, 1'b1);
    if (resp != AxiOkay) tb_error($sformatf("CONTROL write got response %0d", resp));
    do begin
      software.axil_read(software.queue_reg(queue, QRegStatus), status, resp, 1'b1);
      reads++;
      if (reads <= 24) shown = {shown, $sformatf(" %03h", status)};
      if (status[1:0] == QST_DRAINING) draining++;
      if (status[1:0] == QST_DRAINING && !status[8]) begin
        bad_reads++;
        tb_error($sformatf("node%0d queue %0d: STATUS read %0d after the disable is 0x%03h, %s",
                           node_of(engine), queue, reads, status,
                           "draining with bit 8 clear"));
      end
      if (status[1:0] inside {QST_ACTIVE, QST_ERROR}) begin
        tb_error($sformatf("node%0d queue %0d: STATUS reads 0x%03h after the disable",
                           node_of(engine), queue, status));
      end
    end while ((status[1:0] != QST_DISABLED || status[8]) && reads < limit);
    tb_info($sformatf("node%0d queue %0d: %0d STATUS reads, %0d draining, first reads:%s",
                      node_of(engine), queue, reads, draining, shown));
    if (status[1:0] != QST_DISABLED || status[8]) begin
      tb_error($sformatf("node%0d queue %0d: STATUS 0x%03h after %0d reads", node_of(engine),
                         queue, status, reads));
    end
    software.queue_enabled[queue] = 1'b0;
  endtask

  // -------------------------------------------------------------------------------------------
  // A node number above the reduced build's tag range fails only that node

  task automatic fail_map_high_node();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Puts = 10;
    localparam int unsigned HighBit = 'h400;
    localparam int unsigned Completion = 8;
    int unsigned live[2] = '{1, 2};
    tb_op op;

    foreach (live[round]) begin
      int unsigned live_node = node_of(live[round]);
      int unsigned marked = live_node | HighBit;
      int unsigned sent_before = monitor.requests_sent(node_of(Initiator), live_node);
      int unsigned accepted_before = fail_notices_accepted[Initiator];
      tb_op to_live[$];
      tb_op to_marked[$];

      // Mark the node, by register in the first round and by the transport in the second
      if (round == 0) begin
        tb_info($sformatf("FAIL_SET with node %0d (0x%03h), live node%0d beside it", marked,
                          marked, live_node));
        sw[Initiator].fail_set(marked);
      end else begin
        tb_info($sformatf("failure notice for node %0d (0x%03h), live node%0d beside it", marked,
                          marked, live_node));
        fabric_outside_failures.push_back(marked);
        for (int unsigned waited = 0; waited < 2000; waited += 10) begin
          if (fail_notices_accepted[Initiator] != accepted_before) break;
          wait_cycles(10);
        end
        if (fail_notices_accepted[Initiator] == accepted_before) begin
          tb_error("the failure notice was not taken in 2000 cycles");
        end
      end
      expect_fail_word(Initiator, live_node / 32, 32'd0, "with no live node failed");

      // Puts to the live node complete and send their packets
      for (int unsigned k = 0; k < Puts; k++) begin
        inline_put(Initiator, 2 * round, live[round], 8, op, Completion);
        to_live.push_back(op);
      end

      // Puts to the marked node fail without a packet
      for (int unsigned k = 0; k < 3; k++) begin
        inline_put_to_node(Initiator, 2 * round + 1, marked, Completion, op);
        to_marked.push_back(op);
      end
      sw[Initiator].ring(2 * round);
      sw[Initiator].ring(2 * round + 1);
      wait_ops(to_live, "inline puts to the live node");
      wait_ops(to_marked, "inline puts to the marked node");
      tb_info($sformatf("%0d of %0d puts to node%0d completed OK, %0d requests sent to it",
                        count_status(to_live, ST_OK), Puts, live_node,
                        monitor.requests_sent(node_of(Initiator), live_node) - sent_before));
      if (monitor.requests_sent(node_of(Initiator), live_node) - sent_before != Puts) begin
        tb_error($sformatf("%0d requests to node%0d for %0d inline puts",
                           monitor.requests_sent(node_of(Initiator), live_node) - sent_before,
                           live_node, Puts));
      end
      if (count_status(to_marked, ST_DEST_FAILED) != to_marked.size()) begin
        tb_error($sformatf("%0d of %0d puts to the marked node failed with DEST_FAILED",
                           count_status(to_marked, ST_DEST_FAILED), to_marked.size()));
      end
      expect_fail_word(Initiator, live_node / 32, 32'd0, "after the puts");
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // STATUS bit 8 in every draining read

  task automatic status_draining_bit();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Stored = 0;
    localparam int unsigned Background = 3;
    localparam int unsigned FirstMixed = 4;
    localparam int unsigned MixedRounds = 10;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned Completion = 7;
    localparam longint unsigned FarThreshold = 1000000;
    tb_software software = sw[Initiator];
    tb_op posts[$];
    tb_op op;
    bit reached;
    bit seen;
    trm_event_t entry;
    int unsigned bad_reads;
    int unsigned total_bad = 0;
    software.set_counter(TriggerCounter, 0, 0);
    software.set_counter(Completion, 0, 0);

    // Three stored posts and nothing else
    for (int unsigned k = 0; k < 3; k++) begin
      post_triggered(Initiator, Stored, 1 + k, 8, TriggerCounter, FarThreshold, Completion, op);
      posts.push_back(op);
    end
    software.ring(Stored);
    wait_consumer(Initiator, Stored, posts.size(), 5000, reached);
    wait_cycles(300);
    if (count_completed(posts) != 0) tb_error("a post completed before the disable");
    foreach (posts[k]) posts[k].allowed = '{ST_CANCELLED};
    tb_info($sformatf("disabling queue %0d with %0d stored posts", Stored, posts.size()));
    disable_reading_status(Initiator, Stored, 5000, bad_reads);
    total_bad += bad_reads;
    wait_queue_event(Initiator, Stored, EV_QUEUE_DISABLED, 5000, seen, entry);
    if (!seen) tb_error("no queue disabled event for the queue of stored posts");
    software.poll_once();
    foreach (posts[k]) begin
      if (!posts[k].completed) tb_error($sformatf("%s: not swept", posts[k].describe()));
      else expect_untouched(posts[k]);
    end
    expect_counter(Initiator, Completion, 0, posts.size(), "swept posts");

    // Mixed work on a fresh queue each round, beside a streaming queue
    setup_queues(Initiator, FirstMixed, MixedRounds);
    for (int unsigned round = 0; round < MixedRounds; round++) begin
      int unsigned queue = FirstMixed + round;
      tb_op background[$];
      bit [15:0] final_consumer;
      for (int unsigned k = 0; k < 6; k++) begin
        put(Initiator, Background, 1 + k % 3, random_range(64, 3000), op, 5);
        background.push_back(op);
      end
      software.ring(Background);
      for (int unsigned k = 0; k < 8; k++) begin
        int unsigned target = 1 + random_range(0, 2);
        case (random_range(0, 4))
          0: put(Initiator, queue, target, random_range(1, 6000), op, 5);
          1: inline_put(Initiator, queue, target, random_range(1, 32), op, 5);
          2: get(Initiator, queue, target, random_range(1, 5000), op, 5);
          3: fence(Initiator, queue, op);
          default: begin
            post_triggered(Initiator, queue, target, 8, TriggerCounter, FarThreshold, Completion,
                           op);
          end
        endcase
      end
      software.ring(queue);

      // Disable at any point from the fetch to the last acknowledgements
      wait_cycles(random_range(0, 2500));
      model.disable_queue(Initiator, queue);
      disable_reading_status(Initiator, queue, 20000, bad_reads);
      total_bad += bad_reads;
      wait_queue_event(Initiator, queue, EV_QUEUE_DISABLED, 5000, seen, entry);
      if (!seen) tb_error($sformatf("no queue disabled event for queue %0d", queue));
      software.poll_once();
      read_consumer(Initiator, queue, final_consumer);
      model.queue_disabled(Initiator, queue, final_consumer);
      wait_ops(background, "streaming puts beside the disable");
    end
    tb_info($sformatf("%0d draining STATUS reads with bit 8 clear", total_bad));
    wait_done("mixed work of the disabled queues");
  endtask

  // -------------------------------------------------------------------------------------------
  // The failed-node map after reset under clock gating

  task automatic tracker_map_clear_gated();
    localparam int unsigned Watched = 0;
    localparam int unsigned IdleCycles = 3000;
    localparam int unsigned ReadWord = 5;
    localparam int unsigned OutsideNode = 'h1234;
    localparam int unsigned WaitLimit = 5000;
    bit [31:0] data;
    axi_resp_t resp;
    longint unsigned taken;
    longint unsigned raised;
    int unsigned accepted_before;
    tb_op later[$];
    tb_op op;
    if (!full_size("tracker_map_clear_gated")) return;
    check_active = 1'b0;

    // A map read long after reset waits for nothing
    reset_bare(Watched, 1);
    wait_cycles(IdleCycles);
    tb_info($sformatf("node%0d enables %b after %0d idle cycles", node_of(Watched),
                      clock_enables[Watched], IdleCycles));
    timed_read(Watched, sw[Watched].window_addr(WIN_TRACKER, TrkRegFailMap + 4 * ReadWord), data,
               resp, taken);
    tb_info($sformatf("FAIL_MAP word %0d read 0x%08h, response %0d, in %0d cycles, bound %0d",
                      ReadWord, data, resp, taken, RegisterAccessBound));
    if (resp != AxiOkay || data != 0) begin
      tb_error($sformatf("FAIL_MAP word %0d read 0x%08h with response %0d, expected zero",
                         ReadWord, data, resp));
    end
    if (taken > RegisterAccessBound) begin
      tb_error($sformatf("FAIL_MAP word %0d was answered %0d cycles after the read, bound %0d",
                         ReadWord, taken, RegisterAccessBound));
    end
    timed_read(Watched, sw[Watched].window_addr(WIN_TRACKER, TrkRegFailMap + 4 * ReadWord), data,
               resp, taken);
    tb_info($sformatf("the next read of the word took %0d cycles", taken));

    // A failure notice long after reset is taken at once
    reset_bare(Watched, 0);
    wait_cycles(IdleCycles);
    tb_info($sformatf("node%0d enables %b after %0d idle cycles", node_of(Watched),
                      clock_enables[Watched], IdleCycles));
    accepted_before = fail_notices_accepted[Watched];
    fabric_outside_failures.push_back(OutsideNode);
    raised = cycle;
    while (fail_notices_accepted[Watched] == accepted_before && cycle - raised < WaitLimit) begin
      wait_cycles(1);
    end
    taken = cycle - raised;
    if (fail_notices_accepted[Watched] == accepted_before) begin
      tb_error($sformatf("node%0d did not take the failure notice in %0d cycles",
                         node_of(Watched), WaitLimit));
    end else begin
      tb_info($sformatf("node%0d took the failure notice of node %0d in %0d cycles, bound %0d",
                        node_of(Watched), OutsideNode, taken, NoticeBound));
      if (taken > NoticeBound) begin
        tb_error($sformatf("the failure notice was taken %0d cycles after it was raised, bound %0d",
                           taken, NoticeBound));
      end
    end

    // An operation to the node after the notice fails without a packet
    bring_up(Watched);
    inline_put_to_node(Watched, 0, OutsideNode, 3, op);
    later.push_back(op);
    sw[Watched].ring(0);
    wait_ops(later, "inline put to the node failed by notice");
    if (op.status != ST_DEST_FAILED) begin
      tb_error($sformatf("the put to node %0d completed with %s", OutsideNode, op.status.name()));
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Counter adds cancelled by a disable change no counter

  task automatic cancelled_counter_command();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Queue = 0;
    localparam int unsigned Target = 1;
    localparam int unsigned AddCounter = 11;
    localparam int unsigned Completion = 6;
    localparam int unsigned Hold = 3000;
    localparam int unsigned DisableAfter = 1500;
    tb_software software = sw[Initiator];
    tb_op ahead;
    tb_op parked_put;
    tb_op fence_op;
    tb_op adds[$];
    tb_op op;
    bit [15:0] consumer;
    bit [15:0] final_consumer;
    int unsigned parked;
    int unsigned cancelled;
    software.set_counter(AddCounter, 0, 0);
    software.set_counter(Completion, 0, 0);

    // Put with its acknowledgement held, fence, a put that parks, then four adds
    held_inline_put(Initiator, Queue, Target, Completion, Hold, ahead);
    fence(Initiator, Queue, fence_op);
    inline_put(Initiator, Queue, Target, 8, parked_put, Completion);
    for (int unsigned k = 0; k < 4; k++) begin
      counter_add(Initiator, Queue, AddCounter, longint'(1) << k, op);
      if (!op.cmd.counter.enable) tb_error("the counter field of the add has bit 15 clear");
      adds.push_back(op);
    end
    software.ring(Queue);
    wait_cycles(DisableAfter);

    // The case holds only if the queue waits behind the parked put
    read_parked(Initiator, parked);
    read_consumer(Initiator, Queue, consumer);
    tb_info($sformatf("before the disable: %0d parking slots in use, CONSUMER %0d, first add %0d",
                      parked, consumer, adds[0].ring_index));
    if (acked(ahead) >= 0 || parked == 0 || consumer != 16'(adds[0].ring_index)) begin
      tb_error("the queue was not waiting behind its parked put at the disable");
    end

    // Disable: both puts complete normally, the adds are cancelled or given back
    model.disable_queue(Initiator, Queue);
    ahead.allowed = '{ST_OK};
    ahead.optional = 1'b0;
    parked_put.allowed = '{ST_OK};
    parked_put.optional = 1'b0;
    foreach (adds[k]) adds[k].allowed = '{ST_CANCELLED};
    disable_queue_now(Initiator, Queue, 10000, final_consumer);
    software.poll_once();
    cancelled = count_status(adds, ST_CANCELLED);
    tb_info($sformatf("%0d of %0d adds completed CANCELLED, the others were given back", cancelled,
                      adds.size()));
    if (final_consumer != 16'(adds[0].ring_index + cancelled)) begin
      tb_error($sformatf("the queue disabled at CONSUMER %0d, first add %0d, %0d adds cancelled",
                         final_consumer, adds[0].ring_index, cancelled));
    end
    model.queue_disabled(Initiator, Queue, final_consumer);

    // No add took effect, and a cancelled one counts nowhere
    model.success[Initiator][AddCounter] = 0;
    expect_counter(Initiator, AddCounter, 0, 0, "after the cancelled adds");

    // Leave the counter out of the final check, which would only repeat this one
    model.counter_known[Initiator][AddCounter] = 1'b0;
    wait_done("puts around the fence");
    expect_counter(Initiator, Completion, 2, 0, "completions of the two puts");
  endtask
endclass
