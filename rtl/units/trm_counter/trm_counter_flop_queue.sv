// Counter flop queue

`include "trm_assert.svh"

module trm_counter_flop_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);
  localparam logic [AddrWidth-1:0] LastEntry = AddrWidth'(Depth - 1);

  logic [Depth-1:0][Width-1:0] entry_q;
  logic [Depth-1:0] load;
  logic [AddrWidth-1:0] write_ptr_q;
  logic [AddrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  // Handshakes
  assign in_ready_o = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign out_data_o = entry_q[read_ptr_q];
  assign count_o = count_q;

  // Load one entry a cycle. The array is a packed vector, so that synthesis
  // keeps it in flops with load enables rather than taking it as a memory.
  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      load[i] = push && (write_ptr_q == AddrWidth'(i));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (load[i]) entry_q[i] <= in_data_i;
    end
  end

  // Move the pointers and the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // Checks
  `TRM_ASSERT(CountInRange_A, count_q <= FullCount)
  `TRM_ASSERT(PointersAgree_A, (count_q == '0) || (count_q == FullCount)
                               || (write_ptr_q != read_ptr_q))
  `TRM_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `TRM_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)

endmodule
