// Counter unit testbench

module tb_trm_counter;
  import trm_pkg::*;

  localparam int unsigned PhaseCycles = 1000;
  localparam int unsigned WatchdogCycles = 2000;
  localparam int unsigned UsedCounters = 12;
  localparam int unsigned StreamCycles = 400;
  localparam int unsigned PipelineCycles = 2;

  // Register offsets of a counter, as the specification lists them
  localparam logic [3:0] OffSuccessLo = 4'h0;
  localparam logic [3:0] OffSuccessHi = 4'h4;
  localparam logic [3:0] OffFailureLo = 4'h8;
  localparam logic [3:0] OffFailureHi = 4'hC;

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
  logic post_done_valid_o;
  logic post_done_ready_i;
  logic [QueueW-1:0] post_done_queue_o;
  logic release_valid_o;
  logic release_ready_i;
  trm_release_t release_o;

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
      .post_done_valid_o(post_done_valid_o),
      .post_done_ready_i(post_done_ready_i),
      .post_done_queue_o(post_done_queue_o),
      .release_valid_o  (release_valid_o),
      .release_ready_i  (release_ready_i),
      .release_o        (release_o)
  );

  // ---------------------------------------------------------------------------
  // Model of the counters and of the register halves
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic        write;
    logic [19:0] addr;
    logic [31:0] wdata;
    logic        check;
    logic [31:0] expect_rdata;
    logic        expect_error;
  } reg_op_t;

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

  logic [63:0] success[NumCounters];
  logic [63:0] failure[NumCounters];
  int unsigned used_counter[UsedCounters];
  bit held_valid;
  logic [19:0] held_addr;
  logic [31:0] held_low;
  bit capture_valid;
  logic [19:0] capture_addr;
  logic [31:0] capture_high;
  reg_op_t reg_ops[$];
  reg_op_t reg_inflight[$];
  logic [QueueW-1:0] posts_open[$];

  int unsigned cpl_rate;
  int unsigned cmd_rate;
  int unsigned post_ready_rate;
  int unsigned same_counter_rate;

  int unsigned completions;
  int unsigned commands;
  int unsigned posts;
  int unsigned reg_done;
  int unsigned back_to_back;
  int unsigned last_index;
  longint unsigned last_update;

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

  task automatic model_completion(trm_cpl_t cpl);
    int unsigned index;
    completions++;
    if (!cpl.counter.enable) return;
    index = int'(cpl.counter.index);
    if (index >= NumCounters) return;
    note_update(index);
    if (cpl.status == ST_OK) begin
      success[index] = success[index] + 64'd1;
    end else begin
      failure[index] = failure[index] + 64'd1;
    end
  endtask

  task automatic model_command(trm_ctr_cmd_t cmd);
    int unsigned index;
    logic [63:0] value;
    index = int'(cmd.cmd.counter.index);
    value = cmd.cmd.payload[63:0];
    case (cmd.kind)
      CTR_CMD_POST: begin
        posts++;
        posts_open.push_back(cmd.queue);
      end
      CTR_CMD_ADD: begin
        commands++;
        if (index < NumCounters) begin
          note_update(index);
          success[index] = success[index] + value;
        end
      end
      CTR_CMD_SET: begin
        commands++;
        if (index < NumCounters) begin
          note_update(index);
          success[index] = value;
        end
      end
      default: ;
    endcase
  endtask

  function automatic logic [63:0] counter_value(int unsigned index, bit is_failure);
    return is_failure ? failure[index] : success[index];
  endfunction

  // Apply one accepted register access and work out its read value
  task automatic model_register(inout reg_op_t op);
    int unsigned index;
    bit is_failure;
    bit high;
    logic [19:0] low_addr;
    index = int'(op.addr) / 16;
    is_failure = op.addr[3];
    high = op.addr[2];
    low_addr = op.addr & ~20'h4;
    op.expect_error = (index >= NumCounters) || (op.addr[1:0] != 2'b00);
    op.expect_rdata = '0;
    if (op.expect_error) return;
    if (!op.write) begin
      if (!high) begin
        op.expect_rdata = counter_value(index, is_failure) [31:0];
        capture_valid = 1'b1;
        capture_addr = low_addr;
        capture_high = counter_value(index, is_failure) [63:32];
      end else if (capture_valid && capture_addr == low_addr) begin
        op.expect_rdata = capture_high;
        capture_valid   = 1'b0;
      end else begin
        op.expect_rdata = counter_value(index, is_failure) [63:32];
      end
      return;
    end
    if (!high) begin
      held_valid = 1'b1;
      held_addr  = low_addr;
      held_low   = op.wdata;
      return;
    end
    begin
      logic [63:0] value;
      value = counter_value(index, is_failure);
      value[63:32] = op.wdata;
      if (held_valid && held_addr == low_addr) value[31:0] = held_low;
      held_valid = 1'b0;
      if (is_failure) failure[index] = value;
      else success[index] = value;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks, in the order of the unit's acceptance
  // ---------------------------------------------------------------------------

  function automatic int unsigned pick_counter();
    if (chance(same_counter_rate)) return last_index;
    return used_counter[$urandom_range(UsedCounters-1)];
  endfunction

  function automatic logic [63:0] random_value();
    case ($urandom_range(
        3
    ))
      0: return 64'($urandom_range(3));
      1: return {32'h0, $urandom()};
      2: return {32'hffff_ffff, $urandom()};
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic trm_cpl_t random_cpl();
    trm_cpl_t cpl;
    cpl = '0;
    cpl.event_type = EV_COMPLETION;
    cpl.opcode = trm_opcode_e'($urandom_range(1, 5));
    cpl.status = chance(70) ? ST_OK : trm_status_e'($urandom_range(1, 13));
    cpl.queue = QueueW'($urandom());
    cpl.ring_index = 16'($urandom());
    cpl.counter.enable = chance(90);
    cpl.counter.index = 11'(pick_counter());
    cpl.event_queue = 8'($urandom());
    cpl.length = $urandom();
    return cpl;
  endfunction

  function automatic trm_ctr_cmd_t random_cmd();
    trm_ctr_cmd_t cmd;
    cmd = '0;
    case ($urandom_range(
        9
    ))
      0, 1: cmd.kind = CTR_CMD_POST;
      2: cmd.kind = CTR_CMD_SET;
      default: cmd.kind = CTR_CMD_ADD;
    endcase
    cmd.cmd.opcode = (cmd.kind == CTR_CMD_SET) ? OP_CTR_SET : OP_CTR_ADD;
    cmd.cmd.counter.enable = 1'b0;
    cmd.cmd.counter.index = 11'(pick_counter());
    cmd.cmd.payload[63:0] = random_value();
    cmd.cmd.payload[PayThresholdLsb+:64] = random_value();
    cmd.queue = QueueW'($urandom());
    cmd.ring_index = 16'($urandom());
    return cmd;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && !resetting) begin
      if (cpl_valid_i && cpl_ready_o) begin
        model_completion(cpl_i);
        last_progress = now;
      end
      if (ctr_cmd_valid_i && ctr_cmd_ready_o) begin
        model_command(ctr_cmd_i);
        last_progress = now;
      end

      // Register accesses, ordered after updates of the same cycle
      if (reg_req_valid_i && reg_req_ready_o) begin
        reg_op_t op;
        op = reg_ops.pop_front();
        model_register(op);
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

      // Every post is answered once, in order, and nothing is released
      if (post_done_valid_o && post_done_ready_i) begin
        last_progress = now;
        if (posts_open.size() == 0) begin
          fail("post done with no post");
        end else begin
          logic [QueueW-1:0] queue;
          queue = posts_open.pop_front();
          if (post_done_queue_o !== queue) begin
            fail($sformatf("post done for queue %0d, expected %0d", post_done_queue_o, queue));
          end
        end
      end
      if (release_valid_o !== 1'b0) fail("a release appeared");
      if (err_o !== '0) fail("unexpected error report");

      // Drive the next cycle
      if (!cpl_valid_i || cpl_ready_o) begin
        cpl_valid_i <= generating && (stream_cpl || chance(cpl_rate));
        cpl_i <= random_cpl();
      end
      if (!ctr_cmd_valid_i || ctr_cmd_ready_o) begin
        ctr_cmd_valid_i <= generating && (stream_cmd || chance(cmd_rate));
        ctr_cmd_i <= random_cmd();
        if (stream_cmd) begin
          trm_ctr_cmd_t cmd;
          cmd = random_cmd();
          cmd.kind = CTR_CMD_ADD;
          ctr_cmd_i <= cmd;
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
      post_done_ready_i <= chance(post_ready_rate);
      release_ready_i   <= chance(50);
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

  // Count cycles between edges, so that every check at an edge sees one value
  always @(negedge clk_i) begin
    now++;
    if (rst_ni && !resetting) begin
      bit busy;
      busy = (posts_open.size() != 0) || (reg_inflight.size() != 0) || (busy_until >= now);
      if (busy && idle_o) fail("idle with work in the pipeline");
      if ((posts_open.size() != 0 || reg_inflight.size() != 0)
          && now - last_progress > longint'(WatchdogCycles)) begin
        $display("FAIL %s no progress for %0d cycles", testname, WatchdogCycles);
        $fatal(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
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

  task automatic drain();
    int unsigned waited;
    generating = 1'b0;
    software_running = 1'b0;
    post_ready_rate = 100;
    settle_registers();
    waited = 0;
    while ((posts_open.size() != 0 || !idle_o) && waited < 1000) begin
      @(negedge clk_i);
      waited++;
    end
    if (posts_open.size() != 0 || !idle_o) fail("posts outstanding or busy after draining");
  endtask

  task automatic check_quiet(string when);
    if (cpl_ready_o || ctr_cmd_ready_o || reg_req_ready_o || reg_rsp_valid_o || post_done_valid_o
        || release_valid_o) begin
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
    held_valid = 1'b0;
    capture_valid = 1'b0;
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
    post_ready_rate = 20 + 25 * $urandom_range(3);
    same_counter_rate = 20 * $urandom_range(4);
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
        "%0d completions, %0d commands, %0d posts, %0d back to back, %0d registers",
        completions,
        commands,
        posts,
        back_to_back,
        reg_done
    );
  endfunction

  initial begin
    if (!$value$plusargs("testname=%s", testname)) testname = "tb_trm_counter";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("%s: %0d cycles, %0d counters", testname, cycles, NumCounters);
    errors = 0;
    now = 0;
    last_progress = 0;
    busy_until = 0;
    generating = 1'b0;
    software_running = 1'b0;
    stream_cpl = 1'b0;
    stream_cmd = 1'b0;
    resetting = 1'b0;
    clk_en_i = 1'b1;
    cpl_valid_i = 1'b0;
    cpl_i = '0;
    ctr_cmd_valid_i = 1'b0;
    ctr_cmd_i = '0;
    reg_req_valid_i = 1'b0;
    reg_req_i = '0;
    post_done_ready_i = 1'b0;
    release_ready_i = 1'b0;
    held_valid = 1'b0;
    capture_valid = 1'b0;
    completions = 0;
    commands = 0;
    posts = 0;
    reg_done = 0;
    back_to_back = 0;
    last_update = 0;
    for (int unsigned i = 0; i < UsedCounters; i++) begin
      used_counter[i] = (i == 0) ? NumCounters - 1 : $urandom_range(NumCounters - 2);
    end
    last_index = used_counter[0];
    new_phase();
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    check_quiet("in reset");
    rst_ni = 1'b1;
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

    $display("%s: done: %s", testname, progress());
    if (back_to_back == 0) fail("no back-to-back updates of one counter");
    if (errors == 0) begin
      $display("PASS %s", testname);
      $finish;
    end else begin
      $display("FAIL %s %0d errors", testname, errors);
      $fatal(1);
    end
  end

endmodule
