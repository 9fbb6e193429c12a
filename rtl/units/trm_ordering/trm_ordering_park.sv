// Ordering unit parking slots

`include "trm_assert.svh"

module trm_ordering_park
  import trm_pkg::*;
  import trm_ordering_pkg::*;
#(
    localparam int unsigned SlotW = (NumParking > 1) ? $clog2(NumParking) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // a free slot for the next new operation
    output logic             reserve_avail_o,
    output logic [SlotW-1:0] reserve_slot_o,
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
    input logic                       park_i,
    input logic       [    SlotW-1:0] park_slot_i,
    input park_kind_e                 park_kind_i,
    input logic                       replay_i,
    input trm_op_t                    park_op_i,
    input trm_tag_t                   park_tag_i,
    input logic       [DestSlotW-1:0] park_entry_i,
    input logic       [   CountW-1:0] park_count_i,
    input logic                       free_i,
    input logic       [    SlotW-1:0] free_slot_i,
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

    // quiets and fences that found the queue drained
    output logic    done_valid_o,
    input  logic    done_ready_i,
    output trm_op_t done_op_o,

    output logic           busy_o,
    output logic [SlotW:0] used_o
);

  typedef enum logic [2:0] {
    SlotFree,
    SlotReserved,
    SlotWaitTurn,
    SlotReplay,
    SlotReplaying,
    SlotWaitEntry,
    SlotWaitQueue,
    SlotQueueDone
  } slot_state_e;

  slot_state_e [NumParking-1:0] state_q, state_d;
  logic [NumParking-1:0][CountW-1:0] count_q, count_d;
  logic [NumParking-1:0][SlotW-1:0] pred_q;
  logic [NumParking-1:0] pred_valid_q, pred_valid_d;
  logic [NumParking-1:0] succ_q, succ_d;
  logic [NumParking-1:0] chain_q, chain_d;
  logic [NumParking-1:0] fence_q;
  logic [NumParking-1:0] refenced_q, refenced_d;
  logic [NumParking-1:0][DestSlotW-1:0] entry_q;
  trm_op_t [NumParking-1:0] op_q;
  trm_tag_t [NumParking-1:0] tag_q;

  logic [NumParking-1:0] free_slot;
  logic [NumParking-1:0] replay_slot;
  logic [NumParking-1:0] in_chain;
  logic [NumParking-1:0] same_queue;
  logic [NumParking-1:0] tail;
  logic [NumParking-1:0] hit;
  logic [NumParking-1:0] add;
  logic [NumParking-1:0] release_cand;
  logic [NumParking-1:0] release_grant;
  logic [NumParking-1:0] done_cand;
  logic [NumParking-1:0] done_grant;
  logic [NumParking-1:0] freed;
  logic [NumParking-1:0] shared;
  logic [SlotW-1:0] tail_slot;
  logic tail_valid;
  logic tail_freed;
  logic [SlotW-1:0] release_slot;
  logic [SlotW-1:0] done_slot;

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
    assign replay_slot[s] = (state_q[s] == SlotReplay);
    assign in_chain[s] = chain_q[s] && (state_q[s] != SlotFree) && (state_q[s] != SlotReserved);
    assign same_queue[s] = (op_q[s].queue == decide_queue_i);
    assign tail[s] = in_chain[s] && same_queue[s] && !succ_q[s];
  end

  // Reserve the lowest free slot
  assign reserve_avail_o = |free_slot;
  assign reserve_slot_o = index_of(lowest(free_slot));

  // Replay the lowest head that is ready
  assign replay_valid_o = |replay_slot;
  assign replay_slot_o = index_of(lowest(replay_slot));
  assign replay_op_o = op_q[replay_slot_o];

  // Queue order for the decision stage
  always_comb begin
    queue_waiting_o = 1'b0;
    fence_waiting_o = 1'b0;
    for (int unsigned s = 0; s < NumParking; s++) begin
      if (in_chain[s] && same_queue[s]) begin
        queue_waiting_o = 1'b1;
      end
      if (fence_q[s] && same_queue[s]
          && ((state_q[s] == SlotWaitQueue) || (state_q[s] == SlotQueueDone))) begin
        fence_waiting_o = 1'b1;
      end
    end
  end

  assign tail_valid = |tail;
  assign tail_slot  = index_of(tail);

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
                             && ((count_q[s] == '0) || ((count_q[s] == CountW'(1)) && hit[s]));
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

  // Keep the fenced bit while another operation still waits on the entry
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

  assign release_unfence_o = !shared[release_slot] && !refenced_q[release_slot]
                             && !(park_i && (park_kind_i == ParkEntry)
                                  && (park_op_i.queue == op_q[release_slot].queue)
                                  && (park_entry_i == entry_q[release_slot]));

  // Complete the lowest drained quiet or fence
  assign done_grant = done_ready_i ? lowest(done_cand) : '0;
  assign done_valid_o = |done_cand;
  assign done_slot = index_of(lowest(done_cand));
  assign done_op_o = op_q[done_slot];

  // Slots that leave this cycle let their successors replay
  always_comb begin
    freed = release_grant | done_grant;
    if (free_i && replay_i) begin
      freed[free_slot_i] = 1'b1;
    end
  end

  assign tail_freed = tail_valid && freed[tail_slot];

  // Next state of every slot
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    pred_valid_d = pred_valid_q;
    succ_d = succ_q;
    chain_d = chain_q;

    refenced_d = refenced_q;

    for (int unsigned s = 0; s < NumParking; s++) begin
      // a later fence keeps the entry fenced past this release
      if (fence_i && (state_q[s] == SlotWaitEntry) && (op_q[s].queue == fence_queue_i)) begin
        refenced_d[s] = 1'b1;
      end

      // count retirements and new operations of the queue
      if ((state_q[s] == SlotWaitEntry) || (state_q[s] == SlotWaitQueue)) begin
        count_d[s] = count_q[s] - CountW'(hit[s]) + CountW'(add[s]);
      end
      if ((state_q[s] == SlotWaitQueue) && (count_d[s] == '0)) begin
        state_d[s] = SlotQueueDone;
      end

      // follow the head of the queue
      if (pred_valid_q[s] && freed[pred_q[s]]) begin
        pred_valid_d[s] = 1'b0;
        if (state_q[s] == SlotWaitTurn) begin
          state_d[s] = SlotReplay;
        end
      end

      if (freed[s]) begin
        state_d[s] = SlotFree;
      end
    end

    if (reserve_i) begin
      state_d[reserve_slot_o] = SlotReserved;
    end

    if (replay_take_i) begin
      state_d[replay_slot_o] = SlotReplaying;
    end

    // the decision stage frees or fills its own slot
    if (free_i && !replay_i) begin
      state_d[free_slot_i] = SlotFree;
    end

    if (park_i) begin
      count_d[park_slot_i] = park_count_i;
      refenced_d[park_slot_i] = 1'b0;
      case (park_kind_i)
        ParkTurn: begin
          state_d[park_slot_i] = tail_freed ? SlotReplay : SlotWaitTurn;
          pred_valid_d[park_slot_i] = tail_valid && !tail_freed;
          chain_d[park_slot_i] = 1'b1;
          succ_d[park_slot_i] = 1'b0;
          if (tail_valid) begin
            succ_d[tail_slot] = 1'b1;
          end
        end
        ParkEntry: begin
          state_d[park_slot_i] = SlotWaitEntry;
        end
        default: begin
          state_d[park_slot_i] = SlotWaitQueue;
        end
      endcase
      if ((park_kind_i != ParkTurn) && !replay_i) begin
        pred_valid_d[park_slot_i] = 1'b0;
        succ_d[park_slot_i] = 1'b0;
        chain_d[park_slot_i] = !park_op_i.released;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumParking; s++) begin
        state_q[s] <= SlotFree;
      end
      count_q <= '0;
      pred_valid_q <= '0;
      succ_q <= '0;
      chain_q <= '0;
      refenced_q <= '0;
    end else begin
      refenced_q <= refenced_d;
      state_q <= state_d;
      count_q <= count_d;
      pred_valid_q <= pred_valid_d;
      succ_q <= succ_d;
      chain_q <= chain_d;
    end
  end

  // Slot contents load only when an operation parks
  always_ff @(posedge clk_i) begin
    if (park_i) begin
      op_q[park_slot_i] <= park_op_i;
      tag_q[park_slot_i] <= park_tag_i;
      entry_q[park_slot_i] <= park_entry_i;
      fence_q[park_slot_i] <= (park_kind_i == ParkFence);
      if (park_kind_i == ParkTurn) begin
        pred_q[park_slot_i] <= tail_slot;
      end
    end
  end

  // Status
  always_comb begin
    used_o = '0;
    for (int unsigned s = 0; s < NumParking; s++) begin
      used_o = used_o + (SlotW + 1)'((state_q[s] != SlotFree) && (state_q[s] != SlotReserved));
    end
  end

  assign busy_o = (used_o != '0);

  // Checks
  for (genvar s = 0; s < NumParking; s++) begin : g_checks
    `TRM_ASSERT(NoLostRetire_A, hit[s] |-> (count_q[s] != '0))
    `TRM_ASSERT(WaitingCountsNonzero_A, (state_q[s] == SlotWaitQueue) |-> (count_q[s] != '0))
    `TRM_ASSERT(TurnHasPredecessor_A, (state_q[s] == SlotWaitTurn) |-> pred_valid_q[s])
  end
  `TRM_ASSERT(ReserveOnlyFree_A, reserve_i |-> reserve_avail_o)
  `TRM_ASSERT(ReplayOnlyReady_A, replay_take_i |-> replay_valid_o)
  `TRM_ASSERT(ParkOwnSlot_A, (park_i && replay_i) |-> (state_q[park_slot_i] == SlotReplaying))
  `TRM_ASSERT(ParkReservedSlot_A, (park_i && !replay_i) |-> (state_q[park_slot_i] == SlotReserved))
  `TRM_ASSERT(ParkCountNonzero_A, (park_i && (park_kind_i != ParkTurn)) |-> (park_count_i != '0))
  `TRM_ASSERT(ReplayNeverWaitsTurn_A, (park_i && replay_i) |-> (park_kind_i != ParkTurn))

endmodule
