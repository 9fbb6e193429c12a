// Command front end testbench

`include "trm_assert.svh"

module trm_frontend_tb;
  import trm_pkg::*;

  localparam int unsigned Queues = NumQueues;
  localparam int unsigned PerQueueCap = 16;
  localparam int unsigned ReadsCap = 4;
  localparam int unsigned WatchdogCycles = 20000;

  // Commands that can sit between the buffer and the output handshake
  localparam int unsigned OutputSlack = 10;

  // Opcodes and kinds as the testbench sees them
  localparam int KindOp = 0;
  localparam int KindAdd = 1;
  localparam int KindSet = 2;
  localparam int KindPost = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clk_en = 1'b1;
  always #5 clk = ~clk;

  // The enable changes only while the clock is low, as behind a clock gate
  wire dut_clk = clk & clk_en;

  // DUT ports
  logic idle;
  trm_err_t err;
  logic reg_req_valid;
  logic reg_req_ready;
  trm_reg_req_t reg_req;
  logic reg_rsp_valid;
  trm_reg_rsp_t reg_rsp;
  logic fetch_req_valid;
  logic fetch_req_ready;
  trm_rd_req_t fetch_req;
  logic fetch_data_valid;
  logic fetch_data_ready;
  trm_rd_data_t fetch_data;
  logic op_valid;
  logic op_ready;
  trm_op_t op;
  logic release_valid;
  logic release_ready;
  trm_release_t release_op;
  logic rel_valid;
  logic rel_ready;
  trm_op_t rel;
  logic report_valid;
  trm_ord_report_t report_value;
  logic [ResumeWays-1:0] resume_valid;
  logic [ResumeWays-1:0][QueueW-1:0] resume_queue;

  trm_frontend u_dut (
      .clk_i             (dut_clk),
      .rst_ni            (rst_n),
      .clk_en_i          (clk_en),
      .idle_o            (idle),
      .err_o             (err),
      .reg_req_valid_i   (reg_req_valid),
      .reg_req_ready_o   (reg_req_ready),
      .reg_req_i         (reg_req),
      .reg_rsp_valid_o   (reg_rsp_valid),
      .reg_rsp_o         (reg_rsp),
      .fetch_req_valid_o (fetch_req_valid),
      .fetch_req_ready_i (fetch_req_ready),
      .fetch_req_o       (fetch_req),
      .fetch_data_valid_i(fetch_data_valid),
      .fetch_data_ready_o(fetch_data_ready),
      .fetch_data_i      (fetch_data),
      .op_valid_o        (op_valid),
      .op_ready_i        (op_ready),
      .op_o              (op),
      .release_valid_i   (release_valid),
      .release_ready_o   (release_ready),
      .release_i         (release_op),
      .rel_valid_o       (rel_valid),
      .rel_ready_i       (rel_ready),
      .rel_o             (rel),
      .report_valid_i    (report_valid),
      .report_i          (report_value),
      .resume_valid_i    (resume_valid),
      .resume_queue_i    (resume_queue)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [511:0] cmd;
    int kind;
    bit malformed;
    bit consumed;
  } entry_t;

  typedef struct {
    int queue;
    longint seq;
    longint first;
    int beats;
    logic [3:0][511:0] data;
    logic [3:0][1:0] resp;
    longint due;
  } host_read_t;

  // Queue model
  bit q_enabled[Queues];
  bit q_draining[Queues];
  bit q_error[Queues];
  bit q_error_pending[Queues];
  bit q_discard[Queues];
  longint q_error_index[Queues];
  longint q_error_at[Queues];
  bit q_refetch[Queues];
  longint q_refetch_end[Queues];
  logic [63:0] q_base[Queues];
  int q_size[Queues];
  logic [7:0] q_eq[Queues];
  longint q_producer[Queues];
  longint q_fetch[Queues];
  longint q_landed[Queues];
  longint q_emitted[Queues];
  longint q_min_open[Queues];
  longint q_last_op[Queues];
  longint q_first_cancel[Queues];
  int q_reads[Queues];
  longint q_commits[Queues];
  longint q_requests[Queues];
  longint q_stale_until[Queues];
  bit fetch_data_ready_seen;
  bit release_taken;
  int unsigned reg_accepted = 0;
  int unsigned reg_answered = 0;

  logic [511:0] ring_mem[longint];
  entry_t entries[longint];
  host_read_t host_reads[$];
  trm_release_t releases_sent[$];
  trm_release_t release_script[$];
  longint release_script_at[$];
  int errors_expected[$];

  // Ordering unit model: epochs, queues told to wait, and what is still to
  // be reported to the front end
  int unsigned ord_epoch[Queues];
  bit ord_waiting[Queues];
  longint ord_resume_at[Queues];
  longint ord_stopped_at[Queues];
  trm_ord_report_t reports[$];
  int resumes[$];
  longint enabled_cycles = 0;
  bit q_stopped[Queues];
  longint q_stopped_at[Queues];
  int force_block_queue = -1;
  longint force_block_index;
  int forced_blocks = 0;
  int force_error_queue = -1;
  longint force_error_index;
  bit hold_resumes = 1'b0;
  longint resume_seen_at[Queues];

  // Knobs
  int unsigned op_ready_pct = 80;
  int unsigned req_ready_pct = 80;
  int unsigned data_valid_pct = 85;
  int unsigned min_latency = 4;
  int unsigned max_latency = 40;
  int unsigned error_per_mille = 0;
  int unsigned release_pct = 0;
  int unsigned rel_ready_pct = 80;
  int unsigned block_pct = 10;
  int unsigned resume_max = 80;
  int unsigned park_pct = 10;
  int unsigned event_block_pct = 40;

  // Statistics
  string test_name;
  longint cycle = 0;
  longint last_progress = 0;
  int unsigned ops_seen = 0;
  int unsigned ctrs_seen = 0;
  int unsigned cancels_seen = 0;
  int unsigned malformed_seen = 0;
  int unsigned released_seen = 0;
  int unsigned queue_events_seen = 0;
  int unsigned fences_seen = 0;
  int unsigned beats_sent = 0;
  int unsigned reads_seen = 0;
  int unsigned fetch_errors_seen = 0;
  int unsigned blocks_made = 0;
  int unsigned parks_made = 0;
  int unsigned stale_seen = 0;
  int unsigned event_blocks = 0;
  int unsigned givebacks_seen = 0;
  int unsigned heads_kept = 0;
  int unsigned refetched_beats = 0;
  bit giveback_kept[$];
  int giveback_queues[$];
  bit first_kept[int];
  bit last_kept[Queues];
  bit resume_kept[Queues];
  longint head_taken_at[longint];
  int unsigned stale_beats = 0;

  function automatic longint key(int queue, longint index);
    return (longint'(queue) << 40) | (index & 64'hff_ffff_ffff);
  endfunction

  task automatic fail(string reason);
    $error("FAIL %s %s", test_name, reason);
    $fatal(1, "stopping at the first failure");
  endtask

  // ---------------------------------------------------------------------------
  // Reference decode, written from the command table
  // ---------------------------------------------------------------------------

  function automatic void ref_decode(logic [511:0] c, output int kind, output bit malformed);
    logic [7:0] opcode;
    logic [7:0] flags;
    logic [31:0] length;
    logic [63:0] local_addr;
    logic [63:0] remote;
    logic [15:0] counter;
    logic [7:0] aop;
    bit trig;
    bit bad;
    int align;
    opcode = c[7:0];
    flags = c[15:8];
    length = c[63:32];
    local_addr = c[127:64];
    remote = c[191:128];
    counter = c[239:224];
    aop = c[255:248];
    trig = flags[1];
    bad = (flags[7:3] != 0) || (counter[14:11] != 0);
    kind = KindOp;
    case (opcode)
      8'h00: if (trig) bad = 1;
      8'h01, 8'h03, 8'h04: if (length == 0) bad = 1;
      8'h02: if (length == 0 || length > 32 || (trig && length > 16)) bad = 1;
      8'h05: begin
        align = aop[4] ? 8 : 4;
        if (aop[7:6] != 0 || aop[3:0] > 10) bad = 1;
        if (remote % align != 0) bad = 1;
        if (aop[5] && local_addr % align != 0) bad = 1;
      end
      8'h06, 8'h07: if (trig) bad = 1;
      8'h08: begin
        if (trig) bad = 1;
        kind = KindAdd;
      end
      8'h09: begin
        if (trig) bad = 1;
        kind = KindSet;
      end
      default: bad = 1;
    endcase
    if (!bad && trig) begin
      if (c[511:464] != 0 || c[463:459] != 0) bad = 1;
      else kind = KindPost;
    end
    if (bad) kind = KindOp;
    malformed = bad;
  endfunction

  // ---------------------------------------------------------------------------
  // Command generator
  // ---------------------------------------------------------------------------

  int unsigned malformed_pct = 6;
  int unsigned fence_pct = 6;
  int unsigned trigger_pct = 10;
  int unsigned counter_pct = 6;
  bit puts_only = 1'b0;

  function automatic logic [511:0] random_wide();
    logic [511:0] value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [511:0] gen_cmd();
    logic [511:0] c;
    int pick;
    int choice;
    bit wide;
    c = random_wide();
    // Clear the reserved bits, and let the malformed draw set some again
    c[15:11] = 0;
    c[9] = 0;
    c[238:235] = 0;
    c[255:254] = 0;
    c[511:464] = 0;
    c[463:459] = 0;
    pick = $urandom_range(99);
    if (puts_only) begin
      c[7:0]   = 8'h01;
      c[63:32] = $urandom_range(1, 8192);
      return c;
    end
    if (pick < fence_pct) begin
      c[7:0] = $urandom_range(1) ? 8'h06 : 8'h07;
    end else if (pick < fence_pct + counter_pct) begin
      c[7:0] = $urandom_range(8, 9);
    end else begin
      choice = $urandom_range(9);
      case (choice)
        0, 1, 2: begin
          c[7:0]   = 8'h01;
          c[63:32] = $urandom_range(1, 16384);
        end
        3, 4: begin
          c[7:0]   = 8'h02;
          c[63:32] = $urandom_range(1) ? 32 : $urandom_range(1, 32);
        end
        5: begin
          c[7:0]   = 8'h03;
          c[63:32] = $urandom_range(1, 9000);
        end
        6, 7: begin
          c[7:0]   = 8'h04;
          c[63:32] = $urandom_range(1, 9000);
        end
        8: begin
          c[7:0] = 8'h05;
          wide = $urandom_range(1);
          c[252] = wide;
          c[251:248] = $urandom_range(10);
          c[130:128] = 0;
          c[66:64] = 0;
        end
        default: c[7:0] = 8'h00;
      endcase
      if (c[7:0] != 8'h00 && $urandom_range(99) < trigger_pct) begin
        c[9] = 1'b1;
        if (c[7:0] == 8'h02) c[63:32] = $urandom_range(1) ? 16 : $urandom_range(1, 16);
      end
    end
    // Malformed draws
    if ($urandom_range(99) < malformed_pct) begin
      case ($urandom_range(
          11
      ))
        0: c[7:0] = $urandom_range(10, 255);
        10: begin
          c[7:0] = 8'h05;
          c[253] = 1'b1;
          c[251:248] = 0;
          c[130:128] = 0;
          c[66:64] = $urandom_range(1, 3);
        end
        11: begin
          c[7:0] = 8'h04;
          c[63:32] = 64;
          c[9] = 1'b1;
          c[463:459] = $urandom_range(1, 31);
        end
        1: c[15:11] = $urandom_range(1, 31);
        2: begin
          c[7:0]   = $urandom_range(1) ? 8'h01 : 8'h04;
          c[63:32] = 0;
        end
        3: begin
          c[7:0]   = 8'h02;
          c[63:32] = $urandom_range(1) ? 33 : $urandom_range(33, 100);
        end
        4: begin
          c[7:0] = 8'h02;
          c[9] = 1'b1;
          c[63:32] = $urandom_range(1) ? 17 : $urandom_range(17, 32);
        end
        5: begin
          c[7:0] = 8'h05;
          c[252] = 1'b1;
          c[251:248] = 0;
          c[130:128] = $urandom_range(1, 7);
        end
        6: begin
          c[7:0] = 8'h05;
          c[251:248] = $urandom_range(11, 15);
        end
        7: begin
          c[7:0] = $urandom_range(6, 9);
          c[9]   = 1'b1;
        end
        8: c[238:235] = $urandom_range(1, 15);
        default: begin
          c[7:0] = 8'h01;
          c[63:32] = 8;
          c[9] = 1'b1;
          c[511:464] = 48'h1;
        end
      endcase
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------

  task automatic reg_access(bit write, trm_reg_window_e window, logic [19:0] addr,
                            logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    int unsigned waited = 0;
    @(negedge clk);
    reg_req.write  = write;
    reg_req.window = window;
    reg_req.addr   = addr;
    reg_req.wdata  = wdata;
    reg_req.wstrb  = 4'hf;
    reg_req_valid  = 1'b1;
    do begin
      @(posedge clk);
      if (++waited > 2000) fail("register request never accepted");
    end while (!reg_req_ready);
    @(negedge clk);
    reg_req_valid = 1'b0;
    reg_req = '0;
    do begin
      @(posedge clk);
      if (++waited > 2000) fail("register response never came");
    end while (!reg_rsp_valid);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_write(trm_reg_window_e window, logic [19:0] addr, logic [31:0] wdata,
                           bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, window, addr, wdata, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf("write of %0h in window %0d gave error %0d", addr, window, error));
    end
  endtask

  task automatic reg_expect(trm_reg_window_e window, logic [19:0] addr, logic [31:0] expected,
                            bit expect_error = 1'b0, string what = "");
    logic [31:0] rdata;
    bit error;
    reg_access(1'b0, window, addr, 0, rdata, error);
    if (error !== expect_error || rdata !== expected) begin
      fail($sformatf(
           "%s: read of %0h in window %0d gave %08h/%0d, expected %08h/%0d",
           what,
           addr,
           window,
           rdata,
           error,
           expected,
           expect_error
           ));
    end
  endtask

  function automatic logic [19:0] queue_reg(int queue, int offset);
    return 20'(queue * 64 + offset);
  endfunction

  // Exactly one response per request
  always @(posedge clk) begin
    if (!rst_n) begin
      reg_accepted = 0;
      reg_answered = 0;
    end else begin
      if (reg_req_valid && reg_req_ready) reg_accepted++;
      if (reg_rsp_valid) begin
        reg_answered++;
        if (reg_answered > reg_accepted) fail("register response without a request");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host memory model of the fetch client
  // ---------------------------------------------------------------------------

  int beat_index = 0;

  function automatic int find_queue(logic [63:0] addr);
    for (int queue = 0; queue < Queues; queue++) begin
      if ((q_enabled[queue] || q_draining[queue]) && addr >= q_base[queue] &&
          addr < q_base[queue] + (64'd64 << q_size[queue])) begin
        return queue;
      end
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    fetch_req_ready <= rst_n && ($urandom_range(99) < req_ready_pct);
  end

  // Requests
  always @(posedge clk) begin
    if (rst_n && fetch_req_valid && fetch_req_ready) begin
      host_read_t read;
      int queue;
      longint pos;
      last_progress = cycle;
      reads_seen++;
      queue = find_queue(fetch_req.addr);
      if (queue < 0) fail($sformatf("fetch of %h outside every ring", fetch_req.addr));
      pos = (fetch_req.addr - q_base[queue]) >> 6;
      if (fetch_req.beats < 1 || fetch_req.beats > 4) fail("fetch of more than four beats");
      if (fetch_req.addr[7:6] + fetch_req.beats > 4) fail("fetch crosses a 256-byte block");
      if (pos + fetch_req.beats > (1 << q_size[queue])) fail("fetch runs past the ring end");
      read.seq = q_requests[queue]++;

      // A read sent before a give-back of its queue is checked where it was
      // sent, and its data must never be used
      if (read.seq >= q_stale_until[queue]) begin
        if (pos != (q_fetch[queue] & ((1 << q_size[queue]) - 1))) begin
          fail($sformatf(
               "queue %0d fetch at ring slot %0d, expected index %0d", queue, pos, q_fetch[queue]));
        end
        if (q_fetch[queue] + fetch_req.beats > q_producer[queue]) begin
          fail($sformatf("queue %0d fetch past its producer index", queue));
        end
      end
      q_reads[queue]++;
      if (q_reads[queue] > ReadsCap) fail($sformatf("queue %0d has five reads out", queue));

      if (q_fetch[queue] + fetch_req.beats - q_emitted[queue] > PerQueueCap + OutputSlack) begin
        fail($sformatf("queue %0d holds too many commands", queue));
      end
      read.queue = queue;
      read.first = q_fetch[queue];
      read.beats = fetch_req.beats;
      for (int beat = 0; beat < 4; beat++) begin
        read.data[beat] = '0;
        if (beat < fetch_req.beats) begin
          read.data[beat] = ring_mem[key(queue, (q_fetch[queue]+beat)%(1<<q_size[queue]))];
        end
        read.resp[beat] = AxiOkay;
        if (error_per_mille != 0 && $urandom_range(999) < error_per_mille) begin
          read.resp[beat] = $urandom_range(1) ? AxiSlvErr : AxiDecErr;
        end
        if (queue == force_error_queue && q_fetch[queue] + beat == force_error_index) begin
          read.resp[beat] = AxiSlvErr;
        end
      end
      read.due = cycle + $urandom_range(min_latency, max_latency);
      if (host_reads.size() != 0 && host_reads[$].due > read.due) read.due = host_reads[$].due;
      host_reads.push_back(read);
      if (read.seq >= q_stale_until[queue]) q_fetch[queue] += fetch_req.beats;
    end
  end

  // Reads committed per queue, each sent in order, so the count at a
  // give-back tells which reads are stale
  always @(posedge clk) begin
    if (rst_n && clk_en && u_dut.commit_valid) q_commits[int'(u_dut.commit_queue)]++;
  end

  // Give-back: the fetch starts again from the oldest untaken command, or
  // one past it when that command was kept in the buffer
  always @(posedge clk) begin
    if (rst_n && u_dut.giveback_valid) begin
      int queue;
      longint index;
      queue = int'(u_dut.giveback_queue);
      advance_open(queue);
      index = unwrap(queue, u_dut.giveback_index);
      givebacks_seen++;
      if (index < q_min_open[queue] || index > q_landed[queue] ||
          index > q_min_open[queue] + 1 + OutputSlack) begin
        fail($sformatf("queue %0d gives back from %0d, oldest untaken %0d, landed up to %0d",
                       queue, index, q_min_open[queue], q_landed[queue]));
      end
      if (index > q_min_open[queue]) heads_kept++;
      giveback_kept.push_back(index > q_min_open[queue]);
      giveback_queues.push_back(queue);
      if (!first_kept.exists(queue)) first_kept[queue] = (index > q_min_open[queue]);
      last_kept[queue] = (index > q_min_open[queue]);

      // A queue in the error state keeps nothing and reads again up to the
      // failed command. Its state changes two cycles after the failed beat.
      if (q_error[queue] && q_error_pending[queue]) begin
        if (index > q_min_open[queue] && cycle > q_error_at[queue] + 2) begin
          fail($sformatf("queue %0d in the error state kept its head", queue));
        end
        q_refetch[queue] = 1'b1;
        q_refetch_end[queue] = q_error_index[queue];
        q_discard[queue] = (index >= q_error_index[queue]);
      end
      for (longint i = index; i < q_landed[queue]; i++) begin
        if (entries.exists(key(queue, i))) begin
          if (entries[key(queue, i)].consumed) begin
            fail($sformatf("queue %0d gave back taken command %0d", queue, i));
          end
          entries.delete(key(queue, i));
        end
      end
      q_stale_until[queue] = q_commits[queue];
      q_fetch[queue] = index;
      q_landed[queue] = index;
    end
  end

  // A kept head given back in the cycle its queue's resume takes effect must
  // not be offered as well, which the output checks would see as a command
  // that came out after it was given back
  int unsigned drops_at_resume = 0;
  always @(posedge clk) begin
    if (rst_n && clk_en && u_dut.drop_valid) begin
      for (int way = 0; way < ResumeWays; way++) begin
        if (u_dut.u_issue.resume_valid_q[way] &&
            (u_dut.u_issue.resume_queue_q[way] == u_dut.drop_queue)) begin
          drops_at_resume++;
        end
      end
    end
  end

  // Data in request order, with gaps
  always @(negedge clk) begin
    if (!rst_n) begin
      fetch_data_valid <= 1'b0;
    end else if (!fetch_data_valid || fetch_data_ready_seen) begin
      if (host_reads.size() != 0 && host_reads[0].due <= cycle && $urandom_range(
              99
          ) < data_valid_pct) begin
        fetch_data_valid <= 1'b1;
        fetch_data.data  <= host_reads[0].data[beat_index];
        fetch_data.resp  <= host_reads[0].resp[beat_index];
        fetch_data.last  <= (beat_index == host_reads[0].beats - 1);
      end else begin
        fetch_data_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    fetch_data_ready_seen = 1'b0;
    if (rst_n && fetch_data_valid && fetch_data_ready) begin
      host_read_t read;
      int queue;
      longint index;
      fetch_data_ready_seen = 1'b1;
      last_progress = cycle;
      beats_sent++;
      read  = host_reads[0];
      queue = read.queue;
      index = read.first + beat_index;
      if (read.seq < q_stale_until[queue] ||
          (u_dut.giveback_valid && int'(u_dut.giveback_queue) == queue)) begin
        stale_beats++;
      end else if (q_refetch[queue] && !q_discard[queue] && index >= q_refetch_end[queue]) begin
        // read again past the failed command
        q_discard[queue] = 1'b1;
      end else if (!q_discard[queue]) begin
        if (q_refetch[queue]) refetched_beats++;
        if (read.resp[beat_index] != AxiOkay) begin
          q_discard[queue] = 1'b1;
          q_error_pending[queue] = 1'b1;
          q_error_index[queue] = index;
          q_error_at[queue] = cycle;
          if (!q_draining[queue]) q_error[queue] = 1'b1;
          errors_expected.push_back(queue);
        end else begin
          entry_t entry;
          entry.cmd = read.data[beat_index];
          ref_decode(entry.cmd, entry.kind, entry.malformed);
          entry.consumed = 1'b0;
          entries[key(queue, index)] = entry;
          q_landed[queue] = index + 1;
          if (q_refetch[queue] && index + 1 >= q_refetch_end[queue]) q_discard[queue] = 1'b1;
        end
      end
      if (beat_index == read.beats - 1) begin
        beat_index = 0;
        void'(host_reads.pop_front());
        q_reads[queue]--;
      end else begin
        beat_index++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ordering unit model
  // ---------------------------------------------------------------------------

  // The model takes each ring command, or parks it and stops its queue, or
  // blocks its queue without taking it. A stopped queue is told to go on
  // after a random time. Reports and resumes reach the front end only while
  // its clock runs, as they do behind the control unit's gating.

  function automatic bit is_ring_op(trm_op_t value);
    return !value.released && (value.event_type == EV_COMPLETION);
  endfunction

  // What the model does with a command it takes: 0 take, 1 park, 2 block
  function automatic int ord_choose(trm_op_t value);
    int pick;
    if ((int'(value.queue) == force_block_queue) && (forced_blocks != 0) &&
        (unwrap(int'(value.queue), value.ring_index) == force_block_index)) begin
      forced_blocks--;
      return 2;
    end
    if (q_draining[value.queue] || value.status != ST_OK) return 0;
    if (!(value.cmd.opcode inside {OP_PUT, OP_PUT_INLINE, OP_PUT_SIGNAL, OP_ATOMIC, OP_FENCE,
                                   OP_QUIET})) begin
      return 0;
    end
    pick = $urandom_range(99);
    if (pick < block_pct) return 2;
    if (pick < block_pct + park_pct) return 1;
    return 0;
  endfunction

  task automatic ord_stop(int queue);
    ord_waiting[queue] = 1'b1;
    ord_stopped_at[queue] = cycle;
    ord_resume_at[queue] = hold_resumes ? 64'h7fff_ffff_ffff_ffff : cycle + $urandom_range(4, resume_max);
  endtask

  // Resume held queues four cycles apart, so their heads do not queue up
  task automatic release_held();
    longint at = cycle;
    hold_resumes = 1'b0;
    foreach (ord_waiting[queue]) begin
      if (ord_waiting[queue]) begin
        at += 4;
        ord_resume_at[queue] = at;
      end
    end
  endtask

  function automatic longint taken_cycle(int queue, longint index);
    return head_taken_at.exists(key(queue, index)) ? head_taken_at[key(queue, index)] : -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reports.delete();
      resumes.delete();
      for (int queue = 0; queue < Queues; queue++) begin
        ord_epoch[queue] = 0;
        ord_waiting[queue] = 1'b0;
        q_stopped[queue] = 1'b0;
      end
    end else begin
      // the front end takes what it sees with its clock running
      if (clk_en) begin
        enabled_cycles++;
        if (report_valid) begin
          if (report_value.rewind) begin
            q_stopped[report_value.queue] = 1'b1;
            q_stopped_at[report_value.queue] = enabled_cycles;
          end
          void'(reports.pop_front());
        end
        for (int way = 0; way < ResumeWays; way++) begin
          if (resume_valid[way]) begin
            q_stopped[resume_queue[way]] = 1'b0;
            resume_seen_at[resume_queue[way]] = cycle;
            resume_kept[resume_queue[way]] = last_kept[resume_queue[way]];
            void'(resumes.pop_front());
          end
        end
      end
      for (int queue = 0; queue < Queues; queue++) begin
        if (ord_waiting[queue] && (ord_resume_at[queue] <= cycle)) begin
          ord_waiting[queue] = 1'b0;
          resumes.push_back(queue);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      resume_valid <= '0;
      rel_ready <= 1'b0;
    end else begin
      report_valid <= (reports.size() != 0);
      if (reports.size() != 0) report_value <= reports[0];
      for (int way = 0; way < ResumeWays; way++) begin
        resume_valid[way] <= (resumes.size() > way);
        if (resumes.size() > way) resume_queue[way] <= QueueW'(resumes[way]);
      end
      rel_ready <= $urandom_range(99) < rel_ready_pct;
    end
  end

  // A queue commits no fetch from three cycles after its rewind report until
  // its resume. Reads committed earlier may still be presented later.
  always @(posedge clk) begin
    if (rst_n && clk_en && u_dut.commit_valid) begin
      int queue;
      queue = int'(u_dut.commit_queue);
      if (q_stopped[queue] && (enabled_cycles > q_stopped_at[queue] + 3)) begin
        fail($sformatf("waiting queue %0d fetches with %0d commands held", queue,
                       u_dut.held_q[queue]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  function automatic longint unwrap(int queue, logic [15:0] ring_index);
    return q_min_open[queue] + longint'(16'(ring_index - 16'(q_min_open[queue])));
  endfunction

  function automatic void advance_open(int queue);
    while (q_min_open[queue] < q_landed[queue] && entries.exists(key(queue, q_min_open[queue])) &&
           entries[key(queue, q_min_open[queue])].consumed) begin q_min_open[queue]++;
        end
  endfunction

  // Op-stream commands of the queue that are still to come
  function automatic bit ops_left(int queue, longint below);
    for (longint i = q_min_open[queue]; i < below; i++) begin
      if (entries.exists(
              key(queue, i)
          ) && !entries[key(
              queue, i
          )].consumed && entries[key(
              queue, i
          )].kind == KindOp) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_command(int queue, logic [15:0] ring_index, logic [511:0] cmd,
                               trm_status_e status);
    longint index;
    entry_t entry;
    index = unwrap(queue, ring_index);
    if (!entries.exists(key(queue, index))) begin
      fail($sformatf("queue %0d index %0d came out but was never fetched", queue, index));
    end
    entry = entries[key(queue, index)];
    if (entry.consumed) fail($sformatf("queue %0d index %0d came out twice", queue, index));
    if (entry.cmd !== cmd)
      fail($sformatf("queue %0d index %0d carries the wrong command", queue, index));
    if (index <= q_last_op[queue]) fail($sformatf("queue %0d op stream out of order", queue));
    q_last_op[queue] = index;
    if (status == ST_CANCELLED) begin
      if (!q_draining[queue]) fail($sformatf("queue %0d cancelled while enabled", queue));
      if (index < q_first_cancel[queue]) q_first_cancel[queue] = index;
      cancels_seen++;
    end else begin
      if (entry.kind != KindOp) ctrs_seen++;
      if (status != (entry.malformed ? ST_MALFORMED : ST_OK)) begin
        fail($sformatf("queue %0d index %0d status %0d, malformed %0d", queue, index, status,
                       entry.malformed));
      end
      if (index >= q_first_cancel[queue]) fail("command issued after a later one was cancelled");
      if (entry.malformed) malformed_seen++;
      if (!entry.malformed && (cmd[7:0] == 8'h06 || cmd[7:0] == 8'h07)) fences_seen++;
    end
    entries[key(queue, index)].consumed = 1'b1;
    head_taken_at[key(queue, index)] = cycle;
    q_emitted[queue]++;
    advance_open(queue);
  endtask

  always @(negedge clk) begin
    op_ready <= $urandom_range(99) < op_ready_pct;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reg_req_ready || reg_rsp_valid || fetch_req_valid || fetch_data_ready || op_valid ||
          release_ready || rel_valid || err.valid) begin
        fail("a valid or ready is high in reset");
      end
    end else if (!clk_en) begin
      if (reg_req_ready || reg_rsp_valid || fetch_req_valid || fetch_data_ready || op_valid ||
          release_ready || rel_valid) begin
        fail("a valid or ready is high with the clock enable low");
      end
    end else begin
      // Nothing is outstanding while the unit says it is idle, and a queue that
      // waits for a report or a resume keeps the unit awake, because neither
      // stream has a ready
      if (idle && (host_reads.size() != 0 || op_valid || rel_valid ||
                   fetch_req_valid || reports.size() != 0 || resumes.size() != 0 ||
                   ord_waiting.or())) begin
        fail("idle with work outstanding");
      end

      if (rel_valid && rel_ready) begin
        trm_release_t expected;
        last_progress = cycle;
        if (releases_sent.size() == 0) fail("released operation that was never sent");
        expected = releases_sent.pop_front();
        if (rel.cmd !== expected.cmd || rel.queue !== expected.queue ||
            rel.ring_index !== expected.ring_index || rel.status != ST_OK ||
            rel.event_type != EV_COMPLETION || !rel.released ||
            rel.rel_info.slot !== expected.slot || rel.rel_info.at_once !== expected.at_once ||
            rel.rel_info.count_select !== expected.count_select ||
            rel.rel_info.cancelled !== expected.cancelled) begin
          fail("released operation differs from the release");
        end
        released_seen++;
      end

      if (op_valid && op_ready) begin
        int queue;
        int choice;
        last_progress = cycle;
        ops_seen++;
        queue = int'(op.queue);
        choice = 0;
        if (op.released) begin
          fail("a released operation on the ring command stream");
        end else if (is_ring_op(op) && (int'(op.epoch) != ord_epoch[queue])) begin
          // stale, dropped by the ordering unit
          stale_seen++;
          choice = -1;
        end else if (is_ring_op(op) && ord_waiting[queue] && !q_draining[queue]) begin
          fail($sformatf("queue %0d sent a command while it waits", queue));
        end else if ((op.event_type == EV_QUEUE_ERROR) && ord_waiting[queue]) begin
          fail($sformatf("queue %0d sent its error event while it waits", queue));
        end else if ((op.event_type == EV_QUEUE_ERROR) &&
                     ($urandom_range(99) < event_block_pct)) begin
          // the queue still has operations in flight, so the event waits
          if (!q_error_pending[queue]) fail($sformatf("queue %0d error event unexpected", queue));
          event_blocks++;
          reports.push_back('{queue: op.queue, taken: 1'b0, rewind: 1'b1});
          ord_stop(queue);
        end else if (op.event_type == EV_QUEUE_ERROR) begin
          queue_events_seen++;
          reports.push_back('{queue: op.queue, taken: 1'b1, rewind: 1'b0});
          if (!q_error_pending[queue]) fail($sformatf("queue %0d error event unexpected", queue));
          if (longint'(op.ring_index) != (q_error_index[queue] & 16'hffff) ||
              op.status != ST_FETCH || op.cmd.event_queue != q_eq[queue] ||
              op.cmd.counter.enable) begin
            fail($sformatf("queue %0d error event fields %p", queue, op));
          end
          if (ops_left(queue, q_error_index[queue])) fail("error event ahead of earlier commands");
          q_error_pending[queue] = 1'b0;
        end else if ((op.event_type == EV_QUEUE_DISABLED) && ord_waiting[queue]) begin
          fail($sformatf("queue %0d sent its disabled event while it waits", queue));
        end else if ((op.event_type == EV_QUEUE_DISABLED) && ($urandom_range(99) < event_block_pct)) begin
          // the queue still has operations in flight, so the event waits
          event_blocks++;
          reports.push_back('{queue: op.queue, taken: 1'b0, rewind: 1'b1});
          ord_stop(queue);
        end else if (op.event_type == EV_QUEUE_DISABLED) begin
          queue_events_seen++;
          reports.push_back('{queue: op.queue, taken: 1'b1, rewind: 1'b0});
          if (!q_draining[queue]) fail($sformatf("queue %0d disabled event unexpected", queue));
          if (q_error_pending[queue]) fail("disabled event before the error event");
          if (op.status != ST_OK || op.cmd.event_queue != q_eq[queue] ||
              longint'(op.ring_index) != (q_min_open[queue] & 16'hffff)) begin
            fail($sformatf("queue %0d disabled event fields %p", queue, op));
          end
          if (ops_left(queue, q_landed[queue])) fail("disabled event ahead of buffered commands");
          if (host_reads_for(queue)) fail("disabled event with reads outstanding");
          q_draining[queue] = 1'b0;
          q_enabled[queue]  = 1'b0;
        end else if (op.event_type == EV_COMPLETION) begin
          choice = ord_choose(op);
          if (choice == 2) begin
            blocks_made++;
            reports.push_back('{queue: op.queue, taken: 1'b0, rewind: 1'b1});
            ord_epoch[queue] = (ord_epoch[queue] + 1) % (1 << EpochW);
            ord_stop(queue);
          end else begin
            check_command(queue, op.ring_index, op.cmd, op.status);
            if (choice == 1) begin
              parks_made++;
              ord_epoch[queue] = (ord_epoch[queue] + 1) % (1 << EpochW);
              ord_stop(queue);
            end
            reports.push_back('{queue: op.queue, taken: 1'b1, rewind: (choice == 1)});
          end
        end else begin
          fail("unknown event type on the op stream");
        end
      end

      if (err.valid) begin
        int queue;
        if (errors_expected.size() == 0) fail("error report without a fetch error");
        queue = errors_expected.pop_front();
        fetch_errors_seen++;
        if (err.code != ST_FETCH || err.unit != UNIT_FRONTEND || err.info != queue) begin
          fail($sformatf("error report %p, expected queue %0d", err, queue));
        end
      end

      if (cycle - last_progress > WatchdogCycles) fail("no progress");
    end
  end

  // A unit in reset holds nothing, and it stays idle after reset until its first transfer.
  // The first edge of the power-on reset is skipped, because the flops may only
  // take their reset values at it.
  bit fresh_from_reset = 1'b0;
  int unsigned reset_edges = 0;
  int unsigned fresh_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_edges != 0 && idle !== 1'b1) fail("not idle in reset");
      reset_edges++;
      fresh_from_reset = 1'b1;
    end else begin
      reset_edges = 0;
      if (fresh_from_reset) begin
        fresh_cycles++;
        if (idle !== 1'b1) fail("not idle after reset before any transfer");
      end
      if ((reg_req_valid && reg_req_ready) || (fetch_data_valid && fetch_data_ready) ||
          (release_valid && release_ready)) begin
        fresh_from_reset = 1'b0;
      end
    end
  end

  function automatic bit host_reads_for(int queue);
    foreach (host_reads[i]) if (host_reads[i].queue == queue) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Counter unit model: releases
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
    end else if (!release_valid || release_taken) begin
      if (release_script.size() != 0) begin
        release_valid <= (release_script_at[0] <= cycle);
        if (release_script_at[0] <= cycle) begin
          release_op <= release_script.pop_front();
          void'(release_script_at.pop_front());
        end
      end else if ($urandom_range(99) < release_pct) begin
        release_valid <= 1'b1;
        release_op.cmd <= random_wide();
        release_op.queue <= QueueW'($urandom());
        release_op.ring_index <= RingIndexW'($urandom());
        release_op.slot <= TrigSlotW'($urandom());
        release_op.at_once <= 1'($urandom());
        release_op.count_select <= 1'($urandom());
        release_op.cancelled <= 1'($urandom());
      end else begin
        release_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    release_taken = rst_n && release_valid && release_ready;
    if (release_taken) releases_sent.push_back(release_op);
  end

  // ---------------------------------------------------------------------------
  // Software
  // ---------------------------------------------------------------------------

  task automatic enable_queue(int queue, int size);
    logic [63:0] base;
    base = {24'h0, 8'(queue), 32'h0} + (64'($urandom_range(0, 255)) << 6);
    q_base[queue] = base;
    q_size[queue] = size;
    q_eq[queue] = 8'($urandom());
    reg_write(WIN_QUEUE, queue_reg(queue, 'h00), base[31:0]);
    reg_write(WIN_QUEUE, queue_reg(queue, 'h04), base[63:32]);
    reg_write(WIN_QUEUE, queue_reg(queue, 'h08), size);
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h00), {base[31:6], 6'b0}, 0, "RING_BASE_LO");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h04), base[63:32], 0, "RING_BASE_HI");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h08), size, 0, "RING_SIZE");
    q_producer[queue] = 0;
    q_fetch[queue] = 0;
    q_landed[queue] = 0;
    q_emitted[queue] = 0;
    q_min_open[queue] = 0;
    q_last_op[queue] = -1;
    q_first_cancel[queue] = 64'h7fff_ffff_ffff_ffff;
    q_reads[queue] = 0;
    q_commits[queue] = 0;
    q_requests[queue] = 0;
    q_stale_until[queue] = 0;
    q_error[queue] = 1'b0;
    q_error_pending[queue] = 1'b0;
    q_discard[queue] = 1'b0;
    q_refetch[queue] = 1'b0;
    begin
      longint stale[$];
      foreach (entries[k]) if ((k >> 40) == queue) stale.push_back(k);
      foreach (stale[i]) entries.delete(stale[i]);
    end
    q_enabled[queue] = 1'b1;
    reg_write(WIN_QUEUE, queue_reg(queue, 'h0c), {16'h0, q_eq[queue], 8'h01});
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h0c), {16'h0, q_eq[queue], 8'h01}, 0, "CONTROL");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h18), 32'h1, 0, "STATUS active");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h10), 32'h0, 0, "PRODUCER after enable");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h14), 32'h0, 0, "CONSUMER after enable");

    // Configuration is locked while the queue is enabled
    reg_write(WIN_QUEUE, queue_reg(queue, 'h08), size ^ 1);
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h08), size, 0, "RING_SIZE locked");
  endtask

  task automatic post_commands(int queue, int count);
    int space;
    // Slots free up only as the consumer index passes them
    advance_open(queue);
    space = (1 << q_size[queue]) - int'(q_producer[queue] - q_min_open[queue]);
    if (count > space) count = space;
    if (count <= 0) return;
    for (int i = 0; i < count; i++) begin
      ring_mem[key(queue, (q_producer[queue]+i)%(1<<q_size[queue]))] = gen_cmd();
    end
    q_producer[queue] += count;
    reg_write(WIN_DOORBELL, 20'(queue << 12), 32'(q_producer[queue] & 16'hffff));
  endtask

  task automatic disable_queue(int queue);
    q_draining[queue] = 1'b1;
    q_error[queue] = 1'b0;
    reg_write(WIN_QUEUE, queue_reg(queue, 'h0c), {16'h0, q_eq[queue], 8'h00});
  endtask

  function automatic bit queue_quiet(int queue);
    if (q_draining[queue] || q_error_pending[queue]) return 1'b0;
    if (q_enabled[queue] && !q_error[queue] && q_fetch[queue] != q_producer[queue]) return 1'b0;
    if (ops_left(queue, q_landed[queue])) return 1'b0;
    for (longint i = q_min_open[queue]; i < q_landed[queue]; i++) begin
      if (entries.exists(key(queue, i)) && !entries[key(queue, i)].consumed) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_quiet(string what);
    longint start = cycle;
    bit quiet;
    int unsigned saved_release_pct = release_pct;
    release_pct = 0;
    do begin
      @(posedge clk);
      quiet = (host_reads.size() == 0) && (releases_sent.size() == 0) && !release_valid &&
          (reports.size() == 0) &&
          (resumes.size() == 0);
      for (int queue = 0; queue < Queues && quiet; queue++) quiet = !ord_waiting[queue];
      for (int queue = 0; queue < Queues && quiet; queue++) quiet = queue_quiet(queue);
      if (cycle - start > 200000) fail($sformatf("%s never went quiet", what));
    end while (!quiet);
    repeat (4) @(posedge clk);
    if (!idle) begin
      $display("credits %0d fetch idle %0d issue idle %0d l1 %0d reg %0d", u_dut.credits_q,
               u_dut.fetch_idle, u_dut.issue_idle, u_dut.l1_valid_q, u_dut.reg_state_q);
      $display("pending %b active %b en %b tq %b rv %b", u_dut.u_fetch.pending_q,
               u_dut.queue_active, clk_en, u_dut.u_issue.take_queue, release_valid);
      $display("ready %b b %0d c %0d op %0d", u_dut.u_issue.ready, u_dut.u_issue.b_valid_q,
               u_dut.u_issue.c_valid_q, u_dut.u_issue.op_count);
      fail($sformatf("%s: not idle once quiet", what));
    end
    if (reg_accepted != reg_answered) fail("a register request went unanswered");
    release_pct = saved_release_pct;
    $display("[%0d] %s quiet: %0d ops, %0d counter commands, %0d cancelled, %0d malformed", cycle,
             what, ops_seen, ctrs_seen, cancels_seen, malformed_seen);
  endtask

  task automatic check_consumers();
    for (int queue = 0; queue < Queues; queue++) begin
      if (q_enabled[queue] && !q_error[queue]) begin
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h10), 32'(q_producer[queue] & 16'hffff), 0,
                   "PRODUCER");
        advance_open(queue);
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h14), 32'(q_min_open[queue] & 16'hffff), 0,
                   "CONSUMER");
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h18), 32'h1, 0, "STATUS drained");
      end
    end
  endtask

  function automatic int random_queue();
    return $urandom_range(Queues - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic reset_models();
    for (int queue = 0; queue < Queues; queue++) begin
      q_enabled[queue] = 0;
      q_draining[queue] = 0;
      q_error[queue] = 0;
      q_error_pending[queue] = 0;
      q_discard[queue] = 0;
      q_refetch[queue] = 0;
      q_reads[queue] = 0;
    end
    host_reads.delete();
    releases_sent.delete();
    errors_expected.delete();
    entries.delete();
    beat_index = 0;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    reg_req_valid = 1'b0;
    reset_models();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_registers();
    int queue;
    $display("[%0d] register map", cycle);
    queue = random_queue();
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h18), 32'h0, 0, "STATUS after reset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h0c), 32'h0, 0, "CONTROL after reset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h1c), 32'h0, 1, "unmapped queue offset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h3c), 32'h0, 1, "unmapped queue offset");
    reg_expect(WIN_QUEUE, 20'(Queues * 64), 32'h0, 1, "queue past the last");
    reg_expect(WIN_DOORBELL, 20'(queue << 12), 32'h0, 0, "doorbell read");
    reg_write(WIN_DOORBELL, 20'(queue << 12) | 20'h4, 32'h5, 1'b1);
    reg_write(WIN_DOORBELL, 20'(queue << 12), 32'h5);
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h10), 32'h0, 0, "doorbell to a disabled queue");
    reg_write(WIN_QUEUE, queue_reg(queue, 'h1c), 32'h5, 1'b1);
    reg_write(WIN_QUEUE, queue_reg(queue, 'h08), 32'h3);
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h08), 32'h3, 0, "RING_SIZE");
    reg_write(WIN_QUEUE, queue_reg(queue, 'h00), 32'hffff_ffff);
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h00), 32'hffff_ffc0, 0, "RING_BASE_LO low bits");
    reg_write(WIN_QUEUE, queue_reg(queue, 'h0c), 32'h0000_ab00);
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h0c), 32'h0000_ab00, 0, "CONTROL event queue");
    reg_write(WIN_QUEUE, queue_reg(queue, 'h10), 32'h7);
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h10), 32'h0, 0, "PRODUCER is read-only");
  endtask

  // Random doorbells over many queues with every kind of command
  task automatic test_traffic(int queues, int rounds, string what);
    int chosen[$];
    int queue;
    $display("[%0d] %s: %0d queues, %0d doorbells", cycle, what, queues, rounds);
    for (int i = 0; i < queues; i++) begin
      queue = (i == 0) ? 0 : (i == 1) ? Queues - 1 : random_queue();
      while (q_enabled[queue]) queue = random_queue();
      chosen.push_back(queue);
      enable_queue(queue, (i == 2) ? 15 : $urandom_range(1, 6));
    end
    for (int round = 0; round < rounds; round++) begin
      queue = chosen[$urandom_range(chosen.size()-1)];
      post_commands(queue, $urandom_range(1, 12));
      if ($urandom_range(9) == 0) begin
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h10), 32'(q_producer[queue] & 16'hffff), 0,
                   "PRODUCER");
      end
      repeat ($urandom_range(6)) @(negedge clk);
    end
    wait_quiet(what);
    check_consumers();
  endtask

  // A post, a counter add and a counter set leave on the op stream in ring
  // order like any command, and a fence behind the post is offered to the
  // ordering unit at once. The ordering unit holds the fence twice, as it does
  // while the post is unanswered, and the queue gives back and reads the fence
  // and the puts behind it again each time.
  task automatic test_post_route();
    int queue;
    int ctrs_before;
    int fences_before;
    int stale_before;
    int unsigned givebacks_before;
    longint first;
    longint start;
    logic [511:0] c;
    $display("[%0d] counter commands and a post on the op stream, a fence held behind them",
             cycle);
    release_pct = 0;
    block_pct = 0;
    park_pct = 0;
    wait_quiet("before the post");
    do queue = random_queue(); while (q_enabled[queue]);
    enable_queue(queue, 5);
    first = q_producer[queue];

    // Post, counter add, counter set, fence, then puts
    c = '0;
    c[7:0] = 8'h01;
    c[9] = 1'b1;
    c[63:32] = 64;
    ring_mem[key(queue, first%(1<<q_size[queue]))] = c;
    c = '0;
    c[7:0] = 8'h08;
    c[463:448] = 16'h0005;
    ring_mem[key(queue, (first+1)%(1<<q_size[queue]))] = c;
    c = '0;
    c[7:0] = 8'h09;
    c[463:448] = 16'h0006;
    ring_mem[key(queue, (first+2)%(1<<q_size[queue]))] = c;
    c = '0;
    c[7:0] = 8'h06;
    ring_mem[key(queue, (first+3)%(1<<q_size[queue]))] = c;
    for (int i = 4; i < 10; i++) begin
      c = '0;
      c[7:0] = 8'h01;
      c[63:32] = 100;
      ring_mem[key(queue, (first+i)%(1<<q_size[queue]))] = c;
    end
    ctrs_before = ctrs_seen;
    fences_before = fences_seen;
    stale_before = stale_seen;
    givebacks_before = givebacks_seen;
    force_block_queue = queue;
    force_block_index = first + 3;
    forced_blocks = 2;
    q_producer[queue] += 10;
    reg_write(WIN_DOORBELL, 20'(queue << 12), 32'(q_producer[queue] & 16'hffff));
    start = cycle;
    while (forced_blocks != 0) begin
      @(negedge clk);
      if (cycle - start > 2000) fail("the fence was not offered twice behind the post");
    end
    wait_quiet("post and fence");
    force_block_queue = -1;
    $display("[%0d] %0d counter commands and posts, %0d fences, %0d stale, %0d give-backs", cycle,
             ctrs_seen - ctrs_before, fences_seen - fences_before, stale_seen - stale_before,
             givebacks_seen - givebacks_before);
    if (ctrs_seen - ctrs_before != 3) fail("the post and counter commands did not leave once each");
    if (fences_seen - fences_before != 1) fail("the fence was not taken once");
    if (givebacks_seen - givebacks_before < 2) fail("the queue did not give back at each hold");
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  // A put blocks its queue three times with a malformed command, an inline
  // put, a counter add and a post behind it. None of them may take effect before the put
  // is taken, and each takes effect exactly once.
  // A put at the head of a queue is blocked three times with 15 puts behind
  // it, while host reads take 60 to 120 cycles, so that reads are in flight
  // at the give-backs. Software then wraps the ring over the slots that the
  // consumer index has passed.
  task automatic test_giveback();
    int queue;
    longint first;
    int unsigned givebacks_before;
    int unsigned stale_before;
    int unsigned reads_checked;
    logic [31:0] rdata;
    bit error;
    $display("[%0d] give-back of a blocked queue with reads in flight", cycle);
    release_pct = 0;
    block_pct = 0;
    park_pct = 0;
    wait_quiet("before the give-back");
    disable_all();
    queue = random_queue();
    enable_queue(queue, 5);
    min_latency = 60;
    max_latency = 120;
    givebacks_before = givebacks_seen;
    stale_before = stale_beats;
    first = q_producer[queue];
    force_block_queue = queue;
    force_block_index = first;
    forced_blocks = 3;
    puts_only = 1'b1;
    post_commands(queue, 16);
    puts_only = 1'b0;

    // Read the consumer index while the head is still untaken
    reads_checked = 0;
    while (forced_blocks != 0) begin
      reg_access(1'b0, WIN_QUEUE, queue_reg(queue, 'h14), 0, rdata, error);
      if (forced_blocks != 0) begin
        reads_checked++;
        if (error || rdata != 32'(first & 16'hffff)) begin
          fail($sformatf("CONSUMER reads %0d while command %0d waits", rdata, first));
        end
      end
      if (cycle > 400000) fail("the put was not offered three times");
    end
    wait_quiet("give-back");

    // Wrap the ring over the slots behind the consumer index
    post_commands(queue, 30);
    wait_quiet("rewritten slots");
    min_latency = 4;
    max_latency = 40;
    force_block_queue = -1;
    $display("[%0d] %0d give-backs, %0d stale beats, %0d consumer reads while blocked", cycle,
             givebacks_seen - givebacks_before, stale_beats - stale_before, reads_checked);
    if (givebacks_seen - givebacks_before < 3) fail("the blocked queue did not give back three times");
    if (stale_beats == stale_before) fail("no read was in flight at a give-back");
    if (reads_checked == 0) fail("the consumer index was never read while the head waited");
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  // Queue control writes under a stream of rewinds: each is taken within a
  // bound, because new commands stop while one waits
  localparam int unsigned ControlWriteLimit = 64;

  task automatic test_control_bound();
    int unsigned worst;
    int unsigned blocks_before;
    int unsigned queues;
    $display("[%0d] queue control writes beside a stream of rewinds", cycle);
    release_pct = 0;
    block_pct = 90;
    park_pct = 10;
    resume_max = 8;
    wait_quiet("before the control writes");
    disable_all();
    queues = (Queues > 64) ? 64 : Queues;
    for (int q = 0; q < queues; q++) enable_queue(q, 6);
    blocks_before = blocks_made;
    worst = 0;
    puts_only = 1'b1;
    for (int round = 0; round < 40; round++) begin
      longint start;
      int queue;
      logic [31:0] rdata;
      bit error;
      for (int q = 0; q < queues; q++) post_commands(q, 8);
      queue = $urandom_range(queues - 1);
      repeat ($urandom_range(0, 20)) @(posedge clk);
      start = cycle;
      reg_access(1'b1, WIN_QUEUE, queue_reg(queue, 'h0c), {16'h0, q_eq[queue], 8'h01}, rdata,
                 error);
      if (error) fail("control write gave an error");
      if (cycle - start > worst) worst = int'(cycle - start);
    end
    puts_only = 1'b0;
    resume_max = 80;
    wait_quiet("control writes");
    $display("[%0d] longest control write %0d cycles beside %0d blocks", cycle, worst,
             blocks_made - blocks_before);
    if (worst > ControlWriteLimit) begin
      fail($sformatf("a control write took %0d cycles, limit %0d", worst, ControlWriteLimit));
    end
    if (blocks_made - blocks_before < 100) fail("too few rewinds beside the control writes");
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  task automatic test_block_replay();
    int queue;
    int ctrs_before;
    int malformed_before;
    int stale_before;
    longint first;
    longint start;
    logic [511:0] c;
    $display("[%0d] blocked put with commands, a counter add and a post behind", cycle);
    release_pct = 0;
    block_pct = 0;
    park_pct = 0;
    wait_quiet("before the blocked put");
    do queue = random_queue(); while (q_enabled[queue]);
    enable_queue(queue, 5);
    first = q_producer[queue];
    c = '0;
    c[7:0] = 8'h01;
    c[63:32] = 64;
    ring_mem[key(queue, first%(1<<q_size[queue]))] = c;
    c = '0;
    c[7:0] = 8'hff;
    ring_mem[key(queue, (first+1)%(1<<q_size[queue]))] = c;
    c = '0;
    c[7:0] = 8'h02;
    c[63:32] = 8;
    ring_mem[key(queue, (first+2)%(1<<q_size[queue]))] = c;
    c = '0;
    c[7:0] = 8'h08;
    c[463:448] = 16'h0005;
    ring_mem[key(queue, (first+3)%(1<<q_size[queue]))] = c;
    c = '0;
    c[7:0] = 8'h01;
    c[9] = 1'b1;
    c[63:32] = 64;
    ring_mem[key(queue, (first+4)%(1<<q_size[queue]))] = c;
    ctrs_before = ctrs_seen;
    malformed_before = malformed_seen;
    stale_before = stale_seen;
    force_block_queue = queue;
    force_block_index = first;
    forced_blocks = 3;
    q_producer[queue] += 5;

    // Hold the op stream until all five have landed, so the commands behind
    // the put are on their way when it blocks
    op_ready_pct = 0;
    reg_write(WIN_DOORBELL, 20'(queue << 12), 32'(q_producer[queue] & 16'hffff));
    start = cycle;
    while (q_landed[queue] < first + 5) begin
      @(negedge clk);
      if (cycle - start > 2000) fail("the five commands never landed");
    end
    repeat (4) @(negedge clk);
    op_ready_pct = 80;
    start = cycle;
    while (forced_blocks != 0) begin
      @(negedge clk);
      if (cycle - start > 2000) fail("the put was not offered three times");
    end
    wait_quiet("blocked put");
    force_block_queue = -1;
    $display("[%0d] %0d counter commands, %0d malformed, %0d stale commands since the block",
             cycle, ctrs_seen - ctrs_before, malformed_seen - malformed_before,
             stale_seen - stale_before);
    if (ctrs_seen - ctrs_before != 2) fail("the counter add and the post did not leave once each");
    if (malformed_seen - malformed_before != 1) fail("the malformed command was not taken once");
    if (stale_seen == stale_before) fail("no command behind the blocked put became stale");
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  // Waiting queues keep heads from an allowance of a quarter of the slots,
  // first come. Each queue is blocked at its first put and held there, one
  // after another, so the order of their give-backs is known.
  task automatic block_held(int queues, output int order[$]);
    int queue;
    order.delete();
    first_kept.delete();
    hold_resumes = 1'b1;
    block_pct = 100;
    for (int i = 0; i < queues; i++) begin
      do queue = random_queue(); while (q_enabled[queue]);
      enable_queue(queue, 4);
      puts_only = 1'b1;
      post_commands(queue, 3);
      puts_only = 1'b0;
      while (!first_kept.exists(queue)) begin
        @(negedge clk);
        if (cycle - last_progress > 4000) fail($sformatf("queue %0d never gave back", queue));
      end
      order.push_back(queue);
    end
  endtask

  task automatic test_allowance();
    localparam int unsigned Allowance = CmdSlots / 4;
    int queues;
    int order[$];
    int kept;
    longint head_at[Queues];
    $display("[%0d] kept heads from the allowance of %0d slots", cycle, Allowance);
    release_pct = 0;
    block_pct = 0;
    park_pct = 0;
    wait_quiet("before the allowance");
    disable_all();
    min_latency = 60;
    max_latency = 80;
    queues = (Queues > Allowance + 2) ? Allowance + 2 : Queues;
    giveback_kept.delete();
    giveback_queues.delete();
    head_taken_at.delete();

    // First come: the first Allowance queues keep their heads
    block_held(queues, order);
    kept = 0;
    foreach (order[i]) begin
      if (first_kept[order[i]]) kept++;
      if (first_kept[order[i]] != (i < Allowance)) begin
        fail($sformatf("waiting queue %0d of %0d %s its head", i + 1, queues,
                       first_kept[order[i]] ? "kept" : "did not keep"));
      end
    end
    $display("[%0d] %0d of %0d waiting queues kept their heads", cycle, kept, queues);

    // Kept heads are offered at once after the resume, the others after a
    // host read
    block_pct = 0;
    foreach (order[i]) begin
      advance_open(order[i]);
      head_at[order[i]] = q_min_open[order[i]];
      resume_seen_at[order[i]] = -1;
    end
    release_held();
    wait_quiet("allowance released");
    foreach (order[i]) begin
      int queue = order[i];
      longint taken_at = taken_cycle(queue, head_at[queue]);
      longint delay = taken_at - resume_seen_at[queue];
      if (resume_seen_at[queue] < 0 || taken_at < 0) begin
        fail($sformatf("queue %0d head never offered after its resume", queue));
      end else if (resume_kept[queue] ? (delay >= min_latency) : (delay < min_latency)) begin
        fail($sformatf("queue %0d head offered %0d cycles after its resume, kept %0d", queue,
                       delay, resume_kept[queue]));
      end
    end

    // The allowance came back as the kept heads were taken
    disable_all();
    giveback_kept.delete();
    giveback_queues.delete();
    block_held((Queues > Allowance) ? Allowance : Queues, order);
    foreach (order[i]) begin
      if (!first_kept[order[i]]) begin
        fail("the allowance was not returned after the kept heads were taken");
      end
    end
    block_pct = 0;
    release_held();
    wait_quiet("allowance returned");
    disable_all();
    min_latency = 4;
    max_latency = 40;
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  // A waiting queue that kept its head gives it back when it is disabled, and
  // the head is never offered again
  task automatic test_disable_kept();
    int order[$];
    int queue;
    longint head;
    int unsigned givebacks_earlier;
    int unsigned cancels_before;
    $display("[%0d] disable of a waiting queue with a kept head", cycle);
    release_pct = 0;
    block_pct = 0;
    park_pct = 0;
    wait_quiet("before the disable of a kept head");
    disable_all();
    giveback_kept.delete();
    giveback_queues.delete();
    head_taken_at.delete();
    block_held(1, order);
    queue = order[0];
    if (!first_kept[queue]) fail("the only waiting queue did not keep its head");
    advance_open(queue);
    head = q_min_open[queue];
    givebacks_earlier = givebacks_seen;
    cancels_before = cancels_seen;
    disable_queue(queue);
    repeat (4) @(negedge clk);
    if (givebacks_seen != givebacks_earlier + 1 || giveback_queues[$] != queue || giveback_kept[$]) begin
      fail("the disable did not give back the kept head");
    end
    block_pct = 0;
    release_held();
    wait_quiet("disabled kept head");
    if (cancels_seen != cancels_before) fail("the given-back head was cancelled");
    if (taken_cycle(queue, head) >= 0) fail("the given-back head was offered");
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  // A kept head goes back while the other queues find fewer free slots than
  // one read needs
  task automatic test_reclaim();
    int order[$];
    int queue;
    int others[$];
    int other;
    longint start;
    $display("[%0d] kept head given back while slots run short", cycle);
    release_pct = 0;
    block_pct = 0;
    park_pct = 0;
    wait_quiet("before the reclaim");
    disable_all();
    block_held(1, order);
    queue = order[0];
    if (!first_kept[queue]) fail("the only waiting queue did not keep its head");
    block_pct = 0;

    // Fill the buffer: nothing leaves while the op stream is held
    op_ready_pct = 0;
    for (int i = 0; i < CmdSlots / 16 + 2 && i < Queues - 1; i++) begin
      do other = random_queue(); while (q_enabled[other]);
      enable_queue(other, 5);
      others.push_back(other);
    end
    foreach (others[i]) begin
      puts_only = 1'b1;
      post_commands(others[i], 16);
      puts_only = 1'b0;
    end
    start = cycle;
    while (last_kept[queue]) begin
      @(negedge clk);
      if (cycle - start > 3000) fail("the kept head was not given back while slots ran short");
    end
    $display("[%0d] kept head given back %0d cycles after the buffer filled", cycle, cycle - start);
    op_ready_pct = 80;
    release_held();
    wait_quiet("reclaim");
    disable_all();
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  // A queue in the error state gives back all its commands when it waits, and
  // reads those before the failed one again after its resume
  task automatic test_error_giveback();
    int queue;
    longint first;
    int unsigned errors_before;
    int unsigned givebacks_before;
    int unsigned refetched_before;
    $display("[%0d] give-back of a queue in the error state", cycle);
    release_pct = 0;
    block_pct = 0;
    park_pct = 0;
    wait_quiet("before the error give-back");
    disable_all();
    do queue = random_queue(); while (q_enabled[queue]);
    enable_queue(queue, 5);
    first = q_producer[queue];
    force_error_queue = queue;
    force_error_index = first + 9;
    force_block_queue = queue;
    force_block_index = first + 2;
    forced_blocks = 1;
    errors_before = fetch_errors_seen;
    givebacks_before = givebacks_seen;
    refetched_before = refetched_beats;

    // Hold the op stream until the failed beat has landed, so the queue is in
    // the error state when its third put blocks
    op_ready_pct = 0;
    puts_only = 1'b1;
    post_commands(queue, 14);
    puts_only = 1'b0;
    while (!q_error[queue]) begin
      @(negedge clk);
      if (cycle - last_progress > 4000) fail("the forced fetch error never landed");
    end
    repeat (8) @(negedge clk);
    op_ready_pct = 80;
    wait_quiet("error give-back");
    force_error_queue = -1;
    force_block_queue = -1;
    if (givebacks_seen == givebacks_before) fail("the queue in the error state did not give back");
    if (refetched_beats - refetched_before < 7) begin
      fail($sformatf("%0d commands read again, expected the 7 before the failed one",
                     refetched_beats - refetched_before));
    end
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h18), 32'h3, 0, "STATUS error after the refetch");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h14), 32'((first + 9) & 16'hffff), 0,
               "CONSUMER at the failed command after the refetch");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h10), 32'(q_producer[queue] & 16'hffff), 0,
               "PRODUCER after the refetch");
    disable_queue(queue);
    wait_quiet("error give-back disabled");
    block_pct = 10;
    park_pct = 10;
    release_pct = 5;
  endtask

  // Fetch errors stop a queue until it is disabled and enabled again
  task automatic test_errors(int queues);
    int chosen[$];
    int queue;
    $display("[%0d] fetch errors on %0d queues", cycle, queues);
    error_per_mille = 40;
    for (int i = 0; i < queues; i++) begin
      do queue = random_queue(); while (q_enabled[queue]);
      chosen.push_back(queue);
      enable_queue(queue, $urandom_range(2, 5));
    end
    for (int round = 0; round < 20 * queues; round++) begin
      queue = chosen[$urandom_range(chosen.size()-1)];
      if (!q_error[queue] && !q_discard[queue]) post_commands(queue, $urandom_range(1, 8));
      repeat ($urandom_range(8)) @(negedge clk);
    end
    error_per_mille = 0;
    wait_quiet("errors");
    foreach (chosen[i]) begin
      queue = chosen[i];
      if (q_discard[queue]) begin
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h18), 32'h3, 0, "STATUS error");
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h14), 32'(q_error_index[queue] & 16'hffff), 0,
                   "CONSUMER at the failed command");
        disable_queue(queue);
      end
    end
    wait_quiet("errors disabled");
    foreach (chosen[i]) begin
      queue = chosen[i];
      if (!q_enabled[queue]) begin
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h18), 32'h0, 0, "STATUS disabled");
        enable_queue(queue, 4);
        post_commands(queue, 10);
      end
    end
    wait_quiet("errors recovered");
  endtask

  // Disable queues with commands buffered and in flight
  task automatic test_disable(int queues);
    int chosen[$];
    int queue;
    $display("[%0d] disable under traffic on %0d queues", cycle, queues);
    foreach (q_enabled[i]) if (q_enabled[i]) chosen.push_back(i);

    // Enable more queues if few are, because a queue that waits when it is
    // disabled may hold no command to cancel
    while (chosen.size() < queues && chosen.size() < Queues) begin
      do queue = random_queue(); while (q_enabled[queue] || q_draining[queue]);
      enable_queue(queue, 5);
      chosen.push_back(queue);
    end
    op_ready_pct  = 5;
    foreach (chosen[i]) post_commands(chosen[i], $urandom_range(4, 20));
    repeat (60) @(negedge clk);
    for (int i = 0; i < queues && i < chosen.size(); i++) begin
      disable_queue(chosen[i]);
      repeat ($urandom_range(20)) @(negedge clk);
    end
    op_ready_pct  = 80;
    wait_quiet("disable");
    foreach (chosen[i]) begin
      queue = chosen[i];
      if (!q_enabled[queue]) begin
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h18), 32'h0, 0, "STATUS after drain");
        reg_expect(WIN_QUEUE, queue_reg(queue, 'h0c), {16'h0, q_eq[queue], 8'h00}, 0,
                   "CONTROL after drain");
      end
    end
  endtask

  // A queue whose commands have all left is disabled and STATUS is read back
  // to back until it reads disabled. Every read in the draining state must
  // have bit 8 set, also while the disabled event waits to leave.
  task automatic test_status_draining();
    int queue;
    int reads;
    int draining_reads;
    logic [31:0] rdata;
    bit error;
    $display("[%0d] STATUS reads of draining queues", cycle);
    draining_reads = 0;
    for (int round = 0; round < 8; round++) begin
      do queue = random_queue(); while (q_enabled[queue] || q_draining[queue]);
      enable_queue(queue, 4);
      post_commands(queue, 3);
      wait_quiet("commands taken before the disable");
      op_ready_pct = (round % 2 == 0) ? 0 : 80;
      disable_queue(queue);
      reads = 0;
      do begin
        reg_access(1'b0, WIN_QUEUE, queue_reg(queue, 'h18), 0, rdata, error);
        reads++;
        if (error) fail("STATUS read of a draining queue gave an error");
        if (rdata[1:0] == 2'd2) begin
          draining_reads++;
          if (!rdata[8]) begin
            fail($sformatf("queue %0d read STATUS %08h in read %0d after its disable", queue,
                           rdata, reads));
          end
        end
        if (reads == 4) op_ready_pct = 80;
        if (reads > 500) fail("a disabled queue never drained");
      end while (rdata[1:0] != 2'd0);
      op_ready_pct = 80;
      wait_quiet("drained queue");
    end
    $display("[%0d] %0d STATUS reads in the draining state", cycle, draining_reads);
    if (draining_reads < 8) fail("too few STATUS reads found a queue draining");
  endtask

  task automatic disable_all();
    foreach (q_enabled[i]) begin
      if (q_enabled[i] && !q_draining[i]) disable_queue(i);
    end
    wait_quiet("all disabled");
  endtask

  // One command a cycle from the buffer, and close to it from the rings
  task automatic test_rate();
    int queues;
    int burst;
    int count;
    longint start;
    longint last;
    queues = (Queues >= 32) ? 32 : Queues;
    $display("[%0d] issue rate over %0d queues", cycle, queues);
    puts_only = 1'b1;
    block_pct = 0;
    park_pct = 0;
    min_latency = 2;
    max_latency = 6;
    data_valid_pct = 100;
    req_ready_pct = 100;
    release_pct = 0;
    op_ready_pct = 0;
    for (int queue = 0; queue < queues; queue++) begin
      enable_queue(queue, 8);
      post_commands(queue, 200);
    end

    // Fill the buffer, then open the output
    do begin
      last = last_progress;
      repeat (100) @(negedge clk);
    end while (last_progress != last || fetch_req_valid);
    @(negedge clk);
    op_ready_pct = 100;
    op_ready = 1'b1;
    burst = 0;
    start = 0;
    while (burst < 150) begin
      @(posedge clk);
      if (op_valid && op_ready) begin
        if (start == 0) start = cycle;
        burst++;
      end else if (start != 0) begin
        fail($sformatf("gap in issue from a full buffer after %0d commands", burst));
      end
    end
    $display("[%0d] %0d commands on consecutive cycles", cycle, burst);

    // Steady state with the rings feeding the buffer
    count = 0;
    start = cycle;
    repeat (2000) begin
      @(posedge clk);
      if (op_valid && op_ready) count++;
    end
    $display("[%0d] %0d commands in 2000 cycles", cycle, count);
    if (count < 1800) fail($sformatf("issue rate %0d in 2000 cycles", count));
    puts_only = 1'b0;
    block_pct = 10;
    park_pct = 10;
    min_latency = 4;
    max_latency = 40;
    data_valid_pct = 85;
    req_ready_pct = 80;
    op_ready_pct = 80;
    wait_quiet("rate");
    disable_all();
  endtask

  // Reset in mid-traffic, then a register access in the first cycle out of reset
  task automatic test_reset();
    int queue;
    logic [31:0] rdata;
    bit error;
    $display("[%0d] reset in mid-traffic", cycle);
    for (int i = 0; i < 6; i++) begin
      do queue = random_queue(); while (q_enabled[queue]);
      enable_queue(queue, 5);
      post_commands(queue, 20);
    end
    repeat ($urandom_range(5, 40)) @(negedge clk);
    release_pct = 0;
    do_reset(3);
    reg_req.write  = 1'b0;
    reg_req.window = WIN_QUEUE;
    reg_req.addr   = queue_reg(queue, 'h18);
    reg_req.wdata  = 0;
    reg_req.wstrb  = 4'hf;
    reg_req_valid  = 1'b1;
    // The request is held from the first cycle until the unit takes it
    begin
      int waited = 0;
      do begin
        @(posedge clk);
        if (++waited > 3) fail("register request held from reset not taken");
      end while (!reg_req_ready);
    end
    @(negedge clk);
    reg_req_valid = 1'b0;
    do @(posedge clk); while (!reg_rsp_valid);
    if (reg_rsp.rdata !== 32'h0 || reg_rsp.error) fail("STATUS after reset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h10), 32'h0, 0, "PRODUCER after reset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h08), 32'h0, 0, "RING_SIZE after reset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h0c), 32'h0, 0, "CONTROL after reset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h00), 32'h0, 0, "RING_BASE_LO after reset");
    reg_expect(WIN_QUEUE, queue_reg(queue, 'h04), 32'h0, 0, "RING_BASE_HI after reset");
    repeat (4) @(negedge clk);
    if (!idle) fail("not idle after reset");
    release_pct = 5;
  endtask

  // Clock enable low in mid-traffic
  task automatic test_clock_gate();
    $display("[%0d] clock enable low in mid-traffic", cycle);
    for (int i = 0; i < 10; i++) begin
      repeat ($urandom_range(3, 30)) @(negedge clk);
      clk_en = 1'b0;
      repeat ($urandom_range(1, 10)) @(negedge clk);
      clk_en = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    int traffic_queues;
    if (!$value$plusargs("testname=%s", test_name)) test_name = "trm_frontend";
    reg_req_valid = 1'b0;
    reg_req = '0;
    fetch_data = '0;
    release_op = '0;
    reset_models();
    do_reset(4);
    traffic_queues = (Queues >= 64) ? 40 : Queues - 4;
    $display("[%0d] %s: %0d queues, %0d command slots", cycle, test_name, Queues, CmdSlots);

    test_registers();
    release_pct = 5;
    test_traffic(traffic_queues, 300, "traffic");
    test_post_route();
    test_block_replay();
    test_giveback();
    test_control_bound();
    fork
      test_clock_gate();
      begin
        int queue;
        for (int i = 0; i < 100; i++) begin
          do queue = random_queue(); while (!q_enabled[queue]);
          post_commands(queue, $urandom_range(1, 6));
        end
      end
    join
    wait_quiet("clock gating");
    test_disable(6);
    disable_all();
    test_errors(4);
    disable_all();
    test_allowance();
    test_disable_kept();
    test_status_draining();
    test_reclaim();
    test_error_giveback();
    release_pct = 0;
    test_rate();
    release_pct = 5;
    test_reset();
    test_traffic(8, 100, "after reset");
    disable_all();

    $display("[%0d] %0d ops, %0d counter commands, %0d released, %0d queue events", cycle,
             ops_seen, ctrs_seen, released_seen, queue_events_seen);
    $display("[%0d] %0d fences, %0d cancelled, %0d malformed, %0d reads, %0d beats", cycle,
             fences_seen, cancels_seen, malformed_seen, reads_seen, beats_sent);
    $display("[%0d] %0d fetch errors, %0d cycles checked idle after reset", cycle,
             fetch_errors_seen, fresh_cycles);
    $display("[%0d] %0d blocks, %0d parks, %0d stale commands, %0d disabled events held", cycle,
             blocks_made, parks_made, stale_seen, event_blocks);
    $display("[%0d] %0d give-backs, %0d heads kept, %0d stale beats dropped", cycle,
             givebacks_seen, heads_kept, stale_beats);
    $display("[%0d] %0d kept heads given back in the cycle of their queue's resume", cycle,
             drops_at_resume);
    if (blocks_made == 0 || parks_made == 0 || stale_seen == 0 || event_blocks == 0) begin
      fail("a block, park, stale command or held disabled event was never seen");
    end
    if (givebacks_seen == 0 || heads_kept == 0 || heads_kept == givebacks_seen ||
        stale_beats == 0) begin
      fail("a give-back keeping its head, one giving back all, or a stale beat was never seen");
    end
    if (cancels_seen == 0 || malformed_seen == 0 || released_seen == 0 || fences_seen == 0 ||
        ctrs_seen == 0 || fetch_errors_seen == 0) begin
      fail("a class of commands was never seen");
    end
    if (fresh_cycles == 0) fail("idle was never checked after reset");
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
