// Ordering unit queue pick

`include "trm_assert.svh"

module trm_ordering_pick
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumQueues-1:0] request_i,
    input  logic                 advance_i,
    output logic                 valid_o,
    output logic [NumQueues-1:0] pick_o,
    output logic [   QueueW-1:0] queue_o
);

  // One round-robin pick over every queue is too deep for the clock, so the
  // pick goes round groups of 16 queues and round the members of each group
  localparam int unsigned GroupSize = (NumQueues < 16) ? NumQueues : 16;
  localparam int unsigned Groups = NumQueues / GroupSize;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned MemberW = $clog2(GroupSize);

  logic [Groups-1:0] group_request;
  // The group index is enough
  // verilator lint_off UNUSEDSIGNAL
  logic [Groups-1:0] group_pick;
  // verilator lint_on UNUSEDSIGNAL
  logic [GroupW-1:0] group_index;
  logic [Groups-1:0][GroupSize-1:0] group_member_pick;
  logic [Groups-1:0][MemberW-1:0] group_member_index;
  logic [GroupSize-1:0] member_pick;
  logic [MemberW-1:0] member_index;

  // Find the groups with a request
  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign group_request[g] = |request_i[g*GroupSize+:GroupSize];
  end

  trm_rr_arb #(
      .N(Groups)
  ) u_group (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_request),
      .advance_i  (advance_i),
      .gnt_o      (group_pick),
      .gnt_idx_o  (group_index),
      .gnt_valid_o(valid_o)
  );

  // Pick a member in every group, and take the granted group's
  for (genvar g = 0; g < Groups; g++) begin : g_member
    // The group's request is enough
    // verilator lint_off PINCONNECTEMPTY
    trm_rr_arb #(
        .N(GroupSize)
    ) u_member (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (request_i[g*GroupSize+:GroupSize]),
        .advance_i  (advance_i && (group_index == GroupW'(g))),
        .gnt_o      (group_member_pick[g]),
        .gnt_idx_o  (group_member_index[g]),
        .gnt_valid_o()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  assign member_pick  = group_member_pick[group_index];
  assign member_index = group_member_index[group_index];

  always_comb begin
    pick_o = '0;
    pick_o[32'(group_index)*GroupSize+:GroupSize] = member_pick;
  end

  if (Groups > 1) begin : g_groups
    assign queue_o = QueueW'({group_index, member_index});
  end else begin : g_one_group
    assign queue_o = QueueW'(member_index);
  end

  `TRM_ASSERT(PickOneHot_A, $onehot0(pick_o))
  `TRM_ASSERT(PickRequested_A, valid_o |-> |(pick_o & request_i))

endmodule
