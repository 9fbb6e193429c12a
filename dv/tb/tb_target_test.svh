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
  FORM_HEADER_KEEP
} tb_form_e;

// One request to change, chosen by sender, receiver and remote address
typedef struct {
  tb_form_e        form;
  int unsigned     engine;
  int unsigned     node;
  addr_t           base;
  addr_t           limit;
  int unsigned     edits;
  int unsigned     answers;
  trm_status_e     status;
  trm_pkt_type_e   answer_type;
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
      default: packet.keep[0][LineBytes-1] = 1'b0;
    endcase
    packet.data[0][HdrW-1:0] = hdr;
    key = monitor.request_key(hdr.src_node, hdr.tag, hdr.remote_addr);
    changed[key] = 1'b1;
    originals[key] = original;
    plan_of[key] = k;
    plans[k].edits++;
    tb_info($sformatf("fabric: changed a %s request from node%0d to node%0d at 0x%0h into %s",
                      original.pkt_type.name(), node_of(plans[k].engine), plans[k].node,
                      original.remote_addr, plans[k].form.name()));
  endfunction
endclass

class tb_target_test extends tb_replay_test;
  // Status of a refused request. The specification names none yet, so any error status passes.
  bit request_status_known = 1'b0;
  trm_status_e request_status = ST_OK;

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    super.run_corner(scenario, found);
    if (found) return;
    found = 1'b1;
    case (scenario)
      "malformed_requests": malformed_requests();
      default: found = 1'b0;
    endcase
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
                              int unsigned queue, int unsigned target, int counter,
                              output tb_op op, output addr_t guard);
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
    void'(hook.add(form, engine, node_of(target), cmd.remote_addr, (form inside {
        FORM_ATOMIC_OP, FORM_ATOMIC_LENGTH, FORM_ATOMIC_WIDTH, FORM_ATOMIC_ALIGN}) ? 8 :
        cmd.length));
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
    tb_op op;
    addr_t guard;
    string only = "";
    void'($value$plusargs("form=%s", only));
    fabric_hook = hook;

    // One request of each form, or of the form asked for, from two senders, and clean ones
    for (int form = FORM_PACKET_TYPE; form <= FORM_HEADER_KEEP; form++) begin
      int unsigned engine = form % 2;
      if (only != "" && only != tb_form_e'(form).name()) continue;
      malformed_op(hook, tb_form_e'(form), engine, form % 3, Target, FormCounter, op, guard);
      ops.push_back(op);
      guards.push_back(guard);
    end
    for (int unsigned engine = 0; engine < 2; engine++) begin
      put(engine, 3, Target, random_range(200, 3000), op, ControlCounter);
      controls.push_back(op);
      get(engine, 3, Target, random_range(200, 3000), op, ControlCounter);
      controls.push_back(op);
      atomic(engine, 3, Target, atomic_word(Target, {$urandom, $urandom}), AOP_ADD, 1'b1, 1'b1,
             {$urandom, $urandom}, 0, op, ControlCounter);
      controls.push_back(op);
    end
    for (int unsigned engine = 0; engine < 2; engine++) begin
      for (int unsigned queue = 0; queue < 4; queue++) sw[engine].ring(queue);
    end
    wait_ops_within(ops, "malformed requests", 20000);
    wait_ops_within(controls, "clean requests beside them", 20000);

    // Answer at the fabric, failure at the initiator, and no byte changed at the target
    foreach (hook.plans[k]) begin
      tb_edit_plan_t plan = hook.plans[k];
      string difference;
      int unsigned count;
      if (plan.edits != 1) begin
        tb_error($sformatf("%s: the fabric changed %0d requests, expected one", plan.form.name(),
                           plan.edits));
      end else if (plan.answers != 1) begin
        tb_error($sformatf("%s: %0d answers to the malformed request", plan.form.name(),
                           plan.answers));
      end else if (plan.status == ST_OK ||
                   (request_status_known && plan.status != request_status)) begin
        tb_error($sformatf("%s: answered with %s", plan.form.name(), plan.status.name()));
      end else begin
        tb_info($sformatf("%s: answered by %s with %s", plan.form.name(), plan.answer_type.name(),
                          plan.status.name()));
      end
      if (ops[k].completed && (ops[k].status == ST_OK ||
                               (request_status_known && ops[k].status != request_status))) begin
        tb_error($sformatf("%s: %s completed with %s at the initiator", plan.form.name(),
                           ops[k].describe(), ops[k].status.name()));
      end
      count = model.expected[Target].compare_range(host_memory[Target], guards[k], 3 * PageBytes,
                                                   difference);
      if (count != 0) begin
        tb_error($sformatf("%s: %0d target bytes changed, first at %s", plan.form.name(), count,
                           difference));
      end
    end
    wait_done("malformed requests");
    fabric_hook = null;
  endtask
endclass
