// Ordering unit disable sweeps

`include "trm_assert.svh"

module trm_ordering_sweep
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // decision stage: a queue seen disabling, and its disabled event taken
    input logic              mark_i,
    input logic              taken_i,
    input logic [QueueW-1:0] queue_i,

    input logic [NumQueues-1:0] unanswered_i,

    // sweep requests to the counter unit, and their ends
    output logic              sweep_valid_o,
    input  logic              sweep_ready_i,
    output logic [QueueW-1:0] sweep_queue_o,
    input  logic              done_valid_i,
    input  logic [QueueW-1:0] done_queue_i,

    output logic [NumQueues-1:0] disabling_o,
    output logic [NumQueues-1:0] swept_o,
    output logic                 idle_o
);

  logic [NumQueues-1:0] disabling_q;
  logic [NumQueues-1:0] sent_q;
  logic [NumQueues-1:0] swept_q;
  logic [NumQueues-1:0] request;
  logic [NumQueues-1:0] pick;
  logic [QueueW-1:0] pick_queue;
  logic pick_valid;
  logic pick_take;
  logic valid_q;
  logic [QueueW-1:0] queue_q;

  // Sweep a disabling queue once none of its posts is unanswered
  assign request   = disabling_q & ~sent_q & ~unanswered_i;
  assign pick_take = pick_valid && (!valid_q || (sweep_ready_i && clk_en_i));

  trm_ordering_pick u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .advance_i(pick_take),
      .valid_o  (pick_valid),
      .pick_o   (pick),
      .queue_o  (pick_queue)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      queue_q <= '0;
    end else if (pick_take) begin
      valid_q <= 1'b1;
      queue_q <= pick_queue;
    end else if (sweep_ready_i && clk_en_i) begin
      valid_q <= 1'b0;
    end
  end

  assign sweep_valid_o = valid_q && clk_en_i;
  assign sweep_queue_o = queue_q;

  // Track each queue from its first sign of a disable to its disabled event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disabling_q <= '0;
      sent_q <= '0;
      swept_q <= '0;
    end else begin
      if (pick_take) begin
        sent_q <= sent_q | pick;
      end
      if (done_valid_i) begin
        swept_q[done_queue_i] <= 1'b1;
      end
      if (mark_i) begin
        disabling_q[queue_i] <= 1'b1;
      end
      if (taken_i) begin
        disabling_q[queue_i] <= 1'b0;
        sent_q[queue_i] <= 1'b0;
        swept_q[queue_i] <= 1'b0;
      end
    end
  end

  assign disabling_o = disabling_q;
  assign swept_o = swept_q;

  // The end of a sweep has no ready
  assign idle_o = ((disabling_q & ~swept_q) == '0) && !valid_q;

  `TRM_ASSERT(DoneOnlyAwake_A, done_valid_i |-> clk_en_i)
  `TRM_ASSERT(DoneOnlySent_A, done_valid_i |-> sent_q[done_queue_i] && !swept_q[done_queue_i])
  `TRM_ASSERT(TakenOnlySwept_A, taken_i |-> swept_q[queue_i])
  `TRM_ASSERT(SweepAfterAnswers_A, sweep_valid_o |-> !unanswered_i[sweep_queue_o])
  `TRM_ASSERT_STABLE_VALID(SweepHeld_A, sweep_valid_o, sweep_ready_i, sweep_queue_o)
  `TRM_COVER(TwoDisabling_C, !$onehot0(disabling_q))

endmodule
