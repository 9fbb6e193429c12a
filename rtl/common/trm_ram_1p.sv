// One-port RAM wrapper

`include "trm_assert.svh"

module trm_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    // Arrays above this size go to macros when they are enabled
    parameter int unsigned FlopBits = 4096,
    // Choose the shape of the fewest macros, then of the least area
    parameter bit FewestMacros = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 cs_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Read data is undefined after a write, because the macro output is not
  // specified then. It holds while cs_i is low.

  localparam int unsigned NumShapes = 15;

`ifdef TRM_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && ((Width * Depth) > FlopBits);

  // Macro shapes
  function automatic int unsigned shape_words(int unsigned index);
    case (index)
      0: return 256;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 2048;
      6: return 128;
      7: return 64;
      8: return 64;
      9: return 64;
      10: return 64;
      11: return 64;
      12: return 64;
      13: return 32;
      default: return 512;
    endcase
  endfunction

  function automatic int unsigned shape_bits(int unsigned index);
    case (index)
      0: return 256;
      1: return 128;
      2: return 64;
      3: return 34;
      4: return 32;
      5: return 39;
      6: return 64;
      7: return 256;
      8: return 28;
      9: return 25;
      10: return 22;
      11: return 21;
      12: return 20;
      13: return 46;
      default: return 8;
    endcase
  endfunction

  // Footprint of each macro with its placement halo, in square microns
  function automatic int unsigned shape_area(int unsigned index);
    case (index)
      0: return 3278;
      1: return 1823;
      2: return 953;
      3: return 595;
      4: return 569;
      5: return 4151;
      6: return 530;
      7: return 1892;
      8: return 186;
      9: return 171;
      10: return 150;
      11: return 145;
      12: return 142;
      13: return 153;
      default: return 376;
    endcase
  endfunction

  // Choose the shape of the least area, then of the fewest tiles, or the
  // other way round
  function automatic int unsigned pick_shape(int unsigned width, int unsigned depth);
    int unsigned best_area = 0;
    int unsigned best_tiles = 0;
    int unsigned best = 0;
    for (int unsigned i = 0; i < NumShapes; i++) begin
      int unsigned columns = (width + shape_bits(i) - 1) / shape_bits(i);
      int unsigned rows = (depth + shape_words(i) - 1) / shape_words(i);
      int unsigned tiles = columns * rows;
      int unsigned area = tiles * shape_area(i);
      bit by_area = (area < best_area) || (area == best_area && tiles < best_tiles);
      bit by_tiles = (tiles < best_tiles) || (tiles == best_tiles && area < best_area);
      if (i == 0 || (FewestMacros ? by_tiles : by_area)) begin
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

    logic [FullAddrWidth-1:0] full_addr;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] row_rdata[Rows];

    // Split the address into row and word
    assign full_addr = FullAddrWidth'(addr_i);
    assign macro_addr = full_addr[MacroAddrWidth-1:0];
    assign row = (Rows > 1) ? full_addr[FullAddrWidth-1:MacroAddrWidth] : '0;
    assign padded_wdata = PaddedWidth'(wdata_i);

    logic [Rows-1:0] row_ce;

    // Select only the macros of the addressed row
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      assign row_ce[r] = cs_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        trm_ram_1p_macro #(
            .Words(MacroWords),
            .Bits (MacroBits)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (row_ce[r]),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(padded_wdata[c*MacroBits+:MacroBits]),
            .rdata_o(row_rdata[r][c*MacroBits+:MacroBits])
        );
      end
    end

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (cs_i && !we_i) begin
        read_row_q <= row;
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

    `TRM_ASSERT_CLK(OneRowSelected_A, $onehot0(row_ce) && ((row_ce != '0) == cs_i), clk_i, 1'b1)

  end else begin : gen_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write on a selected write
    always_ff @(posedge clk_i) begin
      if (cs_i && we_i) begin
        storage_q[addr_i] <= wdata_i;
      end
    end

    // Read on a selected read and hold otherwise
    always_ff @(posedge clk_i) begin
      if (cs_i && !we_i) begin
        rdata_q <= storage_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Checks
  `TRM_ASSERT_CLK(AddrInRange_A, cs_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
