// Front end command buffer and issue

`include "trm_assert.svh"

module trm_frontend_issue
  import trm_pkg::*;
  import trm_frontend_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    input logic                       append_valid_i,
    input logic          [QueueW-1:0] append_queue_i,
    input trm_fe_entry_t              append_entry_i,

    input logic [NumQueues-1:0]                 queue_draining_i,
    input logic [NumQueues-1:0]                 event_ready_i,
    input logic [NumQueues-1:0]                 event_error_i,
    input logic [NumQueues-1:0][           7:0] queue_event_queue_i,
    input logic [NumQueues-1:0][RingIndexW-1:0] queue_consumer_i,

    output logic              pop_valid_o,
    output logic [QueueW-1:0] pop_queue_o,

    // slots of a waiting queue given back, and where its fetch starts again
    input  logic                  keep_head_i,
    input  logic                  hold_issue_i,
    input  logic                  drop_valid_i,
    input  logic [    QueueW-1:0] drop_queue_i,
    output logic                  giveback_busy_o,
    output logic                  giveback_valid_o,
    output logic [    QueueW-1:0] giveback_queue_o,
    output logic                  giveback_keep_o,
    output logic [ CmdCountW-1:0] giveback_count_o,
    output logic [RingIndexW-1:0] giveback_index_o,

    // queues that wait, and drained queues whose disabled event took effect
    output logic [NumQueues-1:0] queue_waiting_o,
    output logic [NumQueues-1:0] queue_blocked_o,
    output logic [NumQueues-1:0] disable_sent_o,
    output logic                 disabled_valid_o,
    output logic [   QueueW-1:0] disabled_queue_o,

    input  logic         release_valid_i,
    output logic         release_ready_o,
    input  trm_release_t release_i,

    output logic    op_valid_o,
    input  logic    op_ready_i,
    output trm_op_t op_o,

    output logic    rel_valid_o,
    input  logic    rel_ready_i,
    output trm_op_t rel_o,

    input logic                                         report_valid_i,
    input trm_ord_report_t                              report_i,
    input logic            [ResumeWays-1:0]             resume_valid_i,
    input logic            [ResumeWays-1:0][QueueW-1:0] resume_queue_i,

    output logic idle_o
);

  localparam int unsigned OutFifoDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutFifoDepth + 1);
  localparam logic [CmdSlotW:0] AllSlots = (CmdSlotW + 1)'(CmdSlots);

  typedef enum logic {
    ISSUE_CMD,
    ISSUE_EVENT
  } issue_type_e;

  // Per-queue lists of buffered slots, in ring order. Slots from the head up
  // to the read pointer have been sent and wait for the ordering unit to take
  // them. Slots from the read pointer on have not been sent.
  logic [CmdSlotW-1:0] head_q[NumQueues];
  logic [CmdSlotW-1:0] tail_q[NumQueues];
  logic [CmdSlotW-1:0] read_q[NumQueues];
  logic [CmdCountW-1:0] linked_q[NumQueues];
  logic [CmdCountW-1:0] unread_q[NumQueues];
  logic [CmdCountW-1:0] issuable_q[NumQueues];
  logic [EpochW-1:0] epoch_q[NumQueues];
  logic [NumQueues-1:0] blocked_q;
  logic [NumQueues-1:0] parked_q;
  logic [NumQueues-1:0] disable_sent_q;
  logic [CmdSlotW-1:0] next_q[CmdSlots];

  // Slot supply
  logic [CmdSlotW:0] fresh_q;
  logic use_fresh;
  logic [CmdSlotW-1:0] alloc_slot;
  logic free_out_valid;
  logic [CmdSlotW-1:0] free_out;
  logic free_push;
  logic [CmdSlotW-1:0] free_slot;
  logic [CmdSlotW-1:0] free_next;
  logic free_pop;

  // Returned slots, a list linked through next_q
  logic [CmdSlotW-1:0] returned_head_q;
  logic [CmdSlotW-1:0] returned_tail_q;
  logic [CmdSlotW:0] returned_count_q;
  logic returned_pop;
  logic [CmdSlotW:0] returned_left;

  // Give-back, one cycle after the rewind
  logic giveback_q;
  logic giveback_fire;
  logic [QueueW-1:0] giveback_queue_q;
  logic giveback_keep;
  logic [CmdSlotW-1:0] giveback_head;
  logic [CmdSlotW-1:0] giveback_first;
  logic [CmdCountW-1:0] giveback_linked;
  logic [CmdCountW-1:0] giveback_count;

  // Reports
  logic report_event;
  logic report_taken;
  logic report_rewind;
  logic [QueueW-1:0] report_queue;

  // Stage A
  logic [NumQueues-1:0] cmd_ready;
  logic [NumQueues-1:0] ready;
  logic grant_valid;
  logic [NumQueues-1:0] grant_onehot;
  logic [QueueW-1:0] grant_queue;
  logic [1:0] in_flight;
  logic [OutCountW-1:0] op_count;
  logic space;
  logic take_queue;
  logic take_cmd;
  logic event_take;
  logic [QueueW-1:0] event_queue;

  // Stage B
  logic b_valid_q;
  issue_type_e b_type_q;
  logic [QueueW-1:0] b_queue_q;
  logic [EpochW-1:0] b_epoch_q;
  logic b_event_error_q;
  logic [CmdSlotW-1:0] b_slot;
  logic b_cmd;
  logic b_stale;
  logic b_pop;
  logic [CmdSlotW-1:0] b_next;

  // Stage C
  logic c_valid_q;
  issue_type_e c_type_q;
  logic [QueueW-1:0] c_queue_q;
  logic [EpochW-1:0] c_epoch_q;
  logic c_cancel_q;
  logic c_event_error_q;
  logic [7:0] c_event_queue_q;
  logic [RingIndexW-1:0] c_event_index_q;
  trm_fe_entry_t c_entry;

  // Outputs
  logic free_in_ready;
  logic [CmdSlotW:0] free_count;
  logic [OutCountW-1:0] rel_count;

  // ---------------------------------------------------------------------------
  // Reports from the ordering unit
  // ---------------------------------------------------------------------------

  // A report for a queue whose disabled event was sent is about that event,
  // because the event leaves only once every command of the queue is taken
  // Register the reports and resumes first, to keep the ordering unit's
  // registers off the per-queue updates. Both keep their order.
  logic report_valid_q;
  trm_ord_report_t report_q;
  logic [ResumeWays-1:0] resume_valid_q;
  logic [ResumeWays-1:0][QueueW-1:0] resume_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      resume_valid_q <= '0;
    end else begin
      report_valid_q <= report_valid_i && clk_en_i;
      resume_valid_q <= resume_valid_i & {ResumeWays{clk_en_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_valid_i && clk_en_i) begin
      report_q <= report_i;
    end
    resume_queue_q <= resume_queue_i;
  end

  assign report_queue = report_q.queue;
  assign report_event = report_valid_q && clk_en_i && disable_sent_q[report_queue];
  assign report_taken = report_valid_q && clk_en_i && !report_event && report_q.taken;
  assign report_rewind = report_valid_q && clk_en_i && !report_event && report_q.rewind;

  assign disabled_valid_o = report_event && report_q.taken;
  assign disabled_queue_o = report_queue;

  // ---------------------------------------------------------------------------
  // Stage A: queue choice
  // ---------------------------------------------------------------------------

  logic [NumQueues-1:0] event_hold;

  assign queue_waiting_o = blocked_q | parked_q;
  assign queue_blocked_o = blocked_q;
  assign disable_sent_o = disable_sent_q;
  // A parked queue may hold nothing after its give-back, and its events
  // wait for its resume as a blocked queue's do
  assign event_hold = disable_sent_q | blocked_q | parked_q;

  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      // A draining queue goes on behind a parked command to cancel the rest,
      // but a blocked one waits, because its head would only block again
      cmd_ready[queue] = (issuable_q[queue] != '0) && !blocked_q[queue] &&
          (!parked_q[queue] || queue_draining_i[queue]) &&
          !(giveback_q && (giveback_queue_q == QueueW'(queue)));
    end
  end

  assign ready = cmd_ready | (event_ready_i & ~event_hold);

  trm_frontend_arb #(
      .N        (NumQueues),
      .GroupSize(16)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready),
      .take_i     (take_queue),
      .gnt_valid_o(grant_valid),
      .gnt_o      (grant_onehot),
      .gnt_idx_o  (grant_queue)
  );

  // Issue only what the output FIFOs can take, counting the stages in flight
  assign in_flight = 2'(b_valid_q) + 2'(c_valid_q);
  assign space = (32'(op_count) + 32'(in_flight) < OutFifoDepth);

  assign take_queue = clk_en_i && grant_valid && space && !hold_issue_i;
  assign take_cmd = take_queue && ((grant_onehot & cmd_ready) != '0);

  assign event_take = take_queue && !take_cmd;
  assign event_queue = grant_queue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_type_q <= ISSUE_CMD;
      b_queue_q <= '0;
      b_epoch_q <= '0;
      b_event_error_q <= 1'b0;
    end else begin
      b_valid_q <= take_queue;
      if (take_queue) begin
        b_type_q <= take_cmd ? ISSUE_CMD : ISSUE_EVENT;
        b_queue_q <= grant_queue;
        b_epoch_q <= epoch_q[grant_queue];
        b_event_error_q <= event_error_i[grant_queue];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: buffer read
  // ---------------------------------------------------------------------------

  // A command chosen before its queue was rewound is stale and is dropped here
  // without moving the read pointer
  assign b_slot = read_q[b_queue_q];
  assign b_next = next_q[b_slot];
  assign b_cmd = b_valid_q && (b_type_q == ISSUE_CMD);
  assign b_stale = b_cmd && ((b_epoch_q != epoch_q[b_queue_q]) ||
                             (report_rewind && (report_queue == b_queue_q)));
  assign b_pop = b_cmd && !b_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_type_q <= ISSUE_CMD;
      c_queue_q <= '0;
      c_epoch_q <= '0;
      c_cancel_q <= 1'b0;
      c_event_error_q <= 1'b0;
      c_event_queue_q <= '0;
      c_event_index_q <= '0;
    end else begin
      c_valid_q <= b_pop || (b_valid_q && (b_type_q == ISSUE_EVENT));
      if (b_valid_q) begin
        c_type_q   <= b_type_q;
        c_queue_q  <= b_queue_q;
        c_epoch_q  <= b_epoch_q;
        c_cancel_q <= queue_draining_i[b_queue_q];
      end
      if (b_valid_q && b_type_q == ISSUE_EVENT) begin
        c_event_error_q <= b_event_error_q;
        c_event_queue_q <= queue_event_queue_i[b_queue_q];
        c_event_index_q <= queue_consumer_i[b_queue_q];
      end
    end
  end

  trm_ram_1r1w #(
      .Width($bits(trm_fe_entry_t)),
      .Depth(CmdSlots)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (append_valid_i),
      .waddr_i(alloc_slot),
      .wdata_i(append_entry_i),
      .re_i   (b_pop),
      .raddr_i(b_slot),
      .rdata_o(c_entry)
  );

  // ---------------------------------------------------------------------------
  // Stage C: route to the output streams
  // ---------------------------------------------------------------------------

  trm_frontend_route #(
      .OutFifoDepth(OutFifoDepth)
  ) u_route (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .valid_i        (c_valid_q),
      .event_i        (c_type_q == ISSUE_EVENT),
      .queue_i        (c_queue_q),
      .epoch_i        (c_epoch_q),
      .cancel_i       (c_cancel_q),
      .entry_i        (c_entry),
      .event_error_i  (c_event_error_q),
      .event_queue_i  (c_event_queue_q),
      .event_index_i  (c_event_index_q),
      .op_valid_o     (op_valid_o),
      .op_ready_i     (op_ready_i),
      .op_o           (op_o),
      .release_valid_i(release_valid_i),
      .release_ready_o(release_ready_o),
      .release_i      (release_i),
      .rel_valid_o    (rel_valid_o),
      .rel_ready_i    (rel_ready_i),
      .rel_o          (rel_o),
      .op_count_o     (op_count),
      .rel_count_o    (rel_count)
  );

  // ---------------------------------------------------------------------------
  // Slot supply
  // ---------------------------------------------------------------------------

  // Slots never used since reset come first, then freed slots, then
  // returned ones
  assign use_fresh = (fresh_q != AllSlots);
  assign free_pop = append_valid_i && !use_fresh && free_out_valid;
  assign returned_pop = append_valid_i && !use_fresh && !free_out_valid;
  always_comb begin
    if (use_fresh) begin
      alloc_slot = fresh_q[CmdSlotW-1:0];
    end else if (free_out_valid) begin
      alloc_slot = free_out;
    end else begin
      alloc_slot = returned_head_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (append_valid_i && use_fresh) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // A slot is freed when the ordering unit takes its command
  assign free_push = report_taken;
  assign free_slot = head_q[report_queue];

  // The one slot freed this cycle is its queue's head, so one lookup of its
  // successor serves every queue
  assign free_next = next_q[free_slot];

  trm_fifo #(
      .Width(CmdSlotW),
      .Depth(CmdSlots)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_push),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_slot),
      .out_valid_o(free_out_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_out),
      .count_o    (free_count)
  );

  assign pop_valid_o = free_push;
  assign pop_queue_o = report_queue;

  // ---------------------------------------------------------------------------
  // Give-back
  // ---------------------------------------------------------------------------

  // Give back the slots of a queue in the cycle after its rewind, or after
  // the disable of a blocked queue that kept its head. Nothing else of the
  // queue moves in that cycle: its beats are dropped, its commands in stage B
  // are stale and it is not chosen. The register bus holds a disable while
  // this is busy, so the two never meet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      giveback_q <= 1'b0;
      giveback_queue_q <= '0;
    end else begin
      giveback_q <= report_rewind || drop_valid_i || (giveback_q && !clk_en_i);
      if (report_rewind) begin
        giveback_queue_q <= report_queue;
      end else if (drop_valid_i) begin
        giveback_queue_q <= drop_queue_i;
      end
    end
  end

  assign giveback_busy_o = giveback_q || report_rewind;

  // Keep the head if the allowance lets the queue, and return the rest as one
  // chain from the first returned slot to the queue's tail
  assign giveback_head = head_q[giveback_queue_q];
  assign giveback_linked = linked_q[giveback_queue_q];
  assign giveback_keep = keep_head_i && (giveback_linked != '0);
  assign giveback_first = giveback_keep ? next_q[giveback_head] : giveback_head;
  assign giveback_count = giveback_linked - CmdCountW'(giveback_keep);

  assign giveback_fire = giveback_q && clk_en_i;
  assign giveback_valid_o = giveback_fire;
  assign giveback_queue_o = giveback_queue_q;
  assign giveback_keep_o = giveback_keep;
  assign giveback_count_o = giveback_fire ? giveback_count : '0;
  assign giveback_index_o = queue_consumer_i[giveback_queue_q] + RingIndexW'(giveback_keep);

  // Splice the chain onto the returned list
  assign returned_left = returned_count_q - (CmdSlotW + 1)'(returned_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_head_q  <= '0;
      returned_tail_q  <= '0;
      returned_count_q <= '0;
    end else begin
      if (giveback_fire && (giveback_count != '0)) begin
        if (returned_left == '0) begin
          returned_head_q <= giveback_first;
        end else if (returned_pop) begin
          returned_head_q <= next_q[returned_head_q];
        end
        returned_tail_q  <= tail_q[giveback_queue_q];
        returned_count_q <= returned_left + (CmdSlotW + 1)'(giveback_count);
      end else if (returned_pop) begin
        returned_head_q  <= next_q[returned_head_q];
        returned_count_q <= returned_left;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lists, counts and posts
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (giveback_fire && (giveback_count != '0) && (returned_left != '0)) begin
      next_q[returned_tail_q] <= giveback_first;
    end
    if (append_valid_i) begin
      if (linked_q[append_queue_i] != '0) begin
        next_q[tail_q[append_queue_i]] <= alloc_slot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        head_q[queue] <= '0;
        tail_q[queue] <= '0;
        read_q[queue] <= '0;
        linked_q[queue] <= '0;
        unread_q[queue] <= '0;
        issuable_q[queue] <= '0;
        epoch_q[queue] <= '0;
      end
      blocked_q <= '0;
      parked_q <= '0;
      disable_sent_q <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        logic append;
        logic pop;
        logic taken;
        logic freed;
        logic rewind;
        logic resume;
        logic grant;
        logic giveback;
        logic [CmdSlotW-1:0] head;
        logic [CmdCountW-1:0] linked;
        logic [CmdCountW-1:0] unread;
        giveback = giveback_fire && (giveback_queue_q == QueueW'(queue));
        append = append_valid_i && (append_queue_i == QueueW'(queue));
        pop = b_pop && (b_queue_q == QueueW'(queue));
        taken = report_taken && (report_queue == QueueW'(queue));
        freed = taken;
        rewind = report_rewind && (report_queue == QueueW'(queue));
        grant = take_cmd && grant_onehot[queue];
        resume = 1'b0;
        for (int way = 0; way < ResumeWays; way++) begin
          if (resume_valid_q[way] && clk_en_i && (resume_queue_q[way] == QueueW'(queue))) begin
            resume = 1'b1;
          end
        end

        // Head, freed in ring order, and a slot that lands in an empty list
        head   = head_q[queue];
        linked = linked_q[queue] - CmdCountW'(freed);
        if (freed) begin
          head = free_next;
        end
        if (append && (linked == '0)) begin
          head = alloc_slot;
        end
        linked = linked + CmdCountW'(append);
        head_q[queue]   <= head;
        linked_q[queue] <= linked;
        if (append) begin
          tail_q[queue] <= alloc_slot;
        end

        // Read pointer, which a rewind moves back to the head
        unread = unread_q[queue] - CmdCountW'(pop);
        if (rewind) begin
          read_q[queue] <= head;
          unread_q[queue] <= linked;
          issuable_q[queue] <= linked;
        end else begin
          if (pop) begin
            read_q[queue] <= b_next;
          end
          if (append && (unread == '0)) begin
            read_q[queue] <= alloc_slot;
          end
          unread_q[queue] <= unread + CmdCountW'(append);
          if (append || grant) begin
            issuable_q[queue] <= issuable_q[queue] + CmdCountW'(append) - CmdCountW'(grant);
          end
        end

        // Keep at most the head after a give-back
        if (giveback) begin
          linked_q[queue] <= CmdCountW'(giveback_keep);
          unread_q[queue] <= CmdCountW'(giveback_keep);
          issuable_q[queue] <= CmdCountW'(giveback_keep);
          tail_q[queue] <= head_q[queue];
          read_q[queue] <= head_q[queue];
        end

        // Epoch and waiting state
        if (rewind) begin
          epoch_q[queue] <= epoch_q[queue] + 1'b1;
          if (report_q.taken) begin
            parked_q[queue] <= 1'b1;
          end else begin
            blocked_q[queue] <= 1'b1;
          end
        end
        if (resume) begin
          parked_q[queue]  <= 1'b0;
          blocked_q[queue] <= 1'b0;
        end

        // Queue events, which the ordering unit holds until the queue drains
        if (event_take && (event_queue == QueueW'(queue))) begin
          disable_sent_q[queue] <= 1'b1;
        end
        if (report_event && (report_queue == QueueW'(queue))) begin
          disable_sent_q[queue] <= 1'b0;
          if (report_q.rewind) begin
            blocked_q[queue] <= 1'b1;
          end
        end
      end
    end
  end

  assign idle_o = !b_valid_q && !c_valid_q && (op_count == '0) &&
      (rel_count == '0) && (ready == '0) && (blocked_q == '0) && (parked_q == '0) &&
      (disable_sent_q == '0) && !report_valid_q && (resume_valid_q == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(FreeFifoNoOverflow_A, free_push |-> free_in_ready)
  `TRM_ASSERT(SlotsAddUp_A,
              32'(free_count) + 32'(returned_count_q) + 32'(CmdSlots) - 32'(fresh_q) <= CmdSlots)
  `TRM_ASSERT(SlotAvailable_A,
              append_valid_i |-> (use_fresh || free_out_valid || (returned_count_q != '0)))
  `TRM_ASSERT(
      GivebackQueueStill_A,
      giveback_fire |-> !(append_valid_i && append_queue_i == giveback_queue_q) && !(free_push && pop_queue_o == giveback_queue_q) && !(b_pop && b_queue_q == giveback_queue_q))
  // A disable can meet its queue's resume, so only a rewind's give-back is
  // sure to find the queue waiting
  `TRM_ASSERT(GivebackWaits_A, giveback_fire && $past(report_rewind)
                               |-> (parked_q[giveback_queue_q] || blocked_q[giveback_queue_q]))
  `TRM_ASSERT(DropWaits_A, drop_valid_i |-> queue_waiting_o[drop_queue_i])
  `TRM_ASSERT(DropNotWithRewind_A, drop_valid_i |-> !giveback_busy_o)
  // A give-back without a rewind bumps no epoch, so no current command of its
  // queue may be on its way, neither when it is asked for nor when it fires
  `TRM_ASSERT(
      DropNothingSent_A,
      drop_valid_i |-> !(b_cmd && (b_queue_q == drop_queue_i) && (b_epoch_q == epoch_q[drop_queue_i])) && !(c_valid_q && (c_type_q == ISSUE_CMD) && (c_queue_q == drop_queue_i) && (c_epoch_q == epoch_q[drop_queue_i])) && !(take_queue && (grant_queue == drop_queue_i)))
  `TRM_ASSERT(GivebackNotChosen_A,
              giveback_q |-> !(take_queue && (grant_queue == giveback_queue_q)))
  for (genvar way = 0; way < ResumeWays; way++) begin : g_drop_cover
    `TRM_COVER(DropAtResume_C,
               drop_valid_i && resume_valid_q[way] && (resume_queue_q[way] == drop_queue_i))
  end
  `TRM_COVER(GivebackKeeps_C, giveback_q && giveback_keep && (giveback_count != '0))
  `TRM_COVER(GivebackAll_C, giveback_q && !giveback_keep && (giveback_count != '0))
  `TRM_COVER(ReturnedSlotUsed_C, returned_pop)
  `TRM_ASSERT(PopHasSlot_A, b_pop |-> (unread_q[b_queue_q] != '0))
  `TRM_ASSERT(TakenWasSent_A, report_taken |-> (linked_q[report_queue] != unread_q[report_queue]))
  `TRM_ASSERT(EventNotWithCommand_A, event_take |-> !cmd_ready[grant_queue])
  for (genvar way = 0; way < ResumeWays; way++) begin : g_resume_check
    `TRM_ASSERT(ResumeAfterRewind_A,
                (report_rewind && resume_valid_q[way] && clk_en_i) |-> (resume_queue_q[way] != report_queue))
  end
  `TRM_COVER(StaleDropped_C, b_stale)
  `TRM_COVER(RewindBesidePop_C, b_pop && report_rewind)
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_check
    `TRM_ASSERT(LinkedInRange_A, linked_q[queue] <= CmdCountW'(CmdPerQueue))
    `TRM_ASSERT(UnreadWithinLinked_A, unread_q[queue] <= linked_q[queue])
    `TRM_ASSERT(IssuableWithinUnread_A, issuable_q[queue] <= unread_q[queue])
  end

endmodule
