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
    input logic                       append_fence_i,

    input logic [NumQueues-1:0]                 queue_draining_i,
    input logic [NumQueues-1:0]                 event_ready_i,
    input logic [NumQueues-1:0]                 event_error_i,
    input logic [NumQueues-1:0][           7:0] queue_event_queue_i,
    input logic [NumQueues-1:0][RingIndexW-1:0] queue_consumer_i,

    output logic              event_take_o,
    output logic [QueueW-1:0] event_queue_o,
    output logic              event_error_o,
    output logic              pop_valid_o,
    output logic [QueueW-1:0] pop_queue_o,

    input  logic         release_valid_i,
    output logic         release_ready_o,
    input  trm_release_t release_i,

    output logic    op_valid_o,
    input  logic    op_ready_i,
    output trm_op_t op_o,

    output logic         ctr_cmd_valid_o,
    input  logic         ctr_cmd_ready_i,
    output trm_ctr_cmd_t ctr_cmd_o,

    input  logic              post_done_valid_i,
    output logic              post_done_ready_o,
    input  logic [QueueW-1:0] post_done_queue_i,

    output logic idle_o
);

  localparam int unsigned OutFifoDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutFifoDepth + 1);
  localparam logic [CmdSlotW:0] AllSlots = (CmdSlotW + 1)'(CmdSlots);

  typedef enum logic [1:0] {
    ISSUE_CMD,
    ISSUE_EVENT,
    ISSUE_RELEASE
  } issue_type_e;

  // Per-queue lists of buffered slots, in ring order
  logic [CmdSlotW-1:0] head_q[NumQueues];
  logic [CmdSlotW-1:0] tail_q[NumQueues];
  logic [CmdCountW-1:0] linked_q[NumQueues];
  logic [CmdCountW-1:0] issuable_q[NumQueues];
  logic [NumQueues-1:0] fence_wait_q;
  logic [PostCountW-1:0] posts_q[NumQueues];
  logic [NumQueues-1:0] posts_zero;
  logic [CmdSlotW-1:0] next_q[CmdSlots];
  logic [CmdSlots-1:0] slot_fence_q;
  logic [CmdSlots-1:0] slot_post_q;

  // Slot supply
  logic [CmdSlotW:0] fresh_q;
  logic use_fresh;
  logic [CmdSlotW-1:0] alloc_slot;
  logic free_out_valid;
  logic [CmdSlotW-1:0] free_out;
  logic append_to_empty;

  // Stage A
  logic [NumQueues-1:0] cmd_ready;
  logic [NumQueues-1:0] ready;
  logic grant_valid;
  logic [NumQueues-1:0] grant_onehot;
  logic [QueueW-1:0] grant_queue;
  logic [1:0] in_flight;
  logic [OutCountW-1:0] op_count;
  logic [OutCountW-1:0] ctr_count;
  logic space;
  logic take_release;
  logic take_queue;
  logic take_cmd;

  // Stage B
  logic b_valid_q;
  issue_type_e b_type_q;
  logic [QueueW-1:0] b_queue_q;
  logic b_event_error_q;
  trm_release_t b_release_q;
  logic [CmdSlotW-1:0] b_slot;
  logic b_blocked;
  logic b_pop;
  logic b_restore;
  logic b_post;
  logic [CmdSlotW-1:0] b_next;

  // Stage C
  logic c_valid_q;
  issue_type_e c_type_q;
  logic [QueueW-1:0] c_queue_q;
  logic c_cancel_q;
  logic c_event_error_q;
  logic [7:0] c_event_queue_q;
  logic [RingIndexW-1:0] c_event_index_q;
  trm_release_t c_release_q;
  trm_fe_entry_t c_entry;

  // Outputs
  logic op_push;
  trm_op_t op_in;
  logic op_out_valid;
  logic op_in_ready;
  logic ctr_in_ready;
  logic free_in_ready;
  logic [CmdSlotW:0] free_count;
  logic ctr_push;
  trm_ctr_cmd_t ctr_in;
  logic ctr_out_valid;

  // ---------------------------------------------------------------------------
  // Stage A: queue choice
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      cmd_ready[queue] = (issuable_q[queue] != '0) && !fence_wait_q[queue];
    end
  end

  assign ready = cmd_ready | event_ready_i;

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
  assign space = (32'(op_count) + 32'(in_flight) < OutFifoDepth) &&
      (32'(ctr_count) + 32'(in_flight) < OutFifoDepth);

  // Released operations go ahead of queued commands
  assign release_ready_o = clk_en_i && space;
  assign take_release = release_valid_i && release_ready_o;
  assign take_queue = grant_valid && space && !release_valid_i;
  assign take_cmd = take_queue && ((grant_onehot & cmd_ready) != '0);

  assign event_take_o = take_queue && !take_cmd;
  assign event_queue_o = grant_queue;
  assign event_error_o = event_error_i[grant_queue];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_type_q <= ISSUE_CMD;
      b_queue_q <= '0;
      b_event_error_q <= 1'b0;
    end else begin
      b_valid_q <= take_release || take_queue;
      if (take_release) begin
        b_type_q  <= ISSUE_RELEASE;
        b_queue_q <= release_i.queue;
      end else if (take_queue) begin
        b_type_q <= take_cmd ? ISSUE_CMD : ISSUE_EVENT;
        b_queue_q <= grant_queue;
        b_event_error_q <= event_error_i[grant_queue];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_release) begin
      b_release_q <= release_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: buffer read
  // ---------------------------------------------------------------------------

  // A fence or quiet at the head waits for the posts before it, without
  // leaving the buffer, and its queue sleeps until they are done
  assign b_slot = head_q[b_queue_q];
  assign b_next = next_q[b_slot];
  assign b_blocked = (b_type_q == ISSUE_CMD) && slot_fence_q[b_slot] && !posts_zero[b_queue_q] &&
      !queue_draining_i[b_queue_q];
  assign b_pop = b_valid_q && (b_type_q == ISSUE_CMD) && !b_blocked;
  assign b_restore = b_valid_q && (b_type_q == ISSUE_CMD) && b_blocked;
  assign b_post = b_pop && slot_post_q[b_slot] && !queue_draining_i[b_queue_q];

  assign pop_valid_o = b_pop;
  assign pop_queue_o = b_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_type_q <= ISSUE_CMD;
      c_queue_q <= '0;
      c_cancel_q <= 1'b0;
      c_event_error_q <= 1'b0;
      c_event_queue_q <= '0;
      c_event_index_q <= '0;
    end else begin
      c_valid_q <= b_valid_q && !b_restore;
      if (b_valid_q && !b_restore) begin
        c_type_q   <= b_type_q;
        c_queue_q  <= b_queue_q;
        c_cancel_q <= queue_draining_i[b_queue_q];
      end
      if (b_valid_q && b_type_q == ISSUE_EVENT) begin
        c_event_error_q <= b_event_error_q;
        c_event_queue_q <= queue_event_queue_i[b_queue_q];
        c_event_index_q <= queue_consumer_i[b_queue_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q && b_type_q == ISSUE_RELEASE) begin
      c_release_q <= b_release_q;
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

  always_comb begin
    op_push = 1'b0;
    ctr_push = 1'b0;
    op_in = '0;
    ctr_in = '0;
    op_in.queue = c_queue_q;
    op_in.event_type = EV_COMPLETION;
    op_in.status = ST_OK;
    ctr_in.queue = c_queue_q;
    ctr_in.cmd = c_entry.cmd;
    ctr_in.ring_index = c_entry.ring_index;
    ctr_in.kind = CTR_CMD_POST;
    if (c_valid_q) begin
      unique case (c_type_q)
        ISSUE_CMD: begin
          op_in.cmd = c_entry.cmd;
          op_in.ring_index = c_entry.ring_index;
          if (c_cancel_q) begin
            op_push = 1'b1;
            op_in.status = ST_CANCELLED;
          end else if (c_entry.kind == KIND_OP) begin
            op_push = 1'b1;
            op_in.status = c_entry.malformed ? ST_MALFORMED : ST_OK;
          end else begin
            ctr_push = 1'b1;
            unique case (c_entry.kind)
              KIND_CTR_ADD: ctr_in.kind = CTR_CMD_ADD;
              KIND_CTR_SET: ctr_in.kind = CTR_CMD_SET;
              default: ctr_in.kind = CTR_CMD_POST;
            endcase
          end
        end
        ISSUE_EVENT: begin
          op_push = 1'b1;
          op_in.cmd.event_queue = c_event_queue_q;
          op_in.ring_index = c_event_index_q;
          op_in.status = c_event_error_q ? ST_FETCH : ST_OK;
          op_in.event_type = c_event_error_q ? EV_QUEUE_ERROR : EV_QUEUE_DISABLED;
        end
        default: begin
          op_push = 1'b1;
          op_in.cmd = c_release_q.cmd;
          op_in.queue = c_release_q.queue;
          op_in.ring_index = c_release_q.ring_index;
          op_in.released = 1'b1;
        end
      endcase
    end
  end

  trm_fifo #(
      .Width($bits(trm_op_t)),
      .Depth(OutFifoDepth)
  ) u_op_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (op_push),
      .in_ready_o (op_in_ready),
      .in_data_i  (op_in),
      .out_valid_o(op_out_valid),
      .out_ready_i(op_ready_i && clk_en_i),
      .out_data_o (op_o),
      .count_o    (op_count)
  );

  trm_fifo #(
      .Width($bits(trm_ctr_cmd_t)),
      .Depth(OutFifoDepth)
  ) u_ctr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctr_push),
      .in_ready_o (ctr_in_ready),
      .in_data_i  (ctr_in),
      .out_valid_o(ctr_out_valid),
      .out_ready_i(ctr_cmd_ready_i && clk_en_i),
      .out_data_o (ctr_cmd_o),
      .count_o    (ctr_count)
  );

  assign op_valid_o = op_out_valid && clk_en_i;
  assign ctr_cmd_valid_o = ctr_out_valid && clk_en_i;

  // ---------------------------------------------------------------------------
  // Slot supply
  // ---------------------------------------------------------------------------

  // Slots never used since reset come first, then freed slots
  assign use_fresh = (fresh_q != AllSlots);
  assign alloc_slot = use_fresh ? fresh_q[CmdSlotW-1:0] : free_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (append_valid_i && use_fresh) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  trm_fifo #(
      .Width(CmdSlotW),
      .Depth(CmdSlots)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_pop),
      .in_ready_o (free_in_ready),
      .in_data_i  (b_slot),
      .out_valid_o(free_out_valid),
      .out_ready_i(append_valid_i && !use_fresh),
      .out_data_o (free_out),
      .count_o    (free_count)
  );

  // ---------------------------------------------------------------------------
  // Lists, counts and posts
  // ---------------------------------------------------------------------------

  // The only slot of a queue may leave in the cycle a new one lands
  assign append_to_empty = (linked_q[append_queue_i] == '0) ||
      ((linked_q[append_queue_i] == CmdCountW'(1)) && b_pop && (b_queue_q == append_queue_i));

  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      if (!append_to_empty) begin
        next_q[tail_q[append_queue_i]] <= alloc_slot;
      end
      slot_fence_q[alloc_slot] <= append_fence_i;
      slot_post_q[alloc_slot]  <= (append_entry_i.kind == KIND_POST);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        head_q[queue] <= '0;
        tail_q[queue] <= '0;
        linked_q[queue] <= '0;
        issuable_q[queue] <= '0;
        posts_q[queue] <= '0;
      end
      fence_wait_q <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        logic append;
        logic pop;
        logic grant;
        logic restore;
        logic post_up;
        logic post_down;
        append = append_valid_i && (append_queue_i == QueueW'(queue));
        pop = b_pop && (b_queue_q == QueueW'(queue));
        restore = b_restore && (b_queue_q == QueueW'(queue));
        grant = take_cmd && grant_onehot[queue];
        post_up = b_post && (b_queue_q == QueueW'(queue));
        post_down = post_done_valid_i && clk_en_i && (post_done_queue_i == QueueW'(queue));

        // Head and tail
        if (pop) begin
          head_q[queue] <= b_next;
        end
        if (append) begin
          tail_q[queue] <= alloc_slot;
          if (append_to_empty) begin
            head_q[queue] <= alloc_slot;
          end
        end

        // Counts, loaded only when they change
        if (append || pop) begin
          linked_q[queue] <= linked_q[queue] + CmdCountW'(append) - CmdCountW'(pop);
        end
        if (append || restore || grant) begin
          issuable_q[queue] <= issuable_q[queue] + CmdCountW'(append) + CmdCountW'(restore) -
              CmdCountW'(grant);
        end
        if (post_up != post_down) begin
          posts_q[queue] <= post_up ? posts_q[queue] + 1'b1 : posts_q[queue] - 1'b1;
        end
        if (restore || fence_wait_q[queue]) begin
          fence_wait_q[queue] <= restore || (!posts_zero[queue] && !queue_draining_i[queue]);
        end
      end
    end
  end

  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      posts_zero[queue] = (posts_q[queue] == '0);
    end
  end

  assign post_done_ready_o = clk_en_i;

  assign idle_o = !b_valid_q && !c_valid_q && (op_count == '0) && (ctr_count == '0) &&
      (ready == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A release taken before a fence or quiet of its queue is chosen must reach
  // the op FIFO ahead of it, so only a release taken since may still be in
  // stage B when the fence is pushed
`ifndef SYNTHESIS
  logic [1:0] releases_open_q[NumQueues];
  logic c_fence_q;
  logic c_fence_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_fence_q <= 1'b0;
      for (int queue = 0; queue < NumQueues; queue++) begin
        releases_open_q[queue] <= '0;
      end
    end else begin
      c_fence_q <= b_pop && slot_fence_q[b_slot];
      for (int queue = 0; queue < NumQueues; queue++) begin
        releases_open_q[queue] <= releases_open_q[queue] +
            2'(take_release && (release_i.queue == QueueW'(queue))) -
            2'(c_valid_q && (c_type_q == ISSUE_RELEASE) && (c_release_q.queue == QueueW'(queue)));
      end
    end
  end

  assign c_fence_push = c_valid_q && (c_type_q == ISSUE_CMD) && c_fence_q && op_push;
`endif

  `TRM_ASSERT_STABLE_VALID(OpHeld_A, op_valid_o, op_ready_i, op_o)
  `TRM_ASSERT_STABLE_VALID(CtrCmdHeld_A, ctr_cmd_valid_o, ctr_cmd_ready_i, ctr_cmd_o)
  `TRM_ASSERT(OpFifoNoOverflow_A, op_push |-> op_in_ready)
  `TRM_ASSERT(CtrFifoNoOverflow_A, ctr_push |-> ctr_in_ready)
  `TRM_ASSERT(FreeFifoNoOverflow_A, b_pop |-> free_in_ready)
  `TRM_ASSERT(SlotsAddUp_A, 32'(free_count) + 32'(CmdSlots) - 32'(fresh_q) <= CmdSlots)
  `TRM_ASSERT(SlotAvailable_A, append_valid_i |-> (use_fresh || free_out_valid))
  `TRM_ASSERT(PopHasSlot_A, b_pop |-> (linked_q[b_queue_q] != '0))
  `TRM_ASSERT(
      PostDoneExpected_A,
      (post_done_valid_i && clk_en_i) |-> (posts_q[post_done_queue_i] != '0) || b_post && (b_queue_q == post_done_queue_i))
  `TRM_ASSERT(EventNotWithCommand_A, event_take_o |-> !cmd_ready[grant_queue])
  `TRM_ASSERT(OneIssuePerCycle_A, !(take_release && take_queue))
  `TRM_ASSERT(
      ReleaseAheadOfFence_A,
      c_fence_push |-> (releases_open_q[c_queue_q] == 2'(b_valid_q && (b_type_q == ISSUE_RELEASE) && (b_queue_q == c_queue_q))))
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_check
    `TRM_ASSERT(LinkedInRange_A, linked_q[queue] <= CmdCountW'(CmdPerQueue))
    `TRM_ASSERT(IssuableWithinLinked_A, issuable_q[queue] <= linked_q[queue])
  end

endmodule
