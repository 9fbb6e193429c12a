// RAM wrapper testbench

module tb_trm_ram #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    parameter bit TwoPort = 1'b0,
    parameter int unsigned Cycles = 20000
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned WatchdogCycles = Cycles + 200;

  logic clk_i;
  logic cs_i;
  logic we_i;
  logic [AddrWidth-1:0] addr_i;
  logic re_i;
  logic [AddrWidth-1:0] waddr_i;
  logic [AddrWidth-1:0] raddr_i;
  logic [Width-1:0] wdata_i;
  logic [Width-1:0] rdata_o;

  // Reference memory, holding only words written so far
  logic [Width-1:0] model[int unsigned];
  logic [Width-1:0] expect_rdata;
  bit expect_known;
  bit expect_held;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned holds_checked;
  int unsigned collisions;
  int unsigned access_percent;
  int unsigned write_percent;
  int unsigned address_span;
  string name;

  if (TwoPort) begin : gen_1r1w
    trm_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );

    // verilator lint_off UNUSEDSIGNAL
    logic unused_one_port;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_one_port = cs_i ^ (|addr_i);
  end else begin : gen_1p
    trm_ram_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .cs_i   (cs_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );

    // verilator lint_off UNUSEDSIGNAL
    logic unused_two_port;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_two_port = re_i ^ (|waddr_i) ^ (|raddr_i);
  end

  // Make a random word of any width
  localparam int unsigned RandomWidth = 32 * ((Width + 31) / 32);

  function automatic logic [Width-1:0] random_word();
    // verilator lint_off UNUSEDSIGNAL
    logic [RandomWidth-1:0] word;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned i = 0; i < RandomWidth / 32; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word[Width-1:0];
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Pick an address, often from a small window to revisit words
  function automatic logic [AddrWidth-1:0] random_address();
    return AddrWidth'($urandom_range(address_span - 1));
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at %0t: %s", name, $time, message);
  endtask

  // Check the read data, then record this cycle's accesses
  task automatic check_and_update();
    bit read;
    bit write;
    int unsigned read_address;
    int unsigned write_address;
    if (expect_known) begin
      if (rdata_o !== expect_rdata) begin
        report_error($sformatf("rdata %h, expected %h", rdata_o, expect_rdata));
      end
      if (expect_held) begin
        holds_checked++;
      end else begin
        reads_checked++;
      end
    end
    if (TwoPort) begin
      read = re_i;
      write = we_i;
      read_address = 32'(raddr_i);
      write_address = 32'(waddr_i);
    end else begin
      read = cs_i && !we_i;
      write = cs_i && we_i;
      read_address = 32'(addr_i);
      write_address = 32'(addr_i);
    end

    // A read returns the word as it was before this cycle's write
    if (read) begin
      expect_known = model.exists(read_address);
      expect_held  = 1'b0;
      if (expect_known) begin
        expect_rdata = model[read_address];
      end
      if (write && read_address == write_address) begin
        collisions++;
      end
    end else if (write && !TwoPort) begin
      // Read data after a one-port write is undefined
      expect_known = 1'b0;
    end else begin
      expect_held = 1'b1;
    end
    if (write) begin
      model[write_address] = wdata_i;
    end
  endtask

  // Drive one cycle of random accesses
  task automatic drive_random();
    wdata_i = random_word();
    if (TwoPort) begin
      we_i = chance(access_percent) && chance(write_percent);
      re_i = chance(access_percent);
      waddr_i = random_address();
      raddr_i = chance(20) ? waddr_i : random_address();
    end else begin
      cs_i   = chance(access_percent);
      we_i   = chance(write_percent);
      addr_i = random_address();
    end
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    if (TwoPort) begin
      name = $sformatf("trm_ram_1r1w_w%0d_d%0d", Width, Depth);
    end else begin
      name = $sformatf("trm_ram_1p_w%0d_d%0d", Width, Depth);
    end
`ifdef TRM_ASAP7_MACROS
    name = {name, "_macros"};
`endif
    $display("Running %s for %0d cycles", name, Cycles);
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    collisions = 0;
    expect_known = 1'b0;
    expect_held = 1'b0;
    expect_rdata = '0;
    cs_i = 1'b0;
    we_i = 1'b0;
    re_i = 1'b0;
    addr_i = '0;
    waddr_i = '0;
    raddr_i = '0;
    wdata_i = '0;
    access_percent = 50;
    write_percent = 50;
    address_span = Depth;
    repeat (2) @(negedge clk_i);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle % PhaseCycles == 0) begin
        access_percent = 10 + 30 * $urandom_range(3);
        write_percent  = (cycle < PhaseCycles) ? 90 : 10 + 20 * $urandom_range(4);
        address_span   = chance(50) ? Depth : ((Depth < 8) ? Depth : 8);
        $display("%s: cycle %0d, access %0d%%, write %0d%%, span %0d, %0d reads checked", name,
                 cycle, access_percent, write_percent, address_span, reads_checked);
      end
      drive_random();
      #1;
      check_and_update();
    end

    $display("%s: %0d reads and %0d held cycles checked, %0d same-address read and write", name,
             reads_checked, holds_checked, collisions);
    if (reads_checked < Cycles / 20 || holds_checked < Cycles / 20 ||
        (TwoPort && collisions == 0)) begin
      report_error("too little traffic");
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    report_error("watchdog expired");
    $finish;
  end

  final begin
`ifndef VERILATOR
    if (errors != 0) begin
      $error("%0d errors", errors);
    end
`endif
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
    end
  end

endmodule
