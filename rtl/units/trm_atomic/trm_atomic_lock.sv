// Atomic unit coherence interlock

`include "trm_assert.svh"

module trm_atomic_lock
  import trm_pkg::*;
#(
    parameter int unsigned NumWriters = 2,
    parameter int unsigned NumLines = CacheLines,
    localparam int unsigned LineLsb = $clog2(BeatBytes),
    localparam int unsigned BlockLsb = $clog2(MaxBurstBytes),
    localparam int unsigned LocksPerWriter = 2 ** LockIdW,
    localparam int unsigned NumLocks = NumWriters * LocksPerWriter
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Lock requests, grants and releases of every writer
    input  logic          [NumWriters-1:0] req_valid_i,
    output logic          [NumWriters-1:0] req_ready_o,
    input  trm_lock_req_t                  req_i      [NumWriters],
    output logic          [NumWriters-1:0] gnt_valid_o,
    input  logic          [NumWriters-1:0] gnt_ready_i,
    output logic          [   LockIdW-1:0] gnt_id_o   [NumWriters],
    input  logic          [NumWriters-1:0] rel_valid_i,
    output logic          [NumWriters-1:0] rel_ready_o,
    input  logic          [   LockIdW-1:0] rel_id_i   [NumWriters],

    // Cache lines: a line with a fill, operation or write-through outstanding is busy
    input  logic [   NumLines-1:0] line_valid_i,
    input  logic [AddrW-1:LineLsb] line_addr_i [NumLines],
    input  logic [   NumLines-1:0] line_busy_i,
    output logic [   NumLines-1:0] line_inval_o,

    // Blocks requested or held, which operations and fills must not enter
    output logic [    NumLocks-1:0] lock_active_o,
    output logic [AddrW-1:BlockLsb] lock_block_o [NumLocks],

    output logic busy_o
);

  logic [NumLines-1:0] inval_by[NumWriters];
  logic [NumWriters-1:0] writer_busy;

  for (genvar w = 0; w < NumWriters; w++) begin : g_writer
    logic [LocksPerWriter-1:0] active;
    logic [  AddrW-1:BlockLsb] block  [LocksPerWriter];

    trm_atomic_lock_writer #(
        .NumLines(NumLines)
    ) u_writer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clk_en_i     (clk_en_i),
        .req_valid_i  (req_valid_i[w]),
        .req_ready_o  (req_ready_o[w]),
        .req_i        (req_i[w]),
        .gnt_valid_o  (gnt_valid_o[w]),
        .gnt_ready_i  (gnt_ready_i[w]),
        .gnt_id_o     (gnt_id_o[w]),
        .rel_valid_i  (rel_valid_i[w]),
        .rel_ready_o  (rel_ready_o[w]),
        .rel_id_i     (rel_id_i[w]),
        .line_valid_i (line_valid_i),
        .line_addr_i  (line_addr_i),
        .line_busy_i  (line_busy_i),
        .line_inval_o (inval_by[w]),
        .lock_active_o(active),
        .lock_block_o (block),
        .busy_o       (writer_busy[w])
    );

    for (genvar i = 0; i < LocksPerWriter; i++) begin : g_export
      assign lock_active_o[w*LocksPerWriter+i] = active[i];
      assign lock_block_o[w*LocksPerWriter+i]  = block[i];
    end
  end

  always_comb begin
    line_inval_o = '0;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      line_inval_o = line_inval_o | inval_by[w];
    end
  end

  assign busy_o = (writer_busy != '0);

endmodule
