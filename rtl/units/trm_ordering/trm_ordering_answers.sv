// Ordering unit post answers and trigger slot credits

`include "trm_assert.svh"

module trm_ordering_answers
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // answers from the counter unit, with no ready
    input logic                    stored_valid_i,
    input logic       [QueueW-1:0] stored_queue_i,
    input logic                    answer_valid_i,
    input trm_slot_answer_t        answer_i,

    // oldest buffered answer, as a released operation
    output logic    head_valid_o,
    output trm_op_t head_op_o,
    input  logic    head_take_i,

    // posts entering the decision stage, and what became of them there
    input logic              post_enter_i,
    input logic [QueueW-1:0] queue_i,
    input logic              post_send_i,
    input logic              post_drop_i,
    input logic              answer_decided_i,
    input logic              answer_block_i,
    input logic              list_release_i,

    output logic credit_o,
    output logic room_o,
    output logic unanswered_o,

    output logic              resume_valid_o,
    output logic [QueueW-1:0] resume_queue_o,
    output logic              idle_o
);

  localparam int unsigned OpenW = $clog2(OpenPosts + 1);
  localparam int unsigned CreditW = $clog2(NumTriggered + 1);
  localparam logic [CreditW-1:0] AllCredits = CreditW'(NumTriggered);

  localparam int unsigned AnswerGroupSize = (NumQueues < 16) ? NumQueues : 16;
  localparam int unsigned AnswerGroups = NumQueues / AnswerGroupSize;
  localparam int unsigned AnswerGroupW = (AnswerGroups > 1) ? $clog2(AnswerGroups) : 1;
  localparam int unsigned AnswerMemberW = $clog2(AnswerGroupSize);

  typedef logic [OpenW-1:0] open_t;

  // ---------------------------------------------------------------------------
  // Answer buffer
  // ---------------------------------------------------------------------------

  logic buffer_ready;
  trm_slot_answer_t head;
  logic [OpenW-1:0] buffer_count;

  trm_fifo #(
      .Width($bits(trm_slot_answer_t)),
      .Depth(OpenPosts)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (answer_valid_i),
      .in_ready_o (buffer_ready),
      .in_data_i  (answer_i),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_take_i),
      .out_data_o (head),
      .count_o    (buffer_count)
  );

  always_comb begin
    head_op_o = '0;
    head_op_o.cmd = head.command.cmd;
    head_op_o.queue = head.command.queue;
    head_op_o.ring_index = head.command.ring_index;
    head_op_o.released = 1'b1;
    head_op_o.status = head.cancelled ? ST_CANCELLED : ST_OK;
    head_op_o.event_type = EV_COMPLETION;
  end

  // ---------------------------------------------------------------------------
  // Trigger slot credits
  // ---------------------------------------------------------------------------

  logic [CreditW-1:0] credit_q;

  // A slot comes back with its answer or when its list release is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= AllCredits;
    end else if (post_send_i || answer_valid_i || list_release_i) begin
      credit_q <= credit_q - CreditW'(post_send_i) + CreditW'(answer_valid_i)
                  + CreditW'(list_release_i);
    end
  end

  assign credit_o = (credit_q != '0);

  // ---------------------------------------------------------------------------
  // Open posts
  // ---------------------------------------------------------------------------

  // Posts from their entry into the decision stage to their answer, so that
  // every release at once finds room in the buffer
  open_t open_q;
  open_t open_d;
  logic room_q;

  assign open_d = open_q + open_t'(post_enter_i) - open_t'(post_drop_i)
                  - open_t'(answer_decided_i) - open_t'(stored_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      room_q <= 1'b1;
    end else begin
      open_q <= open_d;
      room_q <= (32'(open_d) < OpenPosts);
    end
  end

  assign room_o = room_q;

  // ---------------------------------------------------------------------------
  // Unanswered posts and answer waits
  // ---------------------------------------------------------------------------

  open_t [NumQueues-1:0] count_q;
  logic [NumQueues-1:0] open_queue_q;
  logic [NumQueues-1:0] wait_q;
  logic [NumQueues-1:0] ready_q;
  logic [NumQueues-1:0] pick;
  logic [QueueW-1:0] pick_queue;
  logic pick_valid;

  assign unanswered_o = open_queue_q[queue_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        count_q[q] <= '0;
      end
      open_queue_q <= '0;
      wait_q <= '0;
      ready_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        logic here;
        logic up;
        logic down;
        logic stored;
        logic waits;
        open_t count;
        here = (queue_i == QueueW'(q));
        up = post_send_i && here;
        down = answer_decided_i && here;
        stored = stored_valid_i && (stored_queue_i == QueueW'(q));
        count = count_q[q] + open_t'(up) - open_t'(down) - open_t'(stored);
        waits = wait_q[q] || (answer_block_i && here);
        count_q[q] <= count;
        open_queue_q[q] <= (count != '0);

        // Mark a waiting queue ready once its last post is answered
        if (waits && (count == '0)) begin
          wait_q[q] <= 1'b0;
          ready_q[q] <= 1'b1;
        end else begin
          wait_q[q] <= waits;
          if (pick_valid && pick[q]) begin
            ready_q[q] <= 1'b0;
          end
        end
      end
    end
  end

  // Resume one ready queue a cycle, a cycle after it is marked, so that the
  // resume follows the report of its block. The pick goes round the groups of
  // 16 queues and takes the lowest ready queue of its group, because one
  // round-robin pick over every queue is too deep for the clock.
  logic [AnswerGroups-1:0] group_ready;
  // The group index is enough
  // verilator lint_off UNUSEDSIGNAL
  logic [AnswerGroups-1:0] group_pick;
  // verilator lint_on UNUSEDSIGNAL
  logic [AnswerGroupW-1:0] group_index;
  logic [AnswerGroupSize-1:0] member_ready;
  logic [AnswerGroupSize-1:0] member_pick;
  logic [AnswerMemberW-1:0] member_index;

  for (genvar g = 0; g < AnswerGroups; g++) begin : g_group
    assign group_ready[g] = |ready_q[g*AnswerGroupSize+:AnswerGroupSize];
  end

  trm_rr_arb #(
      .N(AnswerGroups)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_ready),
      .advance_i  (pick_valid),
      .gnt_o      (group_pick),
      .gnt_idx_o  (group_index),
      .gnt_valid_o(pick_valid)
  );

  assign member_ready = ready_q[32'(group_index)*AnswerGroupSize+:AnswerGroupSize];
  assign member_pick = member_ready & (~member_ready + 1'b1);

  always_comb begin
    member_index = '0;
    for (int unsigned m = 0; m < AnswerGroupSize; m++) begin
      if (member_pick[m]) begin
        member_index = member_index | AnswerMemberW'(m);
      end
    end
  end

  always_comb begin
    pick = '0;
    pick[32'(group_index)*AnswerGroupSize+:AnswerGroupSize] = member_pick;
  end

  if (AnswerGroups > 1) begin : g_groups
    assign pick_queue = QueueW'({group_index, member_index});
  end else begin : g_one_group
    assign pick_queue = QueueW'(member_index);
  end

  logic resume_q;
  logic [QueueW-1:0] resume_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q <= 1'b0;
      resume_queue_q <= '0;
    end else begin
      resume_q <= pick_valid;
      if (pick_valid) begin
        resume_queue_q <= pick_queue;
      end
    end
  end

  assign resume_valid_o = resume_q && clk_en_i;
  assign resume_queue_o = resume_queue_q;

  assign idle_o = (open_q == '0) && !head_valid_o && (ready_q == '0) && !resume_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(AnswersOnlyAwake_A, (stored_valid_i || answer_valid_i) |-> clk_en_i)
  `TRM_ASSERT(BufferRoom_A, answer_valid_i |-> buffer_ready)
  `TRM_ASSERT(BufferWithinOpen_A, 32'(buffer_count) <= 32'(open_q))
  `TRM_ASSERT(OpenWithinBound_A, 32'(open_q) <= OpenPosts)
  `TRM_ASSERT(PostEntersWithRoom_A, post_enter_i |-> room_q)
  `TRM_ASSERT(SendWithCredit_A, post_send_i |-> credit_o)
  `TRM_ASSERT(CreditsWithinSlots_A, 32'(credit_q) <= NumTriggered)
  `TRM_ASSERT(StoredWasSent_A, stored_valid_i |-> (count_q[stored_queue_i] != '0))
  `TRM_ASSERT(DecidedWasSent_A, answer_decided_i |-> (count_q[queue_i] != '0))
  `TRM_ASSERT(BlockOnlyUnanswered_A, answer_block_i |-> unanswered_o)
  `TRM_ASSERT(SlotLaneNoCancelYet_A, answer_valid_i |-> !answer_i.cancelled)
  `TRM_ASSERT(WaitingQueueSendsNothing_A, post_send_i |-> !wait_q[queue_i] && !ready_q[queue_i])
  `TRM_COVER(ReadyOnStored_C, stored_valid_i && wait_q[stored_queue_i])
  `TRM_COVER(ReadyOnDecided_C, answer_decided_i && wait_q[queue_i])
  `TRM_COVER(NoCredit_C, !credit_o)
  `TRM_COVER(NoRoom_C, !room_q)

endmodule
