// Round-robin arbiter

`include "trm_assert.svh"

module trm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                advance_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    output logic                gnt_valid_o
);

  logic [N-1:0] mask_q, mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  // Pick the lowest request above the last grant, else the lowest overall
  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt = req_i & (~req_i + 1'b1);
  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign gnt_valid_o = (req_i != '0);

  // Encode the grant
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IdxWidth'(i);
      end
    end
  end

  // Move priority past the taken grant
  assign mask_d = ~(gnt_o | (gnt_o - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && gnt_valid_o) begin
      mask_q <= mask_d;
    end
  end

  // Checks
  `TRM_ASSERT(GrantOneHot_A, gnt_valid_o |-> $onehot(gnt_o))
  `TRM_ASSERT(GrantOnlyRequested_A, (gnt_o & ~req_i) == '0)
  `TRM_ASSERT(NoGrantWithoutRequest_A, !gnt_valid_o |-> (gnt_o == '0))
  `TRM_ASSERT(GrantIndexMatches_A, gnt_valid_o |-> gnt_o[gnt_idx_o])
  `TRM_ASSERT(AdvanceOnlyOnGrant_A, advance_i |-> gnt_valid_o)
  `TRM_ASSERT_KNOWN(ReqKnown_A, req_i)
  `TRM_ASSERT_KNOWN(AdvanceKnown_A, advance_i)

endmodule
