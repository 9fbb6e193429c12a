// Counter trigger slots

`include "trm_assert.svh"

module trm_counter_slots
  import trm_pkg::*;
  import trm_counter_pkg::*;
#(
    parameter int unsigned Slots = NumTriggered
) (
    input logic clk_i,
    input logic rst_ni,

    // Free slots
    output logic  alloc_valid_o,
    output slot_t alloc_slot_o,
    input  logic  alloc_take_i,

    // Command and word of a post, written into its slot
    input logic         store_i,
    input slot_t        store_slot_i,
    input trm_release_t store_data_i,
    input slot_word_t   store_word_i,

    // Word reads of the walker, the release run and the sweep
    input  logic       [2:0] word_request_i,
    input  slot_t      [2:0] word_address_i,
    output logic       [2:0] word_grant_o,
    output slot_word_t       word_rdata_o,

    // Links, read by index
    output slot_t [Slots-1:0] next_o,
    output slot_t [Slots-1:0] prev_o,
    input  link_write_t       list_next_i,
    input  link_write_t       list_prev_i,
    input  link_write_t       walk_next_i,
    input  link_write_t       walk_prev_i,

    // Slots placed in a counter's list, and slots released to their queues
    input logic    listed_i,
    input slot_t   listed_slot_i,
    input append_t append_list_i,
    // A run releases neither cancelled nor at once
    // verilator lint_off UNUSEDSIGNAL
    input append_t append_run_i,
    // verilator lint_on UNUSEDSIGNAL

    // Slot state for the sweep
    output slot_state_e [Slots-1:0]             state_o,
    output logic        [Slots-1:0][QueueW-1:0] queue_o,
    input  logic        [ QueueW-1:0]           sweep_queue_i,
    output logic                                sweep_queue_clear_o,

    // Released commands
    input  logic         [NumQueues-1:0] rel_open_i,
    output logic                         release_valid_o,
    input  logic                         release_ready_i,
    output trm_release_t                 release_o,

    // Slots coming back from the ordering unit
    input logic             return_valid_i,
    input trm_slot_return_t return_i,

    output logic active_o
);

  localparam int unsigned FreshW = $clog2(Slots + 1);
  localparam int unsigned SentW = $clog2(Slots + 1);
  localparam logic [FreshW-1:0] AllFresh = FreshW'(Slots);
  localparam int unsigned SpareDepth = 2;
  localparam int unsigned SpareCountW = $clog2(SpareDepth + 1);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned GroupSize = (NumQueues < 16) ? NumQueues : 16;
  localparam int unsigned Groups = NumQueues / GroupSize;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned MemberW = $clog2(GroupSize);

  typedef logic [QueueW-1:0] queue_t;

  // Released list of one queue
  typedef struct packed {
    logic  filled;
    slot_t head;
    slot_t tail;
  } released_t;

  // Free slots
  logic [FreshW-1:0] fresh_q;
  logic fresh_left;
  logic recycle_ready;
  logic recycle_valid;
  slot_t recycle_slot;
  logic [FreshW-1:0] recycle_count;
  logic recycle_push;
  logic free_slot;
  logic spare_fill;
  logic spare_ready;
  slot_t spare_slot;
  logic [SpareCountW-1:0] spare_count;

  // Slot words
  logic word_turn_q;
  logic word_read;
  slot_t word_address;

  // Per-slot state
  slot_t [Slots-1:0] next_q;
  slot_t [Slots-1:0] prev_q;
  slot_state_e [Slots-1:0] state_q;
  queue_t [Slots-1:0] queue_q;
  logic [Slots-1:0] at_once_q;
  logic [Slots-1:0] cancelled_q;

  // Released lists
  released_t [NumQueues-1:0] released_q;
  logic [NumQueues-1:0][SentW-1:0] sent_q;
  logic front;
  slot_t front_slot;
  queue_t front_queue;
  logic pop;
  queue_t pop_queue;
  slot_t pop_slot;
  released_t pop_after;
  released_t front_base;
  released_t front_after;
  released_t list_base;
  released_t list_after;
  released_t run_base;
  released_t run_after;
  link_write_t front_next;
  link_write_t list_append_next;
  link_write_t run_append_next;

  // Pick and read
  logic [NumQueues-1:0] eligible;
  logic [Groups-1:0] group_any;
  logic [GroupW-1:0] group_index;
  logic group_valid;
  logic [Groups-1:0] group_grant;
  logic [Groups-1:0][MemberW-1:0] member_index;
  logic [Groups-1:0] member_valid;
  // The grant indexes are used
  // verilator lint_off UNUSEDSIGNAL
  logic [Groups-1:0][GroupSize-1:0] member_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic pick_valid_q;
  queue_t pick_queue_q;
  logic pick_take;
  logic read_q;
  slot_t read_slot_q;
  logic read_at_once_q;
  logic read_cancelled_q;
  trm_release_t command_rdata;
  trm_release_t out_data;
  logic out_ready;
  logic out_valid;
  logic [OutCountW-1:0] out_count;
  logic [OutCountW:0] occupancy;

  // Register the slot returns and the open queues, because both arrive late
  // from the ordering unit and fan out to every slot and queue
  logic return_valid_q;
  trm_slot_return_t return_q;
  logic [NumQueues-1:0] rel_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
      rel_open_q <= '0;
    end else begin
      return_valid_q <= return_valid_i;
      rel_open_q <= rel_open_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_valid_i) begin
      return_q <= return_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------

  // Hand out never-used slots first, so that reset needs no sweep
  assign fresh_left = (fresh_q != AllFresh);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (spare_fill && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Keep two free slots ready, so that the late take of a post pops only
  // this buffer. A freed slot goes straight in when nothing waits ahead of
  // it, so that the ordering unit's next post finds it a cycle after the free.
  assign spare_fill = (fresh_left || recycle_valid || free_slot) && spare_ready;
  assign spare_slot = fresh_left ? slot_t'(fresh_q) : (recycle_valid ? recycle_slot : return_q.slot);
  assign recycle_push = free_slot && !(spare_fill && !fresh_left && !recycle_valid);

  trm_fifo #(
      .Width(TrigSlotW),
      .Depth(SpareDepth)
  ) u_spare (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (spare_fill),
      .in_ready_o (spare_ready),
      .in_data_i  (spare_slot),
      .out_valid_o(alloc_valid_o),
      .out_ready_i(alloc_take_i),
      .out_data_o (alloc_slot_o),
      .count_o    (spare_count)
  );

  // Free a slot that the decision stage has taken
  assign free_slot = return_valid_q && !return_q.handback;

  // Keep freed slots in flops, because 10 of the 64 bits of a macro word
  // would be used
  trm_counter_flop_queue #(
      .Width(TrigSlotW),
      .Depth(Slots)
  ) u_recycle (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (recycle_push),
      .in_ready_o (recycle_ready),
      .in_data_i  (return_q.slot),
      .out_valid_o(recycle_valid),
      .out_ready_i(spare_fill && !fresh_left),
      .out_data_o (recycle_slot),
      .count_o    (recycle_count)
  );

  // ---------------------------------------------------------------------------
  // Slot words and commands
  // ---------------------------------------------------------------------------

  // Give the walker the port in every other cycle, and the run and the
  // sweep in the others, so that no stream of reads stops a walk
  always_comb begin
    word_grant_o = '0;
    if (!word_turn_q && word_request_i[0]) begin
      word_grant_o[0] = 1'b1;
    end else if (word_request_i[1]) begin
      word_grant_o[1] = 1'b1;
    end else if (word_request_i[2]) begin
      word_grant_o[2] = 1'b1;
    end else if (word_request_i[0]) begin
      word_grant_o[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_turn_q <= 1'b0;
    end else begin
      word_turn_q <= !word_turn_q;
    end
  end

  assign word_read = (word_request_i != '0);

  always_comb begin
    word_address = word_address_i[2];
    if (word_grant_o[0]) word_address = word_address_i[0];
    if (word_grant_o[1]) word_address = word_address_i[1];
  end

  trm_ram_1r1w #(
      .Width($bits(slot_word_t)),
      .Depth(Slots)
  ) u_words (
      .clk_i  (clk_i),
      .we_i   (store_i),
      .waddr_i(store_slot_i),
      .wdata_i(store_word_i),
      .re_i   (word_read),
      .raddr_i(word_address),
      .rdata_o(word_rdata_o)
  );

  trm_ram_1r1w #(
      .Width($bits(trm_release_t)),
      .Depth(Slots)
  ) u_commands (
      .clk_i  (clk_i),
      .we_i   (store_i),
      .waddr_i(store_slot_i),
      .wdata_i(store_data_i),
      .re_i   (pop),
      .raddr_i(pop_slot),
      .rdata_o(command_rdata)
  );

  // ---------------------------------------------------------------------------
  // Released lists
  // ---------------------------------------------------------------------------

  // Take the pop, the handback, the list append and the run append of one
  // cycle in that order, each from the state that the ones before it leave,
  // because all four can name the same queue
  assign pop = pick_valid_q && released_q[pick_queue_q].filled
               && (occupancy < (OutCountW + 1)'(OutDepth));
  assign pop_queue = pick_queue_q;
  assign pop_slot = released_q[pop_queue].head;
  assign front = return_valid_q && return_q.handback;
  assign front_slot = return_q.slot;
  assign front_queue = return_q.queue;

  always_comb begin
    pop_after = released_q[pop_queue];
    if (pop_after.head == pop_after.tail) begin
      pop_after.filled = 1'b0;
    end else begin
      pop_after.head = next_q[pop_after.head];
    end

    front_base = released_q[front_queue];
    if (pop && (front_queue == pop_queue)) front_base = pop_after;
    front_after = front_base;
    front_after.head = front_slot;
    front_after.filled = 1'b1;
    if (!front_base.filled) front_after.tail = front_slot;
    front_next = '{enable: front && front_base.filled, address: front_slot, data: front_base.head};

    list_base = released_q[append_list_i.queue];
    if (pop && (append_list_i.queue == pop_queue)) list_base = pop_after;
    if (front && (append_list_i.queue == front_queue)) list_base = front_after;
    list_after = list_base;
    list_after.tail = append_list_i.slot;
    list_after.filled = 1'b1;
    if (!list_base.filled) list_after.head = append_list_i.slot;
    list_append_next = '{
        enable: append_list_i.enable && list_base.filled,
        address: list_base.tail,
        data: append_list_i.slot
    };

    run_base = released_q[append_run_i.queue];
    if (pop && (append_run_i.queue == pop_queue)) run_base = pop_after;
    if (front && (append_run_i.queue == front_queue)) run_base = front_after;
    if (append_list_i.enable && (append_run_i.queue == append_list_i.queue)) run_base = list_after;
    run_after = run_base;
    run_after.tail = append_run_i.slot;
    run_after.filled = 1'b1;
    if (!run_base.filled) run_after.head = append_run_i.slot;
    run_append_next = '{
        enable: append_run_i.enable && run_base.filled,
        address: run_base.tail,
        data: append_run_i.slot
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        released_q[q] <= '0;
      end
    end else begin
      if (pop) released_q[pop_queue] <= pop_after;
      if (front) released_q[front_queue] <= front_after;
      if (append_list_i.enable) released_q[append_list_i.queue] <= list_after;
      if (append_run_i.enable) released_q[append_run_i.queue] <= run_after;
    end
  end

  // Count the releases of each queue that are out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if ((pop && (pop_queue == queue_t'(q))) && !(return_valid_q && (return_q.queue == queue_t'(q))))
        begin
          sent_q[q] <= sent_q[q] + 1'b1;
        end else if (!(pop && (pop_queue == queue_t'(q))) && return_valid_q
                     && (return_q.queue == queue_t'(q))) begin
          sent_q[q] <= sent_q[q] - 1'b1;
        end
      end
    end
  end

  assign sweep_queue_clear_o = !released_q[sweep_queue_i].filled && (sent_q[sweep_queue_i] == '0)
                               && !(pick_valid_q && (pick_queue_q == sweep_queue_i));

  // ---------------------------------------------------------------------------
  // Links and slot state
  // ---------------------------------------------------------------------------

  // Writers never meet on one slot: the list port writes slots in a counter's
  // list, the walker its own post, and the appends the tails of released lists
  always_ff @(posedge clk_i) begin
    if (list_next_i.enable) next_q[list_next_i.address] <= list_next_i.data;
    if (walk_next_i.enable) next_q[walk_next_i.address] <= walk_next_i.data;
    if (front_next.enable) next_q[front_next.address] <= front_next.data;
    if (list_append_next.enable) next_q[list_append_next.address] <= list_append_next.data;
    if (run_append_next.enable) next_q[run_append_next.address] <= run_append_next.data;
  end

  always_ff @(posedge clk_i) begin
    if (list_prev_i.enable) prev_q[list_prev_i.address] <= list_prev_i.data;
    if (walk_prev_i.enable) prev_q[walk_prev_i.address] <= walk_prev_i.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        state_q[s] <= SLOT_FREE;
      end
    end else begin
      if (alloc_take_i) state_q[alloc_slot_o] <= SLOT_POSTED;
      if (listed_i) state_q[listed_slot_i] <= SLOT_LISTED;
      if (append_list_i.enable) state_q[append_list_i.slot] <= SLOT_RELEASED;
      if (append_run_i.enable) state_q[append_run_i.slot] <= SLOT_RELEASED;
      if (pop) state_q[pop_slot] <= SLOT_SENT;
      if (front) state_q[front_slot] <= SLOT_RELEASED;
      if (free_slot) state_q[return_q.slot] <= SLOT_FREE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_i) queue_q[store_slot_i] <= store_data_i.queue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_once_q   <= '0;
      cancelled_q <= '0;
    end else begin
      if (alloc_take_i) begin
        at_once_q[alloc_slot_o]   <= 1'b0;
        cancelled_q[alloc_slot_o] <= 1'b0;
      end
      if (append_list_i.enable) begin
        at_once_q[append_list_i.slot]   <= append_list_i.at_once;
        cancelled_q[append_list_i.slot] <= append_list_i.cancelled;
      end
      if (append_run_i.enable) begin
        at_once_q[append_run_i.slot]   <= 1'b0;
        cancelled_q[append_run_i.slot] <= 1'b0;
      end
    end
  end

  assign next_o  = next_q;
  assign prev_o  = prev_q;
  assign state_o = state_q;
  assign queue_o = queue_q;

  // ---------------------------------------------------------------------------
  // Pick a queue and send its head
  // ---------------------------------------------------------------------------

  // Pick from a registered copy of the filled and open queues, a cycle old.
  // A pick that finds its list empty by then is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        eligible[q] <= released_q[q].filled && rel_open_q[q];
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_any[g] = (eligible[g*GroupSize+:GroupSize] != '0);
    end
  end

  assign pick_take = group_valid && (!pick_valid_q || pop || !released_q[pick_queue_q].filled);

  trm_rr_arb #(
      .N(Groups)
  ) u_group_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_any),
      .advance_i  (pick_take),
      .gnt_o      (group_grant),
      .gnt_idx_o  (group_index),
      .gnt_valid_o(group_valid)
  );

  // Pick a member in every group at once, so that no select lies between
  // the group pick and the member pick
  for (genvar g = 0; g < Groups; g++) begin : g_member
    trm_rr_arb #(
        .N(GroupSize)
    ) u_member_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (eligible[g*GroupSize+:GroupSize]),
        .advance_i  (pick_take && group_grant[g]),
        .gnt_o      (member_grant[g]),
        .gnt_idx_o  (member_index[g]),
        .gnt_valid_o(member_valid[g])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_queue_q <= '0;
    end else if (pick_take) begin
      pick_valid_q <= 1'b1;
      pick_queue_q <= queue_t'((32'(group_index) * GroupSize) + 32'(member_index[group_index]));
    end else if (pop || !released_q[pick_queue_q].filled) begin
      pick_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      read_slot_q <= pop_slot;
      read_at_once_q <= at_once_q[pop_slot];
      read_cancelled_q <= cancelled_q[pop_slot];
    end
  end

  always_comb begin
    out_data = command_rdata;
    out_data.slot = read_slot_q;
    out_data.at_once = read_at_once_q;
    out_data.cancelled = read_cancelled_q;
  end

  assign occupancy = (OutCountW + 1)'(out_count) + (OutCountW + 1)'(read_q);

  trm_fifo #(
      .Width($bits(trm_release_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(release_ready_i),
      .out_data_o (release_o),
      .count_o    (out_count)
  );

  assign release_valid_o = out_valid;

  // Stay awake while a release can be picked or a slot can come back
  always_comb begin
    active_o = pick_valid_q || read_q || out_valid;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (released_q[q].filled || (sent_q[q] != '0)) active_o = 1'b1;
    end
  end

  // Checks
`ifndef SYNTHESIS
  int unsigned count_free;
  int unsigned count_released;
  int unsigned count_sent;
  int unsigned sent_total;
  logic [NumQueues-1:0][FreshW:0] length_q;
  int unsigned length_total;

  // Track the length of every released list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        length_q[q] <= length_q[q] - (FreshW + 1)'(pop && (pop_queue == queue_t'(q)))
                       + (FreshW + 1)'(front && (front_queue == queue_t'(q)))
                       + (FreshW + 1)'(append_list_i.enable && (append_list_i.queue == queue_t'(q)))
                       + (FreshW + 1)'(append_run_i.enable && (append_run_i.queue == queue_t'(q)));
      end
    end
  end

  always_comb begin
    count_free = 0;
    count_released = 0;
    count_sent = 0;
    sent_total = 0;
    length_total = 0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (state_q[s] == SLOT_FREE) count_free++;
      if (state_q[s] == SLOT_RELEASED) count_released++;
      if (state_q[s] == SLOT_SENT) count_sent++;
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      sent_total += 32'(sent_q[q]);
      length_total += 32'(length_q[q]);
    end
  end
`endif

  // Ends of every released list, and the list lengths against the slot states
`ifndef SYNTHESIS
  logic ends_ok;
  always_comb begin
    ends_ok = 1'b1;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (released_q[q].filled) begin
        if ((32'(released_q[q].head) >= Slots) || (32'(released_q[q].tail) >= Slots)) begin
          ends_ok = 1'b0;
        end else if ((state_q[released_q[q].head] != SLOT_RELEASED)
                     || (state_q[released_q[q].tail] != SLOT_RELEASED)
                     || (queue_q[released_q[q].head] != queue_t'(q))
                     || (queue_q[released_q[q].tail] != queue_t'(q))
                     || ((released_q[q].head == released_q[q].tail) != (length_q[q] == 1))) begin
          ends_ok = 1'b0;
        end
      end else if (length_q[q] != '0) begin
        ends_ok = 1'b0;
      end
    end
  end
`endif

  `TRM_PROVE(AllocOnlyFree_A, !alloc_take_i || (alloc_valid_o && (state_q[alloc_slot_o] == SLOT_FREE)))
  `TRM_PROVE(StoreOnlyPosted_A, !store_i || (state_q[store_slot_i] == SLOT_POSTED))
  `TRM_PROVE(ListOnlyPosted_A, !listed_i || (state_q[listed_slot_i] == SLOT_POSTED))
  `TRM_PROVE(ListAppendPostedOrListed_A, !append_list_i.enable
                                         || (state_q[append_list_i.slot] == SLOT_POSTED)
                                         || (state_q[append_list_i.slot] == SLOT_LISTED))
  `TRM_PROVE(RunAppendListed_A, !append_run_i.enable || (state_q[append_run_i.slot] == SLOT_LISTED))
  `TRM_PROVE(ListAppendOwnQueue_A,
             !append_list_i.enable || (queue_q[append_list_i.slot] == append_list_i.queue))
  `TRM_PROVE(RunAppendOwnQueue_A,
             !append_run_i.enable || (queue_q[append_run_i.slot] == append_run_i.queue))
  `TRM_PROVE(AppendsDiffer_A, !(append_list_i.enable && append_run_i.enable)
                              || (append_list_i.slot != append_run_i.slot))
  `TRM_PROVE(ListedOrAppended_A, !(listed_i && append_list_i.enable)
                                 || (listed_slot_i != append_list_i.slot))
  `TRM_PROVE(StoreBeforePlace_A, !store_i || !((listed_i && (listed_slot_i == store_slot_i))
                                               || (append_list_i.enable
                                                   && (append_list_i.slot == store_slot_i))))
  `TRM_PROVE(ReturnSent_A, !return_valid_q || ((state_q[return_q.slot] == SLOT_SENT)
                                              && (queue_q[return_q.slot] == return_q.queue)))
  `TRM_PROVE(PopReleased_A, !pop || (released_q[pop_queue].filled
                                     && (state_q[pop_slot] == SLOT_RELEASED)
                                     && (queue_q[pop_slot] == pop_queue)))
  `TRM_PROVE(ListLinksOwnSlots_A, !list_next_i.enable
                                  || (state_q[list_next_i.address] == SLOT_POSTED)
                                  || (state_q[list_next_i.address] == SLOT_LISTED))
  `TRM_PROVE(WalkLinksOwnSlot_A, !walk_next_i.enable || (state_q[walk_next_i.address] == SLOT_POSTED))
  `TRM_PROVE(ReleasedEnds_A, ends_ok)
  `TRM_PROVE(RecycleRoom_A, !recycle_push || recycle_ready)
  `TRM_PROVE(OutputRoom_A, !read_q || out_ready)
  `TRM_PROVE(NextWritersApart_A, !(list_next_i.enable && walk_next_i.enable)
                                 || (list_next_i.address != walk_next_i.address))
  `TRM_PROVE(AppendWritersApart_A, !(list_append_next.enable && run_append_next.enable)
                                   || (list_append_next.address != run_append_next.address))
  `TRM_PROVE(SlotsAddUp_A,
             count_free == (Slots - 32'(fresh_q)) + 32'(recycle_count) + 32'(spare_count))
  `TRM_PROVE(ReleasedAddUp_A, count_released == length_total)
  `TRM_PROVE(SentAddUp_A, count_sent == sent_total)
  `TRM_ASSERT(GroupHasMember_A, group_valid |-> member_valid[group_index])
  `TRM_ASSERT_STABLE_VALID(ReleaseHeld_A, release_valid_o, release_ready_i, release_o)
  `TRM_ASSERT_KNOWN(ReleaseValidKnown_A, release_valid_o)
  `TRM_ASSERT_KNOWN(ReturnValidKnown_A, return_valid_q)
  `TRM_ASSERT_KNOWN(PopKnown_A, pop)

endmodule
