// Atomic cache replacement order

`include "trm_assert.svh"

module trm_atomic_lru #(
    parameter  int unsigned NumLines = 64,
    localparam int unsigned IndexW   = (NumLines > 1) ? $clog2(NumLines) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lines used this cycle, the second one more recently
    input logic              first_valid_i,
    input logic [IndexW-1:0] first_line_i,
    input logic              second_valid_i,
    input logic [IndexW-1:0] second_line_i,

    // Least recently used line among the candidates, one-hot or zero
    input  logic [NumLines-1:0] candidate_i,
    output logic [NumLines-1:0] oldest_o
);

  // Bit [i][j] with i < j is set when line i was used less recently than line j
  logic [NumLines-1:0][NumLines-1:0] older_q;
  logic [NumLines-1:0][NumLines-1:0] older_d;
  logic [NumLines-1:0][NumLines-1:0] older;

  // Expand the upper triangle into the full order
  always_comb begin
    for (int unsigned i = 0; i < NumLines; i++) begin
      for (int unsigned j = 0; j < NumLines; j++) begin
        if (i < j) begin
          older[i][j] = older_q[i][j];
        end else if (i > j) begin
          older[i][j] = !older_q[j][i];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  // Make each used line the most recent, the second one last
  always_comb begin
    older_d = older_q;
    for (int unsigned i = 0; i < NumLines; i++) begin
      for (int unsigned j = i + 1; j < NumLines; j++) begin
        if (first_valid_i && first_line_i == IndexW'(i)) begin
          older_d[i][j] = 1'b0;
        end
        if (first_valid_i && first_line_i == IndexW'(j)) begin
          older_d[i][j] = 1'b1;
        end
        if (second_valid_i && second_line_i == IndexW'(i)) begin
          older_d[i][j] = 1'b0;
        end
        if (second_valid_i && second_line_i == IndexW'(j)) begin
          older_d[i][j] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumLines; i++) begin
        for (int unsigned j = 0; j < NumLines; j++) begin
          older_q[i][j] <= (i < j);
        end
      end
    end else if (first_valid_i || second_valid_i) begin
      older_q <= older_d;
    end
  end

  // A candidate is the oldest when it is older than every other candidate
  always_comb begin
    for (int unsigned i = 0; i < NumLines; i++) begin
      oldest_o[i] = candidate_i[i];
      for (int unsigned j = 0; j < NumLines; j++) begin
        if (j != i && candidate_i[j] && !older[i][j]) begin
          oldest_o[i] = 1'b0;
        end
      end
    end
  end

  // Checks
  `TRM_ASSERT(OneOldest_A, $onehot0(oldest_o) && ((oldest_o != '0) == (candidate_i != '0)))
  `TRM_ASSERT(OldestIsCandidate_A, (oldest_o & ~candidate_i) == '0)

endmodule
