// Ordering unit parking slots

`include "trm_assert.svh"

module trm_ordering_park
  import trm_pkg::*;
  import trm_ordering_pkg::*;
#(
    localparam int unsigned SlotW = (NumParking > 1) ? $clog2(NumParking) : 1,
    localparam int unsigned HeldW = $clog2(HeldOps)
) (
    input logic clk_i,
    input logic rst_ni,

    // a free slot and held entry for the next new operation
    output logic             reserve_avail_o,
    output logic [SlotW-1:0] reserve_slot_o,
    output logic [HeldW-1:0] reserve_held_o,
    input  logic             reserve_i,

    // the head of a queue asks to pass the decision stage again
    output logic                replay_valid_o,
    output logic    [SlotW-1:0] replay_slot_o,
    output trm_op_t             replay_op_o,
    input  logic                replay_take_i,

    // queue state seen by the decision stage
    input  logic [QueueW-1:0] decide_queue_i,
    output logic              queue_waiting_o,
    output logic              fence_waiting_o,

    // decision stage results
    input logic                       decide_i,
    input logic                       replay_i,
    input logic       [    SlotW-1:0] decide_slot_i,
    input logic       [    HeldW-1:0] decide_held_i,
    input logic                       park_i,
    input park_kind_e                 park_kind_i,
    input trm_op_t                    park_op_i,
    input trm_tag_t                   park_tag_i,
    input logic       [DestSlotW-1:0] park_entry_i,
    input count_t                     park_count_i,
    input logic                       count_i,
    input logic       [   QueueW-1:0] count_queue_i,

    // a fence of a queue covers every operation already counted
    input logic              fence_i,
    input logic [QueueW-1:0] fence_queue_i,

    // completions retired this cycle
    input logic                 retire_i,
    input logic [   QueueW-1:0] retire_queue_i,
    input logic                 retire_tracked_i,
    input logic [DestSlotW-1:0] retire_entry_i,

    // released puts and atomics
    output logic       release_valid_o,
    input  logic       release_ready_i,
    output trm_issue_t release_o,
    output logic       release_unfence_o,

    // whether an operation waits on an entry whose fenced bit is to be cleared
    input  logic [   QueueW-1:0] unfence_queue_i,
    input  logic [DestSlotW-1:0] unfence_entry_i,
    output logic                 unfence_waited_o,

    // quiets and fences that found the queue drained
    output logic    done_valid_o,
    input  logic    done_ready_i,
    output trm_op_t done_op_o,

    output logic           busy_o,
    output logic [SlotW:0] used_o
);

  typedef enum logic [3:0] {
    SlotFree,
    SlotReserved,
    SlotReplay,
    SlotReplaying,
    SlotWaitEntry,
    SlotWaitQueue,
    SlotQueueDone,
    SlotLoad,
    SlotLoading
  } slot_state_e;

  // Slots
  slot_state_e [NumParking-1:0] state_q, state_d;
  count_t [NumParking-1:0] count_q, count_d;
  logic [NumParking-1:0] chain_q, chain_d;
  logic [NumParking-1:0] refenced_q, refenced_d;
  logic [NumParking-1:0] list_valid_q, list_valid_d;
  logic [NumParking-1:0][HeldW-1:0] list_head_q, list_head_d;
  logic [NumParking-1:0][HeldW-1:0] list_tail_q, list_tail_d;
  logic [NumParking-1:0] fence_q;
  logic [NumParking-1:0][DestSlotW-1:0] entry_q;
  trm_op_t [NumParking-1:0] op_q;
  trm_tag_t [NumParking-1:0] tag_q;

  // Held operations, in a list per waiting queue
  logic [HeldOps-1:0] held_used_q, held_used_d;
  logic [HeldOps-1:0] held_resv_q, held_resv_d;
  logic [HeldOps-1:0][HeldW-1:0] next_q;

  logic [NumParking-1:0] free_slot;
  logic [NumParking-1:0] occupied;
  logic [NumParking-1:0] replay_slot;
  logic [NumParking-1:0] head;
  logic [NumParking-1:0] hit;
  logic [NumParking-1:0] add;
  logic [NumParking-1:0] release_cand;
  logic [NumParking-1:0] release_grant;
  logic [NumParking-1:0] done_cand;
  logic [NumParking-1:0] done_grant;
  logic [NumParking-1:0] leaving;
  logic [NumParking-1:0] load_req;
  logic [NumParking-1:0] load_grant;
  logic [NumParking-1:0] shared;
  logic [HeldOps-1:0] held_free;
  logic [SlotW-1:0] head_slot;
  logic [SlotW-1:0] release_slot;
  logic [SlotW-1:0] done_slot;
  logic [SlotW-1:0] load_slot;
  logic append;
  logic held_write;
  logic held_read;
  logic arm_hit;
  count_t arm_count;
  trm_op_t held_rdata;

  // Lowest set bit and its index
  function automatic logic [NumParking-1:0] lowest(input logic [NumParking-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [SlotW-1:0] index_of(input logic [NumParking-1:0] onehot);
    logic [SlotW-1:0] index;
    index = '0;
    for (int unsigned s = 0; s < NumParking; s++) begin
      if (onehot[s]) begin
        index = index | SlotW'(s);
      end
    end
    return index;
  endfunction

  // Classify the slots
  for (genvar s = 0; s < NumParking; s++) begin : g_class
    assign free_slot[s] = (state_q[s] == SlotFree);
    assign occupied[s] = (state_q[s] != SlotFree) && (state_q[s] != SlotReserved);
    assign replay_slot[s] = (state_q[s] == SlotReplay);
    assign load_req[s] = (state_q[s] == SlotLoad);
    assign head[s] = chain_q[s] && occupied[s] && (op_q[s].queue == decide_queue_i);
  end

  // Reserve the lowest free slot and held entry
  assign held_free = ~(held_used_q | held_resv_q);
  always_comb begin
    reserve_held_o = '0;
    for (int i = HeldOps - 1; i >= 0; i--) begin
      if (held_free[i]) begin
        reserve_held_o = HeldW'(i);
      end
    end
  end

  assign reserve_avail_o = (|free_slot) && (|held_free);
  assign reserve_slot_o = index_of(lowest(free_slot));

  // Replay the lowest head that is ready
  assign replay_valid_o = |replay_slot;
  assign replay_slot_o = index_of(lowest(replay_slot));
  assign replay_op_o = op_q[replay_slot_o];

  // Queue order for the decision stage, one head slot per waiting queue
  always_comb begin
    fence_waiting_o = 1'b0;
    for (int unsigned s = 0; s < NumParking; s++) begin
      if (head[s] && fence_q[s]
          && ((state_q[s] == SlotWaitQueue) || (state_q[s] == SlotQueueDone))) begin
        fence_waiting_o = 1'b1;
      end
    end
  end

  assign queue_waiting_o = |head;
  assign head_slot = index_of(head);

  // Retirements and new counts that move the waiting counts
  for (genvar s = 0; s < NumParking; s++) begin : g_match
    logic queue_match;
    logic entry_match;
    assign queue_match = (op_q[s].queue == retire_queue_i);
    assign entry_match = retire_tracked_i && (entry_q[s] == retire_entry_i);
    assign hit[s] = retire_i && queue_match
                    && (((state_q[s] == SlotWaitEntry) && entry_match)
                        || (state_q[s] == SlotWaitQueue));
    assign add[s] = count_i && (op_q[s].queue == count_queue_i) && (state_q[s] == SlotWaitQueue);
    assign release_cand[s] = (state_q[s] == SlotWaitEntry)
                             && ((count_q[s] == '0) || ((count_q[s] == count_t'(1)) && hit[s]));
    assign done_cand[s] = (state_q[s] == SlotQueueDone);
  end

  // Release the lowest slot whose entry drained
  assign release_grant = release_ready_i ? lowest(release_cand) : '0;
  assign release_valid_o = |release_cand;
  assign release_slot = index_of(lowest(release_cand));
  assign release_o.op = op_q[release_slot];
  assign release_o.tag = tag_q[release_slot];
  assign release_o.dest_slot = entry_q[release_slot];
  assign release_o.tracked = 1'b1;

  // Keep the fenced bit while another operation still waits on the entry, or
  // when a later fence covered the released one
  for (genvar s = 0; s < NumParking; s++) begin : g_shared
    always_comb begin
      shared[s] = 1'b0;
      for (int unsigned other = 0; other < NumParking; other++) begin
        if ((other != s) && (state_q[other] == SlotWaitEntry)
            && (op_q[other].queue == op_q[s].queue) && (entry_q[other] == entry_q[s])) begin
          shared[s] = 1'b1;
        end
      end
    end
  end

  assign release_unfence_o = !shared[release_slot] && !refenced_q[release_slot];

  always_comb begin
    unfence_waited_o = 1'b0;
    for (int unsigned s = 0; s < NumParking; s++) begin
      if ((state_q[s] == SlotWaitEntry) && (op_q[s].queue == unfence_queue_i)
          && (entry_q[s] == unfence_entry_i)) begin
        unfence_waited_o = 1'b1;
      end
    end
  end

  // Complete the lowest drained quiet or fence
  assign done_grant = done_ready_i ? lowest(done_cand) : '0;
  assign done_valid_o = |done_cand;
  assign done_slot = index_of(lowest(done_cand));
  assign done_op_o = op_q[done_slot];

  // Heads that leave this cycle hand over to the next held operation
  always_comb begin
    leaving = release_grant | done_grant;
    if (decide_i && replay_i && !park_i) begin
      leaving[decide_slot_i] = 1'b1;
    end
  end

  // An operation held behind its queue goes to the list of the queue's head
  assign append = decide_i && park_i && (park_kind_i == ParkTurn);
  assign held_write = append;

  // Load one head per cycle from the held operations
  assign load_grant = lowest(load_req);
  assign held_read = |load_req;
  assign load_slot = index_of(load_grant);

  trm_ram_1r1w #(
      .Width($bits(trm_op_t)),
      .Depth(HeldOps)
  ) u_held (
      .clk_i  (clk_i),
      .we_i   (held_write),
      .waddr_i(decide_held_i),
      .wdata_i(park_op_i),
      .re_i   (held_read),
      .raddr_i(list_head_q[load_slot]),
      .rdata_o(held_rdata)
  );

  // A retirement in the arming cycle is counted here, off the decision path
  assign arm_hit = retire_i && (retire_queue_i == park_op_i.queue)
                   && ((park_kind_i != ParkEntry)
                       || (retire_tracked_i && (retire_entry_i == park_entry_i)));
  assign arm_count = park_count_i - count_t'(arm_hit);

  // Next state of every slot
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    chain_d = chain_q;
    refenced_d = refenced_q;
    list_valid_d = list_valid_q;
    list_head_d = list_head_q;
    list_tail_d = list_tail_q;
    held_used_d = held_used_q;
    held_resv_d = held_resv_q;

    for (int unsigned s = 0; s < NumParking; s++) begin
      // a later fence keeps the entry fenced past this release
      if (fence_i && (state_q[s] == SlotWaitEntry) && (op_q[s].queue == fence_queue_i)) begin
        refenced_d[s] = 1'b1;
      end

      // count retirements and new operations of the queue
      if ((state_q[s] == SlotWaitEntry) || (state_q[s] == SlotWaitQueue)) begin
        count_d[s] = count_q[s] - count_t'(hit[s]) + count_t'(add[s]);
      end
      if ((state_q[s] == SlotWaitQueue) && (count_d[s] == '0)) begin
        state_d[s] = SlotQueueDone;
      end

      // the loaded operation is the new head
      if (state_q[s] == SlotLoading) begin
        state_d[s] = SlotReplay;
      end

      // take the next held operation off the list
      if (load_grant[s]) begin
        state_d[s] = SlotLoading;
        held_used_d[list_head_q[s]] = 1'b0;
        if (list_head_q[s] == list_tail_q[s]) begin
          list_valid_d[s] = 1'b0;
        end else begin
          list_head_d[s] = next_q[list_head_q[s]];
        end
      end

      // a head that leaves as an operation joins its list loads that one
      if (leaving[s]) begin
        if (chain_q[s] && (list_valid_q[s] || (append && (head_slot == SlotW'(s))))) begin
          state_d[s] = SlotLoad;
        end else begin
          state_d[s] = SlotFree;
        end
      end
    end

    if (reserve_i) begin
      state_d[reserve_slot_o] = SlotReserved;
      held_resv_d[reserve_held_o] = 1'b1;
    end

    if (replay_take_i) begin
      state_d[replay_slot_o] = SlotReplaying;
    end

    // a new operation gives back what it reserved and does not use
    if (decide_i && !replay_i) begin
      held_resv_d[decide_held_i] = 1'b0;
      if (!park_i || (park_kind_i == ParkTurn)) begin
        state_d[decide_slot_i] = SlotFree;
      end
    end

    // hold behind the queue's head
    if (held_write) begin
      held_used_d[decide_held_i] = 1'b1;
      if (list_valid_d[head_slot]) begin
        list_tail_d[head_slot] = decide_held_i;
      end else begin
        list_valid_d[head_slot] = 1'b1;
        list_head_d[head_slot]  = decide_held_i;
        list_tail_d[head_slot]  = decide_held_i;
      end
    end

    // park in the decision stage's own slot
    if (park_i && (park_kind_i != ParkTurn)) begin
      count_d[decide_slot_i] = arm_count;
      refenced_d[decide_slot_i] = 1'b0;
      if (park_kind_i == ParkEntry) begin
        state_d[decide_slot_i] = SlotWaitEntry;
      end else begin
        state_d[decide_slot_i] = (arm_count == '0) ? SlotQueueDone : SlotWaitQueue;
      end
      if (!replay_i) begin
        chain_d[decide_slot_i] = !park_op_i.released;
        list_valid_d[decide_slot_i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumParking; s++) begin
        state_q[s] <= SlotFree;
      end
      count_q <= '0;
      chain_q <= '0;
      refenced_q <= '0;
      list_valid_q <= '0;
      list_head_q <= '0;
      list_tail_q <= '0;
      held_used_q <= '0;
      held_resv_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      chain_q <= chain_d;
      refenced_q <= refenced_d;
      list_valid_q <= list_valid_d;
      list_head_q <= list_head_d;
      list_tail_q <= list_tail_d;
      held_used_q <= held_used_d;
      held_resv_q <= held_resv_d;
    end
  end

  // Link a held operation behind the tail of a list that stays
  always_ff @(posedge clk_i) begin
    if (held_write && list_valid_q[head_slot]
        && !(load_grant[head_slot] && (list_head_q[head_slot] == list_tail_q[head_slot]))) begin
      next_q[list_tail_q[head_slot]] <= decide_held_i;
    end
  end

  // Slot contents load only when an operation parks or becomes a head
  for (genvar s = 0; s < NumParking; s++) begin : g_contents
    always_ff @(posedge clk_i) begin
      if (park_i && (park_kind_i != ParkTurn) && (decide_slot_i == SlotW'(s))) begin
        op_q[s] <= park_op_i;
        tag_q[s] <= park_tag_i;
        entry_q[s] <= park_entry_i;
        fence_q[s] <= (park_kind_i == ParkFence);
      end else if (state_q[s] == SlotLoading) begin
        op_q[s] <= held_rdata;
        fence_q[s] <= 1'b0;
      end
    end
  end

  // Status
  always_comb begin
    used_o = '0;
    for (int unsigned s = 0; s < NumParking; s++) begin
      used_o = used_o + (SlotW + 1)'(occupied[s]);
    end
  end

  assign busy_o = (|occupied) || (|held_used_q);

  // Checks
  for (genvar s = 0; s < NumParking; s++) begin : g_checks
    `TRM_ASSERT(NoLostRetire_A, hit[s] |-> (count_q[s] != '0))
    `TRM_ASSERT(WaitingCountsNonzero_A, (state_q[s] == SlotWaitQueue) |-> (count_q[s] != '0))
    `TRM_ASSERT(ListOnlyOnHeads_A, list_valid_q[s] |-> (chain_q[s] && occupied[s]))
    `TRM_ASSERT(LoadNeedsList_A, (state_q[s] == SlotLoad) |-> list_valid_q[s])
  end
  `TRM_ASSERT(OneHeadPerQueue_A, $onehot0(head))
  `TRM_ASSERT(ReserveOnlyFree_A, reserve_i |-> reserve_avail_o)
  `TRM_ASSERT(ReplayOnlyReady_A, replay_take_i |-> replay_valid_o)
  `TRM_ASSERT(HoldNeedsHead_A, append |-> queue_waiting_o)
  `TRM_ASSERT(ReplayOwnSlot_A, (decide_i && replay_i) |-> (state_q[decide_slot_i] == SlotReplaying))
  `TRM_ASSERT(NewOwnSlot_A, (decide_i && !replay_i) |-> (state_q[decide_slot_i] == SlotReserved))
  `TRM_ASSERT(NewOwnHeld_A, (decide_i && !replay_i) |-> held_resv_q[decide_held_i])
  `TRM_ASSERT(ParkCountNonzero_A, (park_i && (park_kind_i != ParkTurn)) |-> (park_count_i != '0))
  `TRM_ASSERT(ReplayNeverWaitsTurn_A, (park_i && replay_i) |-> (park_kind_i != ParkTurn))
  `TRM_ASSERT(HeldWriteFree_A, held_write |-> !held_used_q[decide_held_i])
  `TRM_COVER(ArmOnRetire_C, park_i && (park_kind_i == ParkEntry) && arm_hit)
  `TRM_COVER(HeldFull_C, held_used_q == '1)
  `TRM_COVER(HoldBehindLeavingHead_C, append && leaving[head_slot])

endmodule
