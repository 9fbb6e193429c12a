// Request tracker testbench

`include "trm_assert.svh"

module tb_trm_tracker;

  import trm_pkg::*;

  localparam int unsigned WatchdogCycles = 3000 + 4 * NumTags;
  localparam int unsigned MaxHeldTags = 4;
  localparam int unsigned NumDests = 8;
  localparam int unsigned MapWords = FailMapBits / 32;
  localparam int unsigned ClockPeriod = 10;

  typedef enum int {
    TagFree,
    TagHeld,
    TagLive
  } tag_state_e;

  // An operation that the tracker holds, as the model sees it
  typedef struct {
    trm_issue_t  issue;
    int unsigned remaining;
    trm_status_e status;
  } live_t;

  // A response packet on its way through the fabric
  typedef struct {
    trm_pkt_hdr_t hdr;
    int unsigned  beats;
  } packet_t;

  typedef struct {
    trm_status_e code;
    logic [31:0] info;
  } error_t;

  typedef enum int {
    RegFailSet,
    RegFailClear,
    RegActive,
    RegMapRead,
    RegUnmapped
  } reg_kind_e;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic clk_en;
  logic dut_clk;
  logic idle;
  trm_err_t err;
  logic [NodeW-1:0] node_id;

  logic reg_req_valid;
  logic reg_req_ready;
  trm_reg_req_t reg_req;
  logic reg_rsp_valid;
  trm_reg_rsp_t reg_rsp;
  logic tag_valid;
  logic tag_ready;
  trm_tag_t tag;
  logic issue_valid;
  logic issue_ready;
  trm_issue_t issue;
  logic work_valid;
  logic work_ready;
  trm_work_t work;
  logic cpl_valid;
  logic cpl_ready;
  trm_cpl_t cpl;
  logic rsp_valid;
  logic rsp_ready;
  trm_axis_t rsp;
  logic fail_valid;
  logic fail_ready;
  logic [NodeW-1:0] fail_node;

  logic lw_req_valid;
  trm_wr_req_t lw_req;
  logic lw_data_valid;
  trm_wr_data_t lw_data;
  logic lw_rsp_ready;
  logic lock_req_valid;
  trm_lock_req_t lock_req;
  logic lock_gnt_ready;
  logic lock_rel_valid;
  logic [LockIdW-1:0] lock_rel_id;

  trm_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (clk_en),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  trm_tracker u_dut (
      .clk_i           (dut_clk),
      .rst_ni          (rst_n),
      .clk_en_i        (clk_en),
      .idle_o          (idle),
      .err_o           (err),
      .node_id_i       (node_id),
      .reg_req_valid_i (reg_req_valid),
      .reg_req_ready_o (reg_req_ready),
      .reg_req_i       (reg_req),
      .reg_rsp_valid_o (reg_rsp_valid),
      .reg_rsp_o       (reg_rsp),
      .tag_valid_o     (tag_valid),
      .tag_ready_i     (tag_ready),
      .tag_o           (tag),
      .issue_valid_i   (issue_valid),
      .issue_ready_o   (issue_ready),
      .issue_i         (issue),
      .work_valid_o    (work_valid),
      .work_ready_i    (work_ready),
      .work_o          (work),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl),
      .rsp_valid_i     (rsp_valid),
      .rsp_ready_o     (rsp_ready),
      .rsp_i           (rsp),
      .fail_valid_i    (fail_valid),
      .fail_ready_o    (fail_ready),
      .fail_node_i     (fail_node),
      .lw_req_valid_o  (lw_req_valid),
      .lw_req_ready_i  (1'b1),
      .lw_req_o        (lw_req),
      .lw_data_valid_o (lw_data_valid),
      .lw_data_ready_i (1'b1),
      .lw_data_o       (lw_data),
      .lw_rsp_valid_i  (1'b0),
      .lw_rsp_ready_o  (lw_rsp_ready),
      .lw_rsp_i        ('0),
      .lock_req_valid_o(lock_req_valid),
      .lock_req_ready_i(1'b1),
      .lock_req_o      (lock_req),
      .lock_gnt_valid_i(1'b0),
      .lock_gnt_ready_o(lock_gnt_ready),
      .lock_gnt_id_i   ('0),
      .lock_rel_valid_o(lock_rel_valid),
      .lock_rel_ready_i(1'b1),
      .lock_rel_id_o   (lock_rel_id)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  string name;
  int unsigned num_ops;
  int unsigned reset_at;
  int unsigned stray_percent;
  int unsigned fail_permille;
  int unsigned error_percent;
  int unsigned ready_percent;
  bit gating;
  bit pending;

  initial begin
    if (!$value$plusargs("testname=%s", name)) name = "tracker";
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 2000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("stray=%d", stray_percent)) stray_percent = 3;
    if (!$value$plusargs("fail_permille=%d", fail_permille)) fail_permille = 1;
    if (!$value$plusargs("status_errors=%d", error_percent)) error_percent = 5;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    gating  = $test$plusargs("gating");
    pending = $test$plusargs("pending");
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  tag_state_e tag_state[NumTags];
  int unsigned tag_gen[NumTags];
  live_t live[int unsigned];
  trm_tag_t held[$];
  bit map[FailMapBits];
  bit failing[FailMapBits];
  logic [NodeW-1:0] dests[NumDests];
  trm_work_t expect_work[$];
  trm_cpl_t expect_cpl[int unsigned];
  error_t expect_err[$];
  packet_t pool[$];
  int unsigned errors;
  int unsigned next_ring;
  int unsigned issued;
  int unsigned completed;
  int unsigned failed_at_issue;
  int unsigned strays;
  int unsigned segments;
  int unsigned stuck;
  int unsigned cycle;
  int unsigned never_complete;
  int unsigned swept;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit chance_permille(int unsigned permille);
    return ($urandom_range(999) < permille);
  endfunction

  function automatic int unsigned map_index(logic [NodeW-1:0] node);
    return int'(node) % FailMapBits;
  endfunction

  task automatic report(string message);
    errors++;
    $error("%s: %s", name, message);
    if (errors > 20) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  // Completion that the model predicts for an operation
  function automatic trm_cpl_t predict_cpl(trm_issue_t op, trm_status_e status);
    trm_cpl_t expected;
    expected.event_type = EV_COMPLETION;
    expected.opcode = op.op.cmd.opcode;
    expected.status = status;
    expected.queue = op.op.queue;
    expected.ring_index = op.op.ring_index;
    expected.dest_slot = op.dest_slot;
    expected.tracked = op.tracked;
    expected.event_on_success = op.op.cmd.flags.event_on_success;
    expected.counter = op.op.cmd.counter;
    expected.event_queue = op.op.cmd.event_queue;
    expected.dest = op.op.cmd.dest;
    expected.length = op.op.cmd.length;
    expected.local_addr = op.op.cmd.local_addr;
    expected.remote_addr = op.op.cmd.remote_addr;
    return expected;
  endfunction

  // Bytes that the acknowledgements must cover
  function automatic int unsigned op_bytes(trm_cmd_t cmd);
    if (cmd.opcode == OP_ATOMIC) begin
      return cmd.atomic_op.wide ? 8 : 4;
    end
    return cmd.length;
  endfunction

  function automatic bit completes_by_response(trm_cmd_t cmd);
    return !((cmd.opcode == OP_GET) || ((cmd.opcode == OP_ATOMIC) && cmd.atomic_op.fetch));
  endfunction

  // Random operation on one of the test destinations
  function automatic trm_issue_t random_issue(trm_tag_t with_tag, bit allow_pending);
    trm_issue_t  op;
    int unsigned kind;
    op = '0;
    op.tag = with_tag;
    op.op.queue = QueueW'($urandom);
    op.op.ring_index = RingIndexW'(next_ring);
    op.op.status = ST_OK;
    op.op.event_type = EV_COMPLETION;
    op.op.cmd.dest = dests[$urandom_range(NumDests-1)];
    op.op.cmd.flags.event_on_success = 1'($urandom);
    op.op.cmd.counter = trm_ctr_ref_t'($urandom);
    op.op.cmd.event_queue = 8'($urandom);
    op.op.cmd.local_addr = {$urandom, $urandom};
    op.op.cmd.remote_addr = {$urandom, $urandom};
    op.op.cmd.rkey = trm_rkey_t'($urandom);
    op.dest_slot = DestSlotW'($urandom);
    op.tracked = 1'($urandom);
    kind = (allow_pending && chance(3)) ? $urandom_range(10, 11) : $urandom_range(9);
    case (kind)
      0, 1, 2: begin
        op.op.cmd.opcode = OP_PUT;
        op.op.cmd.length = chance(20) ? $urandom_range(4097, 20000) : $urandom_range(1, 4096);
      end
      3, 4: begin
        op.op.cmd.opcode = OP_PUT_INLINE;
        op.op.cmd.length = $urandom_range(1, InlineBytes);
      end
      5, 6: begin
        op.op.cmd.opcode = OP_PUT_SIGNAL;
        op.op.cmd.length = $urandom_range(1, 9000);
      end
      7, 8, 9: begin
        op.op.cmd.opcode = OP_ATOMIC;
        op.op.cmd.atomic_op.op = AOP_ADD;
        op.op.cmd.atomic_op.wide = 1'($urandom);
        op.op.cmd.length = $urandom_range(0, 64);
      end
      10: begin
        op.op.cmd.opcode = OP_GET;
        op.op.cmd.length = $urandom_range(1, 300);
      end
      default: begin
        op.op.cmd.opcode = OP_ATOMIC;
        op.op.cmd.atomic_op.op = AOP_SWAP;
        op.op.cmd.atomic_op.wide = 1'b1;
        op.op.cmd.atomic_op.fetch = 1'b1;
      end
    endcase
    next_ring++;
    return op;
  endfunction

  // Response header for a segment of a live operation
  function automatic trm_pkt_hdr_t response_hdr(trm_issue_t op, trm_pkt_type_e kind,
                                                int unsigned bytes, trm_status_e status);
    trm_pkt_hdr_t hdr;
    hdr = '0;
    hdr.pkt_type = kind;
    hdr.src_node = op.op.cmd.dest;
    hdr.dst_node = node_id;
    hdr.tag.tag = PktTagW'(op.tag.tag);
    hdr.tag.gen = op.tag.gen;
    hdr.length = 16'(bytes);
    hdr.status = status;
    hdr.remote_addr = op.op.cmd.remote_addr;
    hdr.local_addr = op.op.cmd.local_addr;
    return hdr;
  endfunction

  // Cut the operation into acknowledged segments and hand them to the fabric
  task automatic send_responses(trm_issue_t op);
    int unsigned left;
    int unsigned piece;
    packet_t packet;
    trm_status_e status;
    if (op.op.cmd.opcode == OP_GET) begin
      packet.hdr   = response_hdr(op, PKT_GET_RSP, op.op.cmd.length, ST_OK);
      packet.beats = 1 + (op.op.cmd.length + 63) / 64;
      pool.push_back(packet);
      return;
    end
    if (op.op.cmd.opcode == OP_ATOMIC) begin
      status = chance(error_percent) ? ST_TARGET_WRITE : ST_OK;
      packet.hdr = response_hdr(op, PKT_ATOMIC_RSP, op_bytes(op.op.cmd), status);
      packet.beats = 1;
      pool.push_back(packet);
      return;
    end
    left = op_bytes(op.op.cmd);
    while (left > 0) begin
      piece = (left > 4096 || chance(30)) ? $urandom_range(1, (left > 4096) ? 4096 : left) : left;
      status = chance(error_percent) ? trm_status_e'($urandom_range(1, 7)) : ST_OK;
      packet.hdr = response_hdr(op, PKT_ACK, piece, status);
      packet.beats = 1;
      pool.push_back(packet);
      left -= piece;
    end
  endtask

  // A packet that the tracker must drop and report
  function automatic packet_t stray_packet();
    packet_t packet;
    int unsigned which;
    int unsigned index;
    which = $urandom_range(5);
    index = $urandom_range(NumTags - 1);
    packet.beats = 1;
    packet.hdr = '0;
    packet.hdr.pkt_type = PKT_ACK;
    packet.hdr.dst_node = node_id;
    packet.hdr.src_node = dests[$urandom_range(NumDests-1)];
    packet.hdr.tag.tag = PktTagW'(index);
    packet.hdr.tag.gen = GenW'(tag_gen[index] + 32);
    packet.hdr.length = 16'($urandom_range(1, 64));
    case (which)
      0: begin
        // a generation that is far from every recent one
      end
      1: begin
        // the generation just retired
        packet.hdr.tag.gen = GenW'(tag_gen[index] - 1);
      end
      2: begin
        // the live generation, but the wrong destination node
        packet.hdr.tag.gen  = GenW'(tag_gen[index]);
        packet.hdr.dst_node = node_id ^ 16'h0100;
      end
      3: begin
        // the live generation, but from the wrong node
        packet.hdr.tag.gen  = GenW'(tag_gen[index]);
        packet.hdr.src_node = 16'hF000;
      end
      4: begin
        // a request type on the response channel, with payload
        packet.hdr.pkt_type = PKT_PUT;
        packet.beats = $urandom_range(1, 3);
      end
      default: begin
        // a tag the tracker does not have, where the packet field is wider
        if (PktTagW > TagW) begin
          packet.hdr.tag.tag = PktTagW'(NumTags + $urandom_range(0, (1 << PktTagW) - NumTags - 1));
        end
      end
    endcase
    return packet;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and gating
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  int unsigned idle_run;
  int unsigned gated_cycles;

  // Gate like the control unit: after idle cycles, and wake on any input valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_en <= 1'b1;
      idle_run <= 0;
      gated_cycles <= 0;
    end else begin
      idle_run <= idle ? idle_run + 1 : 0;
      gated_cycles <= gated_cycles + int'(!clk_en);
      if (issue_valid || rsp_valid || fail_valid || reg_req_valid) begin
        clk_en <= 1'b1;
      end else if (gating && idle && (idle_run > 4) && (held.size() > 0) && chance(30)) begin
        clk_en <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  int unsigned rsp_beats_left;
  packet_t rsp_packet;
  int unsigned rsp_beat;
  bit reg_pending;
  bit last_counted;
  trm_reg_req_t reg_next;
  bit reg_waiting;
  reg_kind_e reg_kind;
  int unsigned reg_value;
  int unsigned quiet_cycles;
  bit draining;
  bit finished;
  int unsigned resets_done;

  // Clear everything the model holds, as a reset does
  task automatic reset_model();
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_state[t] = TagFree;
      tag_gen[t]   = 0;
    end
    for (int unsigned n = 0; n < FailMapBits; n++) begin
      map[n] = 1'b0;
      failing[n] = 1'b0;
    end
    live.delete();
    held.delete();
    expect_work.delete();
    expect_cpl.delete();
    expect_err.delete();
    pool.delete();
    rsp_beats_left = 0;
    last_counted = 0;
    reg_pending = 0;
    reg_waiting = 0;
    never_complete = 0;
  endtask

  task automatic drive_idle();
    reg_req <= '0;
    issue <= '0;
    rsp <= '0;
    fail_node <= '0;
    issue_valid <= 1'b0;
    rsp_valid <= 1'b0;
    fail_valid <= 1'b0;
    reg_req_valid <= 1'b0;
    tag_ready <= 1'b0;
    work_ready <= 1'b0;
    cpl_ready <= 1'b0;
  endtask

  // A node marked failed fails every live operation to it, keeping an earlier
  // error, and the fabric drops every packet from it
  task automatic fail_node_model(int unsigned index);
    int unsigned tags[$];
    map[index] = 1'b1;
    foreach (live[t]) begin
      if (map_index(live[t].issue.op.cmd.dest) == index) begin
        tags.push_back(t);
      end
    end
    foreach (tags[i]) begin
      live_t entry;
      entry = live[tags[i]];
      expect_cpl[int'(entry.issue.op.ring_index)] =
          predict_cpl(entry.issue, (entry.status != ST_OK) ? entry.status : ST_DEST_FAILED);
      if (!completes_by_response(entry.issue.op.cmd)) begin
        never_complete--;
      end
      live.delete(tags[i]);
      tag_state[tags[i]] = TagFree;
      tag_gen[tags[i]]   = (tag_gen[tags[i]] + 1) % (1 << GenW);
      swept++;
    end
    for (int i = pool.size() - 1; i >= 0; i--) begin
      if (map_index(pool[i].hdr.src_node) == index) begin
        pool.delete(i);
      end
    end
    failing[index] = 1'b0;
  endtask

  // Whether a header from the node is offered but not yet taken
  function automatic bit header_waiting_from(logic [NodeW-1:0] node);
    return (rsp_beats_left > 0) && (rsp_beat == 0) &&
        (map_index(rsp_packet.hdr.src_node) == map_index(node));
  endfunction

  // Whether a packet may start, which it may not from a node about to fail
  function automatic bit may_start(packet_t packet);
    return !failing[map_index(packet.hdr.src_node)];
  endfunction

  // Check a response packet at the moment the tracker takes its header
  task automatic check_response(trm_pkt_hdr_t hdr);
    int unsigned index;
    bit match;
    live_t entry;
    index = int'(hdr.tag.tag);
    if (hdr.pkt_type == PKT_GET_RSP) begin
      return;
    end
    match = ((hdr.pkt_type == PKT_ACK) || (hdr.pkt_type == PKT_ATOMIC_RSP)) && (index < NumTags)
            && (hdr.dst_node == node_id);
    if (match) begin
      match = (tag_state[index] == TagLive) && (tag_gen[index] == int'(hdr.tag.gen)) &&
          live.exists(index);
    end
    if (match) begin
      match = (live[index].issue.op.cmd.dest == hdr.src_node);
    end
    if (!match) begin
      expect_err.push_back('{code: ST_MALFORMED, info: 32'(hdr.tag)});
      return;
    end
    entry = live[index];
    if ((hdr.pkt_type == PKT_ATOMIC_RSP) && entry.issue.op.cmd.atomic_op.fetch) begin
      return;
    end
    segments++;
    if ((entry.status == ST_OK) && (hdr.status != ST_OK)) begin
      entry.status = hdr.status;
    end
    if (int'(hdr.length) >= entry.remaining) begin
      expect_cpl[int'(entry.issue.op.ring_index)] = predict_cpl(entry.issue, entry.status);
      live.delete(index);
      tag_state[index] = TagFree;
      tag_gen[index]   = (tag_gen[index] + 1) % (1 << GenW);
    end else begin
      entry.remaining -= int'(hdr.length);
      live[index] = entry;
    end
  endtask

  // Sample every handshake at the clock edge, then drive the next cycle
  always @(posedge clk) begin
    trm_issue_t next_issue;
    cycle++;
    if (!rst_n) begin
      drive_idle();
      if (tag_valid || work_valid || cpl_valid || issue_ready || rsp_ready || fail_ready
          || reg_req_ready || reg_rsp_valid) begin
        report("an output is high during reset");
      end
    end else if (finished) begin
      // nothing to sample
    end else begin
      bit progress;
      progress = 0;

      // outputs of a gated unit stay low
      if (!clk_en && (tag_valid || work_valid || cpl_valid || issue_ready || rsp_ready
                      || fail_ready || reg_req_ready || reg_rsp_valid)) begin
        report("an output is high while the clock enable is low");
      end

      // nothing may be left inside once the tracker says it is idle
      if (idle && ((live.size() > never_complete) || (expect_work.size() != 0)
                   || (expect_cpl.size() != 0) || (expect_err.size() != 0))) begin
        report($sformatf(
               "idle with %0d live, %0d work, %0d completions, %0d errors expected",
               live.size(),
               expect_work.size(),
               expect_cpl.size(),
               expect_err.size()
               ));
      end

      // register responses, which also apply a map write
      if (reg_rsp_valid) begin
        if (!reg_waiting) begin
          report("register response without a request");
        end else begin
          case (reg_kind)
            RegFailSet, RegFailClear: begin
              if (reg_kind == RegFailSet) begin
                fail_node_model(map_index(NodeW'(reg_value)));
              end else begin
                map[map_index(NodeW'(reg_value))] = 1'b0;
              end
              if (reg_rsp.error) report("map write answered with an error");
            end
            RegActive: begin
              if (reg_rsp.error || (reg_rsp.rdata != 32'(live.size()))) begin
                report($sformatf("ACTIVE reads %0d, expected %0d", reg_rsp.rdata, live.size()));
              end
            end
            RegMapRead: begin
              logic [31:0] word;
              for (int unsigned b = 0; b < 32; b++) begin
                word[b] = map[reg_value*32+b];
              end
              if (reg_rsp.error || (reg_rsp.rdata != word)) begin
                report($sformatf(
                       "FAIL_MAP word %0d reads %h, expected %h", reg_value, reg_rsp.rdata, word));
              end
            end
            default: begin
              if (!reg_rsp.error || (reg_rsp.rdata != '0)) begin
                report("an unmapped offset did not answer with an error");
              end
            end
          endcase
          reg_waiting = 0;
          progress = 1;
        end
      end
      if (reg_req_valid && reg_req_ready) begin
        reg_pending = 0;
        reg_waiting = 1;
      end

      // failure notice, written before any later issue
      if (fail_valid && fail_ready) begin
        fail_node_model(map_index(fail_node));
        expect_err.push_back('{code: ST_DEST_FAILED, info: 32'(fail_node)});
      end

      // free tags
      if (tag_valid && tag_ready) begin
        if (tag_state[tag.tag] != TagFree) begin
          report($sformatf("tag %0d handed out while in use", tag.tag));
        end
        if (int'(tag.gen) != tag_gen[tag.tag]) begin
          report($sformatf(
                 "tag %0d handed out with generation %0d, expected %0d",
                 tag.tag,
                 tag.gen,
                 tag_gen[tag.tag]
                 ));
        end
        tag_state[tag.tag] = TagHeld;
        held.push_back(tag);
      end

      // issue
      if (issue_valid && issue_ready) begin
        int unsigned index;
        progress = 1;
        issued++;
        index = int'(issue.tag.tag);
        void'(held.pop_front());
        if (map[map_index(issue.op.cmd.dest)]) begin
          failed_at_issue++;
          expect_cpl[int'(issue.op.ring_index)] = predict_cpl(issue, ST_DEST_FAILED);
          tag_state[index] = TagFree;
          tag_gen[index] = (tag_gen[index] + 1) % (1 << GenW);
        end else begin
          tag_state[index] = TagLive;
          live[index] = '{issue: issue, remaining: op_bytes(issue.op.cmd), status: ST_OK};
          expect_work.push_back('{cmd: issue.op.cmd, tag: issue.tag, queue: issue.op.queue});
          if (!completes_by_response(issue.op.cmd)) begin
            never_complete++;
          end
        end
      end

      // work, answered by the fabric
      if (work_valid && work_ready) begin
        progress = 1;
        if (expect_work.size() == 0) begin
          report("work without an issued operation");
        end else begin
          trm_work_t expected;
          expected = expect_work.pop_front();
          if (work !== expected) begin
            report($sformatf("work for tag %0d differs from the issued operation", work.tag.tag));
          end else if (live.exists(
                  int'(work.tag.tag)
              ) && (live[int'(work.tag.tag)].issue.tag == work.tag)) begin
            // an operation that a failure already completed sends nothing back
            send_responses(live[int'(work.tag.tag)].issue);
          end
        end
      end

      // response beats
      if (rsp_valid && rsp_ready) begin
        if (rsp_beat == 0) begin
          check_response(trm_pkt_hdr_t'(rsp.data[HdrW-1:0]));
        end
        rsp_beat++;
        rsp_beats_left--;
      end

      // completions
      if (cpl_valid && cpl_ready) begin
        int unsigned key;
        progress = 1;
        completed++;
        key = int'(cpl.ring_index);
        if (!expect_cpl.exists(key)) begin
          report($sformatf("completion for ring index %0d that the model does not expect", key));
        end else begin
          if (cpl !== expect_cpl[key]) begin
            report($sformatf(
                   "completion for ring index %0d: status %s, expected %s",
                   key,
                   cpl.status.name(),
                   expect_cpl[key].status.name()
                   ));
          end
          expect_cpl.delete(key);
        end
      end

      // errors, in any order
      if (err.valid) begin
        int found;
        found = -1;
        for (int i = 0; i < expect_err.size(); i++) begin
          if ((found < 0) && (expect_err[i].code == err.code) && (expect_err[i].info == err.info)) begin
            found = i;
          end
        end
        if ((found < 0) || (err.unit != UNIT_TRACKER)) begin
          report($sformatf("unexpected error %s info %h", err.code.name(), err.info));
        end else begin
          expect_err.delete(found);
        end
      end

      // watchdog
      stuck = progress ? 0 : stuck + 1;
      if (stuck > WatchdogCycles) begin
        $fatal(1, "FAIL %s no progress for %0d cycles (%0d live, %0d packets, %0d held tags)",
               name, WatchdogCycles, live.size(), pool.size(), held.size());
      end

      // ---- drive the next cycle

      // tags for the issue side
      tag_ready <= (held.size() < MaxHeldTags) && chance(80);

      // keep an issue held until it is taken
      if (!(issue_valid && !issue_ready)) begin
        issue_valid <= 1'b0;
        if (!draining && (issued < num_ops) && (held.size() > 0) && chance(70)) begin
          next_issue = random_issue(held[0], pending);
          issue <= next_issue;
          issue_valid <= 1'b1;
        end
      end

      work_ready <= chance(ready_percent);
      cpl_ready  <= chance(ready_percent);

      // response beats, from a random packet of the pool or a stray one
      if (!(rsp_valid && !rsp_ready)) begin
        rsp_valid <= 1'b0;
        if (rsp_beats_left == 0) begin
          rsp_beat = 0;
          if (!draining && chance(stray_percent)) begin
            rsp_packet = stray_packet();
            rsp_beats_left = rsp_packet.beats;
            strays++;
          end else if (!draining && last_counted && may_start(
                  rsp_packet
              ) && chance(
                  stray_percent
              )) begin
            // the same segment again, right behind the one that may have
            // completed its operation
            rsp_beats_left = rsp_packet.beats;
            strays++;
          end else if ((pool.size() > 0) && chance(80)) begin
            int unsigned pick;
            pick = $urandom_range(pool.size() - 1);
            // a node about to fail sends nothing more
            for (int i = 0; (i < pool.size()) && !may_start(pool[pick]); i++) begin
              pick = i;
            end
            // often follow a segment with another of the same operation
            if (chance(50)) begin
              for (int i = 0; i < pool.size(); i++) begin
                if ((pool[i].hdr.tag == rsp_packet.hdr.tag) && may_start(pool[i])) begin
                  pick = i;
                end
              end
            end
            if (may_start(pool[pick])) begin
              rsp_packet = pool[pick];
              pool.delete(pick);
              rsp_beats_left = rsp_packet.beats;
            end
          end
          last_counted = (rsp_beats_left > 0) && ((rsp_packet.hdr.pkt_type == PKT_ACK)
                                                  || (rsp_packet.hdr.pkt_type == PKT_ATOMIC_RSP));
        end
        if (rsp_beats_left > 0) begin
          trm_axis_t beat;
          beat.data = {
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom
          };
          beat.keep = '1;
          beat.poison = 1'b0;
          beat.dest = node_id;
          beat.last = (rsp_beats_left == 1);
          if (rsp_beat == 0) begin
            beat.data[HdrW-1:0] = rsp_packet.hdr;
          end
          rsp <= beat;
          rsp_valid <= 1'b1;
        end
      end

      // failure notices on the test destinations
      if (!(fail_valid && !fail_ready)) begin
        fail_valid <= 1'b0;
        if (!draining && chance_permille(fail_permille)) begin
          logic [NodeW-1:0] node;
          node = dests[$urandom_range(NumDests-1)];
          if (!header_waiting_from(node)) begin
            failing[map_index(node)] = 1'b1;
            fail_node  <= node;
            fail_valid <= 1'b1;
          end
        end
      end

      // register accesses, one at a time
      if (!reg_pending && !reg_waiting) begin
        reg_req_valid <= 1'b0;
        if (!draining && chance_permille(10)) begin
          trm_reg_req_t request;
          request = '0;
          request.window = WIN_TRACKER;
          request.wstrb = 4'hF;
          case ($urandom_range(
              9
          ))
            0: reg_kind = RegFailSet;
            1, 2, 3, 4: reg_kind = RegFailClear;
            5, 6, 7: reg_kind = RegMapRead;
            default: reg_kind = RegUnmapped;
          endcase
          case (reg_kind)
            RegFailSet, RegFailClear: begin
              reg_value = int'(dests[$urandom_range(NumDests-1)]);
              if ((reg_kind == RegFailSet) && header_waiting_from(NodeW'(reg_value))) begin
                reg_kind = RegFailClear;
              end
              if (reg_kind == RegFailSet) begin
                failing[map_index(NodeW'(reg_value))] = 1'b1;
              end
              request.write = 1'b1;
              request.addr  = (reg_kind == RegFailSet) ? TrkRegFailSet : TrkRegFailClear;
              request.wdata = 32'(reg_value);
            end
            RegMapRead: begin
              reg_value = map_index(dests[$urandom_range(NumDests-1)]) / 32;
              request.addr = TrkRegFailMap + UnitRegAddrW'(reg_value * 4);
            end
            default: begin
              request.addr  = chance(50) ? 20'h0000C : TrkRegFailMap + UnitRegAddrW'(MapWords * 4);
              request.write = 1'($urandom);
            end
          endcase
          reg_next = request;
          reg_req <= request;
          reg_req_valid <= 1'b1;
          reg_pending = 1;
        end
      end else if (reg_pending) begin
        reg_req <= reg_next;
        reg_req_valid <= 1'b1;
      end else begin
        reg_req_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic wait_drained(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (((live.size() > never_complete) || (pool.size() != 0) || (expect_cpl.size() != 0)
            || (expect_work.size() != 0) || (rsp_beats_left != 0) || issue_valid || reg_pending
            || reg_waiting || fail_valid) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $fatal(1, "FAIL %s did not drain: %0d live, %0d packets, %0d completions", name, live.size(),
             pool.size(), expect_cpl.size());
    end
  endtask

  // Read a register once the traffic has stopped
  task automatic read_register(reg_kind_e kind, int unsigned value);
    trm_reg_req_t request;
    wait (!reg_pending && !reg_waiting);
    @(negedge clk);
    request = '0;
    request.window = WIN_TRACKER;
    request.wstrb = 4'hF;
    request.addr = (kind == RegActive) ? TrkRegActive : TrkRegFailMap + UnitRegAddrW'(value * 4);
    reg_kind = kind;
    reg_value = value;
    reg_next = request;
    reg_pending = 1;
    wait (!reg_pending && !reg_waiting);
  endtask

  initial begin
    errors = 0;
    swept = 0;
    next_ring = 0;
    issued = 0;
    completed = 0;
    failed_at_issue = 0;
    strays = 0;
    segments = 0;
    stuck = 0;
    cycle = 0;
    draining = 0;
    finished = 0;
    resets_done = 0;
    rsp_beat = 0;
    node_id = 16'h0042;
    for (int unsigned d = 0; d < NumDests; d++) begin
      dests[d] = NodeW'(16'h0100 + d * 16'h0011);
    end
    // two destinations share a map bit where the map is smaller than the node space
    if (FailMapBits < 65536) begin
      dests[NumDests-1] = dests[0] + NodeW'(FailMapBits);
    end
    reset_model();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("%s: %0d operations, %0d tags, map of %0d nodes", name, num_ops, NumTags, FailMapBits);

    // reset in the middle of traffic, then start again at once
    if (reset_at != 0) begin
      wait (issued >= reset_at);
      @(negedge clk);
      $display("%s: reset with %0d operations live at cycle %0d", name, live.size(), cycle);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      reset_model();
      issued = 0;
      resets_done++;
      rst_n = 1'b1;
    end

    while (issued < num_ops) begin
      repeat (500) @(posedge clk);
      $display("%s: cycle %0d, %0d issued, %0d completed, %0d failed at issue, %0d strays", name,
               cycle, issued, completed, failed_at_issue, strays);
    end

    draining = 1;
    wait_drained(20000);
    $display(
        "%s: drained after %0d completions, %0d acknowledged segments, %0d failed by a sweep, %0d cycles gated",
        name, completed, segments, swept, gated_cycles);
    for (int unsigned d = 0; d < NumDests; d++) begin
      read_register(RegMapRead, map_index(dests[d]) / 32);
    end
    read_register(RegMapRead, MapWords - 1);
    read_register(RegActive, 0);
    repeat (20) @(posedge clk);

    // gets and fetching atomics stay live until their local writes exist
    if ((never_complete == 0) && !idle) begin
      report("not idle after the traffic drained");
    end
    finished = 1;
    if (expect_err.size() != 0) begin
      report($sformatf("%0d reported errors never came", expect_err.size()));
    end
    if (gating && (gated_cycles == 0)) begin
      report("the clock was never gated");
    end
    if ((completed + resets_done == 0) || (errors != 0)) begin
      $fatal(1, "FAIL %s %0d errors", name, errors);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
