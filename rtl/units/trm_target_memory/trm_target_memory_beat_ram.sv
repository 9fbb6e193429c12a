// Beat buffer on one-port RAM rows of two beats

`include "trm_assert.svh"

module trm_target_memory_beat_ram
  import trm_pkg::*;
#(
    parameter  int unsigned Beats = 512,
    localparam int unsigned IdxW  = $clog2(Beats)
) (
    input logic clk_i,
    input logic rst_ni,

    // Beats written at consecutive addresses, at most one a cycle
    input logic             write_i,
    input logic [ IdxW-1:0] write_addr_i,
    input logic [DataW-1:0] write_data_i,

    // A read is taken with ready and its data follows in the next cycle
    input  logic             read_i,
    input  logic [ IdxW-1:0] read_addr_i,
    output logic             read_ready_o,
    output logic [DataW-1:0] read_data_o
);

  localparam int unsigned Rows = Beats / 2;
  localparam int unsigned RowW = IdxW - 1;

  if (Beats % 2 != 0 || Beats < 4) begin : g_beats
    $error("beat buffer of %0d beats is not a whole number of rows", Beats);
  end

  logic [RowW-1:0] write_row;
  logic [RowW-1:0] read_row;
  logic            write_odd;
  logic            read_odd;

  assign write_row = write_addr_i[IdxW-1:1];
  assign write_odd = write_addr_i[0];
  assign read_row  = read_addr_i[IdxW-1:1];
  assign read_odd  = read_addr_i[0];

  // Even beat waiting for its partner
  logic               even_valid_q;
  logic [   RowW-1:0] even_row_q;
  logic [  DataW-1:0] even_q;

  // Odd beat of a row whose write lost the port to a read. Its even half stays
  // in even_q for that cycle, because the next even beat lands at its end.
  logic               pend_valid_q;
  logic [   RowW-1:0] pend_row_q;
  logic [  DataW-1:0] pend_odd_q;

  // Odd half of the last row read, kept for the read of the next beat
  logic               cache_valid_q;
  logic [   RowW-1:0] cache_row_q;
  logic               cache_load_q;
  logic [  DataW-1:0] cache_odd_q;

  logic               even_hit;
  logic               cache_hit;
  logic               held;
  logic               ram_read;
  logic               ram_write;
  logic               direct_write;
  logic [   RowW-1:0] ram_row;
  logic [2*DataW-1:0] ram_wdata;
  logic [2*DataW-1:0] ram_rdata;
  logic [  DataW-1:0] cache_odd;
  logic [  DataW-1:0] held_data;

  logic               read_ram_q;
  logic               read_odd_q;
  logic [  DataW-1:0] held_data_q;

  // Serve a read from the flops where its beat is held. A beat of a pair
  // waiting for the port is read from the RAM a cycle later.
  assign even_hit = even_valid_q && (even_row_q == read_row) && !read_odd;
  assign cache_hit = cache_valid_q && (cache_row_q == read_row) && read_odd;
  assign held = even_hit || cache_hit;

  // A waiting write takes the port first, then a read, then a new write
  assign read_ready_o = held || !pend_valid_q;
  assign ram_read = read_i && !held && !pend_valid_q;
  assign direct_write = write_i && write_odd && !ram_read;
  assign ram_write = pend_valid_q || direct_write;
  assign ram_row = pend_valid_q ? pend_row_q : (ram_read ? read_row : write_row);
  assign ram_wdata = pend_valid_q ? {pend_odd_q, even_q} : {write_data_i, even_q};

  trm_ram_1p #(
      .Width(2 * DataW),
      .Depth(Rows)
  ) u_rows (
      .clk_i  (clk_i),
      .cs_i   (ram_read || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_row),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Pair the writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_valid_q <= 1'b0;
      pend_valid_q <= 1'b0;
    end else begin
      if (write_i) begin
        even_valid_q <= !write_odd;
      end
      pend_valid_q <= write_i && write_odd && ram_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i && !write_odd) begin
      even_q <= write_data_i;
      even_row_q <= write_row;
    end
    if (write_i && write_odd && ram_read) begin
      pend_odd_q <= write_data_i;
      pend_row_q <= write_row;
    end
  end

  // Keep the odd half of a row read, and drop it once its row is written again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= 1'b0;
      cache_load_q  <= 1'b0;
    end else begin
      cache_load_q <= ram_read;
      if (ram_read) begin
        cache_valid_q <= 1'b1;
      end else if (ram_write && (ram_row == cache_row_q)) begin
        cache_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      cache_row_q <= read_row;
    end
    if (cache_load_q) begin
      cache_odd_q <= ram_rdata[2*DataW-1:DataW];
    end
  end

  // Give the data a cycle later, from the RAM or from the flops
  assign cache_odd = cache_load_q ? ram_rdata[2*DataW-1:DataW] : cache_odd_q;

  assign held_data = even_hit ? even_q : cache_odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ram_q <= 1'b0;
    end else if (read_i && read_ready_o) begin
      read_ram_q <= ram_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      read_odd_q <= read_odd;
    end
    if (read_i && held) begin
      held_data_q <= held_data;
    end
  end

  assign read_data_o = !read_ram_q ? held_data_q
      : (read_odd_q ? ram_rdata[2*DataW-1:DataW] : ram_rdata[DataW-1:0]);

  // Checks
  `TRM_ASSERT(OddWriteCompletesRow_A,
              (write_i && write_odd) |-> (even_valid_q && (even_row_q == write_row)))
  `TRM_ASSERT(EvenWriteStartsRow_A, (write_i && !write_odd) |-> !even_valid_q)
  `TRM_ASSERT(PendingWriteAlone_A, pend_valid_q |-> !(write_i && write_odd))
  `TRM_ASSERT(OnePortAccess_A, !(ram_read && ram_write))
  `TRM_ASSERT(NoReadOfBeatBeingWritten_A, (read_i && write_i) |-> (read_addr_i != write_addr_i))
  `TRM_ASSERT_KNOWN(WriteKnown_A, write_i)
  `TRM_ASSERT_KNOWN(ReadKnown_A, read_i)

endmodule
