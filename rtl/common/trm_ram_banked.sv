// Banked RAM wrapper

`include "trm_assert.svh"

module trm_ram_banked #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    // Banks are chosen by the low address bits
    parameter int unsigned Banks = 2,
    parameter int unsigned ReadPorts = 1,
    parameter int unsigned WritePorts = 1,
    // Arrays above this size go to macros when they are enabled
    parameter int unsigned FlopBits = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ReadPorts-1:0]                read_valid_i,
    output logic [ReadPorts-1:0]                read_ready_o,
    input  logic [ReadPorts-1:0][AddrWidth-1:0] read_addr_i,
    output logic [ReadPorts-1:0][    Width-1:0] read_data_o,

    input  logic [WritePorts-1:0]                write_valid_i,
    output logic [WritePorts-1:0]                write_ready_o,
    input  logic [WritePorts-1:0][AddrWidth-1:0] write_addr_i,
    input  logic [WritePorts-1:0][    Width-1:0] write_data_i,

    output logic [Banks-1:0] bank_draining_o
);

  // A read returns every write accepted before it or in its own cycle. Its
  // data is valid in the cycle after the handshake only.

  localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 0;
  localparam int unsigned BankWidth = (Banks > 1) ? BankBits : 1;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned RowWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned ReadPortWidth = (ReadPorts > 1) ? $clog2(ReadPorts) : 1;
  localparam int unsigned WritePortWidth = (WritePorts > 1) ? $clog2(WritePorts) : 1;
  localparam int unsigned BankFlopBits = (Width * Depth > FlopBits) ? 0 : Width * BankDepth;

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;

  if (Depth % Banks != 0 || (1 << BankBits) != Banks || BankDepth < 2) begin : gen_bad_shape
    $error("trm_ram_banked needs a power-of-two bank count that divides the depth");
  end

  function automatic row_t row_of(logic [AddrWidth-1:0] address);
    return row_t'(address >> BankBits);
  endfunction

  // Port requests by bank and row
  bank_t [ ReadPorts-1:0] read_bank;
  row_t  [ ReadPorts-1:0] read_row;
  bank_t [WritePorts-1:0] write_bank;
  row_t  [WritePorts-1:0] write_row;

  for (genvar p = 0; p < ReadPorts; p++) begin : gen_read_split
    assign read_bank[p] = (Banks > 1) ? bank_t'(read_addr_i[p][BankWidth-1:0]) : '0;
    assign read_row[p]  = row_of(read_addr_i[p]);
  end

  for (genvar q = 0; q < WritePorts; q++) begin : gen_write_split
    assign write_bank[q] = (Banks > 1) ? bank_t'(write_addr_i[q][BankWidth-1:0]) : '0;
    assign write_row[q]  = row_of(write_addr_i[q]);
  end

  // Ports refused in the last cycle go first
  logic [ReadPorts-1:0] read_waiting_q;
  logic [WritePorts-1:0] write_waiting_q;

  // Per-bank state and decisions
  logic [Banks-1:0] buffer_valid_q;
  row_t [Banks-1:0] buffer_row_q;
  logic [Banks-1:0][Width-1:0] buffer_data_q;
  logic [Banks-1:0] drain_q;
  logic [Banks-1:0] read_pick_valid;
  logic [Banks-1:0][ReadPortWidth-1:0] read_pick;
  logic [Banks-1:0] write_pick_valid;
  logic [Banks-1:0][WritePortWidth-1:0] write_pick;
  logic [Banks-1:0] macro_read;
  logic [Banks-1:0] drain_now;
  logic [Banks-1:0] write_take;
  logic [Banks-1:0] write_same_row;
  logic [Banks-1:0][Width-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic [Width-1:0] take_data;
    row_t take_row;
    logic write_direct;
    logic buffer_load;
    logic macro_cs;
    logic macro_we;
    row_t macro_row;
    logic [Width-1:0] macro_wdata;

    // Pick one read and one write for this bank
    always_comb begin
      read_pick_valid[b] = 1'b0;
      read_pick[b] = '0;
      for (int unsigned p = 0; p < ReadPorts; p++) begin
        if (!read_pick_valid[b] && read_valid_i[p] && read_waiting_q[p]
            && (read_bank[p] == bank_t'(b))) begin
          read_pick_valid[b] = 1'b1;
          read_pick[b] = ReadPortWidth'(p);
        end
      end
      for (int unsigned p = 0; p < ReadPorts; p++) begin
        if (!read_pick_valid[b] && read_valid_i[p] && (read_bank[p] == bank_t'(b))) begin
          read_pick_valid[b] = 1'b1;
          read_pick[b] = ReadPortWidth'(p);
        end
      end
    end

    always_comb begin
      write_pick_valid[b] = 1'b0;
      write_pick[b] = '0;
      for (int unsigned q = 0; q < WritePorts; q++) begin
        if (!write_pick_valid[b] && write_valid_i[q] && write_waiting_q[q]
            && (write_bank[q] == bank_t'(b))) begin
          write_pick_valid[b] = 1'b1;
          write_pick[b] = WritePortWidth'(q);
        end
      end
      for (int unsigned q = 0; q < WritePorts; q++) begin
        if (!write_pick_valid[b] && write_valid_i[q] && (write_bank[q] == bank_t'(b))) begin
          write_pick_valid[b] = 1'b1;
          write_pick[b] = WritePortWidth'(q);
        end
      end
    end

    assign take_data = write_data_i[write_pick[b]];
    assign take_row = write_row[write_pick[b]];

    // Read unless a refused write must drain the buffer first
    assign macro_read[b] = read_pick_valid[b] && !drain_q[b];
    assign drain_now[b] = buffer_valid_q[b] && !macro_read[b];
    assign write_same_row[b] = buffer_valid_q[b] && (buffer_row_q[b] == take_row);
    assign write_take[b] = write_pick_valid[b]
        && (!buffer_valid_q[b] || drain_now[b] || write_same_row[b]);

    // Write straight to a free bank, and to the buffer otherwise
    assign write_direct = write_take[b] && !macro_read[b] && !buffer_valid_q[b];
    assign buffer_load = write_take[b] && !write_direct;

    // Hold the next read of the bank after a write was turned away
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_q[b] <= 1'b0;
        buffer_valid_q[b] <= 1'b0;
      end else begin
        drain_q[b] <= write_pick_valid[b] && !write_take[b] && macro_read[b];
        if (buffer_load) begin
          buffer_valid_q[b] <= 1'b1;
        end else if (drain_now[b]) begin
          buffer_valid_q[b] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (buffer_load) begin
        buffer_row_q[b]  <= take_row;
        buffer_data_q[b] <= take_data;
      end
    end

    // One macro access per cycle
    assign macro_cs = macro_read[b] || drain_now[b] || write_direct;
    assign macro_we = drain_now[b] || write_direct;
    assign macro_wdata = buffer_valid_q[b] ? buffer_data_q[b] : take_data;

    always_comb begin
      if (macro_read[b]) begin
        macro_row = read_row[read_pick[b]];
      end else if (buffer_valid_q[b]) begin
        macro_row = buffer_row_q[b];
      end else begin
        macro_row = take_row;
      end
    end

    trm_ram_1p #(
        .Width       (Width),
        .Depth       (BankDepth),
        .FlopBits    (BankFlopBits),
        .FewestMacros(1'b1)
    ) u_bank (
        .clk_i  (clk_i),
        .cs_i   (macro_cs),
        .we_i   (macro_we),
        .addr_i (macro_row),
        .wdata_i(macro_wdata),
        .rdata_o(bank_rdata[b])
    );

    `TRM_ASSERT(DrainWhenHeld_A, drain_q[b] |-> drain_now[b])
    `TRM_ASSERT(ReadOrWrite_A, !(macro_read[b] && macro_we))
  end

  assign bank_draining_o = drain_q;

  // Handshakes
  always_comb begin
    for (int unsigned p = 0; p < ReadPorts; p++) begin
      read_ready_o[p] = read_valid_i[p] && macro_read[read_bank[p]]
          && (read_pick[read_bank[p]] == ReadPortWidth'(p));
    end
    for (int unsigned q = 0; q < WritePorts; q++) begin
      write_ready_o[q] = write_valid_i[q] && write_take[write_bank[q]]
          && (write_pick[write_bank[q]] == WritePortWidth'(q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_waiting_q  <= '0;
      write_waiting_q <= '0;
    end else begin
      read_waiting_q  <= read_valid_i & ~read_ready_o;
      write_waiting_q <= write_valid_i & ~write_ready_o;
    end
  end

  // Forward writes that the bank does not hold yet
  logic [ReadPorts-1:0] forward_valid_q;
  logic [ReadPorts-1:0][Width-1:0] forward_data_q;
  bank_t [ReadPorts-1:0] data_bank_q;

  for (genvar p = 0; p < ReadPorts; p++) begin : gen_read_data
    bank_t bank;
    logic  from_write;
    logic  from_buffer;

    assign bank = read_bank[p];
    assign from_write = write_take[bank] && (write_row[write_pick[bank]] == read_row[p]);
    assign from_buffer = buffer_valid_q[bank] && (buffer_row_q[bank] == read_row[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_valid_q[p] <= 1'b0;
      end else if (read_ready_o[p]) begin
        forward_valid_q[p] <= from_write || from_buffer;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_ready_o[p]) begin
        data_bank_q[p] <= bank;
      end
      if (read_ready_o[p] && from_write) begin
        forward_data_q[p] <= write_data_i[write_pick[bank]];
      end else if (read_ready_o[p] && from_buffer) begin
        forward_data_q[p] <= buffer_data_q[bank];
      end
    end

    assign read_data_o[p] = forward_valid_q[p] ? forward_data_q[p] : bank_rdata[data_bank_q[p]];

    `TRM_ASSERT_STABLE_VALID(ReadHeld_A, read_valid_i[p], read_ready_o[p], read_addr_i[p])
    `TRM_ASSERT(ReadAddrInRange_A, read_valid_i[p] |-> (32'(read_addr_i[p]) < Depth))
    `TRM_ASSERT(ReadNotWhileDraining_A, (read_valid_i[p] && drain_q[bank]) |-> !read_ready_o[p])
  end

  for (genvar q = 0; q < WritePorts; q++) begin : gen_write_checks
    `TRM_ASSERT_STABLE_VALID(WriteHeld_A, write_valid_i[q], write_ready_o[q], {
                             write_addr_i[q], write_data_i[q]})
    `TRM_ASSERT(WriteAddrInRange_A, write_valid_i[q] |-> (32'(write_addr_i[q]) < Depth))
  end

endmodule
