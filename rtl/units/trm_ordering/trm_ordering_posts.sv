// Ordering unit posts, credits and answer waits

`include "trm_assert.svh"

module trm_ordering_posts
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // answers from the counter unit, with no ready
    input logic             answer_valid_i,
    input trm_post_answer_t answer_i,

    // trigger slots freed on the slot return lane
    input logic slot_free_i,

    // decision stage: its queue, a post sent, a release at once that leaves,
    // and waits of its queue
    input logic [QueueW-1:0] decide_queue_i,
    input logic              post_send_i,
    input logic              once_leave_i,
    input logic              answer_block_i,
    input logic              room_block_i,
    input logic              event_block_i,
    input logic              head_decided_i,

    // posts in the buffer in front of the counter unit
    input logic [CtrCountW-1:0] ctr_posts_i,

    // a parked release at once that leaves the release register
    input logic              park_leave_i,
    input logic [QueueW-1:0] park_leave_queue_i,

    // queues that hold a parked release
    input logic [NumQueues-1:0] kept_queues_i,

    // a release handed back, with what it waits for, and retirements in
    // completion stage 1
    input  logic                   handback_i,
    input  logic                   wait_drain_i,
    input  logic   [DestSlotW-1:0] wait_entry_i,
    input  logic                   wait_select_i,
    input  count_t                 wait_count_i,
    input  logic                   retire_valid_i,
    input  logic   [   QueueW-1:0] retire_queue_i,
    input  logic                   retire_tracked_i,
    input  logic   [DestSlotW-1:0] retire_entry_i,
    input  logic                   retire_select_i,
    output logic   [NumQueues-1:0] rel_open_o,

    // a queue seen disabling, its disabled event taken, and its sweep
    input  logic                 disable_mark_i,
    input  logic                 event_taken_i,
    output logic                 sweep_valid_o,
    input  logic                 sweep_ready_i,
    output logic [   QueueW-1:0] sweep_queue_o,
    input  logic                 sweep_done_valid_i,
    input  logic [   QueueW-1:0] sweep_done_queue_i,
    output logic [NumQueues-1:0] disabling_o,
    output logic [NumQueues-1:0] swept_o,

    output logic                                trigger_credit_o,
    output logic [$clog2(NumTriggered + 1)-1:0] trigger_credits_o,
    output logic                                post_room_o,
    output logic                                open_o,

    output logic              resume_valid_o,
    output logic [QueueW-1:0] resume_queue_o,
    output logic              idle_o
);

  localparam int unsigned CreditW = $clog2(NumTriggered + 1);
  localparam logic [CreditW-1:0] AllCredits = CreditW'(NumTriggered);
  localparam int unsigned RoomW = $clog2(PostRoom + 1);
  localparam logic [RoomW-1:0] AllRoom = RoomW'(PostRoom);
  // every open post holds a trigger slot or a post-room credit
  localparam int unsigned OpenW = $clog2(NumTriggered + PostRoom + 1);

  typedef logic [OpenW-1:0] open_t;
  typedef logic [RoomW-1:0] room_t;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  logic [CreditW-1:0] credit_q;
  room_t free_q;
  room_t kept_q;
  room_t [NumQueues-1:0] unanswered_q;
  logic [NumQueues-1:0] wait_q;
  logic [NumQueues-1:0] wait_room_q;

  // Take a trigger slot per post sent, and get it back when the slot is freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= AllCredits;
    end else if (post_send_i || slot_free_i) begin
      credit_q <= credit_q - CreditW'(post_send_i) + CreditW'(slot_free_i);
    end
  end

  assign trigger_credit_o  = (credit_q != '0);
  assign trigger_credits_o = credit_q;

  // Post room is free or kept for one waiting queue. A kept credit goes to
  // the queue's next post, and back to the free ones when any other head of
  // the queue is decided.
  logic [NumQueues-1:0] held_q, held_d;
  logic [NumQueues-1:0] capped_q;
  logic waiting_any_q;
  logic held_here;
  logic post_place;
  logic held_send;
  logic free_send;
  logic give_back;
  logic grant;
  logic grant_valid;
  logic [NumQueues-1:0] grant_pick;
  logic [NumQueues-1:0] grant_request;
  // the index is carried in the one-hot pick
  // verilator lint_off UNUSEDSIGNAL
  logic [QueueW-1:0] grant_queue;
  // verilator lint_on UNUSEDSIGNAL

  assign held_here = held_q[decide_queue_i];
  assign held_send = post_send_i && held_here;
  assign free_send = post_send_i && !held_here;
  assign give_back = head_decided_i && held_here && !post_send_i;

  always_comb begin
    held_d = held_q;
    if (held_send || give_back) begin
      held_d[decide_queue_i] = 1'b0;
    end
    if (grant) begin
      held_d = held_d | grant_pick;
    end
  end

  // A kept credit also keeps a post place in the buffer in front of the
  // counter unit, so that its post is never refused for room there.
  // Free credits go to waiting queues first: a queue that does not wait
  // takes one only while no queue was seen waiting in the last cycle, and a
  // grant needs a waiting queue seen then too, so the two never meet on the
  // last credit
  assign post_place = (32'(ctr_posts_i) + 32'(kept_q)) < PostPlaces;
  assign post_room_o = held_here
                       || ((free_q != '0) && post_place && !waiting_any_q && !capped_q[decide_queue_i]);
  assign grant = grant_valid && waiting_any_q && (free_q != '0) && post_place;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= AllRoom;
      kept_q <= '0;
      held_q <= '0;
      waiting_any_q <= 1'b0;
    end else begin
      free_q <= free_q - room_t'(free_send) - room_t'(grant) + room_t'(answer_valid_i)
                + room_t'(give_back);
      kept_q <= kept_q + room_t'(grant) - room_t'(held_send) - room_t'(give_back);
      held_q <= held_d;
      waiting_any_q <= |grant_request;
    end
  end

  // Give each free credit to one waiting queue below the cap, round robin
  assign grant_request = wait_q & wait_room_q & ~capped_q & ~held_q;

  trm_ordering_pick u_grant (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(grant_request),
      .advance_i(grant),
      .valid_o  (grant_valid),
      .pick_o   (grant_pick),
      .queue_o  (grant_queue)
  );

  // ---------------------------------------------------------------------------
  // Open and unanswered posts per queue
  // ---------------------------------------------------------------------------

  open_t [NumQueues-1:0] open_q;
  logic [NumQueues-1:0] open_any_q;
  logic [NumQueues-1:0] wait_event_q;
  logic [NumQueues-1:0] ready_q;
  logic [NumQueues-1:0] pick;
  logic [QueueW-1:0] pick_queue;
  logic pick_valid;
  logic block_any;
  logic [NumQueues-1:0] unanswered_any_q;
  logic [NumQueues-1:0] event_hold;
  logic sweep_idle;

  assign open_o = open_any_q[decide_queue_i];

  // Close the post of a release at once a cycle after it leaves, to keep the
  // tracker's completion, which releases a parked one, off the per-queue
  // counts. A fence or quiet sees the post open one cycle longer.
  logic once_left_q;
  logic [QueueW-1:0] once_left_queue_q;
  logic park_left_q;
  logic [QueueW-1:0] park_left_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      once_left_q <= 1'b0;
      park_left_q <= 1'b0;
    end else begin
      once_left_q <= once_leave_i;
      park_left_q <= park_leave_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (once_leave_i) begin
      once_left_queue_q <= decide_queue_i;
    end
    if (park_leave_i) begin
      park_left_queue_q <= park_leave_queue_i;
    end
  end
  assign block_any = answer_block_i || room_block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        open_q[q] <= '0;
        unanswered_q[q] <= '0;
      end
      open_any_q <= '0;
      unanswered_any_q <= '0;
      capped_q <= '0;
      wait_q <= '0;
      wait_room_q <= '0;
      wait_event_q <= '0;
      ready_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        logic  here;
        logic  answered;
        logic  linked;
        logic  left;
        logic  waits;
        logic  room_kind;
        logic  event_kind;
        logic  ends;
        open_t open;
        open_t open_left;
        room_t unanswered;
        here = (decide_queue_i == QueueW'(q));
        answered = answer_valid_i && (answer_i.queue == QueueW'(q));
        linked = answered && !answer_i.at_once;
        left = park_left_q && (park_left_queue_q == QueueW'(q));
        open_left = open_q[q] - open_t'(linked)
                    - open_t'(once_left_q && (once_left_queue_q == QueueW'(q))) - open_t'(left);
        // Add this cycle's post last, through a mux, to keep the decision off
        // the count's carry chain
        open = (post_send_i && here) ? (open_left + 1'b1) : open_left;
        unanswered = unanswered_q[q] + room_t'(post_send_i && here) - room_t'(answered);
        open_q[q] <= open;
        unanswered_q[q] <= unanswered;
        open_any_q[q] <= (open_left != '0) || (post_send_i && here);
        unanswered_any_q[q] <= (unanswered != '0);
        capped_q[q] <= (32'(unanswered) >= PostCap);

        // Record the kind of a new wait
        waits = wait_q[q] || (block_any && here);
        room_kind = (block_any && here) ? room_block_i : wait_room_q[q];
        event_kind = (block_any && here) ? event_block_i : wait_event_q[q];
        if (block_any && here) begin
          wait_room_q[q]  <= room_block_i;
          wait_event_q[q] <= event_block_i;
        end

        // Mark a waiting queue ready once what it waits for is there
        // A waiting queue sends no post, so its wait ends on the count
        // without this cycle's post, which keeps the decision off this path
        ends = room_kind ? (grant && grant_pick[q])
                         : ((open_left == '0) && !(event_kind && event_hold[q]));
        if (waits && ends) begin
          wait_q[q]  <= 1'b0;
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
  // resume follows the report of its block
  trm_ordering_pick u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ready_q),
      .advance_i(pick_valid),
      .valid_o  (pick_valid),
      .pick_o   (pick),
      .queue_o  (pick_queue)
  );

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

  // ---------------------------------------------------------------------------
  // Sweeps
  // ---------------------------------------------------------------------------

  // The disabled event waits for the sweep and for the queue's parked release
  assign event_hold = ~swept_o | kept_queues_i;

  trm_ordering_sweep u_sweep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_en_i     (clk_en_i),
      .mark_i       (disable_mark_i),
      .taken_i      (event_taken_i),
      .queue_i      (decide_queue_i),
      .unanswered_i (unanswered_any_q),
      .sweep_valid_o(sweep_valid_o),
      .sweep_ready_i(sweep_ready_i),
      .sweep_queue_o(sweep_queue_o),
      .done_valid_i (sweep_done_valid_i),
      .done_queue_i (sweep_done_queue_i),
      .disabling_o  (disabling_o),
      .swept_o      (swept_o),
      .idle_o       (sweep_idle)
  );

  // ---------------------------------------------------------------------------
  // Release waits
  // ---------------------------------------------------------------------------

  // A handed-back release keeps its queue's bit clear until the count that it
  // waits for reaches zero. A queue that is disabling takes every release.
  logic [NumQueues-1:0] release_waits;
  logic [NumQueues-1:0] rel_open_q;

  // verilator lint_off PINCONNECTEMPTY
  trm_ordering_blocked u_release_wait (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clk_en_i              (clk_en_i),
      .retire_valid_i        (retire_valid_i),
      .retire_queue_i        (retire_queue_i),
      .retire_tracked_i      (retire_tracked_i),
      .retire_entry_i        (retire_entry_i),
      .retire_select_i       (retire_select_i),
      .queue_i               (decide_queue_i),
      .count_i               (1'b0),
      .count_select_i        (1'b0),
      .block_i               (handback_i),
      .block_total_i         (wait_drain_i),
      .block_entry_i         (wait_entry_i),
      .block_select_i        (wait_select_i),
      .block_switched_i      (1'b0),
      .block_event_i         (1'b0),
      .block_count_i         (wait_count_i),
      .slot_resume_i         (1'b0),
      .slot_resume_queue_i   ('0),
      .release_resume_i      (1'b0),
      .release_resume_queue_i('0),
      .blocked_o             (release_waits),
      .queue_waits_total_o   (),
      .head_done_o           (),
      .head_done_queue_o     (),
      .head_done_event_o     (),
      .resume_valid_o        (),
      .resume_queue_o        (),
      .idle_o                ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_open_q <= '0;
    end else begin
      rel_open_q <= ~release_waits | disabling_o;
    end
  end

  assign rel_open_o = rel_open_q;

  // The counter unit may answer whenever a post is unanswered
  assign idle_o = (free_q == AllRoom) && (ready_q == '0) && !resume_q && sweep_idle
                  && !once_left_q && !park_left_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(AnswersOnlyAwake_A, answer_valid_i |-> clk_en_i)
  `TRM_ASSERT(OpenWhileDisabling_A, ((disabling_o & $past(disabling_o)) & ~rel_open_o) == '0)
  `TRM_ASSERT(SendWithCredit_A, post_send_i |-> trigger_credit_o && post_room_o)
  `TRM_ASSERT(CreditsWithinSlots_A, 32'(credit_q) <= NumTriggered)
  `TRM_ASSERT(RoomWithinBound_A, 32'(free_q) + 32'(kept_q) <= PostRoom)
  `TRM_ASSERT(KeptMatchesHeld_A, 32'(kept_q) == $countones(held_q))
  `TRM_ASSERT(KeptPlacesFree_A, 32'(ctr_posts_i) + 32'(kept_q) <= PostPlaces)
  `TRM_ASSERT(UnansweredWithinCap_A, post_send_i |-> (32'(unanswered_q[decide_queue_i]) < PostCap))
  `TRM_ASSERT(HeldQueueNeverWaitsForRoom_A, room_block_i |-> !held_here)
  `TRM_ASSERT(GrantOnlyWaiting_A, grant |-> ((grant_pick & wait_q & wait_room_q) != '0))
  `TRM_ASSERT(AnswerWasSent_A, answer_valid_i |-> (unanswered_q[answer_i.queue] != '0))
  `TRM_ASSERT(LinkWasOpen_A,
              (answer_valid_i && !answer_i.at_once) |-> (open_q[answer_i.queue] != '0))
  `TRM_ASSERT(OnceLeaveWasOpen_A, once_left_q |-> (open_q[once_left_queue_q] != '0))
  `TRM_ASSERT(ParkLeaveWasOpen_A, park_left_q |-> (open_q[park_left_queue_q] != '0))
  `TRM_ASSERT(OpenCoversUnanswered_A,
              answer_valid_i |-> (32'(open_q[answer_i.queue]) >= 32'(unanswered_q[answer_i.queue])))
  `TRM_ASSERT(BlockOnlyOpen_A, answer_block_i && !event_block_i |-> open_o)
  `TRM_ASSERT(WaitingQueueSendsNothing_A,
              post_send_i |-> !wait_q[decide_queue_i] && !ready_q[decide_queue_i])
  `TRM_COVER(ReadyOnLinked_C, answer_valid_i && !answer_i.at_once && wait_q[answer_i.queue])
  `TRM_COVER(ReadyOnOnceLeave_C, once_left_q && wait_q[once_left_queue_q])
  `TRM_COVER(ReadyOnParkLeave_C, park_left_q && wait_q[park_left_queue_q])
  `TRM_COVER(NoCredit_C, !trigger_credit_o)
  `TRM_COVER(NoRoom_C, free_q == '0)
  `TRM_COVER(GiveBack_C, give_back)
  `TRM_COVER(HeldSend_C, held_send)
  `TRM_COVER(RoomWait_C, room_block_i)

endmodule
