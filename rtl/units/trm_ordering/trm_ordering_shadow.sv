// Ordering unit reference counts

`include "trm_assert.svh"

module trm_ordering_shadow
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        retire_i,
    input trm_retire_t retire_data_i,

    // verilator lint_off UNUSEDSIGNAL
    input logic                      issue_i,
    input trm_op_t                   issue_op_i,
    input logic    [DestEntries-1:0] issue_sel_i,
    input logic    [  DestSlotW-1:0] issue_entry_i,

    input logic       release_i,
    input trm_issue_t release_issue_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic fence_i,
    input logic count_i,
    input logic count_select_i,

    input logic                     decide_valid_i,
    input count_t [QueueCounts-1:0] totals_i
);

  // Independent counts for the fence and retirement properties. An entry's
  // pre-fence number counts the operations issued to it before the queue's
  // latest fence and not yet retired. A retirement is taken off it first,
  // because while it is nonzero nothing later may have issued to the entry. A
  // parked operation counts as issued when it leaves its slot.
  count_t pre_fence[NumQueues][DestEntries];
  count_t since_fence[NumQueues][DestEntries];
  count_t outstanding[NumQueues][QueueCounts];
  logic retire_tracked;
  logic issue_here;
  logic release_here;
  logic issue_passes;
  logic release_passes;

  assign retire_tracked = retire_i && retire_data_i.tracked;
  assign issue_here = retire_tracked && (retire_data_i.queue == issue_op_i.queue)
                      && (retire_data_i.dest_slot == issue_entry_i);
  assign release_here = retire_tracked && (retire_data_i.queue == release_issue_i.op.queue)
                        && (retire_data_i.dest_slot == release_issue_i.dest_slot);
  assign issue_passes = issue_i && (|issue_sel_i)
                        && (pre_fence[issue_op_i.queue][issue_entry_i] > count_t'(issue_here));
  assign release_passes = release_i && release_issue_i.tracked
      && (pre_fence[release_issue_i.op.queue][release_issue_i.dest_slot] > count_t'(release_here));

  // The counts are updated in order within the cycle, so they use blocking
  // assignments
  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        for (int unsigned k = 0; k < QueueCounts; k++) begin
          outstanding[q][k] = '0;
        end
        for (int unsigned e = 0; e < DestEntries; e++) begin
          pre_fence[q][e]   = '0;
          since_fence[q][e] = '0;
        end
      end
    end else begin
      if (retire_tracked) begin
        if (pre_fence[retire_data_i.queue][retire_data_i.dest_slot] != '0) begin
          pre_fence[retire_data_i.queue][retire_data_i.dest_slot]--;
        end else begin
          since_fence[retire_data_i.queue][retire_data_i.dest_slot]--;
        end
      end
      if (issue_i && (|issue_sel_i)) begin
        since_fence[issue_op_i.queue][issue_entry_i]++;
      end
      if (release_i && release_issue_i.tracked) begin
        since_fence[release_issue_i.op.queue][release_issue_i.dest_slot]++;
      end
      if (fence_i) begin
        for (int unsigned e = 0; e < DestEntries; e++) begin
          pre_fence[issue_op_i.queue][e] += since_fence[issue_op_i.queue][e];
          since_fence[issue_op_i.queue][e] = '0;
        end
      end
      if (count_i) begin
        outstanding[issue_op_i.queue][count_select_i]++;
      end
      if (retire_i) begin
        outstanding[retire_data_i.queue][retire_data_i.count_select]--;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Nothing passes a fence to a fenced destination
  `TRM_ASSERT(NothingPassesFence_A, !issue_passes && !release_passes)

  // Every counted operation retires exactly once
  `TRM_ASSERT(RetireOnlyIssued_A,
              !retire_i || (outstanding[retire_data_i.queue][retire_data_i.count_select] != '0))
  `TRM_ASSERT(
      CountMatchesIssued_A,
      !decide_valid_i || ((totals_i[0] == outstanding[issue_op_i.queue][0]) && (totals_i[1] == outstanding[issue_op_i.queue][1])))


endmodule
