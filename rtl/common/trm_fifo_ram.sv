// RAM FIFO

`include "trm_assert.svh"

module trm_fifo_ram #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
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

  // Output buffer of two entries
  localparam int unsigned BufferDepth = 2;

  logic [CountWidth-1:0] count_q, count_d;
  logic push, pop;

  // RAM pointers carry one extra wrap bit
  logic [AddrWidth:0] ram_write_ptr_q, ram_write_ptr_d;
  logic [AddrWidth:0] ram_read_ptr_q, ram_read_ptr_d;
  logic ram_empty, ram_write, ram_read;
  logic [Width-1:0] ram_rdata;

  logic read_pending_q, read_pending_d;

  logic [Width-1:0] buffer_q[BufferDepth];
  logic [1:0] buffer_count_q, buffer_count_d;
  logic buffer_write_sel_q, buffer_write_sel_d;
  logic buffer_read_sel_q, buffer_read_sel_d;
  logic buffer_write;
  logic [Width-1:0] buffer_wdata;
  logic buffer_has_room, bypass;

  // Handshakes
  assign in_ready_o = (count_q != FullCount);
  assign out_valid_o = (buffer_count_q != '0);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign out_data_o = buffer_q[buffer_read_sel_q];
  assign count_o = count_q;

  // Send a push straight to the buffer while nothing older sits in the RAM
  assign ram_empty = (ram_write_ptr_q == ram_read_ptr_q);
  assign buffer_has_room = (buffer_count_q != 2'(BufferDepth)) || pop;
  assign bypass = push && ram_empty && !read_pending_q && buffer_has_room;
  assign ram_write = push && !bypass && !flush_i;

  // Prefetch when the buffer can take the word a cycle later. This cycle's pop
  // is counted so that two entries sustain one word per cycle.
  assign ram_read = !ram_empty && !flush_i &&
      ((3'(buffer_count_q) + 3'(read_pending_q)) < (3'(BufferDepth) + 3'(pop)));

  // Fill the buffer from the RAM or the bypass
  assign buffer_write = (read_pending_q || bypass) && !flush_i;
  assign buffer_wdata = read_pending_q ? ram_rdata : in_data_i;

  always_comb begin
    count_d = count_q;
    ram_write_ptr_d = ram_write_ptr_q;
    ram_read_ptr_d = ram_read_ptr_q;
    read_pending_d = ram_read;
    buffer_count_d = buffer_count_q;
    buffer_write_sel_d = buffer_write_sel_q;
    buffer_read_sel_d = buffer_read_sel_q;
    if (flush_i) begin
      count_d = '0;
      ram_write_ptr_d = '0;
      ram_read_ptr_d = '0;
      buffer_count_d = '0;
      buffer_write_sel_d = 1'b0;
      buffer_read_sel_d = 1'b0;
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
      if (buffer_write) begin
        buffer_write_sel_d = !buffer_write_sel_q;
      end
      if (pop) begin
        buffer_read_sel_d = !buffer_read_sel_q;
      end
      if (buffer_write && !pop) begin
        buffer_count_d = buffer_count_q + 1'b1;
      end else if (pop && !buffer_write) begin
        buffer_count_d = buffer_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ram_write_ptr_q <= '0;
      ram_read_ptr_q <= '0;
      read_pending_q <= 1'b0;
      buffer_count_q <= '0;
      buffer_write_sel_q <= 1'b0;
      buffer_read_sel_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ram_write_ptr_q <= ram_write_ptr_d;
      ram_read_ptr_q <= ram_read_ptr_d;
      read_pending_q <= read_pending_d;
      buffer_count_q <= buffer_count_d;
      buffer_write_sel_q <= buffer_write_sel_d;
      buffer_read_sel_q <= buffer_read_sel_d;
    end
  end

  // Load buffer entries on writes only
  always_ff @(posedge clk_i) begin
    if (buffer_write) begin
      buffer_q[buffer_write_sel_q] <= buffer_wdata;
    end
  end

  trm_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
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
  logic [CountWidth-1:0] ram_count;
  assign ram_count = CountWidth'(ram_write_ptr_q - ram_read_ptr_q);

  `TRM_ASSERT(DepthPowerOfTwo_A, (Depth & (Depth - 1)) == 0)
  `TRM_ASSERT(NoPushWhenFull_A, push |-> (count_q != FullCount))
  `TRM_ASSERT(NoPopWhenEmpty_A, pop |-> (count_q != '0))
  // verilator lint_off CMPCONST
  `TRM_ASSERT(CountInRange_A, count_q <= FullCount)
  // verilator lint_on CMPCONST
  `TRM_ASSERT(CountAddsUp_A,
              32'(count_q) == 32'(ram_count) + 32'(read_pending_q) + 32'(buffer_count_q))
  `TRM_ASSERT(BufferInRange_A, buffer_count_q <= 2'(BufferDepth))
  `TRM_ASSERT(NoBufferOverflow_A, (buffer_write && !pop) |-> (buffer_count_q != 2'(BufferDepth)))
  `TRM_ASSERT(OutputHeld_A, (out_valid_o && !out_ready_i && !flush_i) |=> (out_valid_o && $stable
                            (out_data_o)))
  `TRM_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `TRM_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)
  `TRM_ASSERT_KNOWN(FlushKnown_A, flush_i)

endmodule
