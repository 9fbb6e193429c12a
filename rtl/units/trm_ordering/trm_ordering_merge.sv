// Ordering unit completion merge

`include "trm_assert.svh"

module trm_ordering_merge
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // tracker records, taken whenever both outputs have room
    input  logic     trk_cpl_valid_i,
    input  trm_cpl_t trk_cpl_i,
    input  logic     cpl_accept_i,
    output logic     record_ready_o,

    // retirements taken, and those whose record has not been taken
    input  logic     retire_i,
    output pending_t pending_o,

    // drained quiets and fences
    input  logic    done_valid_i,
    input  trm_op_t done_op_i,
    output logic    done_go_o,

    // operations that complete at once
    input  logic    own_valid_i,
    output logic    own_ready_o,
    input  trm_op_t own_op_i,

    // merged completions
    output logic     ctr_cpl_valid_o,
    input  logic     ctr_cpl_ready_i,
    output trm_cpl_t ctr_cpl_o,
    output logic     evt_cpl_valid_o,
    input  logic     evt_cpl_ready_i,
    output trm_cpl_t evt_cpl_o,

    output logic idle_o
);


  // Output register and spill FIFO of each output
  localparam int unsigned NumOutputs = 2;
  localparam int unsigned OutCtr = 0;
  localparam int unsigned OutEvt = 1;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned SpillDepth = OutDepth - 1;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned SpillCountW = $clog2(SpillDepth + 1);

  trm_cpl_t merge_cpl;
  logic merge_ready;
  logic merge_push;
  logic merge_ctr;
  logic merge_evt;
  logic ctr_in_ready;
  logic evt_in_ready;
  logic ctr_out_valid;
  logic evt_out_valid;

  logic [NumOutputs-1:0] out_push;
  logic [NumOutputs-1:0] out_in_ready;
  logic [NumOutputs-1:0] out_ready;
  logic [NumOutputs-1:0] out_valid;
  trm_cpl_t [NumOutputs-1:0] out_cpl;

  trm_op_t [1:0] own_op;
  trm_cpl_t [1:0] own_cpl;
  logic [1:0] own_counts;
  logic trk_counts;
  logic merge_counts;
  trm_cpl_t b_cpl_head;
  logic b_counts_head;
  logic b_cpl_valid;
  logic b_cpl_pop;
  logic b_cpl_in_ready;
  logic [1:0] b_cpl_count;
  logic b_cpl_push;
  logic b_head_clear;
  pending_t pending_q;

  // Completions built here, at once or for drained quiets and fences
  assign own_op[0] = own_op_i;
  assign own_op[1] = done_op_i;

  for (genvar i = 0; i < 2; i++) begin : g_own_cpl
    always_comb begin
      own_cpl[i].event_type = own_op[i].event_type;
      own_cpl[i].opcode = own_op[i].cmd.opcode;
      own_cpl[i].status = own_op[i].status;
      own_cpl[i].queue = own_op[i].queue;
      own_cpl[i].ring_index = own_op[i].ring_index;
      own_cpl[i].dest_slot = '0;
      own_cpl[i].tracked = 1'b0;
      own_cpl[i].count_select = 1'b0;
      own_cpl[i].event_on_success = own_op[i].cmd.flags.event_on_success;
      own_cpl[i].counter = own_op[i].cmd.counter;
      own_cpl[i].event_queue = own_op[i].cmd.event_queue;
      own_cpl[i].dest = own_op[i].cmd.dest;
      own_cpl[i].length = own_op[i].cmd.length;
      own_cpl[i].local_addr = own_op[i].cmd.local_addr;
      own_cpl[i].remote_addr = own_op[i].cmd.remote_addr;
    end

    // Count no counter add or set, also when it completes as cancelled,
    // because bit 15 of its counter field is not an enable
    assign own_counts[i] = (own_op[i].event_type == EV_COMPLETION)
                           && own_op[i].cmd.counter.enable
                           && (own_op[i].cmd.opcode != OP_CTR_ADD)
                           && (own_op[i].cmd.opcode != OP_CTR_SET);
  end

  // The decision stage completes into a FIFO of its own, so that it never
  // waits on this cycle's tracker completion
  trm_fifo #(
      .Width($bits(trm_cpl_t) + 1),
      .Depth(2)
  ) u_b_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (own_valid_i),
      .in_ready_o (b_cpl_in_ready),
      .in_data_i  ({own_counts[0], own_cpl[0]}),
      .out_valid_o(b_cpl_valid),
      .out_ready_i(b_cpl_pop),
      .out_data_o ({b_counts_head, b_cpl_head}),
      .count_o    (b_cpl_count)
  );

  // Each completion of the decision stage waits for the records of the
  // retirements before its decision, because its counts already left those
  // out (a quiet or queue event that found its count zero). Records are in
  // retirement order, so the entry counts down the pending records of its
  // decision cycle, less one taken in that cycle.
  pending_t [1:0] own_left_q;
  pending_t [1:0] own_left_d;
  logic push_slot;

  assign b_cpl_push = own_valid_i && b_cpl_in_ready;
  assign push_slot = (b_cpl_count != 2'd0) && !b_cpl_pop;
  assign b_head_clear = (own_left_q[0] == '0);

  always_comb begin
    own_left_d = own_left_q;
    for (int i = 0; i < 2; i++) begin
      if (cpl_accept_i && (own_left_d[i] != '0)) begin
        own_left_d[i] = own_left_d[i] - 1'b1;
      end
    end
    if (b_cpl_pop) begin
      own_left_d[0] = own_left_d[1];
      own_left_d[1] = '0;
    end
    if (b_cpl_push) begin
      own_left_d[push_slot] = pending_q - pending_t'(cpl_accept_i && (pending_q != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_left_q <= '0;
    end else begin
      own_left_q <= own_left_d;
    end
  end

  // Tracker records go first, then the completions of the decision stage. A
  // drained quiet or fence is offered once the records owed to it have
  // passed, and goes ahead of both once the FIFO, which may hold an earlier
  // completion of its queue, is empty, so that later records never hold it.
  // Records still pass an offered one while the FIFO's head waits for them.
  // The decision stage adds nothing while a quiet or fence is offered.
  assign merge_ready = ctr_in_ready && evt_in_ready;
  assign record_ready_o = clk_en_i && merge_ready
                          && !(done_valid_i && (!b_cpl_valid || b_head_clear));
  assign done_go_o = clk_en_i && merge_ready && done_valid_i && !b_cpl_valid;
  assign b_cpl_pop = clk_en_i && merge_ready && b_cpl_valid && b_head_clear
                     && (done_valid_i || !trk_cpl_valid_i);
  assign own_ready_o = b_cpl_in_ready && !done_valid_i;
  assign merge_push = cpl_accept_i || done_go_o || b_cpl_pop;

  // Decide the count of each source ahead of the select
  assign trk_counts = (trk_cpl_i.event_type == EV_COMPLETION) && trk_cpl_i.counter.enable;

  always_comb begin
    if (cpl_accept_i) begin
      merge_cpl = trk_cpl_i;
      merge_counts = trk_counts;
    end else if (done_go_o) begin
      merge_cpl = own_cpl[1];
      merge_counts = own_counts[1];
    end else begin
      merge_cpl = b_cpl_head;
      merge_counts = b_counts_head;
    end
  end

  // Counter updates for operations only, events for failures and requests
  assign merge_ctr = merge_push && merge_counts;
  assign merge_evt = merge_push && ((merge_cpl.status != ST_OK) || merge_cpl.event_on_success
                                    || (merge_cpl.event_type != EV_COMPLETION));

  // Each output holds three completions, so that the cycle in which a gated
  // counter or event unit wakes never fills it and holds up a retirement.
  // The output stays a register, and the input ready a flop.
  assign out_push[OutCtr] = merge_ctr;
  assign out_push[OutEvt] = merge_evt;
  assign out_ready[OutCtr] = ctr_cpl_ready_i && clk_en_i;
  assign out_ready[OutEvt] = evt_cpl_ready_i && clk_en_i;

  for (genvar k = 0; k < NumOutputs; k++) begin : g_out
    logic main_valid_q;
    trm_cpl_t main_q;
    logic [OutCountW-1:0] count_q;
    logic [OutCountW-1:0] count_d;
    logic ready_q;
    logic push;
    logic take;
    logic main_free;
    logic spill_push;
    logic spill_pop;
    logic spill_valid;
    logic spill_in_ready;
    trm_cpl_t spill_head;
    logic [SpillCountW-1:0] spill_count;

    // Refill the output register from the spill FIFO first
    assign push = out_push[k] && ready_q;
    assign take = main_valid_q && out_ready[k];
    assign main_free = !main_valid_q || take;
    assign spill_pop = main_free && spill_valid;
    assign spill_push = push && !(main_free && !spill_valid);

    trm_fifo #(
        .Width($bits(trm_cpl_t)),
        .Depth(SpillDepth)
    ) u_spill (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (spill_push),
        .in_ready_o (spill_in_ready),
        .in_data_i  (merge_cpl),
        .out_valid_o(spill_valid),
        .out_ready_i(spill_pop),
        .out_data_o (spill_head),
        .count_o    (spill_count)
    );

    // Count what the output holds
    always_comb begin
      count_d = count_q;
      if (push && !take) begin
        count_d = count_q + 1'b1;
      end else if (take && !push) begin
        count_d = count_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        main_valid_q <= 1'b0;
        count_q <= '0;
        ready_q <= 1'b0;
      end else begin
        if (main_free) begin
          main_valid_q <= spill_valid || push;
        end
        count_q <= count_d;
        ready_q <= (count_d != OutCountW'(OutDepth));
      end
    end

    // Load the output register on transfers only
    always_ff @(posedge clk_i) begin
      if (main_free && (spill_valid || push)) begin
        main_q <= spill_valid ? spill_head : merge_cpl;
      end
    end

    assign out_in_ready[k] = ready_q;
    assign out_valid[k] = main_valid_q;
    assign out_cpl[k] = main_q;

    // Checks
    `TRM_ASSERT(SpillHasRoom_A, spill_push |-> spill_in_ready)
    `TRM_ASSERT(SpillBehindMain_A, spill_valid |-> main_valid_q)
    `TRM_ASSERT(CountMatches_A,
                32'(count_q) == 32'(main_valid_q) + 32'(spill_count))
    // Compare with a copy taken by the unit's own flops, because a ready from
    // another gated unit can be sampled after that unit's edge in some simulators
`ifndef SYNTHESIS
    logic held_q;
    trm_cpl_t held_cpl_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= main_valid_q && !take;
      end
    end

    always_ff @(posedge clk_i) begin
      held_cpl_q <= main_q;
    end
`endif

    `TRM_ASSERT(OutputHeld_A, held_q |-> (main_valid_q && (main_q == held_cpl_q)))
  end

  assign ctr_in_ready = out_in_ready[OutCtr];
  assign evt_in_ready = out_in_ready[OutEvt];
  assign ctr_out_valid = out_valid[OutCtr];
  assign evt_out_valid = out_valid[OutEvt];
  assign ctr_cpl_o = out_cpl[OutCtr];
  assign evt_cpl_o = out_cpl[OutEvt];

  assign ctr_cpl_valid_o = ctr_out_valid && clk_en_i;
  assign evt_cpl_valid_o = evt_out_valid && clk_en_i;

  // Count the retirements whose record has not arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (retire_i != cpl_accept_i) begin
      pending_q <= retire_i ? pending_q + 1'b1 : pending_q - 1'b1;
    end
  end

  assign pending_o = pending_q;

  assign idle_o = !b_cpl_valid && !ctr_out_valid && !evt_out_valid && (pending_q == '0);

  // A completion does not say whether its operation was released
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{own_op[0].released, own_op[1].released, b_cpl_count};
  // verilator lint_on UNUSEDSIGNAL

  // Checks
  `TRM_ASSERT(OneMergeSource_A, $onehot0({cpl_accept_i, done_go_o, b_cpl_pop}))
  `TRM_ASSERT(OwnNotDropped_A, own_valid_i && own_ready_o |-> b_cpl_in_ready)
  `TRM_ASSERT(AcceptOnlyOffered_A, cpl_accept_i |-> (trk_cpl_valid_i && record_ready_o))
  `TRM_ASSERT(RecordAfterRetire_A, (cpl_accept_i && (pending_q == '0)) |-> retire_i)
  `TRM_ASSERT(RetireAheadBound_A,
              (retire_i && (pending_q == pending_t'(RetireAhead))) |-> cpl_accept_i)
  `TRM_ASSERT(OwnHeadWithinPending_A, b_cpl_valid |-> (own_left_q[0] <= pending_q))
  `TRM_ASSERT(OwnLeftInOrder_A, (b_cpl_count == 2'd2) |-> (own_left_q[0] <= own_left_q[1]))
  `TRM_COVER(RecordWithRetire_C, cpl_accept_i && retire_i && (pending_q == '0))
  `TRM_COVER(OwnWaitsForRecord_C, b_cpl_valid && !b_head_clear)
  `TRM_COVER(RecordPassesOfferedDone_C, done_valid_i && cpl_accept_i)
  `TRM_COVER(RetiresAheadFull_C, pending_q == pending_t'(RetireAhead))
  `TRM_ASSERT_STABLE_VALID(CtrHeld_A, ctr_cpl_valid_o, ctr_cpl_ready_i, ctr_cpl_o)
  `TRM_ASSERT_STABLE_VALID(EvtHeld_A, evt_cpl_valid_o, evt_cpl_ready_i, evt_cpl_o)

endmodule
