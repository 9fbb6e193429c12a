// Event unit testbench

module tb_trm_event;
  import trm_pkg::*;

  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned ControlCycles = 400;
  localparam int unsigned QuietCycles = 3000;
  localparam int unsigned WatchdogCycles = 4000;
  localparam int unsigned DrainCycles = 40000;
  localparam int unsigned UsedQueues = 8;
  localparam int unsigned RateCycles = 2000;
  localparam int unsigned RateRingSize = 12;
  localparam int unsigned RateLatency = 15;
  localparam int unsigned PrescaleCycles = 256;
  localparam int unsigned HoldoffSlack = 4;
  localparam longint unsigned IrqDelay = 2;
  localparam longint unsigned ErrDelay = 1;
  localparam logic [AddrW-1:0] ErrorBase = 64'h0000_00e0_0000_0000;

  // Register offsets of an event queue, as the specification lists them
  localparam logic [5:0] OffBaseLo = 6'h00;
  localparam logic [5:0] OffBaseHi = 6'h04;
  localparam logic [5:0] OffSize = 6'h08;
  localparam logic [5:0] OffConsumer = 6'h0C;
  localparam logic [5:0] OffProducer = 6'h10;
  localparam logic [5:0] OffThreshold = 6'h14;
  localparam logic [5:0] OffHoldoff = 6'h18;
  localparam logic [5:0] OffControl = 6'h1C;
  localparam logic [5:0] OffOverflowCount = 6'h20;
  localparam logic [5:0] OffStatus = 6'h24;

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
  logic ev_req_valid_o;
  logic ev_req_ready_i;
  trm_wr_req_t ev_req_o;
  logic ev_data_valid_o;
  logic ev_data_ready_i;
  trm_wr_data_t ev_data_o;
  logic ev_rsp_valid_i;
  logic ev_rsp_ready_o;
  trm_wr_rsp_t ev_rsp_i;
  logic [NumEventQueues-1:0] irq_o;

  trm_clk_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (unit_clk)
  );

  trm_event u_dut (
      .clk_i          (unit_clk),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .idle_o         (idle_o),
      .err_o          (err_o),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_o      (reg_rsp_o),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_ready_o    (cpl_ready_o),
      .cpl_i          (cpl_i),
      .ev_req_valid_o (ev_req_valid_o),
      .ev_req_ready_i (ev_req_ready_i),
      .ev_req_o       (ev_req_o),
      .ev_data_valid_o(ev_data_valid_o),
      .ev_data_ready_i(ev_data_ready_i),
      .ev_data_o      (ev_data_o),
      .ev_rsp_valid_i (ev_rsp_valid_i),
      .ev_rsp_ready_o (ev_rsp_ready_o),
      .ev_rsp_i       (ev_rsp_i),
      .irq_o          (irq_o)
  );

  // ---------------------------------------------------------------------------
  // Model of the event queues
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [AddrW-1:0] base;
    int unsigned      size;
    logic [15:0]      consumer;
    logic [15:0]      producer;
    logic [15:0]      threshold;
    logic [15:0]      holdoff;
    bit               enable;
    bit               irq_enable;
    int unsigned      overflow_count;
    bit               overflow;
    // interrupt moderation
    int unsigned      pending;
    bit               timer_running;
    longint unsigned  timer_start;
  } ring_t;

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] data;
    int unsigned      queue;
    int unsigned      source;
    bit               queue_level;
  } write_t;

  typedef struct packed {
    logic        write;
    logic [19:0] addr;
    logic [31:0] wdata;
    logic        check;
    logic [31:0] expect_rdata;
    logic        expect_error;
  } reg_op_t;

  typedef struct packed {
    int unsigned     queue;
    int unsigned     source;
    logic [1:0]      resp;
    longint unsigned due;
  } response_t;

  string testname;
  int unsigned cycles;
  int unsigned errors;
  longint unsigned now;
  longint unsigned last_progress;
  bit generating;
  bit rate_mode;
  int unsigned rate_queue;
  bit resetting;
  bit software_running;
  int paused_queue;
  bit holding_responses;
  trm_cpl_t directed_cpls[$];
  int unsigned closed_responses;

  ring_t rings[NumEventQueues];
  int unsigned used_queue[UsedQueues];
  write_t expected_writes[$];
  trm_wr_req_t req_seen[$];
  trm_wr_data_t data_seen[$];
  response_t responses[$];
  int unsigned writes_open;
  int unsigned open_of_queue[int unsigned];
  response_t landed[$];
  longint unsigned err_due[$];
  int unsigned err_queue[$];
  reg_op_t reg_ops[$];
  reg_op_t reg_inflight[$];
  int unsigned reg_done;

  // Rates of the current phase, in percent
  int unsigned cpl_rate;
  int unsigned req_ready_rate;
  int unsigned data_ready_rate;
  int unsigned max_latency;

  // Statistics
  int unsigned events_written;
  int unsigned events_dropped;
  int unsigned events_overflowed;
  int unsigned irq_threshold_count;
  int unsigned irq_holdoff_count;
  int unsigned consumer_writes;
  int unsigned ring_restarts;
  int unsigned enable_rewrites;
  int unsigned queue_level_waits;

  task automatic fail(string message);
    errors++;
    $error("%s: cycle %0d: %s", testname, now, message);
  endtask

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [19:0] reg_addr(int unsigned queue, logic [5:0] offset);
    return 20'(queue * 64) | 20'(offset);
  endfunction

  // The event line as the specification lays it out, byte by byte
  function automatic logic [DataW-1:0] event_line(trm_cpl_t cpl, bit phase);
    logic [7:0] bytes[64];
    logic [DataW-1:0] line;
    bit full;
    full = (cpl.event_type == EV_COMPLETION);
    foreach (bytes[i]) bytes[i] = 8'h00;
    bytes[0] = 8'(cpl.event_type);
    bytes[2] = 8'(cpl.status);
    bytes[4] = 8'(cpl.queue);
    bytes[5] = 8'(16'(cpl.queue) >> 8);
    bytes[6] = cpl.ring_index[7:0];
    bytes[7] = cpl.ring_index[15:8];
    if (full) begin
      bytes[3]  = 8'(cpl.opcode);
      bytes[8]  = cpl.dest[7:0];
      bytes[9]  = cpl.dest[15:8];
      bytes[10] = cpl.counter[7:0];
      bytes[11] = cpl.counter[15:8];
      for (int unsigned i = 0; i < 4; i++) bytes[12+i] = cpl.length[8*i+:8];
      for (int unsigned i = 0; i < 8; i++) bytes[16+i] = cpl.local_addr[8*i+:8];
      for (int unsigned i = 0; i < 8; i++) bytes[24+i] = cpl.remote_addr[8*i+:8];
    end
    bytes[63][7] = phase;
    foreach (bytes[i]) line[8*i+:8] = bytes[i];
    return line;
  endfunction

  function automatic logic [1:0] host_resp(logic [AddrW-1:0] addr);
    if (addr >= ErrorBase && addr < ErrorBase + 64'h1_0000_0000) begin
      return ((addr >> 6) % 3 == 0) ? AxiDecErr : AxiSlvErr;
    end
    return AxiOkay;
  endfunction

  // Tell whether an event of the command queue is not yet answered
  function automatic bit earlier_open(int unsigned source);
    if (open_of_queue.exists(source) && open_of_queue[source] != 0) return 1'b1;
    foreach (expected_writes[i]) if (expected_writes[i].source == source) return 1'b1;
    return 1'b0;
  endfunction

  // A queue error or disabled event leaves only once every earlier event of
  // its command queue is answered
  task automatic check_queue_level(int unsigned index, string part);
    write_t write;
    int unsigned open;
    if (index >= expected_writes.size()) return;
    write = expected_writes[index];
    open  = open_of_queue.exists(write.source) ? open_of_queue[write.source] : 0;
    if (write.queue_level && open != 0) begin
      fail($sformatf(
           "%s of the queue-level event of queue %0d at %h left with %0d earlier events unanswered",
           part,
           write.source,
           write.addr,
           open
           ));
    end
  endtask

  // Apply one accepted completion to the rings
  task automatic model_completion(trm_cpl_t cpl);
    int unsigned queue;
    bit needs_event;
    queue = int'(cpl.event_queue);
    needs_event = (cpl.event_type != EV_COMPLETION) || (cpl.status != ST_OK)
                  || cpl.event_on_success;
    if (!needs_event) return;
    if (queue >= NumEventQueues || !rings[queue].enable) begin
      events_dropped++;
      return;
    end
    if (16'(rings[queue].producer - rings[queue].consumer) >= 16'(1 << rings[queue].size)) begin
      rings[queue].overflow = 1'b1;
      if (rings[queue].overflow_count != 32'hffff_ffff) rings[queue].overflow_count++;
      events_overflowed++;
      return;
    end
    begin
      write_t write;
      int unsigned slot;
      bit phase;
      slot = int'(rings[queue].producer) % (1 << rings[queue].size);
      phase = ((int'(rings[queue].producer) >> rings[queue].size) % 2) == 0;
      write.addr = rings[queue].base + 64 * AddrW'(slot);
      write.data = event_line(cpl, phase);
      write.queue = queue;
      write.source = int'(cpl.queue);
      write.queue_level = (cpl.event_type != EV_COMPLETION);
      if (write.queue_level && earlier_open(write.source)) queue_level_waits++;
      expected_writes.push_back(write);
      rings[queue].producer++;
    end
  endtask

  // Apply one accepted register access and work out its read value
  task automatic model_register(inout reg_op_t op);
    int unsigned queue;
    logic [5:0] offset;
    queue = int'(op.addr) / 64;
    offset = op.addr[5:0];
    op.expect_error = 1'b0;
    op.expect_rdata = '0;
    if (queue >= NumEventQueues || !(offset inside {OffBaseLo, OffBaseHi, OffSize, OffConsumer,
        OffProducer, OffThreshold, OffHoldoff, OffControl, OffOverflowCount, OffStatus})) begin
      op.expect_error = 1'b1;
      return;
    end
    if (!op.write) begin
      case (offset)
        OffBaseLo: op.expect_rdata = {rings[queue].base[31:6], 6'b0};
        OffBaseHi: op.expect_rdata = rings[queue].base[63:32];
        OffSize: op.expect_rdata = 32'(rings[queue].size);
        OffConsumer: op.expect_rdata = 32'(rings[queue].consumer);
        OffProducer: op.expect_rdata = 32'(rings[queue].producer);
        OffThreshold: op.expect_rdata = 32'(rings[queue].threshold);
        OffHoldoff: op.expect_rdata = 32'(rings[queue].holdoff);
        OffControl: op.expect_rdata = {30'b0, rings[queue].irq_enable, rings[queue].enable};
        OffOverflowCount: op.expect_rdata = rings[queue].overflow_count;
        default: op.expect_rdata = 32'(rings[queue].overflow);
      endcase
      return;
    end
    case (offset)
      OffBaseLo: rings[queue].base[31:6] = op.wdata[31:6];
      OffBaseHi: rings[queue].base[63:32] = op.wdata;
      OffSize: rings[queue].size = int'(op.wdata[3:0]);
      OffConsumer: begin
        rings[queue].consumer = op.wdata[15:0];
        consumer_writes++;
      end
      OffThreshold: rings[queue].threshold = op.wdata[15:0];
      OffHoldoff: rings[queue].holdoff = op.wdata[15:0];
      OffControl: begin
        if (op.wdata[0] && rings[queue].producer != 0) begin
          if (rings[queue].enable) enable_rewrites++;
          else ring_restarts++;
        end
        if (op.wdata[0] && !rings[queue].enable) rings[queue].producer = '0;
        rings[queue].enable = op.wdata[0];
        rings[queue].irq_enable = op.wdata[1];
        // Turning interrupts off drops the pending count and the timer
        if (!(op.wdata[0] && op.wdata[1])) begin
          rings[queue].pending = 0;
          rings[queue].timer_running = 1'b0;
        end
      end
      OffStatus: begin
        if (op.wdata[0]) begin
          rings[queue].overflow = 1'b0;
          rings[queue].overflow_count = 0;
        end
      end
      default: ;
    endcase
  endtask

  // Count a landed event toward its queue's interrupt, in the cycle whose
  // interrupt is sampled now, and tell whether it reaches the threshold
  function automatic bit model_landed(int unsigned queue, logic [1:0] resp);
    if (resp != AxiOkay || !rings[queue].enable || !rings[queue].irq_enable) return 1'b0;
    rings[queue].pending++;
    if (rings[queue].pending >= int'(rings[queue].threshold)) begin
      rings[queue].pending = 0;
      rings[queue].timer_running = 1'b0;
      irq_threshold_count++;
      return 1'b1;
    end
    if (!rings[queue].timer_running && rings[queue].holdoff != 0) begin
      rings[queue].timer_running = 1'b1;
      rings[queue].timer_start   = now - 1;
    end
    return 1'b0;
  endfunction

  function automatic void reset_rings();
    foreach (rings[v]) begin
      rings[v].base = '0;
      rings[v].size = 0;
      rings[v].consumer = '0;
      rings[v].producer = '0;
      rings[v].threshold = 16'd1;
      rings[v].holdoff = '0;
      rings[v].enable = 1'b0;
      rings[v].irq_enable = 1'b0;
      rings[v].overflow_count = 0;
      rings[v].overflow = 1'b0;
      rings[v].pending = 0;
      rings[v].timer_running = 1'b0;
      rings[v].timer_start = 0;
    end
    expected_writes.delete();
    landed.delete();
    req_seen.delete();
    data_seen.delete();
    responses.delete();
    writes_open = 0;
    open_of_queue.delete();
    err_due.delete();
    err_queue.delete();
    reg_ops.delete();
    reg_inflight.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks, in the order of the unit's acceptance
  // ---------------------------------------------------------------------------

  function automatic trm_cpl_t random_cpl();
    trm_cpl_t cpl;
    cpl.event_type = chance(90) ? EV_COMPLETION : (chance(50) ? EV_QUEUE_ERROR : EV_QUEUE_DISABLED);
    cpl.opcode = trm_opcode_e'($urandom_range(9));
    cpl.status = chance(60) ? ST_OK : trm_status_e'($urandom_range(1, 13));
    // Draw most command queues from a few, so that queue-level events often
    // follow events of their own queue
    cpl.queue = chance(70) ? QueueW'($urandom_range(3)) : QueueW'($urandom());
    cpl.ring_index = 16'($urandom());
    cpl.dest_slot = DestSlotW'($urandom());
    cpl.tracked = 1'($urandom());
    cpl.event_on_success = chance(80);
    cpl.counter = 16'($urandom());
    if (chance(3)) begin
      cpl.event_queue = 8'($urandom());
    end else begin
      cpl.event_queue = 8'(used_queue[$urandom_range(UsedQueues-1)]);
    end
    if (int'(cpl.event_queue) == paused_queue) cpl.event_queue = 8'(used_queue[0]);

    // Send only events, to the enabled queues in turn
    if (rate_mode) begin
      cpl.event_type = EV_COMPLETION;
      cpl.event_on_success = 1'b1;
      cpl.event_queue = 8'(used_queue[1+rate_queue]);
      rate_queue = (rate_queue + 1) % (UsedQueues - 1);
    end
    cpl.dest = 16'($urandom());
    cpl.length = $urandom();
    cpl.local_addr = {$urandom(), $urandom()};
    cpl.remote_addr = {$urandom(), $urandom()};
    return cpl;
  endfunction

  always @(posedge clk_i) begin
    int unsigned hit_queue;
    bit reach;
    if (rst_ni && !resetting) begin
      // Completions
      if (cpl_valid_i && cpl_ready_o) begin
        model_completion(cpl_i);
        last_progress = now;
      end

      // Register accesses, ordered after a completion of the same cycle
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
          if (reg_rsp_o.error !== op.expect_error) begin
            fail($sformatf(
                 "register %h: error %b, expected %b", op.addr, reg_rsp_o.error, op.expect_error));
          end else if (op.write && reg_rsp_o.rdata !== '0) begin
            fail($sformatf("register %h: write answered with read data %h", op.addr, reg_rsp_o.rdata));
          end else if (!op.write && op.check && reg_rsp_o.rdata !== op.expect_rdata) begin
            fail($sformatf(
                 "register %h: read %h, expected %h", op.addr, reg_rsp_o.rdata, op.expect_rdata));
          end
        end
      end

      // Host memory: match requests and beats in order, respond later
      if (ev_req_valid_o && ev_req_ready_i) begin
        check_queue_level(req_seen.size(), "request");
        req_seen.push_back(ev_req_o);
        last_progress = now;
      end
      if (ev_data_valid_o && ev_data_ready_i) begin
        check_queue_level(data_seen.size(), "data beat");
        data_seen.push_back(ev_data_o);
        last_progress = now;
      end
      while (req_seen.size() != 0 && data_seen.size() != 0) begin
        trm_wr_req_t  request;
        trm_wr_data_t beat;
        request = req_seen.pop_front();
        beat = data_seen.pop_front();
        writes_open++;
        if (expected_writes.size() == 0) begin
          fail($sformatf("event write to %h that no completion asked for", request.addr));
        end else begin
          write_t expected;
          expected = expected_writes.pop_front();
          if (request.addr !== expected.addr || request.beats !== 3'd1) begin
            fail($sformatf(
                 "event write to %h, %0d beats, expected %h",
                 request.addr,
                 request.beats,
                 expected.addr
                 ));
          end
          if (beat.data !== expected.data) begin
            fail($sformatf(
                 "event at %h: data %h, expected %h", request.addr, beat.data, expected.data));
          end
          if (beat.strb !== '1 || beat.last !== 1'b1) begin
            fail($sformatf("event at %h: strobes or last wrong", request.addr));
          end
          events_written++;
          if (!open_of_queue.exists(expected.source)) open_of_queue[expected.source] = 0;
          open_of_queue[expected.source]++;
          responses.push_back('{queue: int'(request.tag), source: expected.source,
                              resp: host_resp(request.addr),
                              due: now + 1 + longint'($urandom_range(max_latency))});
          if (int'(request.tag) != expected.queue) begin
            fail($sformatf(
                 "event at %h carries tag %h, expected queue %0d",
                 request.addr,
                 request.tag,
                 expected.queue
                 ));
          end
        end
      end

      // Responses reach the interrupt model in the cycle the unit counts them
      if (ev_rsp_valid_i && clk_en_i && !ev_rsp_ready_o) begin
        fail("a write response waited while the clock enable was high");
      end
      if (ev_rsp_valid_i && ev_rsp_ready_o && cpl_valid_i && !cpl_ready_o) begin
        closed_responses++;
      end
      if (ev_rsp_valid_i && ev_rsp_ready_o) begin
        last_progress = now;
        writes_open--;
        landed.push_back('{queue: int'(ev_rsp_i.tag), source: 0, resp: ev_rsp_i.resp,
                         due: now + IrqDelay});
        if (ev_rsp_i.resp != AxiOkay) begin
          err_due.push_back(now + ErrDelay);
          err_queue.push_back(int'(ev_rsp_i.tag));
        end
      end
      hit_queue = NumEventQueues;
      reach = 1'b0;
      if (landed.size() != 0 && landed[0].due == now) begin
        response_t hit;
        hit = landed.pop_front();
        hit_queue = hit.queue;
        reach = model_landed(hit.queue, hit.resp);
      end

      // Interrupts: threshold pulses with the event, holdoff pulses in a window
      for (int unsigned v = 0; v < NumEventQueues; v++) begin
        if (reach && v == hit_queue) begin
          if (irq_o[v] !== 1'b1) fail($sformatf("queue %0d: threshold interrupt missing", v));
        end else if (irq_o[v] === 1'b1) begin
          if (rings[v].timer_running
              && now + HoldoffSlack >= rings[v].timer_start + PrescaleCycles * rings[v].holdoff) begin
            rings[v].timer_running = 1'b0;
            rings[v].pending = 0;
            irq_holdoff_count++;
          end else begin
            fail($sformatf(
                 "queue %0d: interrupt with %0d pending and no expiry", v, rings[v].pending));
          end
        end
        if (rings[v].timer_running && now > rings[v].timer_start
            + PrescaleCycles * (rings[v].holdoff + 1) + HoldoffSlack) begin
          fail($sformatf("queue %0d: holdoff passed without an interrupt", v));
          rings[v].timer_running = 1'b0;
        end
      end

      // Error reports
      if (err_due.size() != 0 && err_due[0] == now) begin
        int unsigned queue;
        void'(err_due.pop_front());
        queue = err_queue.pop_front();
        if (!err_o.valid || err_o.unit != UNIT_EVENT || err_o.code != ST_LOCAL_WRITE
            || err_o.info != 32'(queue)) begin
          fail($sformatf("missing error report for a failed event write of queue %0d", queue));
        end
      end else if (err_o !== '0) begin
        fail("unexpected error report");
      end

      // Drive the next cycle
      if (!cpl_valid_i || cpl_ready_o) begin
        if (directed_cpls.size() != 0) begin
          cpl_valid_i <= 1'b1;
          cpl_i <= directed_cpls.pop_front();
        end else begin
          cpl_valid_i <= generating && chance(cpl_rate);
          cpl_i <= random_cpl();
        end
      end
      if (!reg_req_valid_i || reg_req_ready_o) begin
        if (reg_ops.size() != 0) begin
          reg_req_valid_i <= 1'b1;
          reg_req_i <= '{
              write: reg_ops[0].write,
              window: WIN_EVENT,
              addr: reg_ops[0].addr,
              wdata: reg_ops[0].wdata,
              wstrb: 4'hf
          };
        end else begin
          reg_req_valid_i <= 1'b0;
        end
      end
      ev_req_ready_i  <= chance(req_ready_rate);
      ev_data_ready_i <= chance(data_ready_rate);
      if (!ev_rsp_valid_i || ev_rsp_ready_o) begin
        int unsigned index;
        index = 0;
        ev_rsp_valid_i <= 1'b0;
        if (ev_rsp_valid_i && ev_rsp_ready_o) begin
          response_t answered;
          answered = responses.pop_front();
          open_of_queue[answered.source]--;
        end
        // Responses of different writes may return in any order
        if (responses.size() > 1 && chance(30)) begin
          response_t first;
          index = $urandom_range(responses.size() - 1);
          first = responses[index];
          responses.delete(index);
          responses.push_front(first);
        end
        if (responses.size() != 0 && responses[0].due <= now && !holding_responses) begin
          ev_rsp_valid_i <= 1'b1;
          ev_rsp_i <= '{tag: ClientTagW'(responses[0].queue), resp: responses[0].resp};
        end
      end
    end
  end

  // Software moves the consumer of a queue now and then
  always @(posedge clk_i) begin
    if (rst_ni && !resetting && software_running && reg_ops.size() == 0 && chance(5)) begin
      int unsigned queue;
      int unsigned behind;
      queue  = used_queue[$urandom_range(UsedQueues-1)];
      behind = $urandom_range(int'(16'(rings[queue].producer - rings[queue].consumer)));
      reg_ops.push_back('{write: 1'b1, addr: reg_addr(queue, OffConsumer),
                        wdata: 32'(16'(rings[queue].producer - 16'(behind))), check: 1'b0,
                        expect_rdata: '0, expect_error: 1'b0});
      reg_ops.push_back('{write: 1'b0,
                        addr: reg_addr(queue, chance(50) ? OffProducer : OffOverflowCount),
                        wdata: '0, check: 1'b1, expect_rdata: '0, expect_error: 1'b0});
    end
  end

  // Compare idle with the model between clock edges
  // Count cycles between edges, so that every check at an edge sees one value
  always @(negedge clk_i) begin
    now++;
    if (rst_ni && !resetting) begin
      bit busy;
      busy = (writes_open != 0) || (expected_writes.size() != 0)
             || (landed.size() != 0 && landed[$].due > now);
      foreach (rings[v]) busy |= rings[v].timer_running;
      if (busy && idle_o) fail("idle with events or timers outstanding");
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !resetting && (expected_writes.size() != 0 || writes_open != 0)
        && now - last_progress > longint'(WatchdogCycles)) begin
      $display("FAIL %s no progress for %0d cycles", testname, WatchdogCycles);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  // Queue register accesses and wait until all are answered
  task automatic access (logic write, logic [19:0] addr, logic [31:0] wdata, bit check = 1'b1);
    reg_ops.push_back('{write: write, addr: addr, wdata: wdata, check: check, expect_rdata: '0,
                      expect_error: 1'b0});
  endtask

  task automatic settle_registers();
    int unsigned waited;
    waited = 0;
    while ((reg_ops.size() != 0 || reg_inflight.size() != 0 || reg_req_valid_i)
           && waited < 1000) begin
      @(negedge clk_i);
      waited++;
    end
    if (waited == 1000) fail("register accesses did not finish");
  endtask

  // Program the rings of the queues in use
  task automatic program_queues();
    for (int unsigned i = 0; i < UsedQueues; i++) begin
      int unsigned v;
      logic [AddrW-1:0] base;
      v = used_queue[i];
      base = (i == UsedQueues - 1) ? ErrorBase : {16'h0, 16'(i + 1), $urandom()} & ~64'h3f;
      access (1'b1, reg_addr(v, OffBaseLo), base[31:0]);
      access (1'b1, reg_addr(v, OffBaseHi), base[63:32]);
      access (1'b1, reg_addr(v, OffSize), 32'($urandom_range(1, 4)));
      access (1'b1, reg_addr(v, OffThreshold), 32'($urandom_range(1, 6)));
      access (1'b1, reg_addr(v, OffHoldoff), chance(70) ? 32'($urandom_range(1, 3)) : 32'(0));
      access (1'b1, reg_addr(v, OffControl), (i == 0) ? 32'h0 : (chance(80) ? 32'h3 : 32'h1));
      access (1'b0, reg_addr(v, OffBaseLo), '0);
      access (1'b0, reg_addr(v, OffBaseHi), '0);
      access (1'b0, reg_addr(v, OffSize), '0);
      access (1'b0, reg_addr(v, OffThreshold), '0);
      access (1'b0, reg_addr(v, OffHoldoff), '0);
      access (1'b0, reg_addr(v, OffControl), '0);
      access (1'b0, reg_addr(v, OffProducer), '0);
    end
    settle_registers();
  endtask

  function automatic bit ring_busy(int unsigned v);
    if (rings[v].timer_running || (cpl_valid_i && int'(cpl_i.event_queue) == v)) return 1'b1;
    foreach (expected_writes[i]) if (expected_writes[i].queue == v) return 1'b1;
    foreach (req_seen[i]) if (int'(req_seen[i].tag) == v) return 1'b1;
    foreach (responses[i]) if (responses[i].queue == v) return 1'b1;
    foreach (landed[i]) if (landed[i].queue == v) return 1'b1;
    return 1'b0;
  endfunction

  // Turn a used ring off and on again, or write the enable of a running ring,
  // while the other rings keep their traffic. A CONTROL write and a landing
  // event of the same ring may be counted in either order, so that ring gets
  // no completions from the time its last event lands until the writes are
  // answered.
  task automatic control_in_traffic();
    int unsigned v;
    int unsigned waited;
    int unsigned answered;
    logic [31:0] control;
    v = used_queue[$urandom_range(1, UsedQueues - 1)];
    if (!rings[v].enable) return;
    paused_queue = int'(v);
    waited = 0;
    while (ring_busy(v) && waited < QuietCycles) begin
      @(negedge clk_i);
      waited++;
    end
    if (!ring_busy(v)) begin
      control = {30'b0, rings[v].irq_enable, 1'b1};
      if (chance(50)) begin
        access (1'b1, reg_addr(v, OffControl), 32'h0);
        access (1'b1, reg_addr(v, OffConsumer), 32'h0);
        access (1'b1, reg_addr(v, OffControl), control);
      end else begin
        if (chance(30)) control[1] = !control[1];
        access (1'b1, reg_addr(v, OffControl), control);
      end
      access (1'b0, reg_addr(v, OffProducer), '0);
      access (1'b0, reg_addr(v, OffControl), '0);

      // Wait for the answers, behind any software access queued earlier
      answered = reg_done + reg_inflight.size() + reg_ops.size();
      waited = 0;
      while (reg_done < answered && waited < QuietCycles) begin
        @(negedge clk_i);
        waited++;
      end
      if (reg_done < answered) fail($sformatf("CONTROL writes of queue %0d not answered", v));
    end
    paused_queue = -1;
  endtask

  task automatic check_all_registers();
    for (int unsigned i = 0; i < UsedQueues; i++) begin
      int unsigned v;
      v = used_queue[i];
      access (1'b0, reg_addr(v, OffProducer), '0);
      access (1'b0, reg_addr(v, OffConsumer), '0);
      access (1'b0, reg_addr(v, OffOverflowCount), '0);
      access (1'b0, reg_addr(v, OffStatus), '0);
    end
    // Unmapped offsets and queues answer with an error
    access (1'b0, reg_addr(used_queue[1], 6'h28), '0);
    access (1'b1, reg_addr(used_queue[1], 6'h3C), 32'h1);
    access (1'b0, 20'(NumEventQueues * 64), '0);
    settle_registers();
  endtask

  // Let every event land and every timer fire
  task automatic drain();
    int unsigned waited;
    bit busy;
    generating = 1'b0;
    software_running = 1'b0;
    req_ready_rate = 100;
    data_ready_rate = 100;
    waited = 0;
    do begin
      @(negedge clk_i);
      waited++;
      busy = (expected_writes.size() != 0) || (writes_open != 0) || (landed.size() != 0) || !idle_o;
      foreach (rings[v]) busy |= rings[v].timer_running;
    end while (busy && waited < DrainCycles);
    if (busy) fail("events or timers still outstanding after draining");
  endtask

  task automatic check_quiet(string when);
    if (cpl_ready_o || ev_req_valid_o || ev_data_valid_o || ev_rsp_ready_o || reg_req_ready_o
        || reg_rsp_valid_o || irq_o != '0) begin
      fail($sformatf("a ready, valid or interrupt is high %s", when));
    end
  endtask

  task automatic reset_unit(int unsigned length);
    @(negedge clk_i);
    resetting = 1'b1;
    rst_ni = 1'b0;
    cpl_valid_i <= 1'b0;
    reg_req_valid_i <= 1'b0;
    ev_rsp_valid_i <= 1'b0;
    reset_rings();
    repeat (length) begin
      @(negedge clk_i);
      check_quiet("in reset");
    end
    rst_ni = 1'b1;
    resetting = 1'b0;
  endtask

  task automatic new_phase();
    cpl_rate = 10 + 30 * $urandom_range(3);
    req_ready_rate = 20 + 25 * $urandom_range(3);
    data_ready_rate = 20 + 25 * $urandom_range(3);
    max_latency = (1 << $urandom_range(2, 8)) - 1;
  endtask

  // Measure how fast events to different queues are taken while their
  // write responses return
  task automatic measure_event_rate();
    int unsigned taken;
    int unsigned answered;
    int unsigned waited;
    int unsigned written_before;
    int unsigned refused_before;
    for (int unsigned i = 1; i < UsedQueues; i++) begin
      access (1'b1, reg_addr(used_queue[i], OffSize), 32'(RateRingSize));
      access (1'b1, reg_addr(used_queue[i], OffConsumer), 32'(rings[used_queue[i]].producer));
    end
    settle_registers();
    cpl_rate = 100;
    req_ready_rate = 100;
    data_ready_rate = 100;
    max_latency = RateLatency;
    rate_queue = 0;
    rate_mode = 1'b1;
    generating = 1'b1;

    // Start the window at the first event taken
    waited = 0;
    do begin
      @(negedge clk_i);
      waited++;
    end while (!(cpl_valid_i && cpl_ready_o) && waited < QuietCycles);
    taken = 0;
    answered = 0;
    written_before = events_written;
    refused_before = events_dropped + events_overflowed;
    for (int unsigned cycle = 0; cycle < RateCycles; cycle++) begin
      if (cpl_valid_i && cpl_ready_o) taken++;
      if (ev_rsp_valid_i && ev_rsp_ready_o) answered++;
      @(negedge clk_i);
    end
    $display("%s: %0d events to different queues taken in %0d cycles (%0d.%03d per cycle)",
             testname, taken, RateCycles, taken / RateCycles, (taken * 1000 / RateCycles) % 1000);
    $display("%s: %0d of them written, %0d dropped or overflowed, %0d write responses taken",
             testname, events_written - written_before,
             events_dropped + events_overflowed - refused_before, answered);
    if (2 * answered < taken) fail("too few write responses returned in the rate window");
    if (2 * taken < RateCycles) begin
      fail($sformatf("events taken at %0d in %0d cycles, below one in two", taken, RateCycles));
    end
    drain();
    rate_mode = 1'b0;
  endtask

  // Hold the write responses until a queue disabled event waits for them at
  // the head of the output and the input has closed behind it, then check
  // that every response is taken while the input stays closed
  task automatic intake_while_closed();
    int unsigned v;
    int unsigned waited;
    int unsigned closed_run;
    int unsigned open_at_release;
    trm_cpl_t cpl;
    v = used_queue[1];
    access (1'b1, reg_addr(v, OffControl), 32'h1);
    access (1'b1, reg_addr(v, OffSize), 32'd8);
    settle_registers();
    access (1'b1, reg_addr(v, OffConsumer), 32'(rings[v].producer));
    settle_registers();
    holding_responses = 1'b1;
    req_ready_rate = 100;
    data_ready_rate = 100;
    for (int unsigned i = 0; i < 13; i++) begin
      cpl = random_cpl();
      cpl.event_type = (i == 4) ? EV_QUEUE_DISABLED : EV_COMPLETION;
      cpl.status = ST_OK;
      cpl.event_on_success = 1'b1;
      cpl.queue = QueueW'(5);
      cpl.event_queue = 8'(v);
      directed_cpls.push_back(cpl);
    end

    // Wait until the input has stayed closed for a while
    waited = 0;
    closed_run = 0;
    while (closed_run < 50 && waited < QuietCycles) begin
      @(negedge clk_i);
      waited++;
      closed_run = (cpl_valid_i && !cpl_ready_o) ? closed_run + 1 : 0;
    end
    if (closed_run < 50) fail("the completion input never closed behind the held responses");
    open_at_release = writes_open;
    closed_responses = 0;
    holding_responses = 1'b0;
    waited = 0;
    while ((directed_cpls.size() != 0 || cpl_valid_i) && waited < QuietCycles) begin
      @(negedge clk_i);
      waited++;
    end
    drain();
    $display("%s: %0d of %0d held write responses taken while the completion input was closed",
             testname, closed_responses, open_at_release);
    if (open_at_release == 0 || closed_responses < open_at_release) begin
      fail("held write responses were not taken while the completion input was closed");
    end
  endtask

  function automatic string progress();
    return $sformatf(
        "%0d written, %0d dropped, %0d overflowed, %0d threshold and %0d holdoff interrupts",
        events_written,
        events_dropped,
        events_overflowed,
        irq_threshold_count,
        irq_holdoff_count
    );
  endfunction

  initial begin
    if (!$value$plusargs("testname=%s", testname)) testname = "tb_trm_event";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("%s: %0d cycles, %0d event queues", testname, cycles, NumEventQueues);
    errors = 0;
    now = 0;
    last_progress = 0;
    generating = 1'b0;
    rate_mode = 1'b0;
    rate_queue = 0;
    software_running = 1'b0;
    resetting = 1'b0;
    paused_queue = -1;
    holding_responses = 1'b0;
    closed_responses = 0;
    clk_en_i = 1'b1;
    cpl_valid_i = 1'b0;
    cpl_i = '0;
    reg_req_valid_i = 1'b0;
    reg_req_i = '0;
    ev_req_ready_i = 1'b0;
    ev_data_ready_i = 1'b0;
    ev_rsp_valid_i = 1'b0;
    ev_rsp_i = '0;
    reg_done = 0;
    events_written = 0;
    events_dropped = 0;
    events_overflowed = 0;
    irq_threshold_count = 0;
    irq_holdoff_count = 0;
    consumer_writes = 0;
    ring_restarts = 0;
    enable_rewrites = 0;
    queue_level_waits = 0;
    for (int unsigned i = 0; i < UsedQueues; i++) begin
      used_queue[i] = (i * (NumEventQueues / UsedQueues)) +
          $urandom_range(NumEventQueues / UsedQueues - 1);
    end
    new_phase();
    reset_rings();
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    check_quiet("in reset");
    rst_ni = 1'b1;

    // Reset values, then the rings
    access (1'b0, reg_addr(used_queue[2], OffThreshold), '0);
    access (1'b0, reg_addr(used_queue[2], OffHoldoff), '0);
    access (1'b0, reg_addr(used_queue[2], OffControl), '0);
    program_queues();

    for (int unsigned round = 0; round < 2; round++) begin
      generating = 1'b1;
      software_running = 1'b1;
      for (int unsigned cycle = 0; cycle < cycles / 2; cycle++) begin
        @(negedge clk_i);
        if (cycle % PhaseCycles == 0) begin
          new_phase();
          $display("%s: round %0d, cycle %0d: %s", testname, round, cycle, progress());
        end
        if (cycle % ControlCycles == ControlCycles / 2) control_in_traffic();
      end
      drain();
      settle_registers();
      check_all_registers();

      // Clear the overflow flag and count of every queue
      for (int unsigned i = 0; i < UsedQueues; i++) begin
        access (1'b1, reg_addr(used_queue[i], OffStatus), 32'h1);
        access (1'b0, reg_addr(used_queue[i], OffOverflowCount), '0);
      end
      settle_registers();

      // Gate the idle unit while a completion waits, then wake it
      clk_en_i   = 1'b0;
      generating = 1'b1;
      repeat (5) begin
        @(negedge clk_i);
        check_quiet("with the clock enable low");
      end
      clk_en_i = 1'b1;
      repeat (50) @(negedge clk_i);
      drain();

      if (round == 0) begin
        // Reset in traffic, then an access in the first cycle after it
        generating = 1'b1;
        software_running = 1'b1;
        repeat (500) @(negedge clk_i);
        $display("%s: reset in traffic: %s", testname, progress());
        reset_unit(3);
        access (1'b0, reg_addr(used_queue[3], OffThreshold), '0);
        access (1'b0, reg_addr(used_queue[3], OffProducer), '0);
        program_queues();
      end
    end

    measure_event_rate();
    intake_while_closed();

    $display("%s: done: %s, %0d consumer writes, %0d register accesses", testname, progress(),
             consumer_writes, reg_done);
    $display("%s: %0d rings restarted and %0d enables written to running rings, in traffic",
             testname, ring_restarts, enable_rewrites);
    if (events_overflowed == 0 || irq_threshold_count == 0 || irq_holdoff_count == 0) begin
      fail("overflow, threshold or holdoff was never reached");
    end
    if (ring_restarts == 0 || enable_rewrites == 0) begin
      fail("no used ring was restarted or had its enable written while running");
    end
    $display("%s: %0d queue-level events followed unanswered events of their queue", testname,
             queue_level_waits);
    if (queue_level_waits == 0) fail("no queue-level event followed an unanswered event");
    if (errors == 0) begin
      $display("PASS %s", testname);
      $finish;
    end else begin
      $display("FAIL %s %0d errors", testname, errors);
      $fatal(1);
    end
  end

endmodule
