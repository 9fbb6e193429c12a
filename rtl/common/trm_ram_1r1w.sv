// Two-port RAM wrapper

`include "trm_assert.svh"

module trm_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    // Place the array in macros even at the flop limit or below it
    parameter bit Macro = 1'b0,
    // Arrays above this size go to macros when they are enabled
    parameter int unsigned FlopBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // A read of the address written in the same cycle returns the old data.
  // Callers that need the new data must forward it themselves.

  localparam int unsigned NumShapes = 3;

`ifdef TRM_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && (Macro || ((Width * Depth) > FlopBits));

  // Macro shapes
  function automatic int unsigned shape_words(int unsigned index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned shape_bits(int unsigned index);
    case (index)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Footprint of each macro with its placement halo, in square microns
  function automatic int unsigned shape_area(int unsigned index);
    case (index)
      0: return 465;
      1: return 396;
      default: return 210;
    endcase
  endfunction

  // Choose the shape of the least area, then of the fewest tiles
  function automatic int unsigned pick_shape(int unsigned width, int unsigned depth);
    int unsigned best_area = 0;
    int unsigned best_tiles = 0;
    int unsigned best = 0;
    for (int unsigned i = 0; i < NumShapes; i++) begin
      int unsigned columns = (width + shape_bits(i) - 1) / shape_bits(i);
      int unsigned rows = (depth + shape_words(i) - 1) / shape_words(i);
      int unsigned tiles = columns * rows;
      int unsigned area = tiles * shape_area(i);
      if (i == 0 || area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = i;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  if (UseMacros) begin : gen_macros
    localparam int unsigned Shape = pick_shape(Width, Depth);
    localparam int unsigned MacroWords = shape_words(Shape);
    localparam int unsigned MacroBits = shape_bits(Shape);
    localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
    localparam int unsigned Columns = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroBits;
    localparam int unsigned FullAddrWidth = MacroAddrWidth + RowWidth;

    logic [FullAddrWidth-1:0] full_waddr;
    logic [FullAddrWidth-1:0] full_raddr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] row_rdata[Rows];

    // Split the addresses into row and word
    assign full_waddr = FullAddrWidth'(waddr_i);
    assign full_raddr = FullAddrWidth'(raddr_i);
    assign write_row = (Rows > 1) ? full_waddr[FullAddrWidth-1:MacroAddrWidth] : '0;
    assign read_row = (Rows > 1) ? full_raddr[FullAddrWidth-1:MacroAddrWidth] : '0;
    assign padded_wdata = PaddedWidth'(wdata_i);

    logic [Rows-1:0] row_we;
    logic [Rows-1:0] row_re;

    // Enable only the macros of the addressed rows
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      assign row_we[r] = we_i && (write_row == RowWidth'(r));
      assign row_re[r] = re_i && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        trm_ram_1r1w_macro #(
            .Words(MacroWords),
            .Bits (MacroBits)
        ) u_tile (
            .clk_i  (clk_i),
            .we_i   (row_we[r]),
            .waddr_i(full_waddr[MacroAddrWidth-1:0]),
            .wdata_i(padded_wdata[c*MacroBits+:MacroBits]),
            .re_i   (row_re[r]),
            .raddr_i(full_raddr[MacroAddrWidth-1:0]),
            .rdata_o(row_rdata[r][c*MacroBits+:MacroBits])
        );
      end
    end

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // Padding bits above Width are read back unused
    // verilator lint_off UNUSEDSIGNAL
    logic [PaddedWidth-1:0] selected_rdata;
    // verilator lint_on UNUSEDSIGNAL
    // Row numbers past the last row read the row of the lower half that
    // shares their low bits, so that no value of the row register reads past
    // the end
    logic [PaddedWidth-1:0] row_table[1 << RowWidth];
    for (genvar r = 0; r < (1 << RowWidth); r++) begin : gen_read_row
      if (r < Rows) begin : gen_real
        assign row_table[r] = row_rdata[r];
      end else begin : gen_alias
        assign row_table[r] = row_rdata[r-(1<<(RowWidth-1))];
      end
    end
    assign selected_rdata = row_table[read_row_q];
    assign rdata_o = selected_rdata[Width-1:0];

    `TRM_ASSERT_CLK(OneRowWritten_A, $onehot0(row_we) && ((row_we != '0) == we_i), clk_i, 1'b1)
    `TRM_ASSERT_CLK(OneRowRead_A, $onehot0(row_re) && ((row_re != '0) == re_i), clk_i, 1'b1)

  end else begin : gen_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write port
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
    end

    // Read port, held between reads
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= storage_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Checks
  `TRM_ASSERT_CLK(WriteAddrInRange_A, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `TRM_ASSERT_CLK(ReadAddrInRange_A, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
