// Two-level round-robin arbiter

`include "trm_assert.svh"

module trm_frontend_arb #(
    parameter int unsigned N = 256,
    parameter int unsigned GroupSize = 16,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            take_i,
    output logic            gnt_valid_o,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  localparam int unsigned Groups = N / GroupSize;
  localparam int unsigned MemberW = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  logic [Groups-1:0] group_req;
  logic [Groups-1:0] group_gnt;
  logic [GroupW-1:0] group_idx;
  logic [GroupSize-1:0] member_gnt[Groups];
  logic [MemberW-1:0] member_idx[Groups];

  // Pick one requester in every group
  for (genvar group = 0; group < Groups; group++) begin : g_group
    trm_rr_arb #(
        .N(GroupSize)
    ) u_member (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req_i[group*GroupSize+:GroupSize]),
        .advance_i  (take_i && group_gnt[group]),
        .gnt_o      (member_gnt[group]),
        .gnt_idx_o  (member_idx[group]),
        .gnt_valid_o(group_req[group])
    );

    assign gnt_o[group*GroupSize+:GroupSize] = group_gnt[group] ? member_gnt[group] : '0;
  end

  // Pick one group
  trm_rr_arb #(
      .N(Groups)
  ) u_group (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (group_req),
      .advance_i  (take_i),
      .gnt_o      (group_gnt),
      .gnt_idx_o  (group_idx),
      .gnt_valid_o(gnt_valid_o)
  );

  if (Groups > 1) begin : g_index
    assign gnt_idx_o = {group_idx, member_idx[group_idx]};
  end else begin : g_single
    assign gnt_idx_o = IdxW'(member_idx[0]);
    logic unused_group_idx;
    assign unused_group_idx = ^group_idx;
  end

  // Checks
  `TRM_ASSERT(GroupsDivide_A, (N % GroupSize) == 0)
  `TRM_ASSERT(TakeOnlyOnGrant_A, take_i |-> gnt_valid_o)
  `TRM_ASSERT(GrantOneHot_A, gnt_valid_o |-> $onehot(gnt_o))
  `TRM_ASSERT(GrantRequested_A, (gnt_o & ~req_i) == '0)
  `TRM_ASSERT(GrantIndex_A, gnt_valid_o |-> gnt_o[gnt_idx_o])

endmodule
