// Fence replay scenarios

class tb_replay_test extends tb_corner_test;
  // Queues beyond the standard set-up, and the counters these scenarios own
  localparam int unsigned ExtraRingLog2 = 7;
  localparam int unsigned SlowWriteMin = 6000;
  localparam int unsigned SlowWriteMax = 7000;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    super.run_corner(scenario, found);
    if (found) return;
    found = 1'b1;
    case (scenario)
      "replay_no_slot": replay_no_slot();
      default: found = 1'b0;
    endcase
  endtask

  // Enable queues past the standard four
  task automatic setup_queues(int unsigned engine, int unsigned first, int unsigned count);
    for (int unsigned queue = first; queue < first + count; queue++) begin
      if (queue >= NumQueues) begin
        tb_error($sformatf("queue %0d does not exist in this build of %0d queues", queue,
                           NumQueues));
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

  // Wait until every parking slot of an engine holds an operation
  task automatic wait_slots_full(int unsigned engine, int unsigned limit);
    int unsigned parked = 0;
    int unsigned waited = 0;
    while (waited < limit) begin
      read_parked(engine, parked);
      if (parked >= NumParking) break;
      wait_cycles(20);
      waited += 20;
    end
    tb_info($sformatf("node%0d: %0d of %0d parking slots in use", node_of(engine), parked,
                      NumParking));
    if (parked < NumParking) begin
      tb_error($sformatf("node%0d: parking slots did not fill within %0d cycles", node_of(engine),
                         limit));
    end
  endtask

  // Occupy every parking slot with queues that wait behind a slow destination
  task automatic fill_parking(int unsigned engine, int unsigned first_queue, int unsigned target,
                              int counter, ref tb_op ops[$]);
    for (int unsigned k = 0; k < NumParking; k++) begin
      tb_op op;
      int unsigned queue = first_queue + k;
      slow_put(engine, queue, target, random_range(64, 2000), op, counter);
      ops.push_back(op);
      fence(engine, queue, op);
      ops.push_back(op);
      put(engine, queue, target, random_range(64, 2000), op, counter);
      ops.push_back(op);
      sw[engine].ring(queue);
    end
    wait_slots_full(engine, 3000);
  endtask

  // Check that an operation landed entirely after another one at the same target
  function automatic void expect_landed_after(tb_op first_op, tb_op later_op, string what);
    longint unsigned first_start, first_end, later_start, later_end;
    if (first_op.status != ST_OK || later_op.status != ST_OK) return;
    if (!model.write_span(first_op, first_start, first_end) ||
        !model.write_span(later_op, later_start, later_end)) begin
      tb_error($sformatf("%s: writes of %s or %s not seen", what, first_op.describe(),
                         later_op.describe()));
    end else if (later_start <= first_end) begin
      tb_error($sformatf("%s: %s landed from cycle %0d, before %s finished in cycle %0d", what,
                         later_op.describe(), later_start, first_op.describe(), first_end));
    end
  endfunction

  // A put to a fenced destination finds no parking slot free, with a counter add, two posts and
  // a malformed command behind it in its queue
  task automatic replay_no_slot();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Slow = 3;
    localparam int unsigned Queue = 4 + NumParking;
    localparam int unsigned FillCounter = 1;
    localparam int unsigned QueueCounter = 2;
    localparam int unsigned AddedCounter = 3;
    localparam int unsigned TriggerCounter = 12;
    localparam int unsigned LaterCounter = 13;
    localparam int unsigned Rounds = 3;
    tb_op fillers[$];
    tb_op op;
    sw[Initiator].set_counter(LaterCounter, 0, 0);
    setup_queues(Initiator, 4, NumParking + 2);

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
