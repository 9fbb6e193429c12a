// Pseudo-two-port RAM wrapper

`include "trm_assert.svh"

module trm_ram_paired #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    // Arrays above this size go to macros when they are enabled
    parameter int unsigned FlopBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 read_valid_i,
    output logic                 read_ready_o,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o,

    input  logic                 write_valid_i,
    output logic                 write_ready_o,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i
);

  // Entries 2n and 2n+1 share a macro row. A read returns every write
  // accepted before it or in its own cycle, and its data is valid in the
  // cycle after the handshake only.

  localparam int unsigned Rows = Depth / 2;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowFlopBits = (Width * Depth > FlopBits) ? 0 : Width * Depth;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [1:0][Width-1:0] row_data_t;

  if (Depth % 2 != 0 || Depth < 4) begin : gen_bad_depth
    $error("trm_ram_paired needs an even depth of at least 4");
  end

  row_t read_row;
  logic read_half;
  row_t write_row;
  logic write_half;

  assign read_row   = row_t'(read_addr_i >> 1);
  assign read_half  = read_addr_i[0];
  assign write_row  = row_t'(write_addr_i >> 1);
  assign write_half = write_addr_i[0];

  // Pending row, collecting the writes of one row
  logic pending_valid_q;
  row_t pending_row_q;
  logic [1:0] pending_half_q;
  row_data_t pending_data_q;

  // Last row read from the macro, kept equal to the macro's contents
  logic held_valid_q;
  row_t held_row_q;
  row_data_t held_data_q;
  logic held_load_q;
  row_data_t held_data;

  row_data_t macro_rdata;

  assign held_data = held_load_q ? macro_rdata : held_data_q;

  // Decide what the write side needs from the macro
  logic pending_full;
  logic write_other_row;
  logic held_has_pending;
  logic flush_want;
  logic fetch_want;
  logic write_side_want;
  row_data_t merged;

  assign pending_full = pending_valid_q && (pending_half_q == 2'b11);
  assign write_other_row = write_valid_i && pending_valid_q && (write_row != pending_row_q);
  assign held_has_pending = held_valid_q && (held_row_q == pending_row_q);
  assign flush_want = pending_full || (write_other_row && held_has_pending);
  assign fetch_want = write_other_row && !pending_full && !held_has_pending;
  assign write_side_want = flush_want || fetch_want;

  // Fill a lone half from the held row
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      merged[h] = pending_half_q[h] ? pending_data_q[h] : held_data[h];
    end
  end

  // Decide whether the read needs the macro
  logic read_from_pending;
  logic read_from_held;
  logic read_want;

  assign read_from_pending = pending_valid_q && (pending_row_q == read_row)
      && pending_half_q[read_half];
  assign read_from_held = held_valid_q && (held_row_q == read_row);
  assign read_want = read_valid_i && !read_from_pending && !read_from_held;

  // A full row with no write behind it is written only in a free cycle.
  // Otherwise the sides alternate when both need the macro, so that a stream
  // each way falls into step with one macro access per cycle. The flush after
  // a fetch goes first, because a read in between would replace the held row.
  logic write_turn_q;
  logic fetched_q;
  logic grant_read;
  logic grant_write_side;
  logic flush;
  logic fetch;

  assign grant_read = read_want && (!write_other_row || (!write_turn_q && !fetched_q));
  assign grant_write_side = write_side_want && !grant_read;
  assign flush = grant_write_side && flush_want;
  assign fetch = grant_write_side && fetch_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
      fetched_q <= 1'b0;
    end else begin
      fetched_q <= fetch;
      if (read_want && write_other_row) begin
        write_turn_q <= grant_read;
      end
    end
  end

  // Handshakes
  assign read_ready_o = read_valid_i && (!read_want || grant_read);
  assign write_ready_o = write_valid_i
      && (!pending_valid_q || (write_row == pending_row_q) || flush);

  // Collect the writes of one row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      pending_half_q  <= '0;
    end else if (write_ready_o && (flush || !pending_valid_q)) begin
      pending_valid_q <= 1'b1;
      pending_half_q  <= write_half ? 2'b10 : 2'b01;
    end else if (write_ready_o) begin
      pending_half_q[write_half] <= 1'b1;
    end else if (flush) begin
      pending_valid_q <= 1'b0;
      pending_half_q  <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_ready_o) begin
      pending_row_q <= write_row;
      pending_data_q[write_half] <= write_data_i;
    end
  end

  // Keep the last row read, and the rows written over it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_load_q  <= 1'b0;
    end else begin
      held_load_q <= grant_read || fetch;
      if (grant_read || fetch) begin
        held_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_read) begin
      held_row_q <= read_row;
    end else if (fetch) begin
      held_row_q <= pending_row_q;
    end
    if (flush && held_has_pending) begin
      held_data_q <= merged;
    end else if (held_load_q) begin
      held_data_q <= macro_rdata;
    end
  end

  // One macro access per cycle
  logic macro_cs;
  row_t macro_row;

  assign macro_cs  = grant_read || grant_write_side;
  assign macro_row = grant_read ? read_row : pending_row_q;

  trm_ram_1p #(
      .Width       (2 * Width),
      .Depth       (Rows),
      .FlopBits    (RowFlopBits),
      .FewestMacros(1'b1)
  ) u_rows (
      .clk_i  (clk_i),
      .cs_i   (macro_cs),
      .we_i   (flush),
      .addr_i (macro_row),
      .wdata_i(merged),
      .rdata_o(macro_rdata)
  );

  // Forward data that the macro does not hold yet
  logic forward_valid_q;
  logic [Width-1:0] forward_data_q;
  logic data_half_q;
  logic from_write;
  logic [Width-1:0] forward_data;

  assign from_write = write_ready_o && (write_addr_i == read_addr_i);

  always_comb begin
    if (from_write) begin
      forward_data = write_data_i;
    end else if (read_from_pending) begin
      forward_data = pending_data_q[read_half];
    end else begin
      forward_data = held_data[read_half];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
    end else if (read_ready_o) begin
      forward_valid_q <= !grant_read || from_write || read_from_pending;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_ready_o) begin
      data_half_q <= read_half;
    end
    if (read_ready_o && (!grant_read || from_write || read_from_pending)) begin
      forward_data_q <= forward_data;
    end
  end

  assign read_data_o = forward_valid_q ? forward_data_q : macro_rdata[data_half_q];

  // Checks
  `TRM_ASSERT_STABLE_VALID(ReadHeld_A, read_valid_i, read_ready_o, read_addr_i)
  `TRM_ASSERT_STABLE_VALID(WriteHeld_A, write_valid_i, write_ready_o, {write_addr_i, write_data_i})
  `TRM_ASSERT(ReadAddrInRange_A, read_valid_i |-> (32'(read_addr_i) < Depth))
  `TRM_ASSERT(WriteAddrInRange_A, write_valid_i |-> (32'(write_addr_i) < Depth))
  `TRM_ASSERT(OneSideWants_A, !(flush_want && fetch_want))
  `TRM_ASSERT(PendingHasHalf_A, pending_valid_q == (pending_half_q != '0))
  `TRM_ASSERT(FetchThenFlush_A, (fetch && write_valid_i) |=> (!write_valid_i || flush_want))

endmodule
