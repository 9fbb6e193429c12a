// Counter release runs

`include "trm_assert.svh"

module trm_counter_engine
  import trm_pkg::*;
  import trm_counter_pkg::*;
#(
    parameter int unsigned Slots = NumTriggered
) (
    input logic clk_i,
    input logic rst_ni,

    // Due counters and run handoffs from the last stage of the pipeline
    input logic     run_push_i,
    input counter_t run_index_i,
    input logic     start_i,
    input counter_t start_index_i,
    // A run needs only the ends and the due count
    // verilator lint_off UNUSEDSIGNAL
    input list_t    start_list_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     raise_i,
    input counter_t raise_index_i,
    input count_t   raise_count_i,

    // Links and queues of the slots
    input slot_t [Slots-1:0]             next_i,
    input logic  [Slots-1:0][QueueW-1:0] queue_i,

    // Slot word reads
    output logic       word_request_o,
    output slot_t      word_address_o,
    input  logic       word_grant_i,
    // A run reads thresholds only
    // verilator lint_off UNUSEDSIGNAL
    input  slot_word_t word_rdata_i,
    // verilator lint_on UNUSEDSIGNAL

    // Released slots, one a cycle
    output append_t append_o,

    // Accesses for the counter pipeline
    output logic    access_valid_o,
    input  logic    access_ready_i,
    output access_t access_o,

    output logic active_o
);

  localparam int unsigned RunCountW = $clog2(NumTriggered + 1);

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_HANDOFF,
    RUN_STEP,
    RUN_RESUME
  } run_state_e;

  logic run_queue_ready;
  logic run_queue_valid;
  logic run_queue_pop;
  counter_t run_queue_index;
  logic [RunCountW-1:0] run_queue_count;
  logic run_ram_valid;
  logic run_next_ready;
  counter_t run_ram_index;
  logic [1:0] run_next_count;

  run_state_e state_q;
  counter_t index_q;
  slot_t tail_q;
  count_t due_count_q;
  slot_t issue_node_q;
  logic issue_done_q;
  logic read_valid_q;
  slot_t read_node_q;
  logic compare_valid_q;
  slot_t compare_node_q;
  count_t compare_threshold_q;
  logic node_due;
  logic stop;
  slot_t resume_node_q;
  count_t resume_threshold_q;
  logic resume_listed_q;
  logic release_node;
  slot_t release_slot;
  append_t append_q;

  // ---------------------------------------------------------------------------
  // Queue of due counters
  // ---------------------------------------------------------------------------

  // Every queued counter holds a listed operation, so the queue never fills.
  // Keep it in flops, because 11 of the 64 bits of a macro word would be used.
  trm_counter_flop_queue #(
      .Width(CounterW),
      .Depth(NumTriggered)
  ) u_run_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (run_push_i),
      .in_ready_o (run_queue_ready),
      .in_data_i  (run_index_i),
      .out_valid_o(run_ram_valid),
      .out_ready_i(run_next_ready),
      .out_data_o (run_ram_index),
      .count_o    (run_queue_count)
  );

  // Take the head through two registered entries, so that the pop, which
  // waits for the pipeline's port, stays off the long count of the RAM queue
  trm_fifo #(
      .Width(CounterW),
      .Depth(2)
  ) u_run_next (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (run_ram_valid),
      .in_ready_o (run_next_ready),
      .in_data_i  (run_ram_index),
      .out_valid_o(run_queue_valid),
      .out_ready_i(run_queue_pop),
      .out_data_o (run_queue_index),
      .count_o    (run_next_count)
  );

  // ---------------------------------------------------------------------------
  // Release run
  // ---------------------------------------------------------------------------

  // A run releases the due head, then reads the threshold of each next node
  // ahead of its compare and releases it while the due count reaches it, so
  // that a node takes one read. It reads no further than the tail, and stops
  // at the first node that is not due or at the tail.
  assign node_due = !count_less(due_count_q, compare_threshold_q);
  assign stop = compare_valid_q && (!node_due || (compare_node_q == tail_q));
  assign release_node = ((state_q == RUN_HANDOFF) && start_i)
                        || ((state_q == RUN_STEP) && compare_valid_q && node_due);
  assign release_slot = (state_q == RUN_HANDOFF) ? start_list_i.head : compare_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RUN_IDLE;
      read_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
    end else begin
      read_valid_q <= (state_q == RUN_STEP) && word_grant_i && !stop;
      compare_valid_q <= (state_q == RUN_STEP) && read_valid_q && !stop;
      unique case (state_q)
        RUN_IDLE: begin
          if (access_valid_o && access_ready_i) state_q <= RUN_HANDOFF;
        end
        RUN_HANDOFF: begin
          if (start_i) begin
            state_q <= (start_list_i.head == start_list_i.tail) ? RUN_RESUME : RUN_STEP;
          end
        end
        RUN_STEP: begin
          if (stop) state_q <= RUN_RESUME;
        end
        default: begin
          if (access_ready_i) state_q <= RUN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == RUN_IDLE) && access_ready_i) begin
      index_q <= run_queue_index;
    end
  end

  // Take the list at the handoff, and raise the due count while the run goes
  always_ff @(posedge clk_i) begin
    if ((state_q == RUN_HANDOFF) && start_i) begin
      tail_q <= start_list_i.tail;
      due_count_q <= start_list_i.due_count;
    end else if (raise_i && (raise_index_i == index_q) && (state_q != RUN_IDLE)) begin
      due_count_q <= raise_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == RUN_HANDOFF) && start_i) begin
      issue_node_q <= next_i[start_list_i.head];
      issue_done_q <= 1'b0;
    end else if ((state_q == RUN_STEP) && word_grant_i) begin
      issue_node_q <= next_i[issue_node_q];
      issue_done_q <= (issue_node_q == tail_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == RUN_STEP) && word_grant_i) begin
      read_node_q <= issue_node_q;
    end
    if (read_valid_q) begin
      compare_node_q <= read_node_q;
      compare_threshold_q <= word_rdata_i.threshold;
    end
  end

  // Note how the list is left
  always_ff @(posedge clk_i) begin
    if ((state_q == RUN_HANDOFF) && start_i) begin
      resume_listed_q <= 1'b0;
    end else if ((state_q == RUN_STEP) && stop) begin
      resume_listed_q <= !node_due;
      resume_node_q <= compare_node_q;
      resume_threshold_q <= compare_threshold_q;
    end
  end

  assign word_request_o = (state_q == RUN_STEP) && !issue_done_q;
  assign word_address_o = issue_node_q;

  // Append a released node a cycle later from a register, to keep the queue
  // lookup off the path into the released lists. The counter stays busy
  // until the resume access, which comes later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_q <= '0;
    end else begin
      append_q.enable <= release_node;
      if (release_node) begin
        append_q.slot  <= release_slot;
        append_q.queue <= queue_i[release_slot];
      end
    end
  end

  assign append_o = append_q;

  // ---------------------------------------------------------------------------
  // Accesses for the pipeline
  // ---------------------------------------------------------------------------

  assign run_queue_pop = (state_q == RUN_IDLE) && access_valid_o && access_ready_i;
  assign access_valid_o = ((state_q == RUN_IDLE) && run_queue_valid) || (state_q == RUN_RESUME);

  always_comb begin
    access_o = '0;
    access_o.field = FIELD_SUCCESS;
    if (state_q == RUN_IDLE) begin
      access_o.kind  = ACCESS_START;
      access_o.index = run_queue_index;
    end else begin
      access_o.kind   = ACCESS_RESUME;
      access_o.index  = index_q;
      access_o.slot   = resume_node_q;
      access_o.value  = resume_threshold_q;
      access_o.listed = resume_listed_q;
    end
  end

  assign active_o = (state_q != RUN_IDLE) || run_queue_valid || run_ram_valid || append_q.enable;

  // Checks
  `TRM_ASSERT(RunQueueRoom_A, run_push_i |-> run_queue_ready)
  `TRM_ASSERT(StartWhenWaiting_A, start_i |-> (state_q == RUN_HANDOFF) && (start_index_i == index_q))
  `TRM_ASSERT(RunQueueCountMatches_A, run_ram_valid == (run_queue_count != '0))
  `TRM_ASSERT(RunNextCountMatches_A, run_queue_valid == (run_next_count != '0))
  `TRM_ASSERT(ReleasedSlotInRange_A, release_node |-> (32'(release_slot) < Slots))
  `TRM_ASSERT_KNOWN(AccessValidKnown_A, access_valid_o)
  `TRM_ASSERT_KNOWN(AppendKnown_A, append_o.enable)

endmodule
