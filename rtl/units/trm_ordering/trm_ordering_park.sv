// Ordering unit parking slots

`include "trm_assert.svh"

module trm_ordering_park
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // a free slot for a waiting ring command, and a kept one for a release
    output logic             ring_avail_o,
    output logic [SlotW-1:0] ring_slot_o,
    output logic             kept_avail_o,
    output logic [SlotW-1:0] kept_slot_o,

    // queues that hold a kept slot, and the decision stage's one
    input  logic [   QueueW-1:0] queue_i,
    output logic                 kept_queue_o,
    output logic [NumQueues-1:0] kept_queues_o,

    // list releases whose wait ended, to be decided again
    output logic                    retry_valid_o,
    output logic    [    SlotW-1:0] retry_slot_o,
    output trm_op_t                 retry_op_o,
    input  logic                    retry_take_i,
    input  logic    [NumQueues-1:0] disabling_i,

    // decision stage results
    input logic                       decide_i,
    input logic                       retry_i,
    input logic       [    SlotW-1:0] retry_held_i,
    input logic                       park_i,
    input park_kind_e                 park_kind_i,
    input logic       [    SlotW-1:0] park_slot_i,
    input trm_op_t                    park_op_i,
    input trm_tag_t                   park_tag_i,
    input logic       [DestSlotW-1:0] park_entry_i,
    input logic                       park_tracked_i,
    input logic                       park_select_i,
    input logic                       wait_select_i,
    input count_t                     park_count_i,
    input logic                       park_quiet_i,
    input logic                       count_i,
    input logic       [   QueueW-1:0] count_queue_i,
    input logic                       count_select_i,

    // a fence of a queue covers every operation already counted
    input logic              fence_i,
    input logic [QueueW-1:0] fence_queue_i,

    // completions retired this cycle
    input logic                 retire_i,
    input logic [   QueueW-1:0] retire_queue_i,
    input logic                 retire_tracked_i,
    input logic [DestSlotW-1:0] retire_entry_i,
    input logic                 retire_select_i,

    // released puts and atomics
    output logic       release_valid_o,
    input  logic       release_ready_i,
    output trm_issue_t release_o,
    output logic       release_unfence_o,

    // whether an operation waits on an entry whose fenced bit is to be cleared
    input  logic [   QueueW-1:0] unfence_queue_i,
    input  logic [DestSlotW-1:0] unfence_entry_i,
    output logic                 unfence_waited_o,

    // tracker records not yet taken of the retirements so far, and a record
    // taken this cycle
    input pending_t pending_i,
    input logic     record_i,

    // quiets and fences that found the queue drained
    output logic    done_valid_o,
    input  logic    done_ready_i,
    output trm_op_t done_op_o,

    // a drained quiet or fence that leaves its slot
    output logic              resume_valid_o,
    output logic [QueueW-1:0] resume_queue_o,

    // read-ahead notices of parked puts
    output logic       prefetch_valid_o,
    input  logic       prefetch_ready_i,
    output trm_issue_t prefetch_o,

    output logic           busy_o,
    output logic [SlotW:0] used_o
);

  typedef enum logic [2:0] {
    SlotFree,
    SlotHeld,
    SlotWaitEntry,
    SlotWaitQueue,
    SlotQueueDone,
    SlotWaitDrain,
    SlotRetry
  } slot_state_e;

  // Ring commands use the low slots and released operations the kept ones
  localparam int unsigned RingSlots = NumParking - KeptSlots;
  localparam logic [NumParking-1:0] RingMask = {{KeptSlots{1'b0}}, {RingSlots{1'b1}}};

  slot_state_e [NumParking-1:0] state_q, state_d;
  count_t [NumParking-1:0] count_q, count_d;
  logic [NumParking-1:0] refenced_q, refenced_d;
  logic [NumParking-1:0] notice_q, notice_d;
  logic [NumParking-1:0][DestSlotW-1:0] entry_q;
  logic [NumParking-1:0] tracked_q;
  logic [NumParking-1:0] join_select_q;
  logic [NumParking-1:0] wait_select_q;
  trm_op_t [NumParking-1:0] op_q;
  trm_tag_t [NumParking-1:0] tag_q;

  logic [NumParking-1:0] free_slot;
  logic [NumParking-1:0] ring_free;
  logic [NumParking-1:0] kept_free;
  logic [NumParking-1:0] kept_used;
  logic [NumParking-1:0] kept_here;
  logic [NumParking-1:0] retry_cand;
  logic [NumParking-1:0] retry_end;
  logic [NumParking-1:0] occupied;
  logic [NumParking-1:0] hit;
  logic [NumParking-1:0] entry_hit;
  logic [NumParking-1:0] add;
  logic [NumParking-1:0] release_cand;
  logic [NumParking-1:0] release_grant;
  logic [NumParking-1:0] done_cand;
  logic [NumParking-1:0] done_seen_q;
  logic [NumParking-1:0] done_new;
  logic [NumParking-1:0] done_clear;
  logic [NumParking-1:0] done_offer;
  logic [NumParking-1:0] done_grant;
  pending_t [NumParking-1:0] records_left;
  pending_t [NumParking-1:0] records_left_q, records_left_d;
  logic [NumParking-1:0] notice_pick;
  logic [NumParking-1:0] notice_take;
  logic [NumParking-1:0] shared;
  logic [SlotW-1:0] release_slot;
  logic [SlotW-1:0] done_slot;
  logic [SlotW-1:0] notice_slot;
  logic arm_hit;
  count_t arm_count;
  logic reads_source;
  logic queue_drains;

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
    assign occupied[s]  = (state_q[s] != SlotFree) && (state_q[s] != SlotHeld);
  end

  // Ring commands take the lowest free ring slot and releases the lowest free
  // kept slot
  assign ring_free = free_slot & RingMask;
  assign kept_free = free_slot & ~RingMask;
  assign ring_avail_o = |ring_free;
  assign ring_slot_o = index_of(lowest(ring_free));
  assign kept_avail_o = |kept_free;
  assign kept_slot_o = index_of(lowest(kept_free));

  // Find the queues that hold a kept slot
  assign kept_used = ~free_slot & ~RingMask;
  for (genvar s = 0; s < NumParking; s++) begin : g_kept_here
    assign kept_here[s] = kept_used[s] && (op_q[s].queue == queue_i);
  end
  assign kept_queue_o = |kept_here;

  always_comb begin
    kept_queues_o = '0;
    for (int unsigned s = RingSlots; s < NumParking; s++) begin
      if (kept_used[s]) begin
        kept_queues_o[op_q[s].queue] = 1'b1;
      end
    end
  end

  // Offer the lowest list release whose drain ended. One of a disabling
  // queue is decided at once, to be cancelled, because it holds no tag.
  for (genvar s = 0; s < NumParking; s++) begin : g_retry
    assign retry_cand[s] = (state_q[s] == SlotRetry);
    assign retry_end[s]  = (state_q[s] == SlotWaitDrain)
                           && ((count_q[s] == '0) || disabling_i[op_q[s].queue]);
  end
  assign retry_valid_o = |retry_cand;
  assign retry_slot_o = index_of(lowest(retry_cand));
  assign retry_op_o = op_q[retry_slot_o];

  // Retirements and new counts that move the waiting counts. A slot that
  // waits for a drain counts only the queue's count that it waits on.
  for (genvar s = 0; s < NumParking; s++) begin : g_match
    logic queue_match;
    logic entry_match;
    logic select_match;
    logic waits_count;
    assign queue_match  = (op_q[s].queue == retire_queue_i);
    assign entry_match  = retire_tracked_i && (entry_q[s] == retire_entry_i);
    assign select_match = (wait_select_q[s] == retire_select_i);
    logic waits_entry;
    assign waits_count = (state_q[s] == SlotWaitQueue) || (state_q[s] == SlotWaitDrain);
    assign waits_entry = (state_q[s] == SlotWaitEntry);
    assign hit[s] = retire_i && queue_match
                    && ((waits_entry && entry_match) || (waits_count && select_match));
    assign add[s] = count_i && (op_q[s].queue == count_queue_i) && waits_count
                    && (wait_select_q[s] == count_select_i);
    // Keep the select off the path from the completion to the release
    // register: an entry wait uses its own retirement term, and a drained
    // operation leaves on its registered count alone
    assign entry_hit[s] = retire_i && queue_match && entry_match;
    assign release_cand[s] = (state_q[s] == SlotWaitEntry)
                             && ((count_q[s] == '0) || ((count_q[s] == count_t'(1)) && entry_hit[s]));
    assign done_cand[s] = (state_q[s] == SlotQueueDone);
  end

  // Release the lowest slot whose entry drained
  assign release_grant = release_ready_i ? lowest(release_cand) : '0;
  assign release_valid_o = |release_cand;
  assign release_slot = index_of(lowest(release_cand));
  assign release_o.op = op_q[release_slot];
  assign release_o.tag = tag_q[release_slot];
  assign release_o.dest_slot = entry_q[release_slot];
  assign release_o.tracked = tracked_q[release_slot];
  assign release_o.count_select = join_select_q[release_slot];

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

  assign release_unfence_o = (state_q[release_slot] == SlotWaitEntry) && !shared[release_slot]
                             && !refenced_q[release_slot];

  always_comb begin
    unfence_waited_o = 1'b0;
    for (int unsigned s = 0; s < NumParking; s++) begin
      if ((state_q[s] == SlotWaitEntry) && (op_q[s].queue == unfence_queue_i)
          && (entry_q[s] == unfence_entry_i)) begin
        unfence_waited_o = 1'b1;
      end
    end
  end

  // A drained quiet or fence takes the count of records still owed for the
  // retirements before its first cycle here, and lets that many records pass
  // ahead of it. The count is taken from the pending register, not from this
  // cycle's retirement, so the offer is decided from flops only.
  for (genvar s = 0; s < NumParking; s++) begin : g_done_wait
    assign done_new[s] = done_cand[s] && !done_seen_q[s];
    assign records_left[s] = done_new[s] ? pending_i : records_left_q[s];
    assign done_clear[s] = (records_left[s] == '0);
    assign records_left_d[s] = records_left[s] - pending_t'(record_i && !done_clear[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= '0;
      records_left_q <= '0;
    end else begin
      done_seen_q <= done_cand;
      records_left_q <= records_left_d;
    end
  end

  // Complete the lowest drained quiet or fence whose records have passed
  assign done_offer = done_cand & done_clear;
  assign done_grant = done_ready_i ? lowest(done_offer) : '0;
  assign done_valid_o = |done_offer;
  assign done_slot = index_of(lowest(done_offer));
  assign done_op_o = op_q[done_slot];

  // A quiet or fence that leaves lets its queue go on. A released ring command
  // does so only once the tracker has taken it, outside this module.
  assign resume_valid_o = |(done_grant & RingMask);
  assign resume_queue_o = op_q[done_slot].queue;

  // Offer the read-ahead notice of the lowest parked put
  assign notice_pick = lowest(notice_q);
  assign notice_slot = index_of(notice_pick);
  assign prefetch_valid_o = |notice_q;
  assign prefetch_o.op = op_q[notice_slot];
  assign prefetch_o.tag = tag_q[notice_slot];
  assign prefetch_o.dest_slot = entry_q[notice_slot];
  assign prefetch_o.tracked = tracked_q[notice_slot];
  assign prefetch_o.count_select = join_select_q[notice_slot];
  assign notice_take = prefetch_ready_i ? notice_pick : '0;

  // Puts whose source is read, not inline data. No notice goes out while the
  // put's queue waits for its whole count, because a quiet also orders the
  // source reads of later operations.
  always_comb begin
    queue_drains = park_quiet_i;
    for (int unsigned s = 0; s < NumParking; s++) begin
      if (((state_q[s] == SlotWaitQueue) || (state_q[s] == SlotQueueDone))
          && (op_q[s].queue == park_op_i.queue)) begin
        queue_drains = 1'b1;
      end
    end
  end

  assign reads_source = ((park_op_i.cmd.opcode == OP_PUT) || (park_op_i.cmd.opcode == OP_PUT_SIGNAL))
                        && !queue_drains;

  // A retirement in the arming cycle is counted here, off the decision path
  assign arm_hit = retire_i && (retire_queue_i == park_op_i.queue)
                   && ((park_kind_i == ParkEntry)
                       ? (retire_tracked_i && (retire_entry_i == park_entry_i))
                       : (retire_select_i == wait_select_i));
  assign arm_count = park_count_i - count_t'(arm_hit);

  // Next state of every slot
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    refenced_d = refenced_q;
    notice_d = notice_q & ~notice_take;

    for (int unsigned s = 0; s < NumParking; s++) begin
      // a later fence keeps the entry fenced past this release
      if (fence_i && (state_q[s] == SlotWaitEntry) && (op_q[s].queue == fence_queue_i)) begin
        refenced_d[s] = 1'b1;
      end

      // count retirements and new operations of the queue
      if ((state_q[s] == SlotWaitEntry) || (state_q[s] == SlotWaitQueue)
          || (state_q[s] == SlotWaitDrain)) begin
        count_d[s] = count_q[s] - count_t'(hit[s]) + count_t'(add[s]);
      end
      if (retry_end[s]) begin
        state_d[s] = SlotRetry;
      end
      // The count reaches zero, decided from the old count so that the
      // retirement input only meets a few gates
      if ((state_q[s] == SlotWaitQueue)
          && (((count_q[s] == '0) && (hit[s] == add[s]))
              || ((count_q[s] == count_t'(1)) && hit[s] && !add[s]))) begin
        state_d[s] = SlotQueueDone;
      end

      if (release_grant[s] || done_grant[s]) begin
        state_d[s]  = SlotFree;
        notice_d[s] = 1'b0;
      end
    end

    if (retry_take_i) begin
      state_d[retry_slot_o] = SlotHeld;
    end

    // a retried release that does not park again leaves its slot
    if (decide_i && retry_i && !park_i) begin
      state_d[retry_held_i] = SlotFree;
    end

    // park in the chosen slot
    if (park_i) begin
      count_d[park_slot_i] = arm_count;
      refenced_d[park_slot_i] = 1'b0;
      notice_d[park_slot_i] = (park_kind_i == ParkEntry) && reads_source;
      if (park_kind_i == ParkEntry) begin
        state_d[park_slot_i] = SlotWaitEntry;
      end else if (park_kind_i == ParkDrain) begin
        state_d[park_slot_i] = SlotWaitDrain;
      end else begin
        state_d[park_slot_i] = (arm_count == '0) ? SlotQueueDone : SlotWaitQueue;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumParking; s++) begin
        state_q[s] <= SlotFree;
      end
      count_q <= '0;
      refenced_q <= '0;
      notice_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      refenced_q <= refenced_d;
      notice_q <= notice_d;
    end
  end

  // Slot contents load only when an operation parks
  for (genvar s = 0; s < NumParking; s++) begin : g_contents
    always_ff @(posedge clk_i) begin
      if (park_i && (park_slot_i == SlotW'(s))) begin
        op_q[s] <= park_op_i;
        tag_q[s] <= park_tag_i;
        entry_q[s] <= park_entry_i;
        tracked_q[s] <= park_tracked_i;
        join_select_q[s] <= park_select_i;
        wait_select_q[s] <= wait_select_i;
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

  assign busy_o = |occupied;

  // Checks
  for (genvar s = 0; s < NumParking; s++) begin : g_checks
    `TRM_ASSERT(NoLostRetire_A, hit[s] |-> (count_q[s] != '0))
    `TRM_ASSERT(WaitingCountsNonzero_A, (state_q[s] == SlotWaitQueue) |-> (count_q[s] != '0))
    `TRM_ASSERT(NoticeOnlyParked_A, notice_q[s] |-> (state_q[s] == SlotWaitEntry))
    `TRM_ASSERT(RecordsLeftWithinPending_A, done_cand[s] |-> (records_left[s] <= pending_i))
    if (s >= RingSlots) begin : g_kept
      `TRM_ASSERT(KeptSlotOnlyReleases_A, occupied[s] |-> op_q[s].released)
    end
  end
  `TRM_ASSERT(
      RingParksFreeSlot_A,
      (park_i && !park_op_i.released) |-> (state_q[park_slot_i] == SlotFree) && RingMask[park_slot_i])
  `TRM_ASSERT(
      ReleaseParksKeptSlot_A,
      (park_i && park_op_i.released && !retry_i) |-> (state_q[park_slot_i] == SlotFree) && !RingMask[park_slot_i])
  `TRM_ASSERT(
      RetryParksOwnSlot_A,
      (park_i && retry_i) |-> (park_slot_i == retry_held_i) && (state_q[park_slot_i] == SlotHeld))
  `TRM_ASSERT(RetryHeld_A, (decide_i && retry_i) |-> (state_q[retry_held_i] == SlotHeld))
  `TRM_ASSERT(
      ReleaseKinds_A,
      (park_i && park_op_i.released) |-> (park_kind_i == ParkEntry) || (park_kind_i == ParkDrain))
  `TRM_ASSERT(ParkCountNonzero_A, park_i |-> (park_count_i != '0))
  `TRM_ASSERT(OneKeptSlotPerQueue_A, (park_i && park_op_i.released && !retry_i) |-> !kept_queue_o)
  for (genvar s = RingSlots; s < NumParking; s++) begin : g_kept_pairs
    for (genvar t = s + 1; t < NumParking; t++) begin : g_other
      `TRM_ASSERT(KeptSlotsOtherQueues_A,
                  (kept_used[s] && kept_used[t]) |-> (op_q[s].queue != op_q[t].queue))
    end
  end
  `TRM_ASSERT(NoticeHeldUntilTaken_A,
              (prefetch_valid_o && !prefetch_ready_i) |=> prefetch_valid_o || $past
              (|(release_grant & notice_q)))
  `TRM_COVER(ArmOnRetire_C, park_i && (park_kind_i == ParkEntry) && arm_hit)
  `TRM_COVER(DrainArmOnRetire_C, park_i && (park_kind_i == ParkDrain) && arm_hit)
  `TRM_COVER(DoneWaitsForRecord_C, |(done_cand & ~done_clear))
  `TRM_COVER(DoneFirstBesideRecord_C, (|(done_new & ~done_clear)) && record_i)
  `TRM_COVER(DoneFirstBesideRetire_C, (|done_new) && retire_i)
  `TRM_COVER(RetryTaken_C, retry_take_i)
  `TRM_COVER(RetryParksAgain_C, park_i && retry_i)
  `TRM_COVER(KeptSlotsFull_C, (free_slot & ~RingMask) == '0)
  `TRM_COVER(RingSlotsFull_C, (free_slot & RingMask) == '0)

endmodule
