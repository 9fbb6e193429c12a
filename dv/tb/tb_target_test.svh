// Target-side scenarios: write tickets and malformed requests

typedef enum int {
  FORM_PACKET_TYPE,
  FORM_ATOMIC_OP,
  FORM_ATOMIC_LENGTH,
  FORM_ATOMIC_WIDTH,
  FORM_ATOMIC_ALIGN,
  FORM_PUT_ZERO_LENGTH,
  FORM_GET_ZERO_LENGTH,
  FORM_GET_LONG,
  FORM_PUT_ACROSS_PAGE,
  FORM_GET_ACROSS_PAGE,
  FORM_GET_LOCAL_ACROSS_PAGE,
  FORM_KEEP_OUTSIDE,
  FORM_KEEP_HOLE,
  FORM_HEADER_KEEP,
  FORM_KEEP_MIDDLE,
  FORM_KEEP_LAST,
  FORM_ENDS_EARLY,
  FORM_ENDS_LATE
} tb_form_e;

// One request to change, chosen by sender, receiver and remote address
typedef struct {
  tb_form_e      form;
  int unsigned   engine;
  int unsigned   node;
  addr_t         base;
  addr_t         limit;
  int unsigned   edits;
  int unsigned   answers;
  trm_status_e   status;
  trm_pkt_type_e answer_type;
} tb_edit_plan_t;

// Fabric hook that turns chosen requests into malformed ones and gives their answers back the
// fields of the request that the initiator sent, so that its tracker can match them
class tb_malformer extends tb_fabric_hook;
  tb_edit_plan_t plans[$];
  trm_pkt_hdr_t originals[bit [95:0]];
  int plan_of[bit [95:0]];

  function automatic int add(tb_form_e form, int unsigned engine, int unsigned node, addr_t base,
                             addr_t count);
    tb_edit_plan_t plan;
    plan.form = form;
    plan.engine = engine;
    plan.node = node;
    plan.base = base;
    plan.limit = base + count;
    plan.edits = 0;
    plan.answers = 0;
    plan.status = ST_OK;
    plan.answer_type = PKT_NONE;
    plans.push_back(plan);
    return plans.size() - 1;
  endfunction

  // Move an address by whole beats so that a block of the given length crosses a 4 KB boundary
  function automatic addr_t across_page(addr_t addr, addr_t length);
    addr_t offset = addr % PageBytes;
    addr_t room = PageBytes - offset - length;
    return addr + LineBytes * (room / LineBytes + 1);
  endfunction

  virtual function void edit(tb_packet packet);
    trm_pkt_hdr_t hdr = packet.header();
    if (packet.traffic_class == ClassRequest) begin
      foreach (plans[k]) begin
        if (plans[k].edits == 0 && packet.source == plans[k].engine &&
            hdr.dst_node == plans[k].node && hdr.remote_addr >= plans[k].base &&
            hdr.remote_addr < plans[k].limit) begin
          change(packet, k);
          return;
        end
      end
    end else begin
      bit [95:0] key = monitor.request_key(hdr.dst_node, hdr.tag, hdr.remote_addr);
      if (originals.exists(key)) begin
        int k = plan_of[key];
        trm_pkt_hdr_t original = originals[key];
        plans[k].answers++;
        plans[k].status = hdr.status;
        plans[k].answer_type = hdr.pkt_type;
        hdr.remote_addr = original.remote_addr;
        hdr.length = original.length;
        hdr.atomic_op = original.atomic_op;
        hdr.local_addr = original.local_addr;
        packet.data[0][HdrW-1:0] = hdr;
        originals.delete(key);
        plan_of.delete(key);
      end
    end
  endfunction

  function automatic void change(tb_packet packet, int k);
    trm_pkt_hdr_t original = packet.header();
    trm_pkt_hdr_t hdr = original;
    int unsigned first_lane = original.remote_addr % LineBytes;
    int unsigned last_beat = packet.data.size() - 1;
    bit [95:0] key;
    case (plans[k].form)
      FORM_PACKET_TYPE: hdr.pkt_type = trm_pkt_type_e'(8'h07);
      FORM_ATOMIC_OP: hdr.atomic_op.op = trm_aop_e'(4'd12);
      FORM_ATOMIC_LENGTH: hdr.length = 16;
      FORM_ATOMIC_WIDTH: hdr.atomic_op.wide = ~hdr.atomic_op.wide;
      FORM_ATOMIC_ALIGN: hdr.remote_addr += 4;
      FORM_PUT_ZERO_LENGTH, FORM_GET_ZERO_LENGTH: hdr.length = 0;
      FORM_GET_LONG: hdr.length = MaxSegBytes + LineBytes;
      FORM_PUT_ACROSS_PAGE, FORM_GET_ACROSS_PAGE: begin
        hdr.remote_addr = across_page(hdr.remote_addr, hdr.length);
      end
      FORM_GET_LOCAL_ACROSS_PAGE: hdr.local_addr = across_page(hdr.local_addr, hdr.length);
      FORM_KEEP_OUTSIDE: packet.keep[1][first_lane-1] = 1'b1;
      FORM_KEEP_HOLE: packet.keep[1][first_lane+3] = 1'b0;
      FORM_KEEP_MIDDLE: packet.keep[2][LineBytes/2] = 1'b0;
      FORM_KEEP_LAST: packet.keep[last_beat][0] = 1'b0;
      FORM_ENDS_EARLY: begin
        void'(packet.data.pop_back());
        void'(packet.keep.pop_back());
        void'(packet.poison.pop_back());
        void'(packet.dest.pop_back());
      end
      FORM_ENDS_LATE: begin
        packet.data.push_back(line_t'({$urandom, $urandom}));
        packet.keep.push_back('1);
        packet.poison.push_back(1'b0);
        packet.dest.push_back(packet.dest[0]);
      end
      default: packet.keep[0][LineBytes-1] = 1'b0;
    endcase
    packet.data[0][HdrW-1:0] = hdr;
    key = monitor.request_key(hdr.src_node, hdr.tag, hdr.remote_addr);
    changed[key] = 1'b1;
    originals[key] = original;
    plan_of[key] = k;
    plans[k].edits++;
    tb_info($sformatf(
            "fabric: changed a %s request from node%0d to node%0d at 0x%0h into %s",
            original.pkt_type.name(),
            node_of(
                plans[k].engine
            ),
            plans[k].node,
            original.remote_addr,
            plans[k].form.name()
            ));
  endfunction
endclass

class tb_target_test extends tb_replay_test;
  // Every malformed form, in the header or in the payload, is answered BAD_REQUEST
  function automatic trm_status_e refused_status(tb_form_e form);
    return ST_BAD_REQUEST;
  endfunction

  function automatic bit payload_form(tb_form_e form);
    return form inside {FORM_KEEP_OUTSIDE, FORM_KEEP_HOLE, FORM_KEEP_MIDDLE, FORM_KEEP_LAST,
                        FORM_ENDS_EARLY, FORM_ENDS_LATE};
  endfunction

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    super.run_corner(scenario, found);
    if (found) return;
    found = 1'b1;
    case (scenario)
      "malformed_requests": malformed_requests();
      "ticket_failed_gets": ticket_failed_gets();
      "ticket_busy_blocks": ticket_busy_blocks();
      default: found = 1'b0;
    endcase
  endtask

  // Responses from one node delivered to another
  function automatic int unsigned responses_from(int unsigned initiator, int unsigned target);
    int unsigned count = 0;
    foreach (monitor.responses_delivered_at[k]) begin
      if (monitor.responses_delivered_at[k].initiator == node_of(
              initiator
          ) && monitor.responses_delivered_at[k].target == node_of(
              target
          )) begin
        count++;
      end
    end
    return count;
  endfunction

  // Store a word that remote atomics will use, at a chosen address
  function automatic void store_word(int unsigned engine, addr_t word, longint unsigned value);
    byte unsigned data[];
    data = new[8];
    foreach (data[k]) data[k] = byte'(value >> (8 * k));
    model.host_store(engine, word, data);
  endfunction

  // A destination fails while get data waits for the slow write channel of the initiator, and
  // then atomics miss on the blocks those bursts were to write. The interlock's hash is not in the
  // specification, so each atomic word shares its 64-byte line with one get's data, which puts
  // both in one bucket under any hash of the block address.
  task automatic ticket_failed_gets();
    localparam int unsigned Initiator = 0;
    localparam int unsigned Failed = 3;
    localparam int unsigned GetCounter = 4;
    localparam int unsigned AtomicCounter = 5;
    localparam int unsigned GetBytes = 56;
    localparam int unsigned BlockBytes = 256;
    int unsigned gets = 3 * NumTags / 2;
    int unsigned default_aw_ready = knobs.aw_ready_percent;
    addr_t area = allocate(AreaTarget, Initiator, (gets + 1) * BlockBytes, 0);
    addr_t first = (area + BlockBytes - 1) & ~addr_t'(BlockBytes - 1);
    int unsigned wanted = gets / 2;
    int unsigned accepted_before = fail_notices_accepted[Initiator];
    int unsigned waited = 0;
    int unsigned failed = 0;
    tb_op get_ops[$];
    tb_op atomic_ops[$];
    tb_op op;

    // Words beside the get data, and slow local writes for the get data. The write channel also
    // takes few bursts until the failure, so that bursts wait for it however many grants the
    // interlock gives.
    for (int unsigned k = 0; k < gets; k++) begin
      store_word(Initiator, first + k * BlockBytes + GetBytes, {$urandom, $urandom});
    end
    invalidate_atomic_cache(Initiator);
    host_memory[Initiator].add_slow(first, gets * BlockBytes, 0, 0, 1500, 2500);
    knobs.aw_ready_percent = 3;

    // Gets from the node that will fail, each into the first bytes of a block
    for (int unsigned k = 0; k < gets; k++) begin
      trm_cmd_t cmd = prepare_get(Initiator, k % 2, Failed, GetBytes, GetCounter);
      cmd.local_addr = first + k * BlockBytes;
      model.fill_random(Initiator, cmd.local_addr, GetBytes);
      sw[Initiator].post(k % 2, cmd, op);
      get_ops.push_back(op);
      if (k % 16 == 15) begin
        sw[Initiator].ring(0);
        sw[Initiator].ring(1);
      end
    end
    sw[Initiator].ring(0);
    sw[Initiator].ring(1);

    // Fail the node once most of the get data has arrived
    while (responses_from(
        Initiator, Failed
    ) < wanted && waited < 20000) begin
      wait_cycles(10);
      waited += 10;
    end
    tb_info($sformatf(
            "%0d get responses delivered to node%0d, failing node%0d",
            responses_from(
                Initiator, Failed
            ),
            node_of(
                Initiator
            ),
            node_of(
                Failed
            )
            ));
    if (responses_from(Initiator, Failed) < wanted) begin
      tb_error($sformatf(
               "only %0d of %0d get responses arrived before the failure",
               responses_from(
                   Initiator, Failed
               ),
               gets
               ));
    end
    sw[Failed].halt();
    model.isolate(Failed);
    fabric_fail_requests.push_back(Failed);
    waited = 0;
    while (fail_notices_accepted[Initiator] == accepted_before && waited < 5000) begin
      wait_cycles(10);
      waited += 10;
    end
    knobs.aw_ready_percent = default_aw_ready;
    wait_ops_within(get_ops, "gets to the failed node", 40000);
    foreach (get_ops[k]) begin
      if (get_ops[k].status == ST_DEST_FAILED) failed++;
    end
    tb_info($sformatf("%0d of %0d gets failed, the others landed", failed, gets));
    if (failed == 0) tb_error("no get was outstanding at the failure");

    // Atomics from two nodes on the word beside each get's data must all complete
    for (int unsigned k = 0; k < gets; k++) begin
      int unsigned engine = 1 + k % 2;
      atomic(engine, k % 3, Initiator, first + k * BlockBytes + GetBytes, AOP_ADD, 1'b1, 1'b1, {
             $urandom, $urandom}, 0, op, AtomicCounter);
      atomic_ops.push_back(op);
      if (k % 8 == 7) begin
        for (int unsigned queue = 0; queue < 3; queue++) sw[engine].ring(queue);
      end
    end
    for (int unsigned engine = 1; engine < 3; engine++) begin
      for (int unsigned queue = 0; queue < 3; queue++) sw[engine].ring(queue);
    end
    wait_ops_within(atomic_ops, "atomics on the blocks of the dropped get data", 60000);
    wait_done("gets to a failed node and atomics on their blocks");
  endtask

  // Gets land and puts arrive on lines whose other words remote atomics keep busy. Every probe
  // word is written once by a put or a get, and then read by a fetching atomic, which must see the
  // written value even if its line was filled while the write was in flight. Puts separated by
  // fences go to words of their own, because the fence check takes any later write to a byte as
  // the landing of the put.
  task automatic ticket_busy_blocks();
    localparam int unsigned Target = 2;
    localparam int unsigned Source = 0;
    localparam int unsigned Writer = 3;
    localparam int unsigned HotCounter = 7;
    localparam int unsigned PutCounter = 8;
    localparam int unsigned GetCounter = 9;
    localparam int unsigned ProbeCounter = 10;
    localparam int unsigned SlotsPerLine = LineBytes / 8 - 1;
    int unsigned lines = 3 * CacheLines;
    int unsigned hot_per_engine = 6 * lines;
    addr_t area = allocate(AreaAtomic, Target, (lines + 1) * LineBytes, 0);
    addr_t first = (area + LineBytes - 1) & ~addr_t'(LineBytes - 1);
    addr_t slots[$];
    addr_t fenced_slots[$];
    tb_op written[$];
    tb_op probes[$];
    int unsigned probes_posted = 0;
    int unsigned writes_posted = 0;
    int unsigned default_write_max = knobs.write_latency_max;
    int unsigned default_read_max = knobs.read_latency_max;
    int unsigned default_interleave = knobs.read_interleave_percent;

    // Slow, reordering host memory, and the words in host memory before the cache sees them
    knobs.write_latency_max = 400;
    knobs.read_latency_max = 400;
    knobs.read_interleave_percent = 30;
    for (int unsigned line = 0; line < lines; line++) begin
      store_word(Target, first + line * LineBytes, {$urandom, $urandom});
      for (int unsigned slot = 1; slot <= SlotsPerLine; slot++) begin
        if (slot % 3 == 0) fenced_slots.push_back(first + line * LineBytes + slot * 8);
        else slots.push_back(first + line * LineBytes + slot * 8);
        store_word(Target, first + line * LineBytes + slot * 8, {$urandom, $urandom});
      end
    end
    slots.shuffle();
    invalidate_atomic_cache(Target);

    running = 0;
    // Fetch-adds from two nodes on the first word of every line
    for (int engine = 0; engine < 2; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          tb_op op;
          for (int unsigned k = 0; k < hot_per_engine; k++) begin
            atomic(index, k % 2, Target, first + random_range(0, lines - 1) * LineBytes, AOP_ADD,
                   1'b1, 1'b1, {$urandom, $urandom}, 0, op, HotCounter);
            if (k % 8 == 7) begin
              sw[index].ring(0);
              sw[index].ring(1);
              wait_cycles(random_range(0, 60));
            end
          end
          sw[index].ring(0);
          sw[index].ring(1);
          running--;
        end
      join_none
    end

    // Puts into the fenced words, with a fence after every third
    running++;
    fork
      begin
        tb_op op;
        foreach (fenced_slots[k]) begin
          trm_cmd_t cmd = prepare_put(Writer, 1, Target, 8, PutCounter);
          cmd.remote_addr = fenced_slots[k];
          sw[Writer].post(1, cmd, op);
          if (k % 3 == 2) fence(Writer, 1, op);
          if (k % 6 == 5) begin
            sw[Writer].ring(1);
            wait_cycles(random_range(0, 200));
          end
        end
        sw[Writer].ring(1);
        running--;
      end
    join_none

    // Puts into half of the probe words, and gets by the target into the other half
    running++;
    fork
      begin
        tb_op op;
        foreach (slots[k]) begin
          if (k % 2 == 0) begin
            trm_cmd_t cmd = prepare_put(Writer, 0, Target, 8, PutCounter);
            cmd.remote_addr = slots[k];
            sw[Writer].post(0, cmd, op);
            if (k % 6 == 4) sw[Writer].ring(0);
          end else begin
            trm_cmd_t cmd = prepare_get(Target, 2, Source, 8, GetCounter);
            cmd.local_addr = slots[k];
            sw[Target].post(2, cmd, op);
            if (k % 6 == 5) sw[Target].ring(2);
          end
          written.push_back(op);
          writes_posted++;
          if (k % 12 == 11) wait_cycles(random_range(0, 80));
        end
        sw[Writer].ring(0);
        sw[Target].ring(2);
        running--;
      end
    join_none

    // A fetching atomic on each probe word once its write has completed
    while (probes_posted < slots.size()) begin
      bit posted = 1'b0;
      if (probes_posted < writes_posted && written[probes_posted].completed) begin
        tb_op op;
        int unsigned engine = probes_posted % 2;
        if (written[probes_posted].status != ST_OK) begin
          tb_error($sformatf(
                   "%s: completed with %s",
                   written[probes_posted].describe(),
                   written[probes_posted].status.name()
                   ));
        end
        atomic(engine, 2, Target, slots[probes_posted], AOP_ADD, 1'b1, 1'b1, {$urandom, $urandom},
               0, op, ProbeCounter);
        sw[engine].ring(2);
        probes.push_back(op);
        probes_posted++;
        posted = 1'b1;
      end
      if (!posted) wait_cycles(20);
    end
    wait_all();
    wait_done("atomics, puts and gets on shared lines");
    knobs.write_latency_max = default_write_max;
    knobs.read_latency_max = default_read_max;
    knobs.read_interleave_percent = default_interleave;
  endtask

  // Fresh page of an area with a page of known bytes on each side
  function automatic addr_t guarded_page(int unsigned area, int unsigned engine);
    addr_t base = allocate(area, engine, 4 * PageBytes, 0);
    addr_t page = ((base + PageBytes - 1) & ~addr_t'(PageBytes - 1)) + PageBytes;
    model.fill_random(engine, page - PageBytes, 3 * PageBytes);
    return page;
  endfunction

  // A request that a faulty engine would send, made from a real one by the fabric
  task automatic malformed_op(tb_malformer hook, tb_form_e form, int unsigned engine,
                              int unsigned queue, int unsigned target, int counter, output tb_op op,
                              output addr_t guard);
    trm_cmd_t cmd;
    addr_t page = guarded_page(AreaTarget, target);
    int unsigned offset = LineBytes * random_range(0, 40) + random_range(8, 48);
    guard = page - PageBytes;
    case (form)
      FORM_ATOMIC_OP, FORM_ATOMIC_LENGTH, FORM_ATOMIC_WIDTH, FORM_ATOMIC_ALIGN: begin
        cmd = command(OP_ATOMIC, node_of(target), queue % TestEventQueues, counter, 1'b1);
        cmd.remote_addr = page + (offset & ~8'h7);
        cmd.rkey = sw[target].rkey(RegionMain);
        cmd.atomic_op.op = AOP_ADD;
        cmd.atomic_op.wide = 1'b1;
        cmd.atomic_op.fetch = 1'b1;
        cmd.payload[63:0] = {$urandom, $urandom};
        cmd.local_addr = allocate(AreaLocal, engine, 8, 0);
        model.fill_random(engine, cmd.local_addr, 8);
      end
      FORM_GET_ZERO_LENGTH, FORM_GET_LONG, FORM_GET_ACROSS_PAGE, FORM_GET_LOCAL_ACROSS_PAGE: begin
        addr_t local_page = guarded_page(AreaLocal, engine);
        cmd = command(OP_GET, node_of(target), queue % TestEventQueues, counter, 1'b1);
        cmd.length = random_range(200, 600);
        cmd.remote_addr = page + offset;
        cmd.local_addr = local_page + LineBytes * random_range(0, 40) + offset % LineBytes;
        cmd.rkey = sw[target].rkey(RegionMain);
      end
      default: begin
        cmd = command(OP_PUT, node_of(target), queue % TestEventQueues, counter, 1'b1);
        cmd.length = random_range(200, 600);
        cmd.local_addr = allocate(AreaSource, engine, cmd.length, 255);
        model.fill_random(engine, cmd.local_addr, cmd.length);
        cmd.remote_addr = page + offset;
        cmd.rkey = sw[target].rkey(RegionMain);
      end
    endcase
    sw[engine].post(queue, cmd, op);
    model.predict_rejected(op);
    void'(hook.add(
        form,
        engine,
        node_of(
            target
        ),
        cmd.remote_addr,
        (form inside {
        FORM_ATOMIC_OP, FORM_ATOMIC_LENGTH, FORM_ATOMIC_WIDTH, FORM_ATOMIC_ALIGN}) ? 8 :
        cmd.length
    ));
  endtask

  // Every malformed request form from a faulty sender gets an error answer and changes nothing
  task automatic malformed_requests();
    localparam int unsigned Target = 2;
    localparam int unsigned FormCounter = 5;
    localparam int unsigned ControlCounter = 6;
    tb_malformer hook = new();
    tb_op ops[$];
    addr_t guards[$];
    tb_op controls[$];
    tb_op behind[$];
    tb_op op;
    addr_t guard;
    bit [31:0] errors_before;
    bit [31:0] errors_after;
    bit [31:0] error_status;
    string only = "";
    void'($value$plusargs("form=%s", only));
    fabric_hook = hook;

    // Clear the target's captured error and note its error count
    sw[Target].write_reg(sw[Target].window_addr(WIN_GLOBAL, RegErrStatus), 32'h1);
    sw[Target].read_reg(sw[Target].window_addr(WIN_GLOBAL, RegErrCount), errors_before);

    // One request of each form, or of the form asked for, from two senders, and clean ones.
    // A broken payload has a well-formed put right behind it in its queue.
    for (int index = FORM_PACKET_TYPE; index <= FORM_ENDS_LATE; index++) begin
      tb_form_e form = tb_form_e'(index);
      int unsigned engine = index % 2;
      if (only != "" && only != form.name()) continue;
      malformed_op(hook, form, engine, index % 3, Target, FormCounter, op, guard);
      ops.push_back(op);
      guards.push_back(guard);
      if (payload_form(form)) begin
        put(engine, index % 3, Target, random_range(200, 600), op, ControlCounter);
        behind.push_back(op);
      end
    end
    for (int unsigned engine = 0; engine < 2; engine++) begin
      put(engine, 3, Target, random_range(200, 3000), op, ControlCounter);
      controls.push_back(op);
      get(engine, 3, Target, random_range(200, 3000), op, ControlCounter);
      controls.push_back(op);
      atomic(engine, 3, Target, atomic_word(Target, {$urandom, $urandom}), AOP_ADD, 1'b1, 1'b1, {
             $urandom, $urandom}, 0, op, ControlCounter);
      controls.push_back(op);
    end
    for (int unsigned engine = 0; engine < 2; engine++) begin
      for (int unsigned queue = 0; queue < 4; queue++) sw[engine].ring(queue);
    end
    wait_ops_within(ops, "malformed requests", 20000);
    wait_ops_within(behind, "well-formed puts behind broken payloads", 20000);
    wait_ops_within(controls, "clean requests beside them", 20000);

    // Answer at the fabric, failure at the initiator, and no byte changed at the target
    foreach (hook.plans[k]) begin
      tb_edit_plan_t plan = hook.plans[k];
      string difference;
      int unsigned count;
      if (plan.edits != 1) begin
        tb_error($sformatf(
                 "%s: the fabric changed %0d requests, expected one", plan.form.name(), plan.edits
                 ));
      end else if (plan.answers != 1) begin
        tb_error($sformatf(
                 "%s: %0d answers to the malformed request", plan.form.name(), plan.answers));
      end else if (plan.status != refused_status(plan.form)) begin
        tb_error($sformatf("%s: answered with %s", plan.form.name(), plan.status.name()));
      end else begin
        tb_info($sformatf(
                "%s: answered by %s with %s",
                plan.form.name(),
                plan.answer_type.name(),
                plan.status.name()
                ));
      end
      if (ops[k].completed && ops[k].status != refused_status(plan.form)) begin
        tb_error($sformatf(
                 "%s: %s completed with %s at the initiator",
                 plan.form.name(),
                 ops[k].describe(),
                 ops[k].status.name()
                 ));
      end
      count = model.expected[Target].compare_range(host_memory[Target], guards[k], 3 * PageBytes,
                                                   difference);
      if (count != 0) begin
        tb_error($sformatf(
                 "%s: %0d target bytes changed, first at %s", plan.form.name(), count, difference));
      end
    end

    // A put behind a broken payload lands whole
    foreach (behind[k]) begin
      string difference;
      int unsigned count;
      if (behind[k].completed && behind[k].status != ST_OK) begin
        tb_error($sformatf("%s behind a broken payload completed with %s", behind[k].describe(),
                           behind[k].status.name()));
      end
      count = model.expected[Target].compare_range(host_memory[Target],
                                                   behind[k].cmd.remote_addr,
                                                   behind[k].cmd.length, difference);
      if (count != 0) begin
        tb_error($sformatf("%s behind a broken payload: %0d bytes differ, first at %s",
                           behind[k].describe(), count, difference));
      end
    end
    wait_done("malformed requests");

    // Each refused request is reported once, by the target front end
    sw[Target].read_reg(sw[Target].window_addr(WIN_GLOBAL, RegErrCount), errors_after);
    sw[Target].read_reg(sw[Target].window_addr(WIN_GLOBAL, RegErrStatus), error_status);
    if (errors_after - errors_before != ops.size()) begin
      tb_error($sformatf("the target reported %0d errors for %0d refused requests",
                         errors_after - errors_before, ops.size()));
    end
    if (error_status[0] != 1'b1 || error_status[11:8] != 4'(UNIT_TARGET_FRONTEND)
        || error_status[23:16] != 8'(ST_BAD_REQUEST)) begin
      tb_error($sformatf("the target captured ERR_STATUS 0x%08h, expected unit %0d code %0d",
                         error_status, UNIT_TARGET_FRONTEND, ST_BAD_REQUEST));
    end
    tb_info($sformatf("the target reported %0d errors, ERR_STATUS 0x%08h",
                      errors_after - errors_before, error_status));
    fabric_hook = null;
  endtask
endclass
