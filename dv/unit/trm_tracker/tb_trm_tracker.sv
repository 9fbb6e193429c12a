// Request tracker testbench

`include "trm_assert.svh"

module tb_trm_tracker;

  import trm_pkg::*;

  localparam int unsigned WatchdogCycles = 3000 + 4 * NumTags;
  localparam int unsigned MaxHeldTags = 4;
  localparam int unsigned NumDests = 8;
  localparam int unsigned MapWords = FailMapBits / 32;
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned PageBytes = MaxSegBytes;
  localparam int unsigned NumLocks = 2 ** LockIdW;
  localparam longint unsigned LocalBase = 64'h0000_7a00_0000_0000;
  localparam longint unsigned RegionBytes = 64'h1_0000;
  localparam int unsigned MaxGetBytes = 12000;
  localparam int unsigned StallLimit = 4;
  // Cycles from a tag's release in the model until the tracker can hand it out
  localparam int unsigned BankSlack = 16;
  localparam int unsigned SweepCycles = 4 * NumTags + 200;
  // Cycles from a map read's request to its answer once the map is cleared
  localparam int unsigned MapReadCycles = 16;
  // Retirements that may be taken ahead of their records
  localparam int unsigned RetireAheadMax = 3;

  typedef enum int {
    TagFree,
    TagHeld,
    TagLive
  } tag_state_e;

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
  // Records of the model
  // ---------------------------------------------------------------------------

  typedef class local_c;

  // A response packet on its way through the fabric
  class packet_c;
    trm_pkt_hdr_t hdr;
    logic [255:0] upper;
    logic [DataW-1:0] payload[$];
    bit poison[$];
    int unsigned extra;  // payload beats of a stray request
    bit is_signal;

    function new();
      upper = '0;
    endfunction

    function automatic int unsigned beats();
      return 1 + payload.size() + extra;
    endfunction
  endclass

  // One local write burst that the tracker must make
  class burst_c;
    local_c op;
    longint unsigned first_beat;
    int unsigned beats;
    int unsigned bytes;
    bit poisoned;
    logic [KeepW-1:0] strb[$];
    logic [DataW-1:0] data[$];
    logic [ClientTagW-1:0] tag;
    logic [1:0] resp;
    longint unsigned due;
    int lock;
    bit answered;
  endclass

  // A get or fetching atomic, which completes once its data is written
  class local_c;
    trm_issue_t issue;
    longint unsigned region;
    int unsigned fabric_left;
    bit statuses[trm_status_e];
    burst_c bursts[$];
    int unsigned in_flight;
    bit finished;
    bit swept;
    int unsigned swept_at;
    int unsigned stalled_at;
    bit late_fail;
  endclass

  // A retirement taken from the tracker, waiting for its record
  typedef struct {
    trm_retire_t fields;
    int unsigned taken_at;
  } retirement_t;

  // An operation that the tracker holds, as the model sees it
  typedef struct {
    trm_issue_t  issue;
    int unsigned remaining;
    trm_status_e status;
    int unsigned held_bytes;
    local_c      local_op;
  } live_t;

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
  logic cpl_retire_valid;
  logic cpl_retire_ready;
  trm_retire_t cpl_retire;
  logic rsp_valid;
  logic rsp_ready;
  trm_axis_t rsp;
  logic fail_valid;
  logic fail_ready;
  logic [NodeW-1:0] fail_node;

  logic lw_req_valid;
  logic lw_req_ready;
  trm_wr_req_t lw_req;
  logic lw_data_valid;
  logic lw_data_ready;
  trm_wr_data_t lw_data;
  logic lw_rsp_valid;
  logic lw_rsp_ready;
  trm_wr_rsp_t lw_rsp;
  logic lock_req_valid;
  logic lock_req_ready;
  trm_lock_req_t lock_req;
  logic lock_gnt_valid;
  logic lock_gnt_ready;
  logic [LockIdW-1:0] lock_gnt_id;
  logic lock_rel_valid;
  logic lock_rel_ready;
  logic [LockIdW-1:0] lock_rel_id;

  trm_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (clk_en),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  // Dropped bursts, read from inside the design only to count them. A burst
  // dropped before its grant is one whose drop waited for the grant.
  int unsigned max_grants_held = 0;
  int unsigned bursts_dropped = 0;
  int unsigned bursts_dropped_ungranted = 0;
  bit drop_waited = 1'b0;

  always @(posedge clk) begin
    if (u_dut.u_write.drop) begin
      bursts_dropped++;
      if (drop_waited) bursts_dropped_ungranted++;
      drop_waited = 1'b0;
    end else if (u_dut.u_write.slot_valid && u_dut.u_write.head_checked_q
                 && u_dut.u_write.head_drop_q && !u_dut.u_write.gnt_valid) begin
      drop_waited = 1'b1;
    end
  end

  trm_tracker u_dut (
      .clk_i             (dut_clk),
      .rst_ni            (rst_n),
      .clk_en_i          (clk_en),
      .idle_o            (idle),
      .err_o             (err),
      .node_id_i         (node_id),
      .reg_req_valid_i   (reg_req_valid),
      .reg_req_ready_o   (reg_req_ready),
      .reg_req_i         (reg_req),
      .reg_rsp_valid_o   (reg_rsp_valid),
      .reg_rsp_o         (reg_rsp),
      .tag_valid_o       (tag_valid),
      .tag_ready_i       (tag_ready),
      .tag_o             (tag),
      .issue_valid_i     (issue_valid),
      .issue_ready_o     (issue_ready),
      .issue_i           (issue),
      .work_valid_o      (work_valid),
      .work_ready_i      (work_ready),
      .work_o            (work),
      .drop_valid_o      (),
      .drop_ready_i      (1'b1),
      .drop_o            (),
      .cpl_retire_valid_o(cpl_retire_valid),
      .cpl_retire_ready_i(cpl_retire_ready),
      .cpl_retire_o      (cpl_retire),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_o             (cpl),
      .rsp_valid_i       (rsp_valid),
      .rsp_ready_o       (rsp_ready),
      .rsp_i             (rsp),
      .fail_valid_i      (fail_valid),
      .fail_ready_o      (fail_ready),
      .fail_node_i       (fail_node),
      .lw_req_valid_o    (lw_req_valid),
      .lw_req_ready_i    (lw_req_ready),
      .lw_req_o          (lw_req),
      .lw_data_valid_o   (lw_data_valid),
      .lw_data_ready_i   (lw_data_ready),
      .lw_data_o         (lw_data),
      .lw_rsp_valid_i    (lw_rsp_valid),
      .lw_rsp_ready_o    (lw_rsp_ready),
      .lw_rsp_i          (lw_rsp),
      .lock_req_valid_o  (lock_req_valid),
      .lock_req_ready_i  (lock_req_ready),
      .lock_req_o        (lock_req),
      .lock_gnt_valid_i  (lock_gnt_valid),
      .lock_gnt_ready_o  (lock_gnt_ready),
      .lock_gnt_id_i     (lock_gnt_id),
      .lock_rel_valid_o  (lock_rel_valid),
      .lock_rel_ready_i  (lock_rel_ready),
      .lock_rel_id_o     (lock_rel_id)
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
  int unsigned get_percent;
  int unsigned fetch_percent;
  int unsigned signal_percent;
  int unsigned poison_permille;
  int unsigned write_error_percent;
  int unsigned write_latency_max;
  int unsigned write_latency_min;
  int unsigned write_ready_percent;
  int unsigned lock_delay_max;
  int unsigned work_stall;
  int unsigned cpl_stall;
  int unsigned min_stall_responses;
  int unsigned rsp_rate;
  int unsigned idle_after_reset;
  int unsigned ord_gating;
  int unsigned ord_gate_max;
  int unsigned retire_latency;
  int unsigned min_retire_ahead;
  int unsigned min_swept;
  bit gating;

  initial begin
    if (!$value$plusargs("testname=%s", name)) name = "tracker";
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 2000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("stray=%d", stray_percent)) stray_percent = 3;
    if (!$value$plusargs("fail_permille=%d", fail_permille)) fail_permille = 1;
    if (!$value$plusargs("status_errors=%d", error_percent)) error_percent = 5;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("gets=%d", get_percent)) get_percent = 12;
    if (!$value$plusargs("fetches=%d", fetch_percent)) fetch_percent = 6;
    if (!$value$plusargs("signals=%d", signal_percent)) signal_percent = 15;
    if (!$value$plusargs("poison_permille=%d", poison_permille)) poison_permille = 20;
    if (!$value$plusargs("write_errors=%d", write_error_percent)) write_error_percent = 3;
    if (!$value$plusargs("write_latency=%d", write_latency_max)) write_latency_max = 60;
    if (!$value$plusargs("write_latency_min=%d", write_latency_min)) write_latency_min = 1;
    if (!$value$plusargs("write_ready=%d", write_ready_percent)) write_ready_percent = 70;
    if (!$value$plusargs("lock_delay=%d", lock_delay_max)) lock_delay_max = 20;
    if (!$value$plusargs("work_stall=%d", work_stall)) work_stall = 0;
    if (!$value$plusargs("cpl_stall=%d", cpl_stall)) cpl_stall = 0;
    if (!$value$plusargs("min_stall_responses=%d", min_stall_responses)) min_stall_responses = 0;
    if (!$value$plusargs("rsp_rate=%d", rsp_rate)) rsp_rate = 80;
    if (!$value$plusargs("skew=%d", skew_percent)) skew_percent = 0;
    if (!$value$plusargs("idle_after_reset=%d", idle_after_reset)) idle_after_reset = 0;
    if (!$value$plusargs("ord_gating=%d", ord_gating)) ord_gating = 0;
    if (!$value$plusargs("ord_gate_max=%d", ord_gate_max)) ord_gate_max = 12;
    if (!$value$plusargs("retire_latency=%d", retire_latency)) retire_latency = 0;
    if (!$value$plusargs("min_retire_ahead=%d", min_retire_ahead)) min_retire_ahead = 0;
    if (!$value$plusargs("min_swept=%d", min_swept)) min_swept = 0;
    gating = $test$plusargs("gating");
    if ($test$plusargs("pending")) begin
      get_percent   = 30;
      fetch_percent = 15;
    end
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
  bit settling[NumTags];
  logic [NodeW-1:0] dests[NumDests];
  trm_work_t expect_work[$];
  trm_work_t expect_handback[int unsigned];
  trm_work_t optional_handback[int unsigned];
  trm_cpl_t expect_cpl[int unsigned];
  local_c expect_local[int unsigned];
  local_c local_ops[longint unsigned];
  error_t expect_err[$];
  packet_c pool[$];
  int unsigned errors;
  int unsigned next_ring;
  int unsigned issued;
  int unsigned completed;
  int unsigned failed_at_issue;
  int unsigned strays;
  int unsigned segments;
  int unsigned stuck;
  int unsigned cycle;
  int unsigned swept;
  // completions by the outstanding count select they return, all and failed
  int unsigned select_seen[2];
  int unsigned failed_select_seen[2];
  int unsigned handbacks;
  int unsigned bursts_written;
  int unsigned write_errors;
  int unsigned local_done;

  // Ordering side: retirements taken ahead of their records, and the cycle in
  // which each completing acknowledgement was taken
  retirement_t retire_ahead[$];
  int unsigned ack_taken_at[int unsigned];
  int unsigned retirements;
  int unsigned retire_ahead_max;
  int unsigned retire_waits;
  int unsigned ack_retire_min;
  int unsigned ack_retire_max;
  int unsigned ack_record_min;
  int unsigned ack_checked;
  int unsigned record_seen_at;
  bit record_seen;
  int unsigned ord_gate_left;
  bit ord_en;

  // Entry banks: free tags by the model, hand-outs and accesses held by a bank
  int unsigned skew_percent;
  int unsigned free_since[NumTags];
  int unsigned last_handout_cycle;
  int last_handout_bank;
  int unsigned handouts;
  int unsigned same_bank_handouts;
  int unsigned commits_held;
  int unsigned headers_held;
  int unsigned header_held_run;
  int unsigned header_held_longest;
  int unsigned commit_held_run;
  int unsigned commit_held_longest;

  // Free a tag in the model and note when the tracker may hand it out
  function automatic void set_free(int unsigned index, int unsigned delay = 0);
    tag_state[index] = TagFree;
    free_since[index] = cycle + delay;
  endfunction

  // Host writes and interlock
  burst_c data_queue[$];
  int unsigned data_beat;
  burst_c answer_queue[$];
  burst_c rsp_burst;
  bit rsp_offered;
  bit tag_in_flight[logic [ClientTagW-1:0]];
  longint unsigned lock_wait_block[$];
  longint unsigned lock_wait_due[$];
  bit lock_busy[NumLocks];
  bit lock_granted[NumLocks];
  bit lock_used[NumLocks];
  longint unsigned lock_block[NumLocks];
  longint unsigned lock_order[NumLocks];
  burst_c lock_burst[NumLocks];
  longint unsigned grants;
  bit lock_offered;
  int unsigned lock_offer_id;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit chance_permille(int unsigned permille);
    return ($urandom_range(999) < permille);
  endfunction

  function automatic int unsigned map_index(logic [NodeW-1:0] node);
    return int'(node);
  endfunction

  function automatic logic [DataW-1:0] random_beat();
    logic [DataW-1:0] value;
    for (int unsigned i = 0; i < DataW / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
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
    expected.count_select = op.count_select;
    expected.event_on_success = op.op.cmd.flags.event_on_success;
    expected.counter = op.op.cmd.counter;
    expected.event_queue = op.op.cmd.event_queue;
    expected.dest = op.op.cmd.dest;
    expected.length = op.op.cmd.length;
    expected.local_addr = op.op.cmd.local_addr;
    expected.remote_addr = op.op.cmd.remote_addr;
    return expected;
  endfunction

  // Bytes that the fabric must answer
  function automatic int unsigned op_bytes(trm_cmd_t cmd);
    if (cmd.opcode == OP_ATOMIC) begin
      return cmd.atomic_op.wide ? 8 : 4;
    end
    return cmd.length;
  endfunction

  // Gets and fetching atomics finish with local writes
  function automatic bit writes_locally(trm_cmd_t cmd);
    return (cmd.opcode == OP_GET) || ((cmd.opcode == OP_ATOMIC) && cmd.atomic_op.fetch);
  endfunction

  // A put with signal that spans remote pages keeps its last segment back
  function automatic int unsigned held_bytes(trm_cmd_t cmd);
    longint unsigned first_room;
    if (cmd.opcode != OP_PUT_SIGNAL) begin
      return 0;
    end
    first_room = PageBytes - (cmd.remote_addr % PageBytes);
    if (cmd.length <= first_room) begin
      return 0;
    end
    return int'((cmd.remote_addr + cmd.length - 1) % PageBytes) + 1;
  endfunction

  // The work that hands the held segment back
  function automatic trm_work_t predict_handback(trm_issue_t op, int unsigned last_bytes);
    trm_work_t expected;
    longint unsigned earlier;
    earlier = op.op.cmd.length - last_bytes;
    expected = '0;
    expected.tag = op.tag;
    expected.queue = op.op.queue;
    expected.cmd.opcode = OP_PUT_SIGNAL;
    expected.cmd.flags.reserved = 5'b00001;
    expected.cmd.flags.signal_add = op.op.cmd.flags.signal_add;
    expected.cmd.flags.event_on_success = op.op.cmd.flags.event_on_success;
    expected.cmd.dest = op.op.cmd.dest;
    expected.cmd.length = last_bytes;
    expected.cmd.local_addr = op.op.cmd.local_addr + earlier;
    expected.cmd.remote_addr = op.op.cmd.remote_addr + earlier;
    expected.cmd.rkey = op.op.cmd.rkey;
    expected.cmd.counter = op.op.cmd.counter;
    expected.cmd.event_queue = op.op.cmd.event_queue;
    expected.cmd.payload[127:0] = op.op.cmd.payload[127:0];
    return expected;
  endfunction

  // Random operation on one of the test destinations
  function automatic trm_issue_t random_issue(trm_tag_t with_tag);
    trm_issue_t op;
    int unsigned pick;
    longint unsigned region;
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
    op.count_select = 1'($urandom);
    region = LocalBase + longint'(with_tag.tag) * RegionBytes;
    pick = $urandom_range(99);
    if (pick < get_percent) begin
      op.op.cmd.opcode = OP_GET;
      op.op.cmd.length = chance(70) ? $urandom_range(1, 600) : $urandom_range(601, MaxGetBytes);
      op.op.cmd.local_addr = region + $urandom_range(0, int'(RegionBytes) - op.op.cmd.length);
      if (chance(20)) begin
        op.op.cmd.remote_addr[11:0] = 12'(PageBytes - $urandom_range(1, 300));
      end
    end else if (pick < get_percent + fetch_percent) begin
      op.op.cmd.opcode = OP_ATOMIC;
      op.op.cmd.atomic_op.op = AOP_SWAP;
      op.op.cmd.atomic_op.wide = 1'($urandom);
      op.op.cmd.atomic_op.fetch = 1'b1;
      op.op.cmd.local_addr = region + 64'($urandom_range(0, int'(RegionBytes) / 8 - 1) * 8);
      op.op.cmd.local_addr[2] = op.op.cmd.atomic_op.wide ? 1'b0 : 1'($urandom);
    end else if (pick < get_percent + fetch_percent + signal_percent) begin
      op.op.cmd.opcode = OP_PUT_SIGNAL;
      op.op.cmd.length = $urandom_range(1, 9000);
      op.op.cmd.flags.signal_add = 1'($urandom);
      op.op.cmd.payload[127:0] = {$urandom, $urandom, $urandom, $urandom};
      if (chance(30)) begin
        op.op.cmd.remote_addr[11:0] = 12'(PageBytes - $urandom_range(1, 64));
      end
    end else begin
      case ($urandom_range(
          3
      ))
        0, 1: begin
          op.op.cmd.opcode = OP_PUT;
          op.op.cmd.length = chance(20) ? $urandom_range(4097, 20000) : $urandom_range(1, 4096);
        end
        2: begin
          op.op.cmd.opcode = OP_PUT_INLINE;
          op.op.cmd.length = $urandom_range(1, InlineBytes);
        end
        default: begin
          op.op.cmd.opcode = OP_ATOMIC;
          op.op.cmd.atomic_op.op = AOP_ADD;
          op.op.cmd.atomic_op.wide = 1'($urandom);
          op.op.cmd.length = $urandom_range(0, 64);
        end
      endcase
    end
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
    if (kind == PKT_ATOMIC_RSP) begin
      hdr.atomic_op = op.op.cmd.atomic_op;
    end
    return hdr;
  endfunction

  // Payload beats of a get segment, in the lanes of its local address
  function automatic void fill_payload(packet_c packet, longint unsigned local_addr,
                                       int unsigned bytes, int unsigned poison_permille_now);
    int unsigned beats;
    beats = int'(((local_addr % BeatBytes) + bytes - 1) / BeatBytes) + 1;
    for (int unsigned k = 0; k < beats; k++) begin
      packet.payload.push_back(random_beat());
      packet.poison.push_back(chance_permille(poison_permille_now));
    end
  endfunction

  // Cut the operation into answered segments and hand them to the fabric
  task automatic send_responses(trm_issue_t op, bit handback);
    int unsigned left;
    int unsigned piece;
    packet_c packet;
    trm_status_e status;
    if (op.op.cmd.opcode == OP_GET) begin
      longint unsigned remote;
      longint unsigned local_addr;
      remote = op.op.cmd.remote_addr;
      local_addr = op.op.cmd.local_addr;
      left = op.op.cmd.length;
      while (left > 0) begin
        longint unsigned room;
        room = PageBytes - (remote % PageBytes);
        if (PageBytes - (local_addr % PageBytes) < room) begin
          room = PageBytes - (local_addr % PageBytes);
        end
        if (room > left) begin
          room = left;
        end
        packet = new();
        status = ST_OK;
        if (chance(error_percent)) begin
          case ($urandom_range(
              2
          ))
            0: status = ST_KEY;
            1: status = ST_BOUNDS;
            default: status = ST_TARGET_READ;
          endcase
        end
        packet.hdr = response_hdr(op, PKT_GET_RSP, int'(room), status);
        packet.hdr.local_addr = local_addr;
        packet.hdr.remote_addr = remote;
        if (status inside {ST_OK, ST_TARGET_READ}) begin
          fill_payload(packet, local_addr, int'(room), (status == ST_OK) ? poison_permille : 300);
        end
        pool.push_back(packet);
        remote += room;
        local_addr += room;
        left -= int'(room);
      end
      return;
    end
    if (op.op.cmd.opcode == OP_ATOMIC) begin
      packet = new();
      status = chance(error_percent) ? (chance(50) ? ST_TARGET_WRITE : ST_ATOMIC_HOST) : ST_OK;
      packet.hdr = response_hdr(op, PKT_ATOMIC_RSP, op_bytes(op.op.cmd), status);
      packet.upper = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      pool.push_back(packet);
      return;
    end

    // A held segment has exactly one acknowledgement, the others any number
    if (handback) begin
      left = held_bytes(op.op.cmd);
    end else begin
      left = op_bytes(op.op.cmd) - held_bytes(op.op.cmd);
    end
    while (left > 0) begin
      piece = (handback || !(left > 4096 || chance(30))) ? left :
          $urandom_range(1, (left > 4096) ? 4096 : left);
      status = chance(error_percent) ? trm_status_e'($urandom_range(1, 7)) : ST_OK;
      packet = new();
      packet.hdr = response_hdr(op, PKT_ACK, piece, status);
      packet.is_signal = (op.op.cmd.opcode == OP_PUT_SIGNAL);
      pool.push_back(packet);
      left -= piece;
    end
  endtask

  // A packet that the tracker must drop and report
  function automatic packet_c stray_packet();
    packet_c packet;
    int unsigned which;
    int unsigned index;
    packet = new();
    which = $urandom_range(7);
    index = $urandom_range(NumTags - 1);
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
        // the generation just retired, unless the tracker may still hold it
        if (!settling[index]) begin
          packet.hdr.tag.gen = GenW'(tag_gen[index] - 1);
        end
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
        packet.extra = $urandom_range(0, 2);
      end
      6: begin
        // get data for whatever operation holds the tag, which must be a get
        packet.hdr.pkt_type = PKT_GET_RSP;
        packet.hdr.tag.gen  = GenW'(tag_gen[index]);
        if (live.exists(index)) begin
          packet.hdr.src_node = live[index].issue.op.cmd.dest;
          if (live[index].issue.op.cmd.opcode == OP_GET) begin
            packet.hdr.pkt_type = PKT_ATOMIC_RSP;
          end
        end
        packet.hdr.local_addr = LocalBase + longint'(index) * RegionBytes;
        fill_payload(packet, packet.hdr.local_addr, packet.hdr.length, 0);
      end
      5: begin
        // get data for a retired generation, which must not be written
        packet.hdr.pkt_type = PKT_GET_RSP;
        if (!settling[index]) begin
          packet.hdr.tag.gen = GenW'(tag_gen[index] - 1);
        end
        packet.hdr.local_addr = LocalBase + longint'(index) * RegionBytes + $urandom_range(0, 1000);
        fill_payload(packet, packet.hdr.local_addr, packet.hdr.length, 0);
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
  // Local write model
  // ---------------------------------------------------------------------------

  // Expect the bursts of a get segment, split at 256-byte blocks
  function automatic void expect_get_bursts(local_c op, packet_c packet);
    longint unsigned first;
    longint unsigned last;
    burst_c burst;
    first = packet.hdr.local_addr;
    last  = first + packet.hdr.length - 1;
    burst = null;
    for (longint unsigned beat = first / BeatBytes; beat <= last / BeatBytes; beat++) begin
      int unsigned k;
      logic [KeepW-1:0] strb;
      k = int'(beat - first / BeatBytes);
      if (burst == null) begin
        burst = new();
        burst.op = op;
        burst.first_beat = beat;
        burst.lock = -1;
      end
      strb = '0;
      for (int unsigned lane = 0; lane < KeepW; lane++) begin
        longint unsigned addr;
        addr = beat * BeatBytes + lane;
        if (addr >= first && addr <= last) begin
          strb[lane] = 1'b1;
          burst.bytes++;
        end
      end
      if (packet.poison[k]) begin
        strb = '0;
        burst.poisoned = 1'b1;
        op.statuses[ST_POISON] = 1'b1;
      end
      burst.strb.push_back(strb);
      burst.data.push_back(packet.payload[k]);
      burst.beats++;
      if ((beat % (MaxBurstBytes / BeatBytes) == (MaxBurstBytes / BeatBytes) - 1)
          || (beat == last / BeatBytes)) begin
        op.bursts.push_back(burst);
        burst = null;
      end
    end
  endfunction

  // Expect the one-beat write of a fetched value at its aligned address
  function automatic void expect_fetch_burst(local_c op, packet_c packet);
    burst_c burst;
    int unsigned width;
    longint unsigned addr;
    logic [DataW-1:0] data;
    logic [KeepW-1:0] strb;
    trm_pkt_atomic_t upper;
    upper = trm_pkt_atomic_t'(packet.upper);
    width = op.issue.op.cmd.atomic_op.wide ? 8 : 4;
    addr  = op.issue.op.cmd.local_addr;
    data  = '0;
    strb  = '0;
    for (int unsigned i = 0; i < width; i++) begin
      data[(addr%BeatBytes+i)*8+:8] = upper.operand[i*8+:8];
      strb[addr%BeatBytes+i] = 1'b1;
    end
    burst = new();
    burst.op = op;
    burst.first_beat = addr / BeatBytes;
    burst.beats = 1;
    burst.bytes = width;
    burst.lock = -1;
    burst.strb.push_back(strb);
    burst.data.push_back(data);
    op.bursts.push_back(burst);
  endfunction

  // Free the model's tag once everything of the operation is written
  function automatic void try_finish(local_c op);
    int unsigned index;
    if (op.finished || op.swept || (op.fabric_left != 0) || (op.bursts.size() != 0)
        || (op.in_flight != 0)) begin
      return;
    end
    op.finished = 1'b1;
    index = int'(op.issue.tag.tag);
    settling[index] = 1'b1;
    live.delete(index);
    set_free(index);
    tag_gen[index] = (tag_gen[index] + 1) % (1 << GenW);
    expect_local[int'(op.issue.op.ring_index)] = op;
  endfunction

  // Check the completion of a get or fetching atomic
  task automatic check_local_cpl(local_c op);
    bit allowed[trm_status_e];
    string names;
    if (op.in_flight != 0) begin
      report($sformatf(
             "ring index %0d completed with %0d local writes in flight",
             op.issue.op.ring_index,
             op.in_flight
             ));
    end
    if (!op.swept && ((op.fabric_left != 0) || (op.bursts.size() != 0))) begin
      report($sformatf(
             "ring index %0d completed with %0d bytes and %0d bursts still to come",
             op.issue.op.ring_index,
             op.fabric_left,
             op.bursts.size()
             ));
    end
    allowed = op.statuses;
    if (op.swept || op.late_fail) begin
      allowed[ST_DEST_FAILED] = 1'b1;
    end
    if (!op.swept && (op.statuses.size() == 0)) begin
      allowed[ST_OK] = 1'b1;
    end
    if (!allowed.exists(cpl.status)) begin
      foreach (allowed[s]) names = {names, " ", s.name()};
      report($sformatf(
             "ring index %0d completed with %s, expected one of%s",
             op.issue.op.ring_index,
             cpl.status.name(),
             names
             ));
    end
    if (cpl !== predict_cpl(op.issue, cpl.status)) begin
      report($sformatf("completion fields of ring index %0d differ", op.issue.op.ring_index));
    end
    if (op.finished) begin
      settling[op.issue.tag.tag] = 1'b0;
    end
    if (local_ops.exists(op.region) && (local_ops[op.region] == op)) begin
      local_ops.delete(op.region);
    end
    local_done++;
  endtask

  // Match a record with the oldest retirement taken, and check that
  // retirement against the operation that the model completes
  task automatic check_retirement(int unsigned key);
    retirement_t oldest;
    trm_issue_t op;
    trm_retire_t expected;
    int unsigned retire_cycles;
    int unsigned record_cycles;
    if (retire_ahead.size() == 0) begin
      report($sformatf("record of ring index %0d taken before its retirement", key));
      return;
    end
    oldest = retire_ahead.pop_front();

    // the fields of the operation as issued
    if (expect_cpl.exists(key)) begin
      expected = '{
          queue: expect_cpl[key].queue,
          dest_slot: expect_cpl[key].dest_slot,
          tracked: expect_cpl[key].tracked,
          count_select: expect_cpl[key].count_select
      };
    end else if (expect_local.exists(key)) begin
      op = expect_local[key].issue;
      expected = '{
          queue: op.op.queue,
          dest_slot: op.dest_slot,
          tracked: op.tracked,
          count_select: op.count_select
      };
    end else begin
      return;
    end
    if (oldest.fields !== expected) begin
      report($sformatf(
             "retirement ahead of ring index %0d: %p, expected %p", key, oldest.fields, expected));
    end

    // an acknowledgement that completes its operation retires it at once
    if (ack_taken_at.exists(key)) begin
      retire_cycles = oldest.taken_at - ack_taken_at[key];
      record_cycles = record_seen_at - ack_taken_at[key];
      ack_taken_at.delete(key);
      ack_checked++;
      if (retire_cycles < ack_retire_min) ack_retire_min = retire_cycles;
      if (retire_cycles > ack_retire_max) ack_retire_max = retire_cycles;
      if (record_cycles < ack_record_min) ack_record_min = record_cycles;
      if ((retire_latency != 0) && (retire_cycles != retire_latency)) begin
        report($sformatf(
               "ring index %0d retired %0d cycles after its acknowledgement, expected %0d",
               key,
               retire_cycles,
               retire_latency
               ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock, reset and gating
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  int unsigned idle_run;
  int unsigned gated_cycles;
  bit quiet;

  // Gate like the control unit: after idle cycles, and wake on any input valid.
  // While the testbench is quiet the enable drops after one idle cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_en <= 1'b1;
      idle_run <= 0;
      gated_cycles <= 0;
    end else begin
      idle_run <= idle ? idle_run + 1 : 0;
      gated_cycles <= gated_cycles + int'(!clk_en);
      if (issue_valid || rsp_valid || fail_valid || reg_req_valid || lw_rsp_valid
          || lock_gnt_valid) begin
        clk_en <= 1'b1;
      end else if (gating && idle && (idle_run > 4) && (held.size() > 0) && chance(30)) begin
        clk_en <= 1'b0;
      end else if (quiet && idle) begin
        clk_en <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  int unsigned rsp_beats_left;
  packet_c rsp_packet;
  int unsigned rsp_beat;
  bit reg_pending;
  bit last_counted;
  trm_reg_req_t reg_next;
  bit reg_waiting;
  reg_kind_e reg_kind;
  int unsigned reg_value;
  bit draining;
  bit finished;
  int unsigned resets_done;
  int unsigned stall_left;
  int unsigned rsp_blocked;
  int unsigned rsp_blocked_max;
  int unsigned cpl_stall_left;
  int unsigned cpl_stalled_cycles;
  int unsigned stall_responses;
  int unsigned stall_responses_max;
  int unsigned write_responses_refused;

  // Clear everything the model holds, as a reset does
  task automatic reset_model();
    for (int unsigned t = 0; t < NumTags; t++) begin
      set_free(t);
      tag_gen[t]   = 0;
      settling[t]  = 1'b0;
    end
    last_handout_bank = -1;
    for (int unsigned n = 0; n < FailMapBits; n++) begin
      map[n] = 1'b0;
      failing[n] = 1'b0;
    end
    for (int unsigned l = 0; l < NumLocks; l++) begin
      lock_busy[l] = 1'b0;
      lock_granted[l] = 1'b0;
      lock_used[l] = 1'b0;
      lock_burst[l] = null;
    end
    live.delete();
    held.delete();
    expect_work.delete();
    expect_handback.delete();
    optional_handback.delete();
    expect_cpl.delete();
    expect_local.delete();
    local_ops.delete();
    expect_err.delete();
    retire_ahead.delete();
    ack_taken_at.delete();
    record_seen = 1'b0;
    pool.delete();
    data_queue.delete();
    answer_queue.delete();
    tag_in_flight.delete();
    lock_wait_block.delete();
    lock_wait_due.delete();
    rsp_offered = 1'b0;
    lock_offered = 1'b0;
    data_beat = 0;
    rsp_beats_left = 0;
    last_counted = 0;
    reg_pending = 0;
    reg_waiting = 0;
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
    lw_req_ready <= 1'b0;
    lw_data_ready <= 1'b0;
    lw_rsp_valid <= 1'b0;
    lw_rsp <= '0;
    lock_req_ready <= 1'b0;
    lock_gnt_valid <= 1'b0;
    lock_gnt_id <= '0;
    lock_rel_ready <= 1'b0;
    cpl_retire_ready <= 1'b0;
  endtask

  // A node marked failed fails every live operation to it, keeping an earlier
  // error, and the fabric drops every packet from it. Gets and fetching
  // atomics complete once the writes they have started are answered.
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
      if (entry.local_op != null) begin
        entry.local_op.swept = 1'b1;
        entry.local_op.swept_at = cycle;
        entry.local_op.stalled_at = cpl_stalled_cycles;
        expect_local[int'(entry.issue.op.ring_index)] = entry.local_op;
      end else begin
        expect_cpl[int'(entry.issue.op.ring_index)] =
            predict_cpl(entry.issue, (entry.status != ST_OK) ? entry.status : ST_DEST_FAILED);
      end
      if (expect_handback.exists(tags[i])) begin
        optional_handback[tags[i]] = expect_handback[tags[i]];
        expect_handback.delete(tags[i]);
      end
      live.delete(tags[i]);
      // the sweep reaches the entry within two passes over the entries
      set_free(tags[i], 4 * NumTags);
      tag_gen[tags[i]]   = (tag_gen[tags[i]] + 1) % (1 << GenW);
      swept++;
    end
    foreach (expect_local[r]) begin
      if (!expect_local[r].swept && (map_index(expect_local[r].issue.op.cmd.dest) == index)) begin
        expect_local[r].late_fail = 1'b1;
      end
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
  // or marked failed
  function automatic bit may_start(packet_c packet);
    return !failing[map_index(packet.hdr.src_node)] && !map[map_index(packet.hdr.src_node)];
  endfunction

  // Check a response packet at the moment the tracker takes its header
  task automatic check_response(packet_c packet);
    trm_pkt_hdr_t hdr;
    int unsigned index;
    bit match;
    live_t entry;
    hdr = packet.hdr;
    index = int'(hdr.tag.tag);
    match = (hdr.pkt_type inside {PKT_ACK, PKT_ATOMIC_RSP, PKT_GET_RSP}) && (index < NumTags)
            && (hdr.dst_node == node_id);
    if (match) begin
      match = (tag_state[index] == TagLive) && (tag_gen[index] == int'(hdr.tag.gen)) &&
          live.exists(index);
    end
    if (match) begin
      match = (live[index].issue.op.cmd.dest == hdr.src_node);
    end
    if (match) begin
      case (live[index].issue.op.cmd.opcode)
        OP_GET:  match = (hdr.pkt_type == PKT_GET_RSP);
        OP_ATOMIC: begin
          match = (hdr.pkt_type == PKT_ATOMIC_RSP)
                  && (live[index].issue.op.cmd.atomic_op.fetch == hdr.atomic_op.fetch);
        end
        default: match = (hdr.pkt_type == PKT_ACK);
      endcase
    end
    if (!match) begin
      expect_err.push_back('{code: ST_MALFORMED, info: 32'(hdr.tag)});
      return;
    end
    entry = live[index];
    segments++;

    // Gets and fetched values owe their bytes to local writes
    if (entry.local_op != null) begin
      local_c op;
      op = entry.local_op;
      op.fabric_left = (hdr.length >= op.fabric_left) ? 0 : op.fabric_left - hdr.length;
      if (hdr.status != ST_OK) begin
        op.statuses[hdr.status] = 1'b1;
      end else if (hdr.pkt_type == PKT_GET_RSP) begin
        expect_get_bursts(op, packet);
      end else begin
        expect_fetch_burst(op, packet);
      end
      try_finish(op);
      return;
    end

    if ((entry.status == ST_OK) && (hdr.status != ST_OK)) begin
      entry.status = hdr.status;
    end
    if (int'(hdr.length) >= entry.remaining) begin
      expect_cpl[int'(entry.issue.op.ring_index)] = predict_cpl(entry.issue, entry.status);
      ack_taken_at[int'(entry.issue.op.ring_index)] = cycle;
      live.delete(index);
      set_free(index);
      tag_gen[index]   = (tag_gen[index] + 1) % (1 << GenW);
      return;
    end
    entry.remaining -= int'(hdr.length);

    // The held segment leaves once the others are acknowledged, unless one
    // of them failed, which writes it off
    if ((entry.held_bytes != 0) && (entry.remaining == entry.held_bytes)) begin
      if (entry.status == ST_OK) begin
        expect_handback[index] = predict_handback(entry.issue, entry.held_bytes);
      end else begin
        expect_cpl[int'(entry.issue.op.ring_index)] = predict_cpl(entry.issue, entry.status);
        ack_taken_at[int'(entry.issue.op.ring_index)] = cycle;
        live.delete(index);
        set_free(index);
        tag_gen[index]   = (tag_gen[index] + 1) % (1 << GenW);
        return;
      end
    end
    live[index] = entry;
  endtask

  // Find the burst that a write request starts, and its lock
  task automatic take_write_request(trm_wr_req_t request);
    longint unsigned region;
    local_c op;
    burst_c burst;
    int found;
    int lock;
    longint unsigned block;
    region = (request.addr - LocalBase) / RegionBytes;
    if ((request.addr < LocalBase) || !local_ops.exists(region)) begin
      report($sformatf("write at %h for no operation waiting for local writes", request.addr));
      return;
    end
    op = local_ops[region];
    found = -1;
    foreach (op.bursts[i]) begin
      if ((found < 0) && (op.bursts[i].first_beat == request.addr / BeatBytes)) begin
        found = i;
      end
    end
    if ((found < 0) || (request.addr % BeatBytes != 0)) begin
      report($sformatf(
             "write at %h of %0d beats matches no expected burst of ring index %0d",
             request.addr,
             request.beats,
             op.issue.op.ring_index
             ));
      return;
    end
    burst = op.bursts[found];
    op.bursts.delete(found);

    // A sweep reaches every entry within two passes of the tags, after which
    // the bursts of a failed entry are dropped. A stalled completion output
    // holds the sweep as well.
    if (op.swept && (cycle > op.swept_at + SweepCycles + (cpl_stalled_cycles - op.stalled_at)))
        begin
      report($sformatf(
             "write at %h of ring index %0d long after its node failed",
             request.addr,
             op.issue.op.ring_index
             ));
    end
    if (request.beats != burst.beats) begin
      report($sformatf(
             "write at %h has %0d beats, expected %0d", request.addr, request.beats, burst.beats));
    end
    if (tag_in_flight.exists(request.tag)) begin
      report($sformatf("write tag %h reused while in flight", request.tag));
    end
    tag_in_flight[request.tag] = 1'b1;
    burst.tag = request.tag;
    burst.resp = chance(write_error_percent) ? (chance(50) ? AxiSlvErr : AxiDecErr) : AxiOkay;
    op.in_flight++;

    // The burst's block must be locked by a grant not used by another burst
    block = request.addr / MaxBurstBytes;
    lock  = -1;
    for (int l = 0; l < NumLocks; l++) begin
      if (lock_busy[l] && lock_granted[l] && !lock_used[l] && (lock_block[l] == block)
          && ((lock < 0) || (lock_order[l] < lock_order[lock]))) begin
        lock = l;
      end
    end
    if (lock < 0) begin
      report($sformatf("write at %h without a granted lock on its block", request.addr));
    end else begin
      lock_used[lock] = 1'b1;
      lock_burst[lock] = burst;
      burst.lock = lock;
    end
    data_queue.push_back(burst);
  endtask

  // Check a write beat against the burst at the head
  task automatic take_write_beat(trm_wr_data_t beat);
    burst_c burst;
    if (data_queue.size() == 0) begin
      report("write data without a request");
      return;
    end
    burst = data_queue[0];
    if (beat.strb !== burst.strb[data_beat]) begin
      report($sformatf(
             "write of ring index %0d beat %0d: strobes %h, expected %h",
             burst.op.issue.op.ring_index,
             data_beat,
             beat.strb,
             burst.strb[data_beat]
             ));
    end
    for (int unsigned lane = 0; lane < KeepW; lane++) begin
      if (burst.strb[data_beat][lane] && (beat.data[lane*8+:8] !== burst.data[data_beat][lane*8+:8]))
          begin
        report($sformatf(
               "write of ring index %0d beat %0d lane %0d: %h, expected %h",
               burst.op.issue.op.ring_index,
               data_beat,
               lane,
               beat.data[lane*8+:8],
               burst.data[data_beat][lane*8+:8]
               ));
        break;
      end
    end
    if (beat.last !== (data_beat == burst.beats - 1)) begin
      report($sformatf("write beat %0d of %0d has last %b", data_beat, burst.beats, beat.last));
    end
    data_beat++;
    if (data_beat == burst.beats) begin
      void'(data_queue.pop_front());
      data_beat = 0;
      burst.due = cycle + $urandom_range(write_latency_min, write_latency_max);
      answer_queue.push_back(burst);
      bursts_written++;
    end
  endtask

  // A write response is taken: the burst retires its bytes
  task automatic take_write_response(burst_c burst);
    local_c op;
    op = burst.op;
    burst.answered = 1'b1;
    tag_in_flight.delete(burst.tag);
    op.in_flight--;
    if (burst.resp != AxiOkay) begin
      op.statuses[ST_LOCAL_WRITE] = 1'b1;
      write_errors++;
      expect_err.push_back('{code: ST_LOCAL_WRITE,
                           info: 32'({op.issue.tag.gen, PktTagW'(op.issue.tag.tag)})});
    end
    try_finish(op);
  endtask


  // Count hand-outs by bank and, when asked, check that they turn between the
  // banks. A tag goes to the bank of the one before only if no tag of the
  // other bank had been free in the model for BankSlack cycles when that
  // offer was loaded.
  task automatic check_handout(trm_tag_t tag, bit check_turn);
    int bank;
    bank = int'(tag.tag[0]);
    handouts++;
    if (bank == last_handout_bank) begin
      same_bank_handouts++;
    end
    if (check_turn && (bank == last_handout_bank)) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if ((int'(t % 2) != bank) && (tag_state[t] == TagFree)
            && (free_since[t] + BankSlack <= last_handout_cycle)) begin
          report($sformatf("tag %0d handed out in bank %0d again while tag %0d was free", tag.tag,
                           bank, t));
          break;
        end
      end
    end
    last_handout_bank  = bank;
    last_handout_cycle = cycle;
  endtask

  // Count the cycles that a commit or a response header waits for its bank
  task automatic count_bank_holds();
    if (u_dut.u_entries.commit_held) begin
      commits_held++;
      commit_held_run++;
      if (commit_held_run > commit_held_longest) commit_held_longest = commit_held_run;
    end else begin
      commit_held_run = 0;
    end
    if (u_dut.header_bank_held) begin
      headers_held++;
      header_held_run++;
      if (header_held_run > header_held_longest) header_held_longest = header_held_run;
    end else begin
      header_held_run = 0;
    end
  endtask

  // Count the cycles that a decided completion waits for room in the
  // retirement buffer
  int unsigned retire_holds;

  always @(posedge clk) begin
    if (rst_n) begin
      count_bank_holds();
      if (u_dut.u_cpl.stage_retire && !u_dut.u_cpl.retire_room) begin
        retire_holds++;
      end
    end
  end

  // Sample every handshake at the clock edge, then drive the next cycle
  always @(posedge clk) begin
    trm_issue_t next_issue;
    cycle++;
    if (!rst_n) begin
      drive_idle();
      if (tag_valid || work_valid || cpl_valid || cpl_retire_valid || issue_ready || rsp_ready
          || fail_ready || reg_req_ready || reg_rsp_valid || lw_req_valid || lw_data_valid
          || lw_rsp_ready || lock_req_valid || lock_gnt_ready || lock_rel_valid) begin
        report("an output is high during reset");
      end
    end else if (finished) begin
      // nothing to sample
    end else begin
      bit progress;
      bit awaiting;
      progress = 0;

      // outputs of a gated unit stay low
      if (!clk_en && (tag_valid || work_valid || cpl_valid || cpl_retire_valid || issue_ready
                      || rsp_ready || fail_ready || reg_req_ready || reg_rsp_valid || lw_req_valid
                      || lw_data_valid || lw_rsp_ready || lock_req_valid || lock_gnt_ready
                      || lock_rel_valid)) begin
        report("an output is high while the clock enable is low");
      end

      // nothing may be left inside once the tracker says it is idle
      if (idle && (retire_ahead.size() != 0)) begin
        report($sformatf("idle with %0d retirements taken and no record for them",
                         retire_ahead.size()));
      end
      if (idle && ((live.size() != 0) || (expect_work.size() != 0) || (expect_cpl.size() != 0)
                   || (expect_err.size() != 0) || (expect_local.size() != 0)
                   || (expect_handback.size() != 0) || (data_queue.size() != 0)
                   || (answer_queue.size() != 0))) begin
        foreach (expect_err[i])
        $display("  expected error %s info %h", expect_err[i].code.name(), expect_err[i].info);
        report($sformatf(
               "idle with %0d live, %0d work, %0d completions, %0d errors, %0d bursts expected",
               live.size(),
               expect_work.size() + expect_handback.size(),
               expect_cpl.size() + expect_local.size(),
               expect_err.size(),
               data_queue.size() + answer_queue.size()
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
        check_handout(tag, skew_percent != 0);
        tag_state[tag.tag] = TagHeld;
        held.push_back(tag);
      end

      // issue
      if (issue_valid && issue_ready) begin
        int unsigned index;
        issued++;
        index = int'(issue.tag.tag);
        void'(held.pop_front());
        if (map[map_index(issue.op.cmd.dest)]) begin
          failed_at_issue++;
          expect_cpl[int'(issue.op.ring_index)] = predict_cpl(issue, ST_DEST_FAILED);
          // its completion waits for cycles without a response in the pipeline
          set_free(index, 16 * BankSlack);
          tag_gen[index] = (tag_gen[index] + 1) % (1 << GenW);
        end else begin
          live_t entry;
          tag_state[index] = TagLive;
          entry = '{
              issue: issue,
              remaining: op_bytes(issue.op.cmd),
              status: ST_OK,
              held_bytes: held_bytes(issue.op.cmd),
              local_op: null
          };
          if (writes_locally(issue.op.cmd)) begin
            entry.local_op = new();
            entry.local_op.issue = issue;
            entry.local_op.region = (issue.op.cmd.local_addr - LocalBase) / RegionBytes;
            entry.local_op.fabric_left = op_bytes(issue.op.cmd);
            local_ops[entry.local_op.region] = entry.local_op;
          end
          live[index] = entry;
          expect_work.push_back('{cmd: issue.op.cmd, tag: issue.tag, queue: issue.op.queue});
        end
      end

      // work, answered by the fabric
      if (work_valid && work_ready) begin
        int unsigned index;
        index = int'(work.tag.tag);
        if (work.cmd.flags.reserved[0]) begin
          // a handed-back last segment, which a failure may already have written off
          if (expect_handback.exists(index) && (work === expect_handback[index])) begin
            expect_handback.delete(index);
            handbacks++;
            send_responses(live[index].issue, 1'b1);
          end else if (optional_handback.exists(index) && (work === optional_handback[index])) begin
            optional_handback.delete(index);
          end else begin
            report($sformatf("handback for tag %0d that the model does not expect", index));
            $display("  got      %p", work);
            if (expect_handback.exists(index)) $display("  expected %p", expect_handback[index]);
          end
        end else if (expect_work.size() == 0) begin
          report("work without an issued operation");
        end else begin
          trm_work_t expected;
          expected = expect_work.pop_front();
          if (work !== expected) begin
            report($sformatf("work for tag %0d differs from the issued operation", index));
          end else if (live.exists(index) && (live[index].issue.tag == work.tag)) begin
            // an operation that a failure already completed sends nothing back
            send_responses(live[index].issue, 1'b0);
          end
        end
      end

      // response beats
      if (rsp_valid && rsp_ready) begin
        if (rsp_beat == 0) begin
          check_response(rsp_packet);
        end
        rsp_beat++;
        rsp_beats_left--;
      end

      // retirements, taken in every cycle that the ordering unit is enabled
      if (cpl_retire_valid && cpl_retire_ready) begin
        retirements++;
        retire_ahead.push_back('{fields: cpl_retire, taken_at: cycle});
      end
      if (cpl_retire_valid && !cpl_retire_ready) begin
        retire_waits++;
      end

      // completions, each behind its own retirement
      if (cpl_valid && !record_seen) begin
        record_seen = 1'b1;
        record_seen_at = cycle;
      end
      if (cpl_valid && cpl_ready) begin
        int unsigned key;
        progress = 1;
        completed++;
        select_seen[cpl.count_select]++;
        if (cpl.status == ST_DEST_FAILED) failed_select_seen[cpl.count_select]++;
        key = int'(cpl.ring_index);
        check_retirement(key);
        record_seen = 1'b0;
        if (expect_cpl.exists(key)) begin
          if (cpl !== expect_cpl[key]) begin
            report($sformatf(
                   "completion for ring index %0d: status %s, expected %s",
                   key,
                   cpl.status.name(),
                   expect_cpl[key].status.name()
                   ));
          end
          expect_cpl.delete(key);
        end else if (expect_local.exists(key)) begin
          check_local_cpl(expect_local[key]);
          expect_local.delete(key);
        end else begin
          report($sformatf("completion for ring index %0d that the model does not expect", key));
        end
      end
      if (retire_ahead.size() > retire_ahead_max) begin
        retire_ahead_max = retire_ahead.size();
      end
      if (retire_ahead.size() > RetireAheadMax) begin
        report($sformatf("%0d retirements taken ahead of their records, more than %0d",
                         retire_ahead.size(), RetireAheadMax));
      end

      // interlock: requests wait in order, grants are taken, locks released
      if (lock_req_valid && lock_req_ready) begin
        lock_wait_block.push_back(longint'(lock_req.block));
        lock_wait_due.push_back(cycle + $urandom_range(0, lock_delay_max));
      end
      if (lock_gnt_valid && lock_gnt_ready) begin
        int unsigned held;
        lock_granted[lock_offer_id] = 1'b1;
        lock_order[lock_offer_id] = grants++;
        lock_offered = 1'b0;
        held = 0;
        foreach (lock_granted[l]) held += lock_granted[l];
        if (held > max_grants_held) max_grants_held = held;
      end
      if (lock_rel_valid && lock_rel_ready) begin
        if (!lock_busy[lock_rel_id] || !lock_granted[lock_rel_id]) begin
          report($sformatf("release of lock %0d, which is not granted", lock_rel_id));
        end else if (lock_used[lock_rel_id] && !lock_burst[lock_rel_id].answered) begin
          report($sformatf("lock %0d released before its write response", lock_rel_id));
        end
        lock_busy[lock_rel_id] = 1'b0;
        lock_granted[lock_rel_id] = 1'b0;
        lock_used[lock_rel_id] = 1'b0;
        lock_burst[lock_rel_id] = null;
      end

      // host writes
      if (lw_req_valid && lw_req_ready) begin
        take_write_request(lw_req);
      end
      if (lw_data_valid && lw_data_ready) begin
        take_write_beat(lw_data);
      end
      if (lw_rsp_valid && lw_rsp_ready) begin
        take_write_response(rsp_burst);
        rsp_offered = 1'b0;
      end

      // write responses are taken whenever the unit is enabled, also while
      // the completion output stands still
      if (lw_rsp_valid && clk_en && !lw_rsp_ready) begin
        write_responses_refused++;
        report("a write response waited while the clock enable was high");
      end
      if (lw_rsp_valid && lw_rsp_ready && cpl_valid && !cpl_ready && (cpl_stall_left > 0)) begin
        stall_responses++;
        if (stall_responses > stall_responses_max) begin
          stall_responses_max = stall_responses;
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

      // responses must not wait while the work output is stalled
      if (stall_left > 0) begin
        rsp_blocked = (rsp_valid && !rsp_ready) ? rsp_blocked + 1 : 0;
        if (rsp_blocked > rsp_blocked_max) begin
          rsp_blocked_max = rsp_blocked;
        end
      end else begin
        rsp_blocked = 0;
      end

      // Count cycles without a completion or register response while one is owed
      awaiting = (live.size() != 0) || (expect_cpl.size() != 0) || (expect_local.size() != 0)
                 || issue_valid || reg_pending || reg_waiting;
      stuck = (progress || !awaiting) ? 0 : stuck + 1;
      if (stuck > WatchdogCycles) begin
        $fatal(1, "FAIL %s no completion for %0d cycles (%0d live, %0d packets, %0d held tags)",
               name, WatchdogCycles, live.size(), pool.size(), held.size());
      end

      // ---- drive the next cycle

      // tags for the issue side
      tag_ready <= !quiet && (held.size() < MaxHeldTags) && chance(80);

      // keep an issue held until it is taken
      if (!(issue_valid && !issue_ready)) begin
        issue_valid <= 1'b0;
        if (!draining && !quiet && (issued < num_ops) && (held.size() > 0) && chance(70)) begin
          next_issue = random_issue(held[0]);
          issue <= next_issue;
          issue_valid <= 1'b1;
        end
      end

      // the initiator stops taking work for long stretches when asked
      if (stall_left > 0) begin
        stall_left--;
      end else if ((work_stall != 0) && !draining && chance_permille(5)) begin
        stall_left = work_stall;
      end
      work_ready <= (stall_left == 0) && chance(ready_percent);

      // the ordering unit's clock is gated for short stretches when asked, and
      // both of its readies follow its enable
      if (ord_gate_left > 0) begin
        ord_gate_left--;
      end else if ((ord_gating != 0) && !draining && chance_permille(ord_gating)) begin
        ord_gate_left = $urandom_range(1, ord_gate_max);
      end
      ord_en = (ord_gate_left == 0);
      cpl_retire_ready <= ord_en;

      // the ordering unit stops taking completions for long stretches when asked
      if (cpl_stall_left > 0) begin
        cpl_stall_left--;
        cpl_stalled_cycles++;
      end else if ((cpl_stall != 0) && !draining && chance_permille(5)) begin
        cpl_stall_left  = cpl_stall;
        stall_responses = 0;
      end
      cpl_ready <= ord_en && (cpl_stall_left == 0) && ((work_stall != 0) || chance(ready_percent));

      // response beats, from a random packet of the pool or a stray one
      if (!(rsp_valid && !rsp_ready)) begin
        rsp_valid <= 1'b0;
        if (rsp_beats_left == 0) begin
          rsp_beat = 0;
          if (!draining && !quiet && chance(stray_percent)) begin
            rsp_packet = stray_packet();
            if (may_start(rsp_packet)) begin
              rsp_beats_left = rsp_packet.beats();
              strays++;
            end
          end else if (!draining && last_counted && !rsp_packet.is_signal && may_start(
                  rsp_packet
              ) && chance(
                  stray_percent
              )) begin
            // the same acknowledgement again, right behind the one that may
            // have completed its operation
            rsp_beats_left = rsp_packet.beats();
            strays++;
          end else if ((pool.size() > 0) && chance(rsp_rate)) begin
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
            // answer odd tags late when asked, as a slow destination would
            if (pool[pick].hdr.tag.tag[0] && chance(skew_percent)) begin
              for (int i = 0; i < pool.size(); i++) begin
                if (!pool[i].hdr.tag.tag[0] && may_start(pool[i])) begin
                  pick = i;
                  break;
                end
              end
            end
            if (may_start(pool[pick])) begin
              rsp_packet = pool[pick];
              pool.delete(pick);
              rsp_beats_left = rsp_packet.beats();
            end
          end
          last_counted = (rsp_beats_left > 0) && (rsp_packet.hdr.pkt_type == PKT_ACK);
        end
        if (rsp_beats_left > 0) begin
          trm_axis_t beat;
          beat.dest   = node_id;
          beat.last   = (rsp_beats_left == 1);
          beat.keep   = '1;
          beat.poison = 1'b0;
          if (rsp_beat == 0) begin
            beat.data = {rsp_packet.upper, rsp_packet.hdr};
          end else if (rsp_beat <= rsp_packet.payload.size()) begin
            beat.data   = rsp_packet.payload[rsp_beat-1];
            beat.poison = rsp_packet.poison[rsp_beat-1];
          end else begin
            beat.data = random_beat();
          end
          rsp <= beat;
          rsp_valid <= 1'b1;
        end
      end

      // failure notices on the test destinations
      if (!(fail_valid && !fail_ready)) begin
        fail_valid <= 1'b0;
        if (!draining && !quiet && chance_permille(fail_permille)) begin
          logic [NodeW-1:0] node;
          node = dests[$urandom_range(NumDests-1)];
          if (!header_waiting_from(node)) begin
            failing[map_index(node)] = 1'b1;
            fail_node  <= node;
            fail_valid <= 1'b1;
          end
        end
      end

      // interlock grants, in request order after a delay, with a free lock
      lock_req_ready <= chance(70);
      lock_rel_ready <= chance(70);
      if (!lock_offered && (lock_wait_block.size() > 0) && (lock_wait_due[0] <= cycle)) begin
        int unsigned free_locks[$];
        free_locks.delete();
        for (int unsigned l = 0; l < NumLocks; l++) begin
          if (!lock_busy[l]) free_locks.push_back(l);
        end
        if (free_locks.size() > 0) begin
          lock_offer_id = free_locks[$urandom_range(free_locks.size()-1)];
          lock_busy[lock_offer_id] = 1'b1;
          lock_block[lock_offer_id] = lock_wait_block.pop_front();
          void'(lock_wait_due.pop_front());
          lock_offered = 1'b1;
        end
      end
      lock_gnt_valid <= lock_offered;
      lock_gnt_id <= LockIdW'(lock_offer_id);

      // host writes: requests, data in request order, responses in any order
      lw_req_ready <= chance(write_ready_percent);
      lw_data_ready <= (data_queue.size() > 0) && chance(write_ready_percent);
      if (!rsp_offered && (answer_queue.size() > 0)) begin
        int unsigned due[$];
        due.delete();
        foreach (answer_queue[i]) begin
          if (answer_queue[i].due <= cycle) due.push_back(i);
        end
        if (due.size() > 0) begin
          int unsigned pick;
          pick = due[$urandom_range(due.size()-1)];
          rsp_burst = answer_queue[pick];
          answer_queue.delete(pick);
          rsp_offered = 1'b1;
        end
      end
      lw_rsp_valid <= rsp_offered;
      if (rsp_offered) begin
        lw_rsp <= '{tag: rsp_burst.tag, resp: rsp_burst.resp};
      end

      // register accesses, one at a time
      if (!reg_pending && !reg_waiting) begin
        reg_req_valid <= 1'b0;
        if (!draining && !quiet && chance_permille(10)) begin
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

  function automatic bit locks_idle();
    for (int unsigned l = 0; l < NumLocks; l++) begin
      if (lock_busy[l]) return 1'b0;
    end
    return (lock_wait_block.size() == 0);
  endfunction

  // Report the retirements and check what the test asked of them
  task automatic check_retirement_totals();
    $display("%s: %0d retirements, at most %0d taken ahead of their records", name, retirements,
             retire_ahead_max);
    $display("%s: %0d cycles with a retirement not taken, %0d with a completion waiting to retire",
             name, retire_waits, retire_holds);
    if (ack_checked != 0) begin
      $display(
          "%s: %0d completing acknowledgements, retired after %0d to %0d cycles, record first offered after %0d",
          name, ack_checked, ack_retire_min, ack_retire_max, ack_record_min);
    end
    if (retire_ahead.size() != 0) begin
      report($sformatf("%0d retirements never had a record", retire_ahead.size()));
    end
    if ((resets_done == 0) && (retirements != completed)) begin
      report($sformatf("%0d retirements for %0d records", retirements, completed));
    end
    if (retire_latency != 0) begin
      if (ack_checked == 0) begin
        report("no acknowledgement completed an operation");
      end else if (ack_record_min != retire_latency) begin
        report($sformatf(
               "the first record was offered %0d cycles after its acknowledgement, expected %0d",
               ack_record_min,
               retire_latency
               ));
      end
    end
    if (retire_ahead_max < min_retire_ahead) begin
      report($sformatf(
             "at most %0d retirements taken ahead of their records, fewer than %0d",
             retire_ahead_max,
             min_retire_ahead
             ));
    end
    if ((ord_gating != 0) && (retire_holds == 0)) begin
      report("no completion waited for room in the retirement buffer");
    end
    if ((swept < min_swept) || ((min_swept != 0) && (failed_at_issue == 0))) begin
      report($sformatf("%0d operations failed by a sweep and %0d at issue, too few", swept,
                       failed_at_issue));
    end
  endtask

  task automatic wait_drained(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (((live.size() != 0) || (pool.size() != 0) || (expect_cpl.size() != 0)
            || (expect_local.size() != 0) || (expect_work.size() != 0)
            || (expect_handback.size() != 0) || (rsp_beats_left != 0) || issue_valid
            || reg_pending || reg_waiting || fail_valid || (data_queue.size() != 0)
            || (answer_queue.size() != 0) || rsp_offered || !locks_idle()) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $fatal(1, "FAIL %s did not drain: %0d live, %0d packets, %0d completions, %0d bursts", name,
             live.size(), pool.size(), expect_cpl.size() + expect_local.size(),
             data_queue.size() + answer_queue.size());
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
    quiet = 0;
    finished = 0;
    resets_done = 0;
    rsp_beat = 0;
    handbacks = 0;
    bursts_written = 0;
    write_errors = 0;
    local_done = 0;
    grants = 0;
    stall_left = 0;
    rsp_blocked = 0;
    rsp_blocked_max = 0;
    cpl_stall_left = 0;
    cpl_stalled_cycles = 0;
    stall_responses = 0;
    stall_responses_max = 0;
    write_responses_refused = 0;
    retire_holds = 0;
    retirements = 0;
    retire_ahead_max = 0;
    retire_waits = 0;
    ack_retire_min = '1;
    ack_retire_max = 0;
    ack_record_min = '1;
    ack_checked = 0;
    ord_gate_left = 0;
    ord_en = 1'b1;
    rsp_packet = new();
    node_id = 16'h0042;
    for (int unsigned d = 0; d < NumDests; d++) begin
      dests[d] = NodeW'(16'h0100 + d * 16'h0011);
    end
    // two destinations differ only in bit 10, above the low ten bits of the node
    dests[NumDests-1] = dests[0] | NodeW'(16'h0400);
    reset_model();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("%s: %0d operations, %0d tags, map of %0d nodes", name, num_ops, NumTags, FailMapBits);

    // Leave the unit alone after reset with the enable dropping at once, then
    // read the map, which must not wait for its clear any longer
    if (idle_after_reset != 0) begin
      int unsigned asked;
      int unsigned answered;
      quiet = 1'b1;
      repeat (idle_after_reset) @(posedge clk);
      $display("%s: %0d of %0d cycles gated after reset", name, gated_cycles, idle_after_reset);
      if (gated_cycles == 0) begin
        report("the clock was never gated after reset");
      end
      asked = cycle;
      read_register(RegMapRead, 5);
      answered = cycle;
      $display("%s: map read answered %0d cycles after it was asked", name, answered - asked);
      if (answered - asked > MapReadCycles) begin
        report($sformatf(
               "map read answered after %0d cycles, more than %0d", answered - asked, MapReadCycles
               ));
      end
      quiet = 1'b0;
    end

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
      $display(
          "%s: cycle %0d, %0d issued, %0d completed, %0d failed at issue, %0d strays, %0d bursts written",
          name, cycle, issued, completed, failed_at_issue, strays, bursts_written);
    end

    draining = 1;
    stall_left = 0;
    cpl_stall_left = 0;
    wait_drained(20000);
    $display(
        "%s: drained after %0d completions, %0d answered segments, %0d failed by a sweep, %0d cycles gated",
        name, completed, segments, swept, gated_cycles);
    $display(
        "%s: %0d gets and fetches completed, %0d bursts written, %0d write errors, %0d handbacks",
        name, local_done, bursts_written, write_errors, handbacks);
    $display("%s: %0d bursts dropped by a sweep, %0d of them before their grant", name,
             bursts_dropped, bursts_dropped_ungranted);
    $display("%s: completions with count select 0 and 1: %0d and %0d, failed %0d and %0d", name,
             select_seen[0], select_seen[1], failed_select_seen[0], failed_select_seen[1]);
    if ((completed > 100) && ((select_seen[0] == 0) || (select_seen[1] == 0))) begin
      report("completions did not return both count selects");
    end
    if ((swept > 20) && ((failed_select_seen[0] == 0) || (failed_select_seen[1] == 0))) begin
      report("failed completions did not return both count selects");
    end
    check_retirement_totals();
    begin
      int unsigned min_grants;
      if (!$value$plusargs("min_grants=%d", min_grants)) min_grants = 0;
      $display("%s: at most %0d grants held at once", name, max_grants_held);
      if (max_grants_held < min_grants) begin
        report($sformatf("at most %0d grants held at once, fewer than %0d", max_grants_held,
                         min_grants));
      end
    end
    $display("%s: %0d of %0d tags handed out in the bank of the tag before", name,
             same_bank_handouts, handouts);
    $display("%s: %0d commits and %0d response headers held by their bank, longest %0d and %0d cycles",
             name, commits_held, headers_held, commit_held_longest, header_held_longest);
    if ($test$plusargs("expect_drops") && bursts_dropped_ungranted == 0) begin
      report("no burst was dropped before its grant");
    end
    $display("%s: %0d write responses waited while the clock enable was high", name,
             write_responses_refused);
    if (cpl_stall != 0) begin
      $display("%s: at most %0d write responses taken in one stall of the completion output", name,
               stall_responses_max);
      if (stall_responses_max < min_stall_responses) begin
        report($sformatf(
               "at most %0d write responses taken in one completion stall, fewer than %0d",
               stall_responses_max,
               min_stall_responses
               ));
      end
    end
    if (work_stall != 0) begin
      $display("%s: longest response wait while work was stalled: %0d cycles", name,
               rsp_blocked_max);
      if (rsp_blocked_max > StallLimit) begin
        report("responses waited on the stalled work output");
      end
    end
    for (int unsigned d = 0; d < NumDests; d++) begin
      read_register(RegMapRead, map_index(dests[d]) / 32);
    end
    read_register(RegMapRead, MapWords - 1);
    read_register(RegActive, 0);
    repeat (20) @(posedge clk);

    if (!idle) begin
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
