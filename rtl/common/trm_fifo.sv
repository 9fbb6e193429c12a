// Flop FIFO

`include "trm_assert.svh"

module trm_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [Width-1:0] storage_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q, write_ptr_d;
  logic [PtrWidth-1:0] read_ptr_q, read_ptr_d;
  logic [CountWidth-1:0] count_q, count_d;
  logic [CountWidth-1:0] count_plus, count_minus;
  logic push, pop;
  logic ready_q, ready_d;

  // Handshakes, with ready low until the first edge after reset
  assign in_ready_o = ready_q;
  assign out_valid_o = (count_q != '0);
  assign push = in_valid_i && ready_q;
  assign pop = out_valid_o && out_ready_i;
  // Read only entries that exist
  // With a depth that is not a power of two, pointer values past the last
  // entry read the entry of the lower half that shares their low bits, so
  // that no pointer value reads past the end.
  if (Depth == (1 << PtrWidth)) begin : gen_read_all
    assign out_data_o = storage_q[read_ptr_q];
  end else begin : gen_read_part
    localparam int unsigned Half = 1 << (PtrWidth - 1);
    logic [Width-1:0] read_table[1 << PtrWidth];
    for (genvar e = 0; e < (1 << PtrWidth); e++) begin : gen_entry
      if (e < Depth) begin : gen_real
        assign read_table[e] = storage_q[e];
      end else begin : gen_alias
        assign read_table[e] = storage_q[e-Half];
      end
    end
    assign out_data_o = read_table[read_ptr_q];
  end
  assign count_o = count_q;

  // Advance pointers and count
  // The sums come from the register alone, so that a late pop only selects
  assign count_plus  = count_q + 1'b1;
  assign count_minus = count_q - 1'b1;

  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    count_d = count_q;
    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d = '0;
      count_d = '0;
    end else begin
      if (push) begin
        write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_d = count_plus;
      end else if (pop && !push) begin
        count_d = count_minus;
      end
    end
  end

  // Decide the next ready from compares of the register, not from the sum
  always_comb begin
    if (flush_i) begin
      ready_d = 1'b1;
    end else if (push && !pop) begin
      ready_d = (count_q != FullCount - 1'b1);
    end else if (pop && !push) begin
      ready_d = 1'b1;
    end else begin
      ready_d = (count_q != FullCount);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
      ready_q <= ready_d;
    end
  end

  // Write storage on push only
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic output_stalled;
  assign output_stalled = out_valid_o && !out_ready_i && !flush_i;
`endif

  `TRM_ASSERT(NoPushWhenFull_A, push |-> (count_q != FullCount))
  `TRM_ASSERT(ReadyOnlyWithRoom_A, ready_q |-> (count_q != FullCount))
  `TRM_ASSERT(NoPopWhenEmpty_A, pop |-> (count_q != '0))
  // verilator lint_off CMPCONST
  `TRM_ASSERT(CountInRange_A, count_q <= FullCount)
  // verilator lint_on CMPCONST
  `TRM_ASSERT(PointersMatchCount_A,
              ((count_q == '0) || (count_q == FullCount)) == (write_ptr_q == read_ptr_q))
  `TRM_ASSERT(OutputHeld_A, output_stalled |=> (out_valid_o && $stable(out_data_o)))
  `TRM_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `TRM_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)
  `TRM_ASSERT_KNOWN(FlushKnown_A, flush_i)

endmodule
