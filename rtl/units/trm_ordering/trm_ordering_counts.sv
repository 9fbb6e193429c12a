// Ordering unit issued and retired counts

`include "trm_assert.svh"

module trm_ordering_counts
  import trm_pkg::*;
  import trm_ordering_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // destination table of the queue for the decision stage
    input  logic                  read_i,
    input  logic     [QueueW-1:0] read_queue_i,
    output table_t                table_o,
    output numbers_t              retired_o,

    // operation counted by the decision stage
    input logic                write_i,
    input logic   [QueueW-1:0] write_queue_i,
    input table_t              write_data_i,

    // tracker completion taken
    input logic                 retire_i,
    input logic [   QueueW-1:0] retire_queue_i,
    input logic                 retire_tracked_i,
    input logic [DestSlotW-1:0] retire_entry_i,
    input logic                 retire_select_i,

    // retirement in completion stage 1
    output logic                 c1_valid_o,
    output logic [   QueueW-1:0] c1_queue_o,
    output logic                 c1_tracked_o,
    output logic [DestSlotW-1:0] c1_entry_o,
    output logic                 c1_select_o,

    // count select and wait flags of the queue in the decision stage
    input  logic [QueueW-1:0] flag_queue_i,
    output logic              select_o,
    output logic              fence_switched_o,
    output logic              head_done_o,
    input  logic              switch_i,
    input  logic              switch_fence_i,
    input  logic              head_clear_i,

    // a blocked wait that switched counts has drained
    input logic              drained_i,
    input logic [QueueW-1:0] drained_queue_i
);

  table_t table_rdata;
  numbers_t retired_rdata;
  logic c1_valid_q;
  logic [QueueW-1:0] c1_queue_q;
  logic c1_tracked_q;
  logic [DestSlotW-1:0] c1_entry_q;
  logic c1_select_q;
  numbers_t c1_wdata;

  // ---------------------------------------------------------------------------
  // Table read
  // ---------------------------------------------------------------------------

  trm_ram_1r1w #(
      .Width($bits(table_t)),
      .Depth(NumQueues)
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (write_i),
      .waddr_i(write_queue_i),
      .wdata_i(write_data_i),
      .re_i   (read_i),
      .raddr_i(read_queue_i),
      .rdata_o(table_rdata)
  );

  trm_ram_1r1w #(
      .Width($bits(numbers_t)),
      .Depth(NumQueues)
  ) u_retired_issue (
      .clk_i  (clk_i),
      .we_i   (c1_valid_q),
      .waddr_i(c1_queue_q),
      .wdata_i(c1_wdata),
      .re_i   (read_i),
      .raddr_i(read_queue_i),
      .rdata_o(retired_rdata)
  );

  // Queues never written since reset read as zero, because the RAMs are not
  // cleared
  logic [NumQueues-1:0] table_written_q;
  logic [NumQueues-1:0] retired_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_written_q   <= '0;
      retired_written_q <= '0;
    end else begin
      if (write_i) begin
        table_written_q[write_queue_i] <= 1'b1;
      end
      if (c1_valid_q) begin
        retired_written_q[c1_queue_q] <= 1'b1;
      end
    end
  end

  // Forward the writes that land in the cycle of the read
  logic table_fwd_q;
  table_t table_fwd_data_q;
  logic table_known_q;
  logic retired_fwd_q;
  numbers_t retired_fwd_data_q;
  logic retired_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_fwd_q <= 1'b0;
      table_known_q <= 1'b0;
      retired_fwd_q <= 1'b0;
      retired_known_q <= 1'b0;
    end else if (read_i) begin
      table_fwd_q <= write_i && (write_queue_i == read_queue_i);
      table_known_q <= table_written_q[read_queue_i];
      retired_fwd_q <= c1_valid_q && (c1_queue_q == read_queue_i);
      retired_known_q <= retired_written_q[read_queue_i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i && write_i && (write_queue_i == read_queue_i)) begin
      table_fwd_data_q <= write_data_i;
    end
    if (read_i && c1_valid_q && (c1_queue_q == read_queue_i)) begin
      retired_fwd_data_q <= c1_wdata;
    end
  end

  always_comb begin
    if (table_fwd_q) begin
      table_o = table_fwd_data_q;
    end else if (table_known_q) begin
      table_o = table_rdata;
    end else begin
      table_o = '0;
    end
    if (retired_fwd_q) begin
      retired_o = retired_fwd_data_q;
    end else if (retired_known_q) begin
      retired_o = retired_rdata;
    end else begin
      retired_o = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------

  numbers_t retired_cpl_rdata;
  numbers_t c1_fwd_data_q;
  numbers_t c1_base;
  logic c1_fwd_q;
  logic c1_known_q;

  trm_ram_1r1w #(
      .Width($bits(numbers_t)),
      .Depth(NumQueues)
  ) u_retired_cpl (
      .clk_i  (clk_i),
      .we_i   (c1_valid_q),
      .waddr_i(c1_queue_q),
      .wdata_i(c1_wdata),
      .re_i   (retire_i),
      .raddr_i(retire_queue_i),
      .rdata_o(retired_cpl_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_fwd_q   <= 1'b0;
      c1_known_q <= 1'b0;
    end else begin
      c1_valid_q <= retire_i;
      if (retire_i) begin
        c1_fwd_q   <= c1_valid_q && (c1_queue_q == retire_queue_i);
        c1_known_q <= retired_written_q[retire_queue_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_i) begin
      c1_queue_q   <= retire_queue_i;
      c1_tracked_q <= retire_tracked_i;
      c1_entry_q   <= retire_entry_i;
      c1_select_q  <= retire_select_i;
      if (c1_valid_q && (c1_queue_q == retire_queue_i)) begin
        c1_fwd_data_q <= c1_wdata;
      end
    end
  end

  // Retire one operation of the queue and of its entry
  always_comb begin
    if (c1_fwd_q) begin
      c1_base = c1_fwd_data_q;
    end else if (c1_known_q) begin
      c1_base = retired_cpl_rdata;
    end else begin
      c1_base = '0;
    end
  end

  always_comb begin
    c1_wdata = c1_base;
    c1_wdata.total[c1_select_q] = c1_base.total[c1_select_q] + 1'b1;
    if (c1_tracked_q) begin
      c1_wdata.entry[c1_entry_q] = c1_base.entry[c1_entry_q] + 1'b1;
    end
  end

  assign c1_valid_o   = c1_valid_q;
  assign c1_queue_o   = c1_queue_q;
  assign c1_tracked_o = c1_tracked_q;
  assign c1_entry_o   = c1_entry_q;
  assign c1_select_o  = c1_select_q;

  // ---------------------------------------------------------------------------
  // Count select and wait flags
  // ---------------------------------------------------------------------------

  logic [NumQueues-1:0] select_q;
  logic [NumQueues-1:0] fence_switched_q;
  logic [NumQueues-1:0] head_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
      fence_switched_q <= '0;
      head_done_q <= '0;
    end else begin
      if (switch_i) begin
        select_q[flag_queue_i] <= !select_q[flag_queue_i];
        fence_switched_q[flag_queue_i] <= switch_fence_i;
      end
      if (head_clear_i) begin
        head_done_q[flag_queue_i] <= 1'b0;
      end
      if (drained_i) begin
        head_done_q[drained_queue_i] <= 1'b1;
      end
    end
  end

  assign select_o = select_q[flag_queue_i];
  assign fence_switched_o = fence_switched_q[flag_queue_i];
  assign head_done_o = head_done_q[flag_queue_i];

  `TRM_ASSERT(ReadWhileKnown_A, read_i |-> !$isunknown(read_queue_i))

endmodule
