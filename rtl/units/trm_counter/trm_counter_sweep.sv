// Counter disable sweep

`include "trm_assert.svh"

module trm_counter_sweep
  import trm_pkg::*;
  import trm_counter_pkg::*;
#(
    parameter int unsigned Slots = NumTriggered
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              sweep_valid_i,
    output logic              sweep_ready_o,
    input  logic [QueueW-1:0] sweep_queue_i,
    output logic              done_valid_o,
    output logic [QueueW-1:0] done_queue_o,

    // Slots, their links and the state of the swept queue
    input slot_state_e [Slots-1:0]             state_i,
    input logic        [Slots-1:0][QueueW-1:0] queue_i,
    input slot_t       [Slots-1:0]             next_i,
    input slot_t       [Slots-1:0]             prev_i,
    output logic       [ QueueW-1:0]           queue_o,
    input  logic                               queue_clear_i,

    // Slot word reads
    output logic       word_request_o,
    output slot_t      word_address_o,
    input  logic       word_grant_i,
    input  slot_word_t word_rdata_i,

    // Counter held by the sweep, and its flags
    input  logic [NumCounters-1:0] busy_i,
    output logic                   hold_valid_o,
    output counter_t               hold_index_o,

    // Lock and unlink accesses, and their results from the last stage
    output logic    access_valid_o,
    input  logic    access_ready_i,
    output access_t access_o,
    input  logic    lock_done_i,
    input  logic    lock_ok_i,
    // The sweep needs only the list ends
    // verilator lint_off UNUSEDSIGNAL
    input  list_t   list_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    sweep_done_i,
    output logic    unlink_o,
    output slot_t   unlink_prev_o,
    output slot_t   unlink_next_o,
    output count_t  tail_threshold_o,

    output logic active_o
);

  typedef enum logic [3:0] {
    SWEEP_IDLE,
    SWEEP_SCAN,
    SWEEP_WORD,
    SWEEP_WORD_DATA,
    SWEEP_LOCK,
    SWEEP_LOCK_WAIT,
    SWEEP_READ,
    SWEEP_READ_DATA,
    SWEEP_UNLINK,
    SWEEP_UNLINK_WAIT,
    SWEEP_DRAIN
  } sweep_state_e;

  sweep_state_e state_q;
  logic [QueueW-1:0] queue_q;
  slot_t slot_q;
  logic last_slot;
  logic hit;
  counter_t index_q;
  logic unlink_q;
  logic head_q;
  logic tail_q;
  slot_t prev_q;
  slot_t next_q;
  count_t head_threshold_q;
  count_t tail_threshold_q;
  logic still_listed;

  assign last_slot = (32'(slot_q) == Slots - 1);
  assign hit = (state_i[slot_q] == SLOT_LISTED) && (queue_i[slot_q] == queue_q);

  // A run may have released the slot before the counter was locked
  assign still_listed = (state_i[slot_q] == SLOT_LISTED) && (queue_i[slot_q] == queue_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SWEEP_IDLE;
      queue_q <= '0;
      slot_q  <= '0;
    end else begin
      unique case (state_q)
        SWEEP_IDLE: begin
          if (sweep_valid_i) begin
            state_q <= SWEEP_SCAN;
            queue_q <= sweep_queue_i;
            slot_q  <= '0;
          end
        end
        SWEEP_SCAN: begin
          if (hit) begin
            state_q <= SWEEP_WORD;
          end else if (last_slot) begin
            state_q <= SWEEP_DRAIN;
          end else begin
            slot_q <= slot_q + 1'b1;
          end
        end
        SWEEP_WORD: begin
          if (word_grant_i) state_q <= SWEEP_WORD_DATA;
        end
        SWEEP_WORD_DATA: begin
          state_q <= SWEEP_LOCK;
        end
        SWEEP_LOCK: begin
          if (access_ready_i) state_q <= SWEEP_LOCK_WAIT;
        end
        SWEEP_LOCK_WAIT: begin
          if (lock_done_i) begin
            if (!lock_ok_i) begin
              state_q <= SWEEP_LOCK;
            end else if (still_listed && (list_i.head == slot_q) != (list_i.tail == slot_q)) begin
              state_q <= SWEEP_READ;
            end else begin
              state_q <= SWEEP_UNLINK;
            end
          end
        end
        SWEEP_READ: begin
          if (word_grant_i) state_q <= SWEEP_READ_DATA;
        end
        SWEEP_READ_DATA: begin
          state_q <= SWEEP_UNLINK;
        end
        SWEEP_UNLINK: begin
          if (access_ready_i) state_q <= SWEEP_UNLINK_WAIT;
        end
        SWEEP_UNLINK_WAIT: begin
          if (sweep_done_i) begin
            if (last_slot) begin
              state_q <= SWEEP_DRAIN;
            end else begin
              state_q <= SWEEP_SCAN;
              slot_q  <= slot_q + 1'b1;
            end
          end
        end
        default: begin
          if (queue_clear_i) state_q <= SWEEP_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SWEEP_WORD_DATA) begin
      index_q <= word_rdata_i.index;
    end
  end

  // Take the list ends at the lock, and read the threshold of the node that
  // becomes the new head or tail
  always_ff @(posedge clk_i) begin
    if ((state_q == SWEEP_LOCK_WAIT) && lock_done_i && lock_ok_i) begin
      unlink_q <= still_listed;
      head_q <= (list_i.head == slot_q);
      tail_q <= (list_i.tail == slot_q);
      prev_q <= prev_i[slot_q];
      next_q <= next_i[slot_q];
      head_threshold_q <= list_i.head_threshold;
      tail_threshold_q <= list_i.tail_threshold;
    end else if (state_q == SWEEP_READ_DATA) begin
      if (head_q) head_threshold_q <= word_rdata_i.threshold;
      if (tail_q) tail_threshold_q <= word_rdata_i.threshold;
    end
  end

  assign word_request_o = (state_q == SWEEP_WORD) || (state_q == SWEEP_READ);
  assign word_address_o = (state_q == SWEEP_WORD) ? slot_q : (head_q ? next_q : prev_q);

  assign sweep_ready_o = (state_q == SWEEP_IDLE);
  assign done_valid_o = (state_q == SWEEP_DRAIN) && queue_clear_i;
  assign done_queue_o = queue_q;
  assign queue_o = queue_q;

  // Hold the counter's posts from the lock request to the unlink, so that
  // walks of other queues cannot keep it busy
  assign hold_valid_o = (state_q inside {SWEEP_LOCK, SWEEP_LOCK_WAIT, SWEEP_READ, SWEEP_READ_DATA,
                                         SWEEP_UNLINK, SWEEP_UNLINK_WAIT});
  assign hold_index_o = index_q;

  assign access_valid_o = ((state_q == SWEEP_LOCK) && !busy_i[index_q]) || (state_q == SWEEP_UNLINK);

  always_comb begin
    access_o = '0;
    access_o.field = FIELD_SUCCESS;
    access_o.index = index_q;
    access_o.slot = slot_q;
    access_o.queue = queue_q;
    if (state_q == SWEEP_LOCK) begin
      access_o.kind = ACCESS_LOCK;
    end else begin
      access_o.kind  = ACCESS_SWEEP;
      access_o.value = head_threshold_q;
    end
  end

  assign unlink_o = unlink_q;
  assign unlink_prev_o = prev_q;
  assign unlink_next_o = next_q;
  assign tail_threshold_o = tail_threshold_q;

  assign active_o = (state_q != SWEEP_IDLE);

  // Checks
  `TRM_ASSERT(SweepHeld_A, sweep_valid_i && !sweep_ready_o |=> sweep_valid_i && $stable(sweep_queue_i))
  `TRM_ASSERT(LockOnlyWaiting_A, lock_done_i |-> (state_q == SWEEP_LOCK_WAIT))
  `TRM_ASSERT(UnlinkOnlyWaiting_A, sweep_done_i |-> (state_q == SWEEP_UNLINK_WAIT))
  `TRM_ASSERT(SweptSlotStays_A, (state_q inside {SWEEP_READ, SWEEP_READ_DATA, SWEEP_UNLINK})
                                && unlink_q |-> still_listed)
  `TRM_ASSERT(UnlinkFromOwnList_A, (state_q == SWEEP_UNLINK) && unlink_q
                                   |-> (state_i[slot_q] == SLOT_LISTED)
                                       && (head_q || ((next_i[prev_q] == slot_q)
                                                      && (state_i[prev_q] == SLOT_LISTED)))
                                       && (tail_q || ((prev_i[next_q] == slot_q)
                                                      && (state_i[next_q] == SLOT_LISTED))))
  `TRM_ASSERT_KNOWN(SweepValidKnown_A, sweep_valid_i)
  `TRM_ASSERT_KNOWN(DoneKnown_A, done_valid_o)

endmodule
