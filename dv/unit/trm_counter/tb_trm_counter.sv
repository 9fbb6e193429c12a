// Counter unit testbench

module tb_trm_counter;
  import trm_pkg::*;
  import tb_trm_counter_pkg::*;

  localparam int unsigned PhaseCycles = 1000;
  localparam int unsigned WatchdogCycles = 4000;
  localparam int unsigned UsedCounters = 12;
  localparam int unsigned StreamCycles = 400;
  localparam int unsigned PipelineCycles = 2;
  localparam int unsigned QuietCycles = 20000;

  // A post released at once reaches the release port within this many cycles
  localparam int unsigned ReleaseLatency = 16;

  // A walk adds at most this many cycles for every list node it passes
  localparam int unsigned WalkCyclesPerNode = 2;

  // Cycles that a release run is given for each node, with room to spare
  localparam int unsigned RunCyclesPerNode = 4;

  // Cycles that the release input is held low while a release waits
  localparam int unsigned ReleaseHoldCycles = 50;

  // Register offsets of a counter, as the specification lists them
  localparam logic [3:0] OffSuccessLo = 4'h0;
  localparam logic [3:0] OffSuccessHi = 4'h4;
  localparam logic [3:0] OffFailureLo = 4'h8;
  localparam logic [3:0] OffFailureHi = 4'hC;

  localparam count_t FarAhead = 64'h0000_0100_0000_0000;
  localparam count_t AllOnes = '1;

  logic clk_i;
  logic unit_clk;
  logic rst_ni;
  logic clk_en_i;
  logic idle_o;
  trm_err_t err_o;
  logic reg_req_valid_i;
  logic reg_req_ready_o;
  trm_reg_req_t reg_req_i;
  logic reg_rsp_valid_o;
  trm_reg_rsp_t reg_rsp_o;
  logic cpl_valid_i;
  logic cpl_ready_o;
  trm_cpl_t cpl_i;
  logic ctr_cmd_valid_i;
  logic ctr_cmd_ready_o;
  trm_ctr_cmd_t ctr_cmd_i;
  logic post_answer_valid_o;
  trm_post_answer_t post_answer_o;
  logic release_valid_o;
  logic release_ready_i;
  trm_release_t release_o;
  logic [NumQueues-1:0] rel_open_i;
  logic slot_return_valid_i;
  trm_slot_return_t slot_return_i;
  logic sweep_valid_i;
  logic sweep_ready_o;
  logic [QueueW-1:0] sweep_queue_i;
  logic sweep_done_valid_o;
  logic [QueueW-1:0] sweep_done_queue_o;

  trm_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (unit_clk)
  );

  trm_counter u_dut (
      .clk_i            (unit_clk),
      .rst_ni           (rst_ni),
      .clk_en_i         (clk_en_i),
      .idle_o           (idle_o),
      .err_o            (err_o),
      .reg_req_valid_i  (reg_req_valid_i),
      .reg_req_ready_o  (reg_req_ready_o),
      .reg_req_i        (reg_req_i),
      .reg_rsp_valid_o  (reg_rsp_valid_o),
      .reg_rsp_o        (reg_rsp_o),
      .cpl_valid_i      (cpl_valid_i),
      .cpl_ready_o      (cpl_ready_o),
      .cpl_i            (cpl_i),
      .ctr_cmd_valid_i  (ctr_cmd_valid_i),
      .ctr_cmd_ready_o  (ctr_cmd_ready_o),
      .ctr_cmd_i        (ctr_cmd_i),
      .post_answer_valid_o(post_answer_valid_o),
      .post_answer_o      (post_answer_o),
      .release_valid_o    (release_valid_o),
      .release_ready_i    (release_ready_i),
      .release_o          (release_o),
      .rel_open_i         (rel_open_i),
      .slot_return_valid_i(slot_return_valid_i),
      .slot_return_i      (slot_return_i),
      .sweep_valid_i      (sweep_valid_i),
      .sweep_ready_o      (sweep_ready_o),
      .sweep_queue_i      (sweep_queue_i),
      .sweep_done_valid_o (sweep_done_valid_o),
      .sweep_done_queue_o (sweep_done_queue_o)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  // A post from its acceptance to its answer
  typedef struct {
    int unsigned       id;
    logic [QueueW-1:0] queue;
    bit                at_once;
    bit                released;
  } open_post_t;

  // A release that the ordering unit gives back
  typedef struct {
    int unsigned       id;
    logic [TrigSlotW-1:0] slot;
    logic [QueueW-1:0] queue;
    bit                handback;
    longint unsigned   due;
  } slot_return_t;

  counter_model model;

  string testname;
  int unsigned cycles;
  int unsigned errors;
  longint unsigned now;
  longint unsigned last_progress;
  longint unsigned busy_until;
  bit generating;
  bit resetting;
  bit software_running;
  bit stream_cpl;
  bit stream_cmd;
  bit holding_releases;

  int unsigned used_counter[UsedCounters];
  reg_op_t reg_ops[$];
  reg_op_t reg_inflight[$];
  open_post_t posts_open[$];
  trm_ctr_cmd_t cmd_script[$];
  trm_cpl_t cpl_script[$];
  int unsigned next_id;

  // The ordering unit's side: slots held, releases to give back, queues open
  int unsigned slots_held;
  int unsigned freeing;
  slot_return_t returns[$];
  int unsigned handed[int unsigned];
  bit [TrigSlotW-1:0] sent_slots[int unsigned];
  longint unsigned closed_until[NumQueues];
  int unsigned handback_rate;
  int unsigned close_rate;
  int unsigned answers_at_once;
  int unsigned releases_at_once;
  int unsigned handbacks;
  bit sweeping;
  logic [QueueW-1:0] swept_queue;
  bit sweep_finished;
  bit sweep_requested;
  longint unsigned sweep_started_at;
  longint unsigned release_wait_limit;

  int unsigned cpl_rate;
  int unsigned cmd_rate;
  int unsigned release_rate;
  int unsigned same_counter_rate;

  int unsigned completions;
  int unsigned commands;
  int unsigned posts;
  int unsigned reg_done;
  int unsigned back_to_back;
  int unsigned last_index;
  longint unsigned last_update;
  longint unsigned post_waits;
  longint unsigned first_release_at;
  longint unsigned accepted_at[int unsigned];
  longint unsigned released_at[int unsigned];
  longint unsigned done_at[int unsigned];
  int unsigned sweep_skips;
  int unsigned lock_refusals;

  task automatic fail(string message);
    errors++;
    $error("%s: cycle %0d: %s", testname, now, message);
  endtask

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [19:0] reg_addr(int unsigned index, logic [3:0] offset);
    return 20'(index * 16) | 20'(offset);
  endfunction

  // Note an update of a counter and whether it follows one to the same
  function automatic void note_update(int unsigned index);
    if (index == last_index && last_update + 1 == now) back_to_back++;
    last_index  = index;
    last_update = now;
    busy_until  = now + PipelineCycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic int unsigned pick_counter();
    if (chance(same_counter_rate)) return last_index;
    return used_counter[$urandom_range(UsedCounters-1)];
  endfunction

  function automatic count_t random_value();
    case ($urandom_range(
        3
    ))
      0: return 64'($urandom_range(3));
      1: return {32'h0, $urandom()};
      2: return {32'hffff_ffff, $urandom()};
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic trm_cpl_t make_cpl(int unsigned index, bit ok);
    trm_cpl_t cpl;
    cpl = '0;
    cpl.event_type = EV_COMPLETION;
    cpl.opcode = trm_opcode_e'($urandom_range(1, 5));
    cpl.status = ok ? ST_OK : trm_status_e'($urandom_range(1, 13));
    cpl.queue = QueueW'($urandom());
    cpl.ring_index = 16'($urandom());
    cpl.counter.enable = 1'b1;
    cpl.counter.index = 11'(index);
    cpl.event_queue = 8'($urandom());
    cpl.length = $urandom();
    return cpl;
  endfunction

  function automatic trm_cpl_t random_cpl();
    trm_cpl_t cpl;
    cpl = make_cpl(pick_counter(), chance(70));
    cpl.counter.enable = chance(90);
    return cpl;
  endfunction

  function automatic trm_ctr_cmd_t make_update(int unsigned index, bit set, count_t value);
    trm_ctr_cmd_t cmd;
    cmd = '0;
    cmd.kind = set ? CTR_CMD_SET : CTR_CMD_ADD;
    cmd.cmd.opcode = set ? OP_CTR_SET : OP_CTR_ADD;
    cmd.cmd.counter.index = 11'(index);
    cmd.cmd.payload[63:0] = value;
    cmd.cmd.payload[PayThresholdLsb+:64] = {$urandom(), $urandom()};
    cmd.queue = QueueW'($urandom());
    cmd.ring_index = 16'($urandom());
    return cmd;
  endfunction

  // A triggered command carries its post number in the low local address
  function automatic trm_ctr_cmd_t make_post(int unsigned index, count_t threshold,
                                             logic [QueueW-1:0] queue);
    trm_ctr_cmd_t cmd;
    cmd = '0;
    cmd.kind = CTR_CMD_POST;
    cmd.cmd.opcode = trm_opcode_e'($urandom_range(1, 5));
    cmd.cmd.flags.triggered = 1'b1;
    cmd.cmd.dest = 16'($urandom());
    cmd.cmd.length = $urandom();
    cmd.cmd.local_addr = {$urandom(), 32'(next_id)};
    cmd.cmd.remote_addr = {$urandom(), $urandom()};
    cmd.cmd.rkey = $urandom();
    cmd.cmd.counter.enable = chance(50);
    cmd.cmd.counter.index = 11'($urandom());
    cmd.cmd.event_queue = 8'($urandom());
    cmd.cmd.payload[127:0] = {$urandom(), $urandom(), $urandom(), $urandom()};
    cmd.cmd.payload[PayThresholdLsb+:64] = threshold;
    cmd.cmd.payload[PayTriggerCounterLsb+:16] = 16'(index);
    cmd.queue = queue;
    cmd.ring_index = 16'($urandom());
    next_id++;
    return cmd;
  endfunction

  // Thresholds near the count, on the list ends and between them
  function automatic count_t random_threshold(int unsigned index);
    count_t base;
    int unsigned listed;
    base   = model.success[index];
    listed = model.lists[index].size();
    case ($urandom_range(
        19
    ))
      0, 1: return base - 64'($urandom_range(3));
      2: return base;
      3: return base + FarAhead;
      4, 5, 6: begin
        if (listed == 0) return base + 64'd1;
        return model.posts[model.lists[index][$urandom_range(listed-1)]].threshold;
      end
      default: return base + 64'($urandom_range(1, 12));
    endcase
  endfunction

  // Release a counter's whole list when most slots are in use, because a post
  // that waits for a slot holds back every command behind it
  function automatic trm_ctr_cmd_t relieve_slots();
    int unsigned fullest;
    fullest = used_counter[0];
    foreach (used_counter[i]) begin
      if (model.lists[used_counter[i]].size() > model.lists[fullest].size()) begin
        fullest = used_counter[i];
      end
    end
    return make_update(fullest, 1'b1, AllOnes);
  endfunction

  // The queue of a listed post, so that a sweep has work
  function automatic logic [QueueW-1:0] listed_queue();
    foreach (used_counter[i]) begin
      if (model.lists[used_counter[i]].size() != 0) begin
        return model.posts[model.lists[used_counter[i]][0]].command.queue;
      end
    end
    return QueueW'($urandom());
  endfunction

  // Any queue but one being swept
  function automatic logic [QueueW-1:0] post_queue();
    logic [QueueW-1:0] queue;
    do queue = QueueW'($urandom()); while (sweeping && queue == swept_queue);
    return queue;
  endfunction

  function automatic trm_ctr_cmd_t random_cmd();
    int unsigned index;
    int unsigned in_use;
    index  = pick_counter();
    in_use = model.listed_total() + model.owed_total_count() + posts_open.size();
    case ($urandom_range(
        9
    ))
      0, 1, 2: begin
        if (in_use >= NumTriggered * 3 / 4) return relieve_slots();
        if (!post_allowed()) return make_update(index, 1'b0, 64'($urandom_range(3)));
        return make_post(index, random_threshold(index), post_queue());
      end
      3: return make_update(index, 1'b1, chance(50) ? random_value() : model.success[index] - 2);
      default:
      return make_update(index, 1'b0, chance(80) ? 64'($urandom_range(3)) : random_value());
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and checks, in the order of the unit's acceptance
  // ---------------------------------------------------------------------------

  task automatic take_command(trm_ctr_cmd_t cmd);
    post_kind_e  kind;
    int unsigned index;
    index = int'(cmd.cmd.counter.index);
    model.command(cmd, kind);
    if (cmd.kind == CTR_CMD_POST) begin
      posts++;
      slots_held++;
      posts_open.push_back('{id: cmd.cmd.local_addr[31:0], queue: cmd.queue,
                           at_once: (kind == POST_AT_ONCE), released: 1'b0});
      accepted_at[cmd.cmd.local_addr[31:0]] = now;
      if (posts_open.size() > PostRoom) fail("more posts open than the post room allows");
      if (slots_held > NumTriggered) fail("more slots held than there are");
      if (sweep_requested && cmd.queue == swept_queue) fail("a post of a queue being swept");
    end else begin
      commands++;
      if (index < NumCounters) note_update(index);
    end
  endtask

  // Match an answer to the oldest open post of its queue. The answer names
  // only the queue, so the kind of each answer is counted and checked against
  // the releases at once at the end.
  task automatic take_post_answer(trm_post_answer_t answer);
    int found;
    found = -1;
    foreach (posts_open[i]) begin
      if (found < 0 && posts_open[i].queue == answer.queue) found = i;
    end
    if (found < 0) begin
      fail($sformatf("answer for queue %0d with no post open", answer.queue));
    end else begin
      done_at[posts_open[found].id] = now;
      posts_open.delete(found);
    end
    if (answer.at_once) answers_at_once++;
  endtask

  // Check a release against the model, or as one given back before, and
  // plan its return
  task automatic take_release(trm_release_t command);
    string problem;
    int unsigned id;
    bit back;
    id = command.cmd.local_addr[31:0];
    if (handed.exists(id)) begin
      if (handed[id] != command.slot) fail($sformatf("post %0d came back in another slot", id));
      handed.delete(id);
    end else begin
      problem = model.take_release(command);
      if (problem != "") fail(problem);
      released_at[id] = now;
      if (first_release_at == 0) first_release_at = now;
      if (command.at_once) releases_at_once++;
    end
    foreach (sent_slots[other]) begin
      if (sent_slots[other] == command.slot) fail($sformatf("slot %0d sent twice", command.slot));
    end
    sent_slots[id] = command.slot;
    if (sweeping && command.queue == swept_queue && sweep_finished) begin
      fail("a release of the swept queue after its sweep ended");
    end
    back = chance(handback_rate) && !(sweeping && command.queue == swept_queue);
    returns.push_back('{id: id, slot: command.slot, queue: command.queue, handback: back,
                        due: now + longint'($urandom_range(1, 12))});
  endtask

  // As the ordering unit does, send a post only with a free slot and room
  function automatic bit post_allowed();
    return (posts_open.size() < PostRoom) && (slots_held < NumTriggered);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      if (cpl_valid_i && cpl_ready_o) begin
        completions++;
        if (cpl_i.counter.enable && int'(cpl_i.counter.index) < NumCounters) begin
          note_update(int'(cpl_i.counter.index));
        end
        model.completion(cpl_i);
        last_progress = now;
      end
      if (ctr_cmd_valid_i && ctr_cmd_ready_o) begin
        take_command(ctr_cmd_i);
        last_progress = now;
      end else if (ctr_cmd_valid_i && ctr_cmd_i.kind == CTR_CMD_POST) begin
        post_waits++;
      end

      // Register accesses, ordered after updates of the same cycle
      if (reg_req_valid_i && reg_req_ready_o) begin
        reg_op_t op;
        op = reg_ops.pop_front();
        model.register_access(op);
        reg_inflight.push_back(op);
      end
      if (reg_rsp_valid_o) begin
        if (reg_inflight.size() == 0) begin
          fail("register response with no request");
        end else begin
          reg_op_t op;
          op = reg_inflight.pop_front();
          reg_done++;
          last_progress = now;
          if (reg_rsp_o.error !== op.expect_error) begin
            fail($sformatf(
                 "register %h: error %b, expected %b", op.addr, reg_rsp_o.error, op.expect_error));
          end else if (!op.write && op.check && reg_rsp_o.rdata !== op.expect_rdata) begin
            fail($sformatf(
                 "register %h: read %h, expected %h", op.addr, reg_rsp_o.rdata, op.expect_rdata));
          end
        end
      end

      // Every release is owed, and every post is answered once
      if (release_valid_o && release_ready_i) begin
        last_progress = now;
        take_release(release_o);
      end
      if (post_answer_valid_o) begin
        last_progress = now;
        take_post_answer(post_answer_o);
      end
      // The ordering unit counts a freed slot in the cycle after its return,
      // so a post sent on it reaches the counter unit two cycles after
      slots_held -= freeing;
      freeing = 0;
      if (slot_return_valid_i) begin
        if (slot_return_i.handback) begin
          handed[returns[0].id] = slot_return_i.slot;
          handbacks++;
        end else begin
          freeing++;
        end
        sent_slots.delete(returns[0].id);
        void'(returns.pop_front());
      end
      if (sweep_valid_i && sweep_ready_o) sweep_valid_i <= 1'b0;
      if (sweep_done_valid_o) begin
        if (!sweeping || sweep_done_queue_o != swept_queue) begin
          fail($sformatf("sweep done for queue %0d with no sweep", sweep_done_queue_o));
        end
        sweep_finished = 1'b1;
        last_progress = now;
      end
      if (err_o !== '0) fail("unexpected error report");

      // Drive the next cycle
      if (!cpl_valid_i || cpl_ready_o) begin
        if (cpl_script.size() != 0) begin
          cpl_valid_i <= 1'b1;
          cpl_i <= cpl_script.pop_front();
        end else begin
          cpl_valid_i <= generating && (stream_cpl || chance(cpl_rate));
          cpl_i <= random_cpl();
        end
      end
      if (!ctr_cmd_valid_i || ctr_cmd_ready_o) begin
        if ((cmd_script.size() != 0) && (cmd_script[0].kind == CTR_CMD_POST) && !post_allowed())
        begin
          ctr_cmd_valid_i <= 1'b0;
        end else if (cmd_script.size() != 0) begin
          ctr_cmd_valid_i <= 1'b1;
          ctr_cmd_i <= cmd_script.pop_front();
        end else if (stream_cmd) begin
          ctr_cmd_valid_i <= generating;
          ctr_cmd_i <= make_update(pick_counter(), 1'b0, random_value());
        end else begin
          ctr_cmd_valid_i <= generating && chance(cmd_rate);
          ctr_cmd_i <= random_cmd();
        end
      end
      if (!reg_req_valid_i || reg_req_ready_o) begin
        if (reg_ops.size() != 0) begin
          reg_req_valid_i <= 1'b1;
          reg_req_i <= '{
              write: reg_ops[0].write,
              window: WIN_COUNTER,
              addr: reg_ops[0].addr,
              wdata: reg_ops[0].wdata,
              wstrb: 4'hf
          };
        end else begin
          reg_req_valid_i <= 1'b0;
        end
      end
      release_ready_i   <= chance(release_rate);

      // Give slots back in order, one a cycle. A queue whose release is
      // given back stays closed for a while.
      slot_return_valid_i <= 1'b0;
      if (returns.size() != 0 && returns[0].due <= now) begin
        slot_return_valid_i <= 1'b1;
        slot_return_i <= '{slot: returns[0].slot, queue: returns[0].queue,
                           handback: returns[0].handback};
        if (returns[0].handback) closed_until[returns[0].queue] = now + 20;
      end
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (closed_until[q] < now && chance(close_rate)) closed_until[q] = now + $urandom_range(1, 30);
        rel_open_i[q] <= (closed_until[q] < now) || (sweeping && q == swept_queue);
      end
    end
  end

  // Software reads and writes counters in traffic
  always @(posedge clk_i) begin
    if (rst_ni && !resetting && software_running && reg_ops.size() == 0 && chance(4)) begin
      int unsigned index;
      logic [3:0] low;
      index = pick_counter();
      low   = chance(50) ? OffSuccessLo : OffFailureLo;
      case ($urandom_range(
          5
      ))
        0: begin
          // A set of both halves
          reg_ops.push_back('{write: 1'b1, addr: reg_addr(index, low), wdata: $urandom(),
                            check: 1'b0, expect_rdata: '0, expect_error: 1'b0});
          reg_ops.push_back('{write: 1'b1, addr: reg_addr(index, low | 4'h4), wdata: $urandom(),
                            check: 1'b0, expect_rdata: '0, expect_error: 1'b0});
        end
        1: begin
          // A high half alone
          reg_ops.push_back('{write: 1'b1, addr: reg_addr(index, low | 4'h4), wdata: $urandom(),
                            check: 1'b0, expect_rdata: '0, expect_error: 1'b0});
        end
        2: begin
          // A high half read with no low half read before it
          reg_ops.push_back('{write: 1'b0, addr: reg_addr(index, low | 4'h4), wdata: '0,
                            check: 1'b1, expect_rdata: '0, expect_error: 1'b0});
        end
        3: begin
          // Misaligned or outside the counters
          reg_ops.push_back('{write: chance(50),
                            addr: chance(50) ? reg_addr(index, low | 4'h2) : 20'(NumCounters * 16),
                            wdata: '0, check: 1'b1, expect_rdata: '0, expect_error: 1'b1});
        end
        default: begin
          // A 64-bit read, low half first
          reg_ops.push_back('{write: 1'b0, addr: reg_addr(index, low), wdata: '0, check: 1'b1,
                            expect_rdata: '0, expect_error: 1'b0});
          reg_ops.push_back('{write: 1'b0, addr: reg_addr(index, low | 4'h4), wdata: '0,
                            check: 1'b1, expect_rdata: '0, expect_error: 1'b0});
        end
      endcase
    end
  end

  // Note sweep locks that find the slot gone or the counter busy
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_sweep.lock_done_i) begin
      if (!u_dut.u_sweep.lock_ok_i) lock_refusals++;
      else if (!u_dut.u_sweep.still_listed) sweep_skips++;
    end
  end

  // Count cycles between edges, so that every check at an edge sees one value
  always @(negedge clk_i) begin
    now++;
    if (rst_ni && !resetting) begin
      bit busy;
      bit waiting;
      busy = (posts_open.size() != 0) || (reg_inflight.size() != 0) || (busy_until >= now)
             || (model.owed_total_count() != 0) || (returns.size() != 0) || (handed.size() != 0);
      if (busy && idle_o) begin
        fail($sformatf("idle with work outstanding: %0d posts open, %0d owed, %0d returns, %0d given back",
                       posts_open.size(), model.owed_total_count(), returns.size(), handed.size()));
      end
      if (release_valid_o && idle_o) fail("idle with a release offered");
      waiting = (posts_open.size() != 0) || (reg_inflight.size() != 0)
                || (!holding_releases && (model.owed_total_count() != 0 || handed.size() != 0));
      if (!waiting || holding_releases) last_progress = now;
      if (now - last_progress > longint'(WatchdogCycles)) begin
        $display("FAIL %s no progress for %0d cycles", testname, WatchdogCycles);
        for (int unsigned index = 0; index < NumCounters; index++) begin
          foreach (model.owed[index][i]) begin
            $display("%s: owed post %0d on counter %0d, threshold %0d, queue %0d, count %0d",
                     testname, model.owed[index][i], index,
                     model.posts[model.owed[index][i]].threshold,
                     model.posts[model.owed[index][i]].command.queue, model.success[index]);
          end
        end
        $fatal(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Common sequences
  // ---------------------------------------------------------------------------

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  task automatic access (logic write, logic [19:0] addr, logic [31:0] wdata);
    reg_ops.push_back('{write: write, addr: addr, wdata: wdata, check: 1'b1, expect_rdata: '0,
                      expect_error: 1'b0});
  endtask

  task automatic settle_registers();
    int unsigned waited;
    waited = 0;
    while ((reg_ops.size() != 0 || reg_inflight.size() != 0 || reg_req_valid_i)
           && waited < 2000) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited == 2000) fail("register accesses did not finish");
  endtask

  // Wait until the scripts are taken
  task automatic settle_scripts();
    int unsigned waited;
    waited = 0;
    while ((cmd_script.size() != 0 || cpl_script.size() != 0 || ctr_cmd_valid_i || cpl_valid_i)
           && waited < QuietCycles) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited == QuietCycles) fail("scripted inputs were not taken");
  endtask

  // Wait until every post taken is reported
  task automatic settle_posts();
    int unsigned waited;
    settle_scripts();
    waited = 0;
    while (posts_open.size() != 0 && waited < QuietCycles) begin
      @(negedge clk_i);
      waited++;
    end
    if (posts_open.size() != 0) fail($sformatf("%0d posts not reported", posts_open.size()));
  endtask

  // Wait until every post is reported, every owed release taken and the
  // unit idle
  task automatic settle(string when);
    int unsigned waited;
    settle_scripts();
    settle_registers();
    waited = 0;
    while ((posts_open.size() != 0 || model.owed_total_count() != 0 || !idle_o
            || returns.size() != 0 || handed.size() != 0) && waited < QuietCycles) begin
      @(negedge clk_i);
      waited++;
    end
    if (posts_open.size() != 0 || model.owed_total_count() != 0 || !idle_o || returns.size() != 0
        || handed.size() != 0) begin
      fail($sformatf(
           "%s: %0d posts open, %0d releases owed, %0d returns, %0d given back, idle %b",
           when,
           posts_open.size(),
           model.owed_total_count(),
           returns.size(),
           handed.size(),
           idle_o
           ));
    end
    if (slots_held != model.listed_total()) begin
      fail($sformatf("%s: %0d slots held with %0d posts listed", when, slots_held,
                     model.listed_total()));
    end
  endtask

  // Set every counter in use, as software must after a reset
  task automatic set_counters();
    for (int unsigned i = 0; i < UsedCounters; i++) begin
      access (1'b1, reg_addr(used_counter[i], OffSuccessLo), $urandom());
      access (1'b1, reg_addr(used_counter[i], OffSuccessHi), chance(50) ? 32'hffff_ffff : 32'h0);
      access (1'b1, reg_addr(used_counter[i], OffFailureLo), chance(50) ? 32'hffff_fffe : 32'h0);
      access (1'b1, reg_addr(used_counter[i], OffFailureHi), $urandom());
    end
    settle_registers();
  endtask

  task automatic check_counters();
    for (int unsigned i = 0; i < UsedCounters; i++) begin
      access (1'b0, reg_addr(used_counter[i], OffSuccessLo), '0);
      access (1'b0, reg_addr(used_counter[i], OffSuccessHi), '0);
      access (1'b0, reg_addr(used_counter[i], OffFailureLo), '0);
      access (1'b0, reg_addr(used_counter[i], OffFailureHi), '0);
    end
    settle_registers();
  endtask

  // Release everything listed with a set to the largest count
  task automatic flush_lists();
    for (int unsigned i = 0; i < UsedCounters; i++) begin
      cmd_script.push_back(make_update(used_counter[i], 1'b1, AllOnes));
    end
    settle("flushing the lists");
    if (model.listed_total() != 0) fail("operations still listed after the flush");
  endtask

  task automatic drain();
    generating = 1'b0;
    software_running = 1'b0;
    if (release_rate == 0) release_rate = 50;
    holding_releases = 1'b0;
    flush_lists();
  endtask

  task automatic check_quiet(string when);
    if (cpl_ready_o || ctr_cmd_ready_o || reg_req_ready_o || reg_rsp_valid_o || post_answer_valid_o
        || release_valid_o || sweep_ready_o || sweep_done_valid_o) begin
      fail($sformatf("a ready or valid is high %s", when));
    end
  endtask

  task automatic reset_unit(int unsigned length);
    @(negedge clk_i);
    resetting = 1'b1;
    rst_ni = 1'b0;
    cpl_valid_i <= 1'b0;
    ctr_cmd_valid_i <= 1'b0;
    reg_req_valid_i <= 1'b0;
    reg_ops.delete();
    reg_inflight.delete();
    posts_open.delete();
    cmd_script.delete();
    cpl_script.delete();
    returns.delete();
    handed.delete();
    sent_slots.delete();
    slots_held = 0;
    freeing = 0;
    answers_at_once = 0;
    releases_at_once = 0;
    slot_return_valid_i <= 1'b0;
    sweep_valid_i <= 1'b0;
    sweeping = 1'b0;
    sweep_requested = 1'b0;
    model.reset();
    repeat (length) begin
      @(negedge clk_i);
      check_quiet("in reset");
    end
    rst_ni = 1'b1;
    resetting = 1'b0;
  endtask

  task automatic new_phase();
    cpl_rate = 10 + 30 * $urandom_range(3);
    cmd_rate = 10 + 30 * $urandom_range(3);
    release_rate = 10 + 30 * $urandom_range(3);
    same_counter_rate = 20 * $urandom_range(4);
    handback_rate = 20 * $urandom_range(2);
    close_rate = 2 * $urandom_range(2);
  endtask

  // Sweep a queue as the ordering unit does: stop its posts, wait for their
  // answers, then check that every listed post of it comes back cancelled
  // or released, and that the done report follows its last return
  task automatic sweep_queue(logic [QueueW-1:0] queue);
    int unsigned waited;
    bit open;
    swept_queue = queue;
    sweeping = 1'b1;
    sweep_finished = 1'b0;
    waited = 0;
    do begin
      @(negedge clk_i);
      open = 1'b0;
      foreach (posts_open[i]) if (posts_open[i].queue == queue) open = 1'b1;
      foreach (cmd_script[i]) if (cmd_script[i].kind == CTR_CMD_POST && cmd_script[i].queue == queue) open = 1'b1;
      if (ctr_cmd_valid_i && ctr_cmd_i.kind == CTR_CMD_POST && ctr_cmd_i.queue == queue) open = 1'b1;
      waited++;
    end while (open && waited < QuietCycles);
    model.sweep(queue);
    $display("%s: sweep of queue %0d with %0d of its posts held", testname, queue, model.held_of(queue));
    sweep_queue_i = queue;
    sweep_valid_i = 1'b1;
    sweep_requested = 1'b1;
    sweep_started_at = now;
    waited = 0;
    while (!sweep_finished && waited < QuietCycles) begin
      @(negedge clk_i);
      waited++;
    end
    if (!sweep_finished) fail("the sweep did not end");
    if (model.held_of(queue) != 0) fail($sformatf("%0d posts of the swept queue left", model.held_of(queue)));
    foreach (returns[i]) if (returns[i].queue == queue) fail("sweep done before every release of its queue came back");
    $display("%s: sweep of queue %0d done after %0d cycles, %0d cancelled in all", testname, queue,
             waited, model.cancelled);
    repeat (20) @(negedge clk_i);
    sweeping = 1'b0;
    sweep_requested = 1'b0;
  endtask

  // Offer one source at every cycle and count what is taken
  task automatic stream(bit cpl_on, bit cmd_on);
    int unsigned start;
    int unsigned taken;
    generating = 1'b1;
    stream_cpl = cpl_on;
    stream_cmd = cmd_on;
    cpl_rate = 0;
    cmd_rate = 0;
    same_counter_rate = 100;
    repeat (10) @(negedge clk_i);
    start = completions + commands;
    repeat (StreamCycles) @(negedge clk_i);
    taken = completions + commands - start;
    $display("%s: %0d updates in %0d cycles", testname, taken, StreamCycles);
    if (taken < StreamCycles)
      fail($sformatf("only %0d updates in %0d cycles", taken, StreamCycles));
    stream_cpl = 1'b0;
    stream_cmd = 1'b0;
    drain();
  endtask

  function automatic string progress();
    return $sformatf(
        "%0d completions, %0d commands, %0d posts, %0d released, %0d back to back, %0d registers",
        completions,
        commands,
        posts,
        model.released,
        back_to_back,
        reg_done
    );
  endfunction

  // Every way of storing a post is taken
  task automatic check_post_kinds();
    string names[POST_KINDS] = '{"at once", "first", "append", "prepend", "walk"};
    $display("%s: posts released at once %0d, first %0d, appended %0d, prepended %0d, walked %0d",
             testname, model.post_kinds[POST_AT_ONCE], model.post_kinds[POST_FIRST],
             model.post_kinds[POST_APPEND], model.post_kinds[POST_PREPEND],
             model.post_kinds[POST_MIDDLE]);
    $display("%s: %0d released by runs, longest run %0d", testname, model.run_releases,
             model.longest_run);
    for (int unsigned k = 0; k < POST_KINDS; k++) begin
      if (model.post_kinds[k] == 0) fail($sformatf("no post stored %s", names[k]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  task automatic run_random();
    set_counters();
    for (int unsigned round = 0; round < 2; round++) begin
      generating = 1'b1;
      software_running = 1'b1;
      for (int unsigned cycle = 0; cycle < cycles / 2; cycle++) begin
        @(negedge clk_i);
        if (cycle % PhaseCycles == 0) begin
          new_phase();
          $display("%s: round %0d, cycle %0d: %s", testname, round, cycle, progress());
        end
        if (cycle == cycles / 4) sweep_queue(listed_queue());
      end
      drain();
      check_counters();

      // One update per cycle from each source, all to one counter
      stream(1'b1, 1'b0);
      stream(1'b0, 1'b1);
      stream(1'b1, 1'b1);
      check_counters();

      // Gate the idle unit while updates wait, then wake it
      clk_en_i   = 1'b0;
      generating = 1'b1;
      repeat (5) begin
        @(negedge clk_i);
        check_quiet("with the clock enable low");
      end
      clk_en_i = 1'b1;
      repeat (50) @(negedge clk_i);
      drain();
      check_counters();

      if (round == 0) begin
        // Reset in traffic, then set the counters again from the first cycle
        generating = 1'b1;
        software_running = 1'b1;
        repeat (300) @(negedge clk_i);
        $display("%s: reset in traffic: %s", testname, progress());
        generating = 1'b0;
        software_running = 1'b0;
        reset_unit(3);
        set_counters();
      end
    end
    if (back_to_back == 0) fail("no back-to-back updates of one counter");
    if (handbacks == 0) fail("no release was given back");
    check_post_kinds();
    check_all_slots();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases of triggered operations
  // ---------------------------------------------------------------------------

  function automatic logic [QueueW-1:0] any_queue();
    return QueueW'($urandom());
  endfunction

  function automatic int unsigned post_on_queue(int unsigned index, count_t threshold,
                                                logic [QueueW-1:0] queue);
    trm_ctr_cmd_t cmd;
    cmd = make_post(index, threshold, queue);
    cmd_script.push_back(cmd);
    return cmd.cmd.local_addr[31:0];
  endfunction

  function automatic int unsigned post_to(int unsigned index, count_t threshold);
    return post_on_queue(index, threshold, any_queue());
  endfunction

  task automatic add_to(int unsigned index, count_t value);
    cmd_script.push_back(make_update(index, 1'b0, value));
  endtask

  task automatic set_to(int unsigned index, count_t value);
    cmd_script.push_back(make_update(index, 1'b1, value));
  endtask

  task automatic write_success(int unsigned index, count_t value);
    access (1'b1, reg_addr(index, OffSuccessLo), value[31:0]);
    access (1'b1, reg_addr(index, OffSuccessHi), value[63:32]);
    settle_registers();
  endtask

  // Posts out of threshold order racing adds and completions on one counter
  task automatic case_race();
    int unsigned rounds;
    rounds = 8;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned index;
      index = used_counter[round%UsedCounters];
      release_rate = 20 + 20 * (round % 5);
      set_to(index, 64'd0);
      settle("before the race");
      for (int unsigned step = 0; step < 60; step++) begin
        int unsigned pick;
        pick = $urandom_range(9);
        if (pick < 5) begin
          void'(post_to(index, model.success[index] + 64'($urandom_range(0, 24))));
        end else if (pick < 7) begin
          add_to(index, 64'($urandom_range(0, 2)));
        end else if (pick < 8) begin
          void'(post_to(index, 64'($urandom_range(0, 24))));
        end else begin
          cpl_script.push_back(make_cpl(index, 1'b1));
        end
        if (chance(30)) settle_scripts();
      end
      settle_scripts();
      flush_lists();
    end
    $display("%s: race done: %s", testname, progress());
  endtask

  // Equal thresholds posted before and during a release run keep posting order
  task automatic case_equal();
    int unsigned index;
    index = used_counter[1];
    release_rate = 30;
    set_to(index, 64'd0);
    settle("before equal thresholds");
    for (int unsigned i = 0; i < 12; i++) void'(post_to(index, 64'd5));
    for (int unsigned i = 0; i < 4; i++) void'(post_to(index, 64'd9));
    for (int unsigned i = 0; i < 3; i++) void'(post_to(index, 64'd3));
    settle_scripts();

    // Post during the run that the add starts
    add_to(index, 64'd5);
    for (int unsigned i = 0; i < 5; i++) void'(post_to(index, 64'd5));
    for (int unsigned i = 0; i < 3; i++) void'(post_to(index, 64'd9));
    settle_scripts();
    add_to(index, 64'd4);
    settle("after equal thresholds");
  endtask

  // One update crossing many thresholds releases them in threshold order
  task automatic case_cross();
    int unsigned index;
    int unsigned count;
    int unsigned order[$];
    longint unsigned longest_before;
    index = used_counter[2];
    count = (NumTriggered / 2 < 48) ? NumTriggered / 2 : 48;
    release_rate = 60;
    set_to(index, 64'd0);
    for (int unsigned i = 1; i <= count; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) void'(post_to(index, 64'(order[i])));
    for (int unsigned i = 0; i < count / 2; i++)
      void'(post_to(index, 64'($urandom_range(1, count))));
    settle("before the crossing update");
    longest_before = model.longest_run;
    add_to(index, 64'(count));
    settle("after the crossing update");
    if (model.longest_run < count) fail("the crossing update released too few");
    if (longest_before >= model.longest_run) fail("no run was longer than the crossing update");
  endtask

  // A set right after an add does not cancel what the add made due
  task automatic case_add_set();
    int unsigned index;
    index = used_counter[3];
    release_rate = 50;
    set_to(index, 64'd0);
    for (int unsigned i = 1; i <= 4; i++) void'(post_to(index, 64'(i)));
    settle("before add and set");
    add_to(index, 64'd4);
    set_to(index, 64'd0);
    settle("after add and set");

    // Again with completions, a set in between and a register write
    for (int unsigned i = 1; i <= 6; i++) void'(post_to(index, 64'(i)));
    settle_scripts();
    add_to(index, 64'd2);
    set_to(index, 64'd0);
    add_to(index, 64'd4);
    settle_scripts();
    repeat (3) cpl_script.push_back(make_cpl(index, 1'b1));
    set_to(index, 64'd1);
    settle("after completions and set");
    for (int unsigned i = 2; i <= 5; i++) void'(post_to(index, 64'(i)));
    settle_scripts();
    add_to(index, 64'd4);
    write_success(index, 64'd0);
    settle("after add and register write");
  endtask

  // A passed threshold releases at once only while nothing listed is due
  task automatic case_passed();
    int unsigned index;
    int unsigned id;
    int unsigned owed_before;
    index = used_counter[4];
    release_rate = 100;
    set_to(index, 64'd100);
    settle("before a passed threshold");
    id = post_to(index, 64'd50);
    settle("after a passed threshold");
    if (!released_at.exists(id)) begin
      fail("a post with a passed threshold was not released");
    end else if (released_at[id] - accepted_at[id] > ReleaseLatency) begin
      fail($sformatf("release at once took %0d cycles", released_at[id] - accepted_at[id]));
    end else begin
      $display("%s: released at once in %0d cycles", testname, released_at[id] - accepted_at[id]);
    end

    // A register write makes the head due without releasing it
    set_to(index, 64'd0);
    void'(post_to(index, 64'd5));
    settle("before the register write");
    write_success(index, 64'd10);
    void'(post_to(index, 64'd7));
    void'(post_to(index, 64'd3));
    owed_before = model.released;
    repeat (200) @(negedge clk_i);
    if (model.released != owed_before) fail("a post overtook a due head");
    if (model.lists[index].size() != 3) fail("the due head and the posts are not all listed");
    add_to(index, 64'd0);
    settle("after releasing the due head");

    // A post during a release run waits for the run
    set_to(index, 64'd0);
    for (int unsigned i = 1; i <= 16; i++) void'(post_to(index, 64'(i)));
    settle_scripts();
    add_to(index, 64'd16);
    void'(post_to(index, 64'd1));
    void'(post_to(index, 64'd2));
    settle("after posts during a run");
  endtask

  // A post released at once is answered at once, and its release passes a
  // list release of a queue that cannot take one
  task automatic case_answer();
    int unsigned index;
    int unsigned other;
    int unsigned listed_first;
    int unsigned at_once_id;
    int unsigned listed_id;
    release_rate = 100;
    index = used_counter[10];
    other = used_counter[11];
    set_to(index, 64'd100);
    set_to(other, 64'd0);
    settle("before closing a queue");

    // Close queue 4 with a list release due on it
    closed_until[4] = now + 100000;
    listed_first = post_on_queue(other, 64'd1, QueueW'(4));
    settle_posts();
    add_to(other, 64'd1);
    settle_scripts();
    repeat (RunCyclesPerNode * 4) @(negedge clk_i);
    if (model.owed_total_count() == 0) fail("no list release is due");
    at_once_id = post_on_queue(index, 64'd50, QueueW'(2));
    listed_id  = post_on_queue(other, 64'd1000, QueueW'(3));
    settle_scripts();
    repeat (ReleaseLatency) @(negedge clk_i);
    if (!done_at.exists(at_once_id)) begin
      fail("a post released at once was not answered beside a closed queue");
    end else if (!released_at.exists(at_once_id)
                 || released_at[at_once_id] - accepted_at[at_once_id] > ReleaseLatency) begin
      fail("a release at once waited behind a closed queue");
    end else begin
      $display("%s: answered in %0d cycles and released in %0d beside a closed queue", testname,
               done_at[at_once_id] - accepted_at[at_once_id],
               released_at[at_once_id] - accepted_at[at_once_id]);
    end
    if (!done_at.exists(listed_id)) fail("a listed post was not answered beside a closed queue");
    if (released_at.exists(listed_first)) fail("a release was sent to a closed queue");

    // Open the queue again
    closed_until[4] = now;
    settle("after opening the queue");
    if (!released_at.exists(listed_first)) fail("the held list release was not taken");
    add_to(other, 64'd1000);
    settle("after releasing the listed post");
  endtask

  // Every slot listed: completions still go at one a cycle, and slots freed by
  // releases take new posts
  task automatic case_exhaust();
    int unsigned taken;
    int unsigned start;
    int unsigned id;
    int unsigned near;
    flush_lists();
    for (int unsigned i = 0; i < UsedCounters; i++) set_to(used_counter[i], 64'd0);
    settle("before filling the slots");
    holding_releases = 1'b1;
    release_rate = 0;
    near = 0;
    for (int unsigned i = 0; i < NumTriggered; i++) begin
      void'(post_to(used_counter[i%UsedCounters], (i % UsedCounters == 1) ? 64'd5 : FarAhead));
      if (i % UsedCounters == 1) near++;
    end
    settle_posts();
    if (model.listed_total() != NumTriggered) fail("the slots are not all listed");

    // Completions go at one a cycle with every slot in use
    start = completions;
    for (int unsigned i = 0; i < 200; i++) cpl_script.push_back(make_cpl(used_counter[5], 1'b1));
    repeat (205) @(negedge clk_i);
    taken = completions - start;
    if (taken < 198)
      fail($sformatf("only %0d completions in 200 cycles with the slots full", taken));

    // Releases owed but not taken keep their slots, and taking them frees slots
    for (int unsigned i = 0; i < 5; i++) cpl_script.push_back(make_cpl(used_counter[1], 1'b1));
    repeat (100) @(negedge clk_i);
    if (model.owed_total_count() == 0) fail("nothing owed after the completions");
    id = post_to(used_counter[0], FarAhead);
    first_release_at = 0;
    holding_releases = 1'b0;
    release_rate = 100;
    settle_scripts();
    settle_posts();
    if (!accepted_at.exists(id) || accepted_at[id] <= first_release_at) begin
      fail("a post was not taken into a freed slot");
    end
    if (model.listed_total() != NumTriggered - near + 1) begin
      fail($sformatf("%0d posts listed after the releases", model.listed_total()));
    end
    flush_lists();
  endtask

  // Every slot waits in the release queue while the front end holds off, and
  // updates still go
  task automatic case_backpressure();
    int unsigned start;
    int unsigned taken;
    for (int unsigned i = 0; i < UsedCounters; i++) set_to(used_counter[i], 64'd0);
    settle("before filling the release queue");
    holding_releases = 1'b1;
    release_rate = 0;
    for (int unsigned i = 0; i < NumTriggered; i++) begin
      void'(post_to(used_counter[i%UsedCounters], 64'd1));
    end
    settle_posts();
    for (int unsigned i = 0; i < UsedCounters; i++) add_to(used_counter[i], 64'd1);
    settle_scripts();
    repeat (RunCyclesPerNode * NumTriggered) @(negedge clk_i);
    if (model.owed_total_count() != NumTriggered) fail("the slots are not all owed");
    if (!release_valid_o) fail("no release offered");
    $display("%s: %0d releases outstanding", testname, model.owed_total_count());

    // Updates still go while every slot waits
    start = completions;
    for (int unsigned i = 0; i < 200; i++) cpl_script.push_back(make_cpl(used_counter[7], 1'b1));
    repeat (205) @(negedge clk_i);
    taken = completions - start;
    if (taken < 198) fail($sformatf("only %0d completions with the release queue full", taken));

    // Drain with a slow front end
    holding_releases = 1'b0;
    release_rate = 30;
    settle("after the full release queue");
  endtask

  // A walk costs a fixed number of cycles for each node it passes, and other
  // posts and updates go on meanwhile
  task automatic case_walk();
    int unsigned index;
    int unsigned other;
    int unsigned nodes;
    int unsigned near_id;
    int unsigned far_id;
    int unsigned other_id;
    int unsigned start;
    int unsigned taken;
    longint unsigned near_cost;
    longint unsigned far_cost;
    longint unsigned per_node;
    index = used_counter[5];
    other = used_counter[6];
    nodes = (NumTriggered < 256) ? NumTriggered - 16 : 240;
    release_rate = 100;
    set_to(index, 64'd0);
    set_to(other, 64'd0);
    for (int unsigned i = 1; i <= nodes; i++) void'(post_to(index, 64'(10 * i)));
    settle("building the walked list");

    // Time a short and a long walk alone
    near_id = post_to(index, 64'd15);
    settle("after a short walk");
    far_id = post_to(index, 64'(10 * (nodes - 1) + 5));
    settle("after a long walk");
    near_cost = done_at[near_id] - accepted_at[near_id];
    far_cost  = done_at[far_id] - accepted_at[far_id];
    // The long walk also passes the node of the short one
    per_node  = (far_cost - near_cost) / longint'(nodes - 1);
    $display("%s: walk past 1 node %0d cycles, past %0d nodes %0d cycles, %0d cycles a node",
             testname, near_cost, nodes, far_cost, per_node);
    if (far_cost <= near_cost) fail("a long walk was not slower than a short one");
    if (far_cost - near_cost > longint'(WalkCyclesPerNode * (nodes - 1))) begin
      fail($sformatf("a walk took more than %0d cycles a node", WalkCyclesPerNode));
    end

    // Walk again while completions stream and another counter takes a post.
    // Reports carry only the queue, so the two posts take different queues.
    far_id   = post_on_queue(index, 64'(10 * (nodes - 2) + 5), QueueW'(0));
    other_id = post_on_queue(other, 64'd1000, QueueW'(1));
    settle_scripts();
    start = completions;
    for (int unsigned i = 0; i < 40; i++) begin
      cpl_script.push_back(make_cpl((i % 2 == 0) ? index : other, 1'b1));
    end
    repeat (41) @(negedge clk_i);
    taken = completions - start;
    if (done_at.exists(far_id)) fail("the walk ended before the traffic");
    if (taken < 40) fail($sformatf("only %0d completions in 40 cycles during a walk", taken));
    settle("after a walk in traffic");
    if (!done_at.exists(other_id) || done_at[other_id] >= done_at[far_id]) begin
      fail("a post of another counter waited for a walk");
    end
    flush_lists();
  endtask

  // Reset with lists, a walk, a run and releases outstanding
  task automatic case_reset();
    int unsigned walked;
    int unsigned ran;
    int unsigned id;
    walked = used_counter[8];
    ran = used_counter[9];
    set_to(walked, 64'd0);
    set_to(ran, 64'd0);
    settle("before the reset case");
    release_rate = 0;
    holding_releases = 1'b1;
    for (int unsigned i = 1; i <= NumTriggered / 4; i++) begin
      void'(post_to(walked, 64'(2 * i)));
      void'(post_to(ran, 64'(i)));
    end
    settle_posts();
    void'(post_to(walked, 64'(NumTriggered / 2 - 1)));
    add_to(ran, AllOnes);
    repeat (8) @(negedge clk_i);
    $display("%s: reset with %0d listed and %0d owed", testname, model.listed_total(),
             model.owed_total_count());
    reset_unit(2);

    // Set the counters in the first cycle, then use the emptied lists
    holding_releases = 1'b0;
    release_rate = 70;
    set_counters();
    set_to(walked, 64'd10);
    id = post_to(walked, 64'd0);
    void'(post_to(ran, model.success[ran] + 64'd1));
    settle("after the reset");
    if (!released_at.exists(id)) fail("a post after reset was not released at once");
    add_to(ran, 64'd1);
    settle("releasing after the reset");
  endtask

  // Every slot is accounted for: with the lists flushed and every release
  // back, all slots are free again and take a post each without a wait
  task automatic check_all_slots();
    int unsigned waits_before;
    flush_lists();
    if (slots_held != 0) fail($sformatf("%0d slots held after the flush", slots_held));
    if (answers_at_once != releases_at_once) begin
      fail($sformatf("%0d answers at once but %0d releases at once", answers_at_once,
                     releases_at_once));
    end
    set_to(used_counter[0], 64'd0);
    settle("before taking every slot");
    waits_before = post_waits;
    for (int unsigned i = 0; i < NumTriggered; i++) void'(post_to(used_counter[0], FarAhead));
    settle_posts();
    if (model.listed_total() != NumTriggered) fail("not every slot took a post");
    if (post_waits != waits_before) begin
      fail($sformatf("posts waited %0d cycles for slots", post_waits - waits_before));
    end
    flush_lists();
    if (slots_held != 0) fail($sformatf("%0d slots held at the end", slots_held));
    $display("%s: every slot taken and freed again", testname);
  endtask

  // A walk goes on while the walked counter takes adds, appends and
  // prepends, and another counter takes posts and releases its head
  task automatic case_walk_traffic();
    int unsigned index;
    int unsigned other;
    int unsigned nodes;
    int unsigned walked_id;
    int unsigned append_id;
    int unsigned prepend_id;
    int unsigned other_id;
    int unsigned first_other;
    index = used_counter[5];
    other = used_counter[6];
    nodes = NumTriggered / 2;
    release_rate = 100;
    set_to(index, 64'd100);
    set_to(other, 64'd0);
    for (int unsigned i = 1; i <= nodes; i++) void'(post_to(index, 64'(100 + 10 * i)));
    first_other = post_on_queue(other, 64'd2, QueueW'(9));
    settle("building the list for a walk in traffic");

    // Walk past most of the list, then change both counters behind it
    walked_id = post_on_queue(index, 64'(100 + 10 * (nodes - 1) + 5), QueueW'(1));
    add_to(index, 64'd3);
    set_to(index, 64'd102);
    append_id = post_on_queue(index, 64'(100 + 10 * nodes + 50), QueueW'(2));
    prepend_id = post_on_queue(index, 64'd105, QueueW'(3));
    other_id = post_on_queue(other, 64'd1, QueueW'(4));
    add_to(other, 64'd2);
    add_to(index, 64'd1);
    settle("after a walk in traffic");
    if (!done_at.exists(append_id) || !done_at.exists(prepend_id) || !done_at.exists(walked_id)) begin
      fail("a post of the walk in traffic was not answered");
    end else begin
      if (done_at[append_id] >= done_at[walked_id]) fail("an append waited for the walk");
      if (done_at[prepend_id] >= done_at[walked_id]) fail("a prepend waited for the walk");
      $display("%s: walk answered after %0d cycles, append after %0d, prepend after %0d", testname,
               done_at[walked_id] - accepted_at[walked_id], done_at[append_id] - accepted_at[append_id],
               done_at[prepend_id] - accepted_at[prepend_id]);
    end
    if (!released_at.exists(first_other) || !released_at.exists(other_id)) begin
      fail("the other counter did not release during the walk");
    end else if (released_at[other_id] >= done_at[walked_id]) begin
      fail("a head release of another counter waited for the walk");
    end

    // Releases of the walked counter wait for the link, then run to the end
    add_to(index, 64'(10 * nodes));
    settle("after releasing the walked list");
    if (model.lists[index].size() != 1) fail("the walked list did not release up to its tail");
    flush_lists();
  endtask

  // A long list, an update that makes many of its nodes due, and another
  // queue that keeps posting into its middle: the due nodes leave within one
  // walk and their run
  task automatic case_long_walk();
    int unsigned index;
    int unsigned nodes;
    int unsigned due;
    int unsigned ids[$];
    longint unsigned added_at;
    longint unsigned last_due;
    longint unsigned bound;
    index = used_counter[7];
    nodes = (NumTriggered >= 1024) ? 640 : NumTriggered - 24;
    due = (NumTriggered >= 1024) ? 100 : 10;
    release_rate = 100;
    set_to(index, 64'd0);
    for (int unsigned i = 1; i <= nodes; i++) ids.push_back(post_on_queue(index, 64'(10 * i), QueueW'(6)));
    settle("building a long list");

    // Walks of queue 7 into the middle, with the update among them
    for (int unsigned i = 0; i < 8; i++) begin
      void'(post_on_queue(index, 64'(10 * (nodes / 2 + i) + 5), QueueW'(7)));
      if (i == 1) add_to(index, 64'(10 * due));
    end
    added_at = 0;
    while (added_at == 0) begin
      @(negedge clk_i);
      if (model.success[index] == 64'(10 * due)) added_at = now;
    end
    settle("after the walks into a long list");
    last_due = 0;
    for (int unsigned i = 0; i < due; i++) begin
      if (!released_at.exists(ids[i])) fail("a due node was not released");
      else if (released_at[ids[i]] > last_due) last_due = released_at[ids[i]];
    end
    bound = longint'(WalkCyclesPerNode * (nodes + 8) + 64 + RunCyclesPerNode * due);
    $display("%s: %0d due nodes of a list of %0d released within %0d cycles of the update, bound %0d",
             testname, due, nodes, last_due - added_at, bound);
    if (last_due - added_at > bound) fail("due nodes waited longer than one walk and their run");
    flush_lists();
  endtask

  // Sweep a queue whose posts sit in a list that another queue's post walks
  task automatic case_sweep_walk();
    int unsigned index;
    int unsigned other;
    int unsigned nodes;
    int unsigned walked_id;
    int unsigned cancelled_before;
    index = used_counter[8];
    other = used_counter[9];
    nodes = NumTriggered / 2;
    release_rate = 100;
    set_to(index, 64'd0);
    set_to(other, 64'd0);
    for (int unsigned i = 1; i <= nodes; i++) begin
      void'(post_on_queue(index, 64'(10 * i), QueueW'((i % 3 == 0) ? 5 : 6)));
    end
    for (int unsigned i = 1; i <= 4; i++) void'(post_on_queue(other, 64'(i * 100), QueueW'(5)));
    settle("building the list to sweep");

    // Walk the list with a post of queue 6, and sweep queue 5 meanwhile
    walked_id = post_on_queue(index, 64'(10 * (nodes - 1) + 5), QueueW'(6));
    settle_scripts();
    cancelled_before = model.cancelled;
    sweep_queue(QueueW'(5));
    settle("after the sweep");
    if (model.cancelled - cancelled_before != nodes / 3 + 4) begin
      fail($sformatf("%0d posts cancelled, expected %0d", model.cancelled - cancelled_before,
                     nodes / 3 + 4));
    end
    if (!done_at.exists(walked_id) || done_at[walked_id] <= sweep_started_at) begin
      fail("the walk ended before the sweep began");
    end

    // A later count on both counters releases nothing of the swept queue
    add_to(index, 64'(10 * nodes + 10));
    add_to(other, 64'd1000);
    settle("after releasing the swept lists");
    flush_lists();
  endtask

  // Sweep a queue while release runs on the same counter take its slots, both
  // from an add ahead of the sweep and from adds that meet its locks. The
  // case is run again until both have been seen, up to a few rounds.
  task automatic case_sweep_run();
    int unsigned index;
    int unsigned nodes;
    int unsigned skips_before;
    int unsigned refusals_before;
    index = used_counter[10];
    nodes = NumTriggered / 2;
    release_rate = 100;
    skips_before = sweep_skips;
    refusals_before = lock_refusals;
    for (int unsigned round = 0; round < 6; round++) begin
      if (round >= 2 && sweep_skips != skips_before && lock_refusals != refusals_before) break;
      set_to(index, 64'd0);
      for (int unsigned i = 1; i <= nodes; i++) begin
        void'(post_on_queue(index, 64'(10 * i), QueueW'((i % 2 == 0) ? 5 : 6)));
      end
      settle("building the list for a sweep beside runs");

      // Start a long run, then sweep while adds keep crossing thresholds
      add_to(index, 64'(10 * nodes / 2));
      fork
        sweep_queue(QueueW'(5));
        begin
          wait (sweep_requested);
          while (sweep_requested) begin
            repeat ($urandom_range(3, 24)) @(negedge clk_i);
            if (sweep_requested) add_to(index, 64'(10 * $urandom_range(1, 2)));
          end
        end
      join
      settle("after the sweep beside runs");
      $display("%s: round %0d, %0d swept slots left their list before the lock, %0d locks met %s",
               testname, round, sweep_skips - skips_before, lock_refusals - refusals_before,
               "a busy counter");
      flush_lists();
    end
    if (sweep_skips == skips_before) fail("no swept slot was released by a run before its lock");
    if (lock_refusals == refusals_before) fail("no lock met an update ahead of it");
  endtask

  // Posts that wait for the walker keep posting order against later posts
  // with the same threshold, with or without an update between them
  task automatic case_walker_order();
    int unsigned index;
    int unsigned other;
    int unsigned nodes;
    int unsigned walk_id;
    int unsigned first_id;
    int unsigned second_id;
    index = used_counter[2];
    other = used_counter[3];
    nodes = NumTriggered / 2;
    release_rate = 100;
    for (int round = 0; round < 2; round++) begin
      set_to(index, 64'd0);
      set_to(other, 64'd0);
      for (int unsigned i = 1; i <= nodes; i++) begin
        void'(post_on_queue(other, 64'(10 * i), QueueW'(8)));
      end
      void'(post_on_queue(index, 64'd1, QueueW'(0)));
      void'(post_on_queue(index, 64'd2, QueueW'(0)));
      settle("building the lists for walker order");

      // Keep the walker busy on the other counter
      walk_id = post_on_queue(other, 64'(10 * (nodes - 1) + 5), QueueW'(2));
      first_id = post_on_queue(index, 64'd1, QueueW'(1));
      if (round == 0) add_to(index, 64'd1);
      second_id = post_on_queue(index, 64'd1, QueueW'(1));
      settle_posts();
      if (round == 1) add_to(index, 64'd1);
      settle("after equal thresholds behind the walker");
      if (!done_at.exists(first_id) || !done_at.exists(walk_id)
          || done_at[first_id] <= done_at[walk_id]) begin
        fail("the first post did not wait for the walker");
      end
      if (!released_at.exists(first_id) || !released_at.exists(second_id)) begin
        fail("an equal threshold behind the walker was not released");
      end else if (released_at[second_id] <= released_at[first_id]) begin
        fail("a later equal threshold overtook a post waiting for the walker");
      end else begin
        $display("%s: round %0d, equal thresholds released %0d cycles apart in posting order",
                 testname, round, released_at[second_id] - released_at[first_id]);
      end
      flush_lists();
    end
  endtask

  task automatic run_directed();
    release_rate = 100;
    same_counter_rate = 0;
    handback_rate = 0;
    close_rate = 0;
    set_counters();
    for (int unsigned i = 0; i < UsedCounters; i++) set_to(used_counter[i], 64'd0);
    settle("at the start");
    $display("%s: posts out of threshold order racing updates", testname);
    case_race();
    $display("%s: equal thresholds during a release run", testname);
    case_equal();
    $display("%s: one update crossing many thresholds", testname);
    case_cross();
    $display("%s: add then set", testname);
    case_add_set();
    $display("%s: passed thresholds", testname);
    case_passed();
    $display("%s: post released at once beside a held list release", testname);
    case_answer();
    $display("%s: slot exhaustion", testname);
    case_exhaust();
    $display("%s: every slot in the release queue", testname);
    case_backpressure();
    $display("%s: walk cost and traffic during a walk", testname);
    case_walk();
    $display("%s: walk in traffic", testname);
    case_walk_traffic();
    $display("%s: long walk and due releases", testname);
    case_long_walk();
    $display("%s: sweep beside a walk", testname);
    case_sweep_walk();
    $display("%s: sweep beside release runs", testname);
    case_sweep_run();
    $display("%s: posting order behind the walker", testname);
    case_walker_order();
    $display("%s: reset with lists, a walk and a run", testname);
    case_reset();
    check_counters();
    check_post_kinds();
    check_all_slots();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("testname=%s", testname)) testname = "tb_trm_counter";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("%s: %0d cycles, %0d counters, %0d trigger slots", testname, cycles, NumCounters,
             NumTriggered);
    model = new();
    errors = 0;
    now = 0;
    last_progress = 0;
    busy_until = 0;
    generating = 1'b0;
    software_running = 1'b0;
    stream_cpl = 1'b0;
    stream_cmd = 1'b0;
    resetting = 1'b0;
    holding_releases = 1'b0;
    clk_en_i = 1'b1;
    cpl_valid_i = 1'b0;
    cpl_i = '0;
    ctr_cmd_valid_i = 1'b0;
    ctr_cmd_i = '0;
    reg_req_valid_i = 1'b0;
    reg_req_i = '0;
    release_ready_i = 1'b0;
    rel_open_i = '1;
    slot_return_valid_i = 1'b0;
    slot_return_i = '0;
    sweep_valid_i = 1'b0;
    sweep_queue_i = '0;
    slots_held = 0;
    freeing = 0;
    handback_rate = 0;
    close_rate = 0;
    answers_at_once = 0;
    releases_at_once = 0;
    handbacks = 0;
    sweeping = 1'b0;
    sweep_requested = 1'b0;
    sweep_finished = 1'b0;
    swept_queue = '0;
    for (int unsigned q = 0; q < NumQueues; q++) closed_until[q] = 0;
    completions = 0;
    commands = 0;
    posts = 0;
    reg_done = 0;
    back_to_back = 0;
    last_update = 0;
    post_waits = 0;
    sweep_skips = 0;
    lock_refusals = 0;
    first_release_at = 0;
    next_id = 1;
    // Pick distinct counters, the last one among them
    for (int unsigned i = 0; i < UsedCounters; i++) begin
      bit taken;
      do begin
        used_counter[i] = (i == 0) ? NumCounters - 1 : $urandom_range(NumCounters - 2);
        taken = 1'b0;
        for (int unsigned j = 0; j < i; j++) if (used_counter[j] == used_counter[i]) taken = 1'b1;
      end while (taken);
    end
    last_index = used_counter[0];
    new_phase();
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    check_quiet("in reset");
    rst_ni = 1'b1;

    if ($test$plusargs("directed")) begin
      run_directed();
    end else begin
      run_random();
    end

    $display("%s: done: %s", testname, progress());
    if (errors == 0) begin
      $display("PASS %s", testname);
      $finish;
    end else begin
      $display("FAIL %s %0d errors", testname, errors);
      $fatal(1);
    end
  end

endmodule
