// Tracker completion output

`include "trm_assert.svh"

module trm_tracker_cpl
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // the response stage and its decision
    input  logic     stage_valid_i,
    input  logic     stage_complete_i,
    input  trm_cpl_t stage_cpl_i,
    output logic     stage_stall_o,

    // operations to failed destinations, taken while the stage is empty
    input  logic     failed_valid_i,
    output logic     failed_ready_o,
    input  trm_cpl_t failed_i,

    // a record enters the completion buffer
    output logic push_o,
    output logic busy_o,

    // retirements and records to the ordering unit
    output logic        retire_valid_o,
    input  logic        retire_ready_i,
    output trm_retire_t retire_o,
    output logic        cpl_valid_o,
    input  logic        cpl_ready_i,
    output trm_cpl_t    cpl_o
);

  logic stage_go;
  logic stage_push;
  logic failed_push;
  logic in_valid;
  logic in_ready;
  trm_cpl_t in_cpl;
  logic out_valid;

  logic stage_retire;
  logic stage_retired_q;
  logic retire_load;
  logic retire_room;
  logic retire_out_valid;
  trm_retire_t retire_d;

  // Retire the stage's operation as soon as its completion is decided,
  // whether or not the completion buffer has room for its record
  assign stage_retire = stage_valid_i && stage_complete_i && !stage_retired_q;

  // Hold the stage while the completion buffer is full. The retirement buffer
  // can only be full while the completion buffer is full too, because a
  // record never leaves ahead of its retirement, so that ready covers both
  // and the ordering unit's enable stays off the stall.
  assign stage_stall_o = stage_valid_i && !in_ready;
  assign stage_go = stage_valid_i && !stage_stall_o;

  // Responses first, failed destinations when the stage is empty
  assign stage_push = stage_go && stage_complete_i;
  assign failed_push = failed_valid_i && !stage_valid_i;
  assign failed_ready_o = !stage_valid_i && in_ready;
  assign in_valid = stage_push || failed_push;
  assign in_cpl = stage_valid_i ? stage_cpl_i : failed_i;
  assign push_o = in_valid && in_ready;

  // Retire as the stage decides, or as a failed destination's record enters
  // the completion buffer
  assign retire_load = (stage_retire && retire_room) || (failed_valid_i && failed_ready_o);

  always_comb begin
    retire_d.queue = in_cpl.queue;
    retire_d.dest_slot = in_cpl.dest_slot;
    retire_d.tracked = in_cpl.tracked;
    retire_d.count_select = in_cpl.count_select;
  end

  // Mark a held stage whose operation has retired
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_retired_q <= 1'b0;
    end else if (stage_go) begin
      stage_retired_q <= 1'b0;
    end else if (stage_retire && retire_room) begin
      stage_retired_q <= 1'b1;
    end
  end

  // Two-entry retirement buffer
  trm_skid #(
      .Width($bits(trm_retire_t))
  ) u_retire (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retire_load),
      .in_ready_o (retire_room),
      .in_data_i  (retire_d),
      .out_valid_o(retire_out_valid),
      .out_ready_i(retire_ready_i && clk_en_i),
      .out_data_o (retire_o)
  );

  assign retire_valid_o = retire_out_valid && clk_en_i;

  // Two-entry completion buffer
  trm_skid #(
      .Width($bits(trm_cpl_t))
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_cpl),
      .out_valid_o(out_valid),
      .out_ready_i(cpl_ready_i && clk_en_i),
      .out_data_o (cpl_o)
  );

  assign cpl_valid_o = out_valid && clk_en_i;
  assign busy_o = out_valid || retire_out_valid;

  // Checks
`ifndef SYNTHESIS
  localparam int unsigned AheadMax = 3;
  localparam int unsigned AheadW = 3;
  localparam int unsigned AheadIndexW = 2;

  logic cpl_take;
  logic retire_take;
  logic [AheadW-1:0] ahead_count_q;
  trm_retire_t [AheadMax:0] ahead_q;
  trm_retire_t oldest;
  trm_retire_t record_fields;
  logic retire_held_q;
  trm_retire_t retire_held_data_q;

  // Keep the retirements taken ahead of their records, oldest first
  assign cpl_take = cpl_valid_o && cpl_ready_i;
  assign retire_take = retire_valid_o && retire_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_count_q <= '0;
    end else begin
      ahead_count_q <= ahead_count_q + AheadW'(retire_take) - AheadW'(cpl_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_take) begin
      for (int unsigned i = 0; i < AheadMax; i++) begin
        ahead_q[i] <= ahead_q[i+1];
      end
    end
    if (retire_take && !(cpl_take && (ahead_count_q == '0))) begin
      ahead_q[AheadIndexW'(ahead_count_q-AheadW'(cpl_take))] <= retire_o;
    end
  end

  assign oldest = (ahead_count_q != '0) ? ahead_q[0] : retire_o;

  always_comb begin
    record_fields.queue = cpl_o.queue;
    record_fields.dest_slot = cpl_o.dest_slot;
    record_fields.tracked = cpl_o.tracked;
    record_fields.count_select = cpl_o.count_select;
  end

  // Compare a held retirement with a copy in the unit's own flops, because a
  // ready from another gated unit can be sampled after that unit's edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_held_q <= 1'b0;
    end else begin
      retire_held_q <= retire_out_valid && !retire_take;
    end
  end

  always_ff @(posedge clk_i) begin
    retire_held_data_q <= retire_o;
  end
`endif

  `TRM_ASSERT(RecordAfterRetirement_A, cpl_take |-> ((ahead_count_q != '0) || retire_take))
  `TRM_ASSERT(RecordMatchesRetirement_A, cpl_take |-> (record_fields == oldest))
  `TRM_ASSERT(RetirementsAheadBounded_A, 32'(ahead_count_q) <= AheadMax)
  `TRM_ASSERT(NoRetirementAheadWhenEmpty_A, !out_valid |-> (ahead_count_q == '0))
  `TRM_ASSERT(RetirementHeld_A,
              retire_held_q |-> (retire_out_valid && (retire_o == retire_held_data_q)))
  `TRM_ASSERT(StageRetiredOnlyWhenHeld_A, stage_retired_q |-> (stage_valid_i && stage_complete_i))
  `TRM_ASSERT(RecordWithItsRetirement_A, stage_push |-> (stage_retired_q || retire_load))
  `TRM_ASSERT(RetirementTaken_A, retire_load |-> retire_room)
  `TRM_ASSERT(RetirementRoomWithBufferRoom_A, in_ready |-> retire_room)
  `TRM_ASSERT_STABLE_VALID(CplHeld_A, cpl_valid_o, cpl_ready_i, cpl_o)
  `TRM_ASSERT_KNOWN(CplReadyKnown_A, cpl_ready_i)
  `TRM_ASSERT_KNOWN(RetireReadyKnown_A, retire_ready_i)

endmodule
