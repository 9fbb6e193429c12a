// Atomic lookup and replay

`include "trm_assert.svh"

module trm_atomic_lookup
  import trm_pkg::*;
  import trm_atomic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Atomics in arrival order
    input  logic      areq_valid_i,
    output logic      areq_ready_o,
    input  trm_areq_t areq_i,

    // Cache lines
    input  trm_ato_line_addr_t                  line_addr_i   [CacheLines],
    input  logic               [CacheLines-1:0] line_alloc_i,
    input  logic               [CacheLines-1:0] line_hold_i,
    input  logic                                victim_valid_i,
    input  logic               [     LineW-1:0] victim_line_i,
    input  logic                                fill_room_i,
    input  logic                                fill_waiting_i,
    input  logic                                fill_error_i,
    input  logic               [     WaitW-1:0] fill_owner_i,
    output logic                                alloc_o,
    output logic               [     LineW-1:0] alloc_line_o,
    output trm_ato_line_addr_t                  alloc_addr_o,
    output logic               [     WaitW-1:0] alloc_owner_o,
    output logic                                issue_o,
    output logic               [CacheLines-1:0] decide_line_o,

    // Interlock locks
    input logic [NumLocks-1:0] lock_active_i,
    input logic [  BlockW-1:0] lock_block_i [NumLocks],

    // Execution
    output trm_ato_issue_t                decide_o,
    input  logic                          hazard_i,
    input  logic                          credit_i,
    output logic                          fail_valid_o,
    input  logic                          fail_ready_i,
    output logic           [RspSlotW-1:0] fail_slot_o,

    output logic busy_o
);

  // ---------------------------------------------------------------------------
  // Select: a replay first, else the next arrival
  // ---------------------------------------------------------------------------

  logic                                 in_valid;
  logic                                 in_ready;
  trm_areq_t                            in_areq;
  logic                                 in_take;
  logic               [WaitEntries-1:0] wait_valid;
  logic               [WaitEntries-1:0] wait_failed;
  logic               [WaitEntries-1:0] wait_older;
  logic               [WaitEntries-1:0] probe_match;
  logic                                 wait_empty;
  logic               [        WaitW:0] free_count;
  logic               [      WaitW-1:0] free_entry;
  logic                                 select_valid;
  logic               [      WaitW-1:0] select_entry;
  trm_ato_line_addr_t                   select_line;
  trm_ato_op_t                          read_op;
  logic                                 take_replay;
  logic                                 take_input;
  logic               [            1:0] inputs_ahead;
  logic                                 input_room;

  logic                                 s1_valid_q;
  logic                                 s1_replay_q;
  logic               [      WaitW-1:0] s1_entry_q;
  trm_ato_line_addr_t                   s1_line_q;
  trm_ato_op_t                          s1_input_q;
  trm_ato_op_t                          s1_op;
  logic                                 s1_load;

  logic                                 s2_valid_q;
  logic                                 s2_replay_q;
  logic               [      WaitW-1:0] s2_entry_q;
  trm_ato_line_addr_t                   s2_line_q;
  trm_ato_op_t                          s2_op_q;
  logic               [ CacheLines-1:0] s2_tag_match_q;
  logic               [WaitEntries-1:0] s2_wait_match_q;
  logic               [   NumLocks-1:0] s2_lock_block_q;
  logic                                 s2_load;
  logic                                 s2_leave;
  logic                                 s2_stall;

  trm_skid #(
      .Width($bits(trm_areq_t))
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (areq_valid_i && clk_en_i),
      .in_ready_o (in_ready),
      .in_data_i  (areq_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_take),
      .out_data_o (in_areq)
  );

  assign areq_ready_o = clk_en_i && in_ready;

  // Every arrival in flight must find a free entry if it has to wait
  assign inputs_ahead = 2'(s1_valid_q && !s1_replay_q) + 2'(s2_valid_q && !s2_replay_q);
  assign input_room = (free_count > (WaitW + 1)'(inputs_ahead));

  assign s1_load = !s1_valid_q || s2_load;
  assign take_replay = s1_load && select_valid;
  assign take_input = s1_load && !select_valid && in_valid && input_room;
  assign in_take = take_input;

  // ---------------------------------------------------------------------------
  // Compare: tags and waiting entries of the host line
  // ---------------------------------------------------------------------------

  logic [CacheLines-1:0] s1_tag_match;
  logic [  NumLocks-1:0] s1_lock_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_load) begin
      s1_valid_q <= take_replay || take_input;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_replay || take_input) begin
      s1_replay_q <= take_replay;
      s1_entry_q  <= select_entry;
      s1_line_q   <= take_replay ? select_line : in_areq.addr[AddrW-1:LineLsb];
    end
    if (take_input) begin
      s1_input_q.slot      <= in_areq.slot;
      s1_input_q.atomic_op <= in_areq.atomic_op;
      s1_input_q.offset    <= in_areq.addr[LineLsb-1:0];
      s1_input_q.operand   <= in_areq.operand;
      s1_input_q.compare   <= in_areq.compare;
    end
  end

  // A replayed operation comes from the wait storage, read as it was taken
  assign s1_op = s1_replay_q ? read_op : s1_input_q;

  always_comb begin
    for (int unsigned l = 0; l < CacheLines; l++) begin
      s1_tag_match[l] = (line_addr_i[l] == s1_line_q);
    end
  end

  // A lock requested after this compare is caught by the grant, which waits
  // while the decide stage holds a line of the block
  always_comb begin
    for (int unsigned k = 0; k < NumLocks; k++) begin
      s1_lock_block[k] = lock_active_i[k] && (lock_block_i[k] == s1_line_q[LineAddrW-1:LinesPerBlockW]);
    end
  end

  // ---------------------------------------------------------------------------
  // Decide: wait, issue, allocate or fail
  // ---------------------------------------------------------------------------

  logic            [ CacheLines-1:0] tag_match;
  logic            [WaitEntries-1:0] wait_match;
  logic            [ CacheLines-1:0] present_line;
  logic                              present;
  logic            [      LineW-1:0] line_index;
  logic                              line_held;
  logic            [   NumLocks-1:0] lock_match;
  logic                              lock_held;
  logic            [      LockW-1:0] lock_index;
  logic                              older_waiting;
  logic                              failed;
  trm_ato_reason_t                   reason;
  logic                              do_fail;
  logic                              do_wait;
  logic                              do_hit;
  logic                              do_miss;
  logic                              issue;
  logic                              alloc;
  logic                              no_victim;
  logic                              fail_fire;
  logic                              push;
  logic                              give_back;
  logic                              pop;
  logic                              fill_waiting_q;
  logic                              victim_ready_q;
  logic                              same_line;
  logic            [ CacheLines-1:0] next_tag_match;
  logic            [WaitEntries-1:0] next_wait_match;
  trm_atomic_op_t                    s2_atomic_op;

  assign tag_match = s2_tag_match_q;
  assign wait_match = s2_wait_match_q;

  // Hit line and its state
  assign present_line = tag_match & line_alloc_i;
  assign present = (present_line != '0);
  assign line_held = ((present_line & line_hold_i) != '0);

  always_comb begin
    line_index = '0;
    for (int unsigned l = 0; l < CacheLines; l++) begin
      if (present_line[l]) begin
        line_index = line_index | LineW'(l);
      end
    end
  end

  // Locks requested or held on the block
  always_comb begin
    lock_index = '0;
    for (int unsigned k = 0; k < NumLocks; k++) begin
      lock_match[k] = lock_active_i[k] && s2_lock_block_q[k];
    end
    for (int unsigned k = NumLocks; k > 0; k--) begin
      if (lock_match[k-1]) begin
        lock_index = LockW'(k - 1);
      end
    end
  end

  assign lock_held = (lock_match != '0);

  // Older operations of the host line that still wait
  assign older_waiting = s2_replay_q ? wait_older[s2_entry_q] : ((wait_match & wait_valid) != '0);
  assign failed = s2_replay_q && wait_failed[s2_entry_q];

  always_comb begin
    reason = '0;
    if (lock_held) begin
      reason.kind  = WAIT_LOCK;
      reason.index = WaitIndexW'(lock_index);
    end else if (line_held) begin
      reason.kind  = WAIT_LINE;
      reason.index = WaitIndexW'(line_index);
    end else if (older_waiting) begin
      reason.kind = WAIT_ORDER;
    end else if (fill_room_i && victim_valid_i) begin
      reason.kind  = WAIT_LINE;
      reason.index = WaitIndexW'(victim_line_i);
    end else begin
      reason.kind = WAIT_VICTIM;
    end
  end

  assign do_fail = s2_valid_q && failed;
  assign do_wait = s2_valid_q && !failed && (lock_held || line_held || older_waiting);
  assign do_hit  = s2_valid_q && !failed && !do_wait && present;
  assign do_miss = s2_valid_q && !failed && !do_wait && !present;

  // Fill data takes the line storage before new operations do
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_waiting_q <= 1'b0;
    end else begin
      fill_waiting_q <= fill_waiting_i;
    end
  end

  // Let entries that wait for a victim replay on the victim of the cycle
  // before. The victim check comes late, and through the replay select it
  // would reach every load of the compare stage. A replay that finds no
  // victim waits again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ready_q <= 1'b0;
    end else begin
      victim_ready_q <= fill_room_i && victim_valid_i;
    end
  end

  assign issue = do_hit && !hazard_i && credit_i && !fill_waiting_q;
  assign alloc = do_miss && fill_room_i && victim_valid_i;
  assign no_victim = do_miss && !alloc;
  assign fail_fire = do_fail && fail_ready_i;

  // A miss with no line to take waits aside, so that replays of filled lines go on
  assign s2_leave = do_wait || issue || alloc || no_victim || fail_fire;
  assign s2_stall = s2_valid_q && !s2_leave;
  assign s2_load = !s2_valid_q || s2_leave;

  // Entries of the wait storage
  assign push = (do_wait || do_miss) && !s2_replay_q;
  assign give_back = (do_wait || do_miss) && s2_replay_q;
  assign pop = (issue || fail_fire) && s2_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_load) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // The operation leaving now may take a line or an entry that the next one
  // was not compared with, so correct those two bits as it moves up
  assign same_line = s2_valid_q && (s2_line_q == s1_line_q);

  always_comb begin
    next_tag_match  = s1_tag_match;
    next_wait_match = probe_match;
    if (alloc) begin
      next_tag_match[victim_line_i] = same_line;
    end
    if (push) begin
      next_wait_match[free_entry] = same_line;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load && s1_valid_q) begin
      s2_replay_q <= s1_replay_q;
      s2_entry_q <= s1_entry_q;
      s2_line_q <= s1_line_q;
      s2_op_q <= s1_op;
      s2_tag_match_q <= next_tag_match;
      s2_lock_block_q <= s1_lock_block;
      s2_wait_match_q <= next_wait_match;
    end
  end

  // ---------------------------------------------------------------------------
  // Wait storage
  // ---------------------------------------------------------------------------

  trm_atomic_wait u_wait (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_line_i    (s2_line_q),
      .push_op_i      (s2_op_q),
      .push_reason_i  (reason),
      .push_older_i   (wait_match),
      .free_entry_o   (free_entry),
      .free_count_o   (free_count),
      .return_i       (give_back),
      .return_entry_i (s2_entry_q),
      .return_reason_i(reason),
      .pop_i          (pop),
      .pop_entry_i    (s2_entry_q),
      .fail_i         (fill_error_i),
      .fail_entry_i   (fill_owner_i),
      .line_hold_i    (line_hold_i),
      .lock_active_i  (lock_active_i),
      .victim_ready_i (victim_ready_q),
      .take_i         (take_replay),
      .select_valid_o (select_valid),
      .select_entry_o (select_entry),
      .select_line_o  (select_line),
      .read_op_o      (read_op),
      .probe_line_i   (s1_line_q),
      .probe_match_o  (probe_match),
      .valid_o        (wait_valid),
      .failed_o       (wait_failed),
      .older_o        (wait_older),
      .empty_o        (wait_empty)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // Signals are 64-bit stores and adds
  always_comb begin
    s2_atomic_op = s2_op_q.atomic_op;
    if (s2_op_q.atomic_op.op inside {AOP_SIGNAL_SET, AOP_SIGNAL_ADD}) begin
      s2_atomic_op.wide = 1'b1;
    end
  end

  assign decide_o.ctx.slot = s2_op_q.slot;
  assign decide_o.ctx.line = line_index;
  assign decide_o.ctx.word = s2_op_q.offset[LineLsb-1:$clog2(WordBytes)];
  assign decide_o.ctx.upper = !s2_atomic_op.wide && s2_op_q.offset[$clog2(WordBytes)-1];
  assign decide_o.ctx.wide = s2_atomic_op.wide;
  assign decide_o.ctx.fetch = s2_atomic_op.fetch;
  assign decide_o.atomic_op = s2_atomic_op;
  assign decide_o.operand = s2_op_q.operand;
  assign decide_o.compare = s2_op_q.compare;

  assign issue_o = issue;
  assign decide_line_o = s2_valid_q ? present_line : '0;
  assign alloc_o = alloc;
  assign alloc_line_o = victim_line_i;
  assign alloc_addr_o = s2_line_q;
  assign alloc_owner_o = s2_replay_q ? s2_entry_q : free_entry;
  assign fail_valid_o = do_fail;
  assign fail_slot_o = s2_op_q.slot;

  assign busy_o = in_valid || s1_valid_q || s2_valid_q || !wait_empty;

  // Checks
  `TRM_ASSERT(AreqHeld_A, (areq_valid_i && !areq_ready_o) |=> areq_valid_i && $stable(areq_i))
  `TRM_ASSERT(AreqKnown_A, areq_valid_i |-> !$isunknown(areq_i))
  `TRM_ASSERT(
      AreqAligned_A,
      (areq_valid_i && areq_ready_o) |-> ((areq_i.atomic_op.wide || areq_i.atomic_op.op inside {AOP_SIGNAL_SET, AOP_SIGNAL_ADD}) ? (areq_i.addr[2:0] == '0) : (areq_i.addr[1:0] == '0)))
  `TRM_ASSERT(
      AreqKnownOp_A,
      (areq_valid_i && areq_ready_o) |-> (areq_i.atomic_op.op inside {[AOP_ADD : AOP_FADD], AOP_SIGNAL_SET, AOP_SIGNAL_ADD}))
  `TRM_ASSERT(OneHit_A, s2_valid_q |-> $onehot0(present_line))
  `TRM_ASSERT(WaitRoomForArrivals_A, (push && !s2_replay_q) |-> (free_count != '0))
  `TRM_ASSERT(OneAction_A, $onehot0({do_fail, do_wait, do_hit, do_miss}))
  `TRM_ASSERT(StallOnlyOnHitOrFail_A, s2_stall |-> (do_hit || do_fail))
  `TRM_ASSERT(ActionWhenValid_A, (do_fail || do_wait || do_hit || do_miss) == s2_valid_q)
  `TRM_ASSERT(FailHeld_A, (fail_valid_o && !fail_ready_i) |=> fail_valid_o && $stable(fail_slot_o))
  `TRM_ASSERT(ReplayOnlyWhenOldest_A, (issue && s2_replay_q) |-> !wait_older[s2_entry_q])
  `TRM_ASSERT(IssueOnlyOnHit_A, issue |-> (present && !line_held && !lock_held))
  `TRM_ASSERT(AllocOnlyOnMiss_A, alloc |-> (!present && !lock_held))
  `TRM_ASSERT_KNOWN(AreqValidKnown_A, areq_valid_i)

endmodule
