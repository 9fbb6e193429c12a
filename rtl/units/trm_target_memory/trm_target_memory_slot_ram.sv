// Response slot store in two one-port banks

`include "trm_assert.svh"

module trm_target_memory_slot_ram
  import trm_pkg::*;
#(
    parameter int unsigned HeaderW = 64,
    parameter int unsigned SignalW = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Header and signal of a request, written together by slot
    input logic                header_write_i,
    input logic                signal_write_i,
    input logic [RspSlotW-1:0] write_slot_i,
    input logic [ HeaderW-1:0] header_i,
    input logic [ SignalW-1:0] signal_i,

    // Header reads, which go first
    input  logic                header_read_i,
    input  logic [RspSlotW-1:0] header_slot_i,
    output logic                header_ready_o,
    output logic [ HeaderW-1:0] header_o,

    // Signal reads
    input  logic                signal_read_i,
    input  logic [RspSlotW-1:0] signal_slot_i,
    output logic                signal_ready_o,
    output logic [ SignalW-1:0] signal_o
);

  // A slot's header sits in the bank of its low bit and its signal in the other
  // bank, in the upper half of the rows, so that the two writes of one request
  // never meet in a bank.
  localparam int unsigned NumBanks = 2;
  localparam int unsigned RowW = RspSlotW;
  localparam int unsigned Rows = 2 ** RowW;
  // Pad the word to the width of one 256 x 256 macro. At its own width the
  // RAM wrapper would take three narrower macros of less area.
  localparam int unsigned WordW = 256;

  if (HeaderW > WordW || SignalW > WordW) begin : g_width
    $error("header of %0d bits or signal of %0d bits is wider than a bank", HeaderW, SignalW);
  end

  typedef logic [RowW-1:0] row_t;

  function automatic row_t header_row(logic [RspSlotW-2:0] pair);
    return {1'b0, pair};
  endfunction

  function automatic row_t signal_row(logic [RspSlotW-2:0] pair);
    return {1'b1, pair};
  endfunction

  logic header_bank;
  logic signal_bank;
  logic header_write_bank;
  logic signal_write_bank;
  row_t header_read_row;
  row_t signal_read_row;
  row_t header_write_row;
  row_t signal_write_row;
  logic header_ram_read;
  logic signal_ram_read;

  logic [NumBanks-1:0] buffer_valid_q;
  row_t buffer_row_q[NumBanks];
  logic [WordW-1:0] buffer_data_q[NumBanks];
  logic [WordW-1:0] bank_rdata[NumBanks];

  assign header_bank = header_slot_i[0];
  assign signal_bank = !signal_slot_i[0];
  assign header_write_bank = write_slot_i[0];
  assign signal_write_bank = !write_slot_i[0];
  assign header_read_row = header_row(header_slot_i[RspSlotW-1:1]);
  assign signal_read_row = signal_row(signal_slot_i[RspSlotW-1:1]);
  assign header_write_row = header_row(write_slot_i[RspSlotW-1:1]);
  assign signal_write_row = signal_row(write_slot_i[RspSlotW-1:1]);

  // A full write buffer empties first, then a header read, then a signal read.
  // A read of the buffered row therefore finds it in the bank a cycle later.
  assign header_ready_o = !buffer_valid_q[header_bank];
  assign header_ram_read = header_read_i && header_ready_o;
  assign signal_ready_o = !buffer_valid_q[signal_bank]
      && !(header_ram_read && (header_bank == signal_bank));
  assign signal_ram_read = signal_read_i && signal_ready_o;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic             read_here;
    logic             write_here;
    logic             drain;
    logic             direct;
    row_t             read_row;
    row_t             write_row;
    logic [WordW-1:0] write_data;
    row_t             ram_row;
    logic [WordW-1:0] ram_wdata;

    // Each bank takes at most one read and one new write a cycle
    assign read_here = (header_ram_read && (header_bank == 1'(b)))
        || (signal_ram_read && (signal_bank == 1'(b)));
    assign read_row = (header_ram_read && (header_bank == 1'(b))) ? header_read_row
        : signal_read_row;
    assign write_here = (header_write_i && (header_write_bank == 1'(b)))
        || (signal_write_i && (signal_write_bank == 1'(b)));
    assign write_row = (header_write_i && (header_write_bank == 1'(b))) ? header_write_row
        : signal_write_row;
    assign write_data = (header_write_i && (header_write_bank == 1'(b))) ? WordW'(header_i)
        : WordW'(signal_i);

    // Write at once when the port is free, else through the buffer
    assign drain = buffer_valid_q[b];
    assign direct = write_here && !drain && !read_here;
    assign ram_row = drain ? buffer_row_q[b] : (read_here ? read_row : write_row);
    assign ram_wdata = drain ? buffer_data_q[b] : write_data;

    trm_ram_1p #(
        .Width(WordW),
        .Depth(Rows)
    ) u_bank (
        .clk_i  (clk_i),
        .cs_i   (drain || read_here || direct),
        .we_i   (drain || direct),
        .addr_i (ram_row),
        .wdata_i(ram_wdata),
        .rdata_o(bank_rdata[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_valid_q[b] <= 1'b0;
      end else begin
        buffer_valid_q[b] <= write_here && !direct;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_here && !direct) begin
        buffer_row_q[b]  <= write_row;
        buffer_data_q[b] <= write_data;
      end
    end

    `TRM_ASSERT(OneReadPerBank_A,
                !(header_ram_read && signal_ram_read && (header_bank == signal_bank)))
    `TRM_ASSERT(NoReadWhileDraining_A, drain |-> !read_here)
  end

  // Return read data in the next cycle
  logic header_bank_q;
  logic signal_bank_q;

  always_ff @(posedge clk_i) begin
    if (header_ram_read) begin
      header_bank_q <= header_bank;
    end
    if (signal_ram_read) begin
      signal_bank_q <= signal_bank;
    end
  end

  assign header_o = bank_rdata[header_bank_q][HeaderW-1:0];
  assign signal_o = bank_rdata[signal_bank_q][SignalW-1:0];

  // Checks
  `TRM_ASSERT(SignalWithHeader_A, signal_write_i |-> header_write_i)
  `TRM_ASSERT(HeaderNotReadAsWritten_A,
              (header_read_i && header_write_i) |-> (header_slot_i != write_slot_i))
  `TRM_ASSERT(SignalNotReadAsWritten_A,
              (signal_read_i && signal_write_i) |-> (signal_slot_i != write_slot_i))
  `TRM_ASSERT_KNOWN(HeaderWriteKnown_A, header_write_i)
  `TRM_ASSERT_KNOWN(HeaderReadKnown_A, header_read_i)
  `TRM_ASSERT_KNOWN(SignalReadKnown_A, signal_read_i)

endmodule
