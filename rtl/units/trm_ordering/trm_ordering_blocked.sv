// Ordering unit blocked queues and resumes

`include "trm_assert.svh"

module trm_ordering_blocked
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // retirement in completion stage 1
    input logic                 retire_valid_i,
    input logic [   QueueW-1:0] retire_queue_i,
    input logic                 retire_tracked_i,
    input logic [DestSlotW-1:0] retire_entry_i,
    input logic                 retire_select_i,

    // decision stage: the queue decided on, a count taken and a block
    input logic   [   QueueW-1:0] queue_i,
    input logic                   count_i,
    input logic                   count_select_i,
    input logic                   block_i,
    input logic                   block_total_i,
    input logic   [DestSlotW-1:0] block_entry_i,
    input logic                   block_select_i,
    input logic                   block_switched_i,
    input count_t                 block_count_i,

    // queues that a parking slot or the release register lets go on
    input logic              slot_resume_i,
    input logic [QueueW-1:0] slot_resume_queue_i,
    input logic              release_resume_i,
    input logic [QueueW-1:0] release_resume_queue_i,

    output logic [NumQueues-1:0] blocked_o,
    output logic                 queue_waits_total_o,

    // a wait that switched counts reached zero
    output logic              head_done_o,
    output logic [QueueW-1:0] head_done_queue_o,

    output logic [BlockResumeWays-1:0]             resume_valid_o,
    output logic [BlockResumeWays-1:0][QueueW-1:0] resume_queue_o,
    output logic                              idle_o
);

  // A blocked queue counts down what it waits for from the retirements, and is
  // told to go on when that count is zero. The count is armed net of the
  // retirement in stage 1, which the decision already took off.
  logic [NumQueues-1:0] blocked_q;
  logic [NumQueues-1:0] blocked_total_q;
  logic [NumQueues-1:0][DestSlotW-1:0] blocked_entry_q;
  logic [NumQueues-1:0] blocked_select_q;
  logic [NumQueues-1:0] blocked_switched_q;
  count_t [NumQueues-1:0] blocked_count_q;
  logic blocked_hit;
  logic blocked_add;
  count_t blocked_next;
  logic unblock_q;
  logic [QueueW-1:0] unblock_queue_q;

  assign blocked_hit = retire_valid_i && blocked_q[retire_queue_i]
                       && (blocked_total_q[retire_queue_i]
                           ? (blocked_select_q[retire_queue_i] == retire_select_i)
                           : (retire_tracked_i
                              && (blocked_entry_q[retire_queue_i] == retire_entry_i)));
  assign blocked_next = blocked_count_q[retire_queue_i] - 1'b1;

  // Only an operation that joins the waited count adds to it, which none taken
  // after a switch does
  assign queue_waits_total_o = blocked_q[queue_i] && blocked_total_q[queue_i];
  assign blocked_add = count_i && queue_waits_total_o && (blocked_select_q[queue_i] == count_select_i);

  logic unblock;
  logic unblock_switched_q;

  assign unblock = blocked_hit && (blocked_next == '0) && !(blocked_add && (queue_i == retire_queue_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= '0;
      unblock_q <= 1'b0;
      unblock_queue_q <= '0;
      unblock_switched_q <= 1'b0;
    end else begin
      unblock_q <= 1'b0;
      unblock_switched_q <= 1'b0;
      if (unblock) begin
        blocked_q[retire_queue_i] <= 1'b0;
        unblock_q <= 1'b1;
        unblock_queue_q <= retire_queue_i;
        unblock_switched_q <= blocked_switched_q[retire_queue_i]
                              && !(block_i && (queue_i == retire_queue_i));
      end
      if (block_i) begin
        blocked_q[queue_i] <= 1'b1;
      end
    end
  end

  assign head_done_o = unblock_switched_q;
  assign head_done_queue_o = unblock_queue_q;

  always_ff @(posedge clk_i) begin
    if (blocked_hit) begin
      blocked_count_q[retire_queue_i] <= blocked_next;
    end
    if (blocked_add) begin
      blocked_count_q[queue_i] <= blocked_count_q[queue_i] + 1'b1
                                  - count_t'(blocked_hit && (queue_i == retire_queue_i));
    end
    if (block_i) begin
      blocked_total_q[queue_i] <= block_total_i;
      blocked_entry_q[queue_i] <= block_entry_i;
      blocked_select_q[queue_i] <= block_select_i;
      blocked_switched_q[queue_i] <= block_switched_i;
      blocked_count_q[queue_i] <= block_count_i;
    end
  end

  assign blocked_o = blocked_q;

  // Queues that may go on, registered so that a resume always follows the
  // report of its block
  logic [BlockResumeWays-1:0] resume_q;
  logic [BlockResumeWays-1:0][QueueW-1:0] resume_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q <= '0;
    end else begin
      resume_q <= {unblock_q, slot_resume_i, release_resume_i};
    end
  end

  always_ff @(posedge clk_i) begin
    resume_queue_q <= {unblock_queue_q, slot_resume_queue_i, release_resume_queue_i};
  end

  assign resume_valid_o = resume_q & {BlockResumeWays{clk_en_i}};
  assign resume_queue_o = resume_queue_q;

  assign idle_o = (resume_q == '0) && !unblock_q && (blocked_q == '0);

  `TRM_COVER(UnblockBesideBlock_C, block_i && unblock_q)
  `TRM_COVER(SwitchedBlockDrains_C, head_done_o)
  `TRM_ASSERT(SwitchOnlyCountKind_A, block_i && block_switched_i |-> block_total_i)

endmodule
