// Counter trigger slots and releases

`include "trm_assert.svh"

module trm_counter_release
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

    // Command of a post, written into its slot
    input logic         store_i,
    input slot_t        store_slot_i,
    input trm_release_t store_data_i,

    // Released slots. The pipeline releases only posts released at once,
    // whose commands are read at once and answered in the next cycle. The
    // engine's releases from lists are queued for the front end.
    input logic  pipeline_valid_i,
    input slot_t pipeline_slot_i,
    input logic  engine_valid_i,
    input slot_t engine_slot_i,

    // Released commands
    output logic         release_valid_o,
    input  logic         release_ready_i,
    output trm_release_t release_o,

    // Commands of posts released at once, with no ready
    output logic         answer_valid_o,
    output trm_release_t answer_o,

    output logic active_o
);

  localparam int unsigned FreshW = $clog2(Slots + 1);
  localparam int unsigned QueueCountW = $clog2(Slots + 1);
  // One entry more than a stream needs, so that a read waits only for the
  // registered occupancy and not for the late release handshake
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam logic [FreshW-1:0] AllFresh = FreshW'(Slots);
  localparam int unsigned SpareDepth = 2;
  localparam int unsigned SpareCountW = $clog2(SpareDepth + 1);
  // Answered slots wait here while list releases use the recycle queue's
  // input. Every answer and every list release takes a read cycle, so the
  // backlog stays within the output buffer's depth and the reads in flight.
  localparam int unsigned SpentDepth = OutDepth + 2;
  localparam int unsigned SpentCountW = $clog2(SpentDepth + 1);

  typedef slot_t entry_t;

  typedef struct packed {
    slot_t        slot;
    trm_release_t command;
  } out_t;

  // Free slots
  logic [FreshW-1:0] fresh_q;
  logic fresh_left;
  logic recycle_ready;
  logic recycle_valid;
  slot_t recycle_slot;
  logic [QueueCountW-1:0] recycle_count;
  logic spare_fill;
  logic spare_ready;
  slot_t spare_slot;
  logic [SpareCountW-1:0] spare_count;
  logic spent_ready;
  logic spent_valid;
  slot_t spent_slot;
  logic spent_pop;
  logic [SpentCountW-1:0] spent_count;
  logic recycle_push;
  slot_t recycle_push_slot;

  // Release queue and read
  logic queue_push;
  entry_t queue_push_entry;
  logic queue_ready;
  logic queue_valid;
  entry_t queue_entry;
  logic [QueueCountW-1:0] queue_count;
  logic read;
  logic read_q;
  logic answer_read_q;
  entry_t read_entry_q;
  slot_t read_address;
  trm_release_t command_rdata;
  logic [OutCountW:0] occupancy;

  // Output
  out_t out_in;
  logic out_ready;
  logic out_valid;
  out_t out_data;
  logic [OutCountW-1:0] out_count;
  logic out_pop;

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

  // Keep two free slots ready for allocation
  // The take of a slot arrives late in the cycle, behind the command
  // decode, so it pops this buffer only. The buffer refills from its
  // registered ready, which keeps the fresh count and the recycle queue off
  // that path.
  assign spare_fill = (fresh_left || recycle_valid) && spare_ready;
  assign spare_slot = fresh_left ? slot_t'(fresh_q) : recycle_slot;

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

  // Recycle slots from list releases first, then answered ones
  trm_fifo #(
      .Width(TrigSlotW),
      .Depth(SpentDepth)
  ) u_spent (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (answer_read_q),
      .in_ready_o (spent_ready),
      .in_data_i  (read_entry_q),
      .out_valid_o(spent_valid),
      .out_ready_i(spent_pop),
      .out_data_o (spent_slot),
      .count_o    (spent_count)
  );

  assign spent_pop = spent_valid && !out_pop && recycle_ready;
  assign recycle_push = out_pop || spent_pop;
  assign recycle_push_slot = out_pop ? out_data.slot : spent_slot;

  trm_fifo_ram #(
      .Width(TrigSlotW),
      .Depth(Slots)
  ) u_recycle (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (recycle_push),
      .in_ready_o (recycle_ready),
      .in_data_i  (recycle_push_slot),
      .out_valid_o(recycle_valid),
      .out_ready_i(spare_fill && !fresh_left),
      .out_data_o (recycle_slot),
      .count_o    (recycle_count)
  );

  // ---------------------------------------------------------------------------
  // Stored commands and the release queue
  // ---------------------------------------------------------------------------

  trm_ram_1r1w #(
      .Width($bits(trm_release_t)),
      .Depth(Slots)
  ) u_commands (
      .clk_i  (clk_i),
      .we_i   (store_i),
      .waddr_i(store_slot_i),
      .wdata_i(store_data_i),
      .re_i   (read || pipeline_valid_i),
      .raddr_i(read_address),
      .rdata_o(command_rdata)
  );

  // The queue holds every slot at most once, so it never fills
  assign queue_push = engine_valid_i;
  assign queue_push_entry = engine_slot_i;

  trm_fifo_ram #(
      .Width($bits(entry_t)),
      .Depth(Slots)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_push_entry),
      .out_valid_o(queue_valid),
      .out_ready_i(read),
      .out_data_o (queue_entry),
      .count_o    (queue_count)
  );

  // Read a command released at once first, because its answer has no ready.
  // Read a list release when its data will find room in the output buffer.
  assign occupancy = (OutCountW + 1)'(out_count) + (OutCountW + 1)'(read_q);
  assign read = queue_valid && !pipeline_valid_i && (occupancy < (OutCountW + 1)'(OutDepth));
  assign read_address = pipeline_valid_i ? pipeline_slot_i : queue_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      answer_read_q <= 1'b0;
    end else begin
      read_q <= read;
      answer_read_q <= pipeline_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read || pipeline_valid_i) begin
      read_entry_q <= read_address;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  assign out_in = '{slot: read_entry_q, command: command_rdata};

  trm_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(release_ready_i),
      .out_data_o (out_data),
      .count_o    (out_count)
  );

  assign out_pop = out_valid && release_ready_i;
  assign release_valid_o = out_valid;
  assign release_o = out_data.command;

  assign answer_valid_o = answer_read_q;
  assign answer_o = command_rdata;

  assign active_o = queue_valid || read_q || answer_read_q || out_valid || spent_valid;

  // Checks
`ifndef SYNTHESIS
  // Track every slot from its allocation to its release
  logic [Slots-1:0] in_use_q;
  logic [Slots-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
      queued_q <= '0;
    end else begin
      if (alloc_take_i) in_use_q[alloc_slot_o] <= 1'b1;
      if (out_pop) in_use_q[out_data.slot] <= 1'b0;
      if (answer_read_q) in_use_q[read_entry_q] <= 1'b0;
      if (queue_push) queued_q[queue_push_entry] <= 1'b1;
      if (out_pop) queued_q[out_data.slot] <= 1'b0;
    end
  end
`endif

  `TRM_PROVE(AllocOnlyFree_A, !alloc_take_i || (alloc_valid_o && !in_use_q[alloc_slot_o]))
  `TRM_PROVE(StoreOnlyInUse_A, !store_i || in_use_q[store_slot_i])
  `TRM_PROVE(PipelineReleaseInUse_A,
             !pipeline_valid_i || (in_use_q[pipeline_slot_i] && !queued_q[pipeline_slot_i]))
  `TRM_PROVE(EngineReleaseInUse_A,
             !engine_valid_i || (in_use_q[engine_slot_i] && !queued_q[engine_slot_i]))
  `TRM_PROVE(OneReleasePush_A, !(pipeline_valid_i && engine_valid_i))
  `TRM_PROVE(NoAnswerTwice_A, !(pipeline_valid_i && answer_read_q && (pipeline_slot_i == read_entry_q)))
  `TRM_PROVE(EngineNotAnswered_A, !(engine_valid_i && answer_read_q && (engine_slot_i == read_entry_q)))
  `TRM_PROVE(SpentRoom_A, !answer_read_q || spent_ready)
  `TRM_PROVE(QueueRoom_A, !queue_push || queue_ready)
  `TRM_PROVE(RecycleRoom_A, !out_pop || recycle_ready)
  `TRM_PROVE(OutputRoom_A, !read_q || out_ready)
  `TRM_PROVE(SlotsAddUp_A, 32'($countones(in_use_q)
             ) + 32'(recycle_count) + 32'(spare_count) + 32'(spent_count) == 32'(fresh_q))
  `TRM_PROVE(QueuedAddUp_A, 32'($countones(queued_q)
             ) == 32'(queue_count) + 32'(read_q) + 32'(out_count))
  `TRM_PROVE(ReadWhileOutputEmpty_A,
             !queue_valid || (out_count != '0) || read_q || read || pipeline_valid_i)
  `TRM_ASSERT_KNOWN(ReleaseValidKnown_A, release_valid_o)
  `TRM_ASSERT_KNOWN(ReleaseReadyKnown_A, release_ready_i)

  // Release progress, in cycles that the front end is ready and no answer
  // takes the read. A queued slot waits behind at most every other slot.
`ifndef SYNTHESIS
  localparam int unsigned ReleaseBound = Slots;
  localparam int unsigned ReleaseWaitW = $clog2(ReleaseBound + 2);

  logic [Slots-1:0][ReleaseWaitW-1:0] release_wait_q;
  logic [Slots-1:0] release_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        release_wait_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (!queued_q[s]) begin
          release_wait_q[s] <= '0;
        end else if (release_ready_i && !pipeline_valid_i
                     && (release_wait_q[s] <= ReleaseWaitW'(ReleaseBound))) begin
          release_wait_q[s] <= release_wait_q[s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_release
    assign release_late[s] = (release_wait_q[s] > ReleaseWaitW'(ReleaseBound));
  end
`endif

  `TRM_PROVE(ReleaseWithinBound_A, release_late == '0)

endmodule
