// RAM FIFO

`include "trm_assert.svh"

module trm_fifo_ram #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    // Arrays above this size go to macros when they are enabled
    parameter int unsigned FlopBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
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

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  // The output buffer has two slots. A slot is allocated in order when a word
  // is bypassed or read from the RAM, and a read's word is shown from the RAM
  // output until it lands, so every allocated slot is valid the next cycle.
  localparam int unsigned Slots = 2;
  localparam logic [1:0] SlotsFull = 2'(Slots);

  logic push, pop;
  logic [CountWidth-1:0] count_q, count_d;
  logic ready_q;

  // RAM pointers carry one extra wrap bit
  logic [AddrWidth:0] ram_write_ptr_q, ram_write_ptr_d;
  logic [AddrWidth:0] ram_read_ptr_q, ram_read_ptr_d;
  logic ram_empty, ram_write, ram_read;
  logic [Width-1:0] ram_rdata;

  logic [Width-1:0] slot_q[Slots];
  logic [1:0] allocated_q, allocated_d;
  logic head_q, head_d;
  logic tail_q, tail_d;
  logic pending_q;
  logic pending_slot_q;
  logic room, bypass, allocate, land;

  // Handshakes
  assign in_ready_o = ready_q;
  assign push = in_valid_i && ready_q;
  assign out_valid_o = (allocated_q != '0);
  assign pop = out_valid_o && out_ready_i;
  assign count_o = count_q;

  // Show a word still on the RAM output
  assign out_data_o = (pending_q && (pending_slot_q == head_q)) ? ram_rdata : slot_q[head_q];

  // Bypass the RAM while it is empty, else prefetch from it
  assign ram_empty = (ram_write_ptr_q == ram_read_ptr_q);

  // The pop is left out of the room check so that out_ready_i does not reach
  // the RAM read enable. A read's word is shown the next cycle, so one slot
  // still keeps a stream at one word per cycle.
  assign room = (allocated_q != SlotsFull);
  assign bypass = push && ram_empty && room && !flush_i;
  assign ram_write = push && !bypass && !flush_i;
  assign ram_read = !ram_empty && room && !flush_i;
  assign allocate = bypass || ram_read;

  // Land a read unless it leaves in the same cycle
  assign land = pending_q && !flush_i && !(pop && (pending_slot_q == head_q));

  always_comb begin
    count_d = count_q;
    ram_write_ptr_d = ram_write_ptr_q;
    ram_read_ptr_d = ram_read_ptr_q;
    allocated_d = allocated_q;
    head_d = head_q;
    tail_d = tail_q;
    if (flush_i) begin
      count_d = '0;
      ram_write_ptr_d = '0;
      ram_read_ptr_d = '0;
      allocated_d = '0;
      head_d = 1'b0;
      tail_d = 1'b0;
    end else begin
      if (push && !pop) begin
        count_d = count_q + 1'b1;
      end else if (pop && !push) begin
        count_d = count_q - 1'b1;
      end
      if (ram_write) begin
        ram_write_ptr_d = ram_write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        ram_read_ptr_d = ram_read_ptr_q + 1'b1;
      end
      if (allocate) begin
        tail_d = !tail_q;
      end
      if (pop) begin
        head_d = !head_q;
      end
      if (allocate && !pop) begin
        allocated_d = allocated_q + 1'b1;
      end else if (pop && !allocate) begin
        allocated_d = allocated_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b0;
      ram_write_ptr_q <= '0;
      ram_read_ptr_q <= '0;
      allocated_q <= '0;
      head_q <= 1'b0;
      tail_q <= 1'b0;
      pending_q <= 1'b0;
      pending_slot_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= (count_d != FullCount);
      ram_write_ptr_q <= ram_write_ptr_d;
      ram_read_ptr_q <= ram_read_ptr_d;
      allocated_q <= allocated_d;
      head_q <= head_d;
      tail_q <= tail_d;
      pending_q <= ram_read;
      if (ram_read) begin
        pending_slot_q <= tail_q;
      end
    end
  end

  // Load slots from the bypass or a landing read
  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    logic bypass_here;
    logic land_here;
    assign bypass_here = bypass && (tail_q == 1'(s));
    assign land_here   = land && (pending_slot_q == 1'(s));

    always_ff @(posedge clk_i) begin
      if (bypass_here) begin
        slot_q[s] <= in_data_i;
      end else if (land_here) begin
        slot_q[s] <= ram_rdata;
      end
    end
  end

  trm_ram_1r1w #(
      .Width   (Width),
      .Depth   (Depth),
      .FlopBits(FlopBits)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(ram_write_ptr_q[AddrWidth-1:0]),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(ram_read_ptr_q[AddrWidth-1:0]),
      .rdata_o(ram_rdata)
  );

  // Checks
`ifndef SYNTHESIS
  logic output_stalled;
  assign output_stalled = out_valid_o && !out_ready_i && !flush_i;

  logic [AddrWidth:0] ram_count;
  assign ram_count = ram_write_ptr_q - ram_read_ptr_q;
`endif

  `TRM_ASSERT(DepthPowerOfTwo_A, (Depth & (Depth - 1)) == 0)
  `TRM_ASSERT(NoPushWhenFull_A, push |-> (count_q != FullCount))
  `TRM_ASSERT(NoPopWhenEmpty_A, pop |-> (count_q != '0))
  // verilator lint_off CMPCONST
  `TRM_ASSERT(CountInRange_A, count_q <= FullCount)
  // verilator lint_on CMPCONST
  `TRM_ASSERT(CountAddsUp_A, 32'(count_q) == 32'(ram_count) + 32'(allocated_q))
  `TRM_ASSERT(ValidMatchesCount_A, out_valid_o == (count_q != '0))
  `TRM_ASSERT(SlotsInRange_A, allocated_q <= SlotsFull)
  `TRM_ASSERT(RamOnlyBehindSlots_A, !ram_empty |-> (allocated_q != '0))
  `TRM_ASSERT(NoBypassAroundRam_A, bypass |-> (ram_empty && !ram_read))
  `TRM_ASSERT(OutputHeld_A, output_stalled |=> (out_valid_o && $stable(out_data_o)))
  `TRM_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `TRM_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)
  `TRM_ASSERT_KNOWN(FlushKnown_A, flush_i)

endmodule
