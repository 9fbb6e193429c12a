// Ordering unit issue to the tracker

`include "trm_assert.svh"

module trm_ordering_issue
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // operations issued by the decision stage
    input  logic       decided_valid_i,
    output logic       decided_ready_o,
    input  trm_issue_t decided_i,

    // operations released from the parking slots
    input  logic       release_valid_i,
    output logic       release_go_o,
    input  trm_issue_t release_i,

    // queue and entry of the release in the register, and a released ring
    // command taken
    output logic [   QueueW-1:0] release_queue_o,
    output logic [DestSlotW-1:0] release_entry_o,
    output logic                 release_resume_o,
    output logic [   QueueW-1:0] release_resume_queue_o,

    output logic       issue_valid_o,
    input  logic       issue_ready_i,
    output trm_issue_t issue_o,

    output logic idle_o
);

  trm_issue_t b_out;
  logic b_out_valid;
  logic b_out_ready;
  logic release_valid_q;
  trm_issue_t release_q;
  logic show_release;
  logic release_taken;
  logic hold_q;
  logic hold_release_q;
  logic release_behind;

  trm_skid #(
      .Width($bits(trm_issue_t))
  ) u_issue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decided_valid_i),
      .in_ready_o (decided_ready_o),
      .in_data_i  (decided_i),
      .out_valid_o(b_out_valid),
      .out_ready_i(b_out_ready),
      .out_data_o (b_out)
  );

  // Released operations have their own register, so that the completion that
  // releases one touches nothing of the decision stage
  assign release_taken = issue_valid_o && issue_ready_i && show_release;
  assign release_go_o  = release_valid_i && (!release_valid_q || release_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else if (release_go_o || release_taken) begin
      release_valid_q <= release_go_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_go_o) begin
      release_q <= release_i;
    end
  end

  // The release register still holds the release in the cycle after it, when
  // its entry is looked up for the fenced bit
  assign release_queue_o = release_q.op.queue;
  assign release_entry_o = release_q.dest_slot;

  // Show a release first, but keep showing whatever waits for the tracker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_release_q <= 1'b0;
    end else begin
      hold_q <= issue_valid_o && !issue_ready_i;
      hold_release_q <= show_release;
    end
  end

  // A released ring command may not pass an earlier command of its queue that
  // waits in the issue register, so that a queue issues in ring order
  // A released ring command lets its queue go on once the tracker takes it, so
  // that nothing later of the queue reaches this register before it
  assign release_resume_o = release_taken && !release_q.op.released;
  assign release_resume_queue_o = release_q.op.queue;

  assign release_behind = b_out_valid && !b_out.op.released && !release_q.op.released
                          && (b_out.op.queue == release_q.op.queue);
  assign show_release = hold_q ? hold_release_q : (release_valid_q && !release_behind);
  assign issue_valid_o = clk_en_i && (show_release ? release_valid_q : b_out_valid);
  assign issue_o = show_release ? release_q : b_out;
  assign b_out_ready = clk_en_i && issue_ready_i && !show_release;

  assign idle_o = !b_out_valid && !release_valid_q;

  `TRM_ASSERT_STABLE_VALID(IssueHeld_A, issue_valid_o, issue_ready_i, issue_o)
  `TRM_ASSERT(ReleaseShownHeld_A, (hold_q && hold_release_q) |-> release_valid_q)

endmodule
