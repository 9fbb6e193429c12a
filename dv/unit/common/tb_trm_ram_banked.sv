// Banked RAM wrapper testbench

module tb_trm_ram_banked #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    parameter int unsigned Banks = 4,
    parameter int unsigned ReadPorts = 1,
    parameter int unsigned WritePorts = 1,
    parameter int unsigned Cycles = 20000
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned WatchdogCycles = Cycles + 200;
  localparam int unsigned StreamLag = 8 * Banks;
  localparam int unsigned StreamWarmup = StreamLag + 20;
  // One bank shares its port between the two streams
  localparam int unsigned MinStreamPercent = (Banks > 1) ? 95 : 45;

  typedef enum int unsigned {
    ModeRandom,
    ModeOneBank,
    ModeSameAddress,
    ModeStream,
    NumModes
  } mode_e;

  logic clk_i;
  logic rst_ni;
  logic [ReadPorts-1:0] read_valid;
  logic [ReadPorts-1:0] read_ready;
  logic [ReadPorts-1:0][AddrWidth-1:0] read_addr;
  logic [ReadPorts-1:0][Width-1:0] read_data;
  logic [WritePorts-1:0] write_valid;
  logic [WritePorts-1:0] write_ready;
  logic [WritePorts-1:0][AddrWidth-1:0] write_addr;
  logic [WritePorts-1:0][Width-1:0] write_data;
  logic [Banks-1:0] bank_draining;
  logic [ReadPorts-1:0] read_taken;
  logic [WritePorts-1:0] write_taken;

  trm_ram_banked #(
      .Width     (Width),
      .Depth     (Depth),
      .Banks     (Banks),
      .ReadPorts (ReadPorts),
      .WritePorts(WritePorts)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_valid_i   (read_valid),
      .read_ready_o   (read_ready),
      .read_addr_i    (read_addr),
      .read_data_o    (read_data),
      .write_valid_i  (write_valid),
      .write_ready_o  (write_ready),
      .write_addr_i   (write_addr),
      .write_data_i   (write_data),
      .bank_draining_o(bank_draining)
  );

  // Reference memory, holding only words written so far
  logic [Width-1:0] model[int unsigned];
  logic [ReadPorts-1:0] expect_known;
  logic [ReadPorts-1:0][Width-1:0] expect_data;
  int unsigned last_written[int unsigned];
  int unsigned cycle;
  int unsigned errors;
  string name;

  // Traffic settings of the current phase
  mode_e mode;
  int unsigned access_percent;
  int unsigned write_percent;
  int unsigned address_span;
  int unsigned focus_bank;
  int unsigned stream_cycles;
  int unsigned stream_next;
  int unsigned stream_read_next;
  int unsigned stream_reads;
  int unsigned stream_writes;

  // Cases seen
  int unsigned reads_checked;
  int unsigned same_cycle_reads;
  int unsigned previous_cycle_reads;
  int unsigned buffered_reads;
  int unsigned reads_refused;
  int unsigned reads_held_for_drain;
  int unsigned writes_refused;
  int unsigned writes_into_full_buffer;
  int unsigned buffer_overwrites;
  int unsigned read_pairs_on_bank;
  int unsigned write_pairs_on_bank;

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

  function automatic int unsigned bank_of(int unsigned address);
    return address % Banks;
  endfunction

  // Pick an address for the phase's mode
  function automatic logic [AddrWidth-1:0] random_address();
    int unsigned address;
    address = $urandom_range(address_span - 1);
    if (mode == ModeOneBank) begin
      address = (address / Banks) * Banks + focus_bank;
    end
    return AddrWidth'(address);
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
  endtask

  // Check the data of the reads taken in the last cycle
  task automatic check_reads();
    for (int unsigned p = 0; p < ReadPorts; p++) begin
      if (expect_known[p]) begin
        reads_checked++;
        if (read_data[p] !== expect_data[p]) begin
          report_error($sformatf("port %0d read %h, expected %h", p, read_data[p], expect_data[p]));
        end
      end
    end
    expect_known = '0;
  endtask

  // Offer new requests on ports whose last request was taken
  task automatic drive();
    for (int unsigned q = 0; q < WritePorts; q++) begin
      if (!write_valid[q] || write_taken[q]) begin
        write_data[q] = random_word();
        if (mode == ModeStream) begin
          write_valid[q] = (q == 0);
          write_addr[q]  = AddrWidth'(stream_next % Depth);
        end else begin
          write_valid[q] = chance(access_percent) && chance(write_percent);
          write_addr[q]  = random_address();
        end
      end
    end
    for (int unsigned p = 0; p < ReadPorts; p++) begin
      if (!read_valid[p] || read_taken[p]) begin
        if (mode == ModeStream) begin
          read_valid[p] = (p == 0) && (stream_cycles >= StreamLag);
          read_addr[p]  = AddrWidth'((stream_read_next + Depth - StreamLag) % Depth);
        end else if (mode == ModeSameAddress && chance(70)) begin
          read_valid[p] = 1'b1;
          read_addr[p]  = chance(50) ? write_addr[$urandom_range(WritePorts-1)] : random_address();
        end else begin
          read_valid[p] = chance(access_percent);
          read_addr[p]  = random_address();
        end
      end
    end
  endtask

  // Record this cycle's handshakes in the model and the case counts
  task automatic record();
    int unsigned reads_per_bank [int unsigned];
    int unsigned writes_per_bank[int unsigned];
    read_taken  = read_valid & read_ready;
    write_taken = write_valid & write_ready;
    for (int unsigned q = 0; q < WritePorts; q++) begin
      if (write_valid[q]) begin
        writes_per_bank[bank_of(32'(write_addr[q]))]++;
        if (!write_ready[q]) begin
          writes_refused++;
        end else if (u_dut.buffer_valid_q[bank_of(32'(write_addr[q]))]) begin
          writes_into_full_buffer++;
          if (u_dut.write_same_row[bank_of(32'(write_addr[q]))]) begin
            buffer_overwrites++;
          end
        end
      end
    end
    for (int unsigned p = 0; p < ReadPorts; p++) begin
      if (read_valid[p]) begin
        reads_per_bank[bank_of(32'(read_addr[p]))]++;
        if (!read_ready[p]) begin
          reads_refused++;
          if (bank_draining[bank_of(32'(read_addr[p]))]) begin
            reads_held_for_drain++;
          end
        end
      end
    end
    foreach (reads_per_bank[b]) begin
      if (reads_per_bank[b] > 1) read_pairs_on_bank++;
    end
    foreach (writes_per_bank[b]) begin
      if (writes_per_bank[b] > 1) write_pairs_on_bank++;
    end

    // A read sees the writes of its own cycle
    for (int unsigned q = 0; q < WritePorts; q++) begin
      if (write_valid[q] && write_ready[q]) begin
        model[32'(write_addr[q])] = write_data[q];
      end
    end
    for (int unsigned p = 0; p < ReadPorts; p++) begin
      if (read_valid[p] && read_ready[p]) begin
        int unsigned address = 32'(read_addr[p]);
        expect_known[p] = model.exists(address);
        if (expect_known[p]) begin
          expect_data[p] = model[address];
        end
        for (int unsigned q = 0; q < WritePorts; q++) begin
          if (write_valid[q] && write_ready[q] && write_addr[q] == read_addr[p]) begin
            same_cycle_reads++;
          end
        end
        if (last_written.exists(address) && last_written[address] + 1 == cycle) begin
          previous_cycle_reads++;
        end
        if (u_dut.buffer_valid_q[bank_of(
                address
            )] && 32'(u_dut.buffer_row_q[bank_of(
                address
            )]) == address / Banks) begin
          buffered_reads++;
        end
      end
    end
    for (int unsigned q = 0; q < WritePorts; q++) begin
      if (write_valid[q] && write_ready[q]) begin
        last_written[32'(write_addr[q])] = cycle;
      end
    end

    // Count the stream's progress
    if (mode == ModeStream) begin
      if (write_valid[0] && write_ready[0]) begin
        stream_next++;
        if (stream_cycles >= StreamWarmup) stream_writes++;
      end
      if (read_valid[0] && read_ready[0]) stream_read_next++;
      if (read_valid[0] && read_ready[0] && stream_cycles >= StreamWarmup) begin
        stream_reads++;
      end
      stream_cycles++;
    end
  endtask

  // Close a stream phase and check its rate
  task automatic end_stream();
    int unsigned measured;
    measured = stream_cycles - StreamWarmup;
    $display("%s: stream of %0d cycles, %0d writes and %0d reads", name, measured, stream_writes,
             stream_reads);
    if (stream_writes * 100 < measured * MinStreamPercent
        || stream_reads * 100 < measured * MinStreamPercent) begin
      report_error($sformatf(
                   "stream below %0d%% of one access per cycle on a side", MinStreamPercent));
    end
  endtask

  // Choose the traffic of the next phase
  task automatic start_phase(int unsigned phase);
    if (mode == ModeStream && stream_cycles > StreamWarmup) begin
      end_stream();
    end
    mode = mode_e'((phase == 0) ? ModeRandom : phase % NumModes);
    access_percent = 30 + 20 * $urandom_range(3);
    write_percent = (phase == 0) ? 90 : 30 + 20 * $urandom_range(2);
    address_span = chance(50) ? Depth : 4 * Banks;
    focus_bank = $urandom_range(Banks - 1);
    stream_cycles = 0;
    stream_reads = 0;
    stream_writes = 0;
    stream_next = $urandom_range(Depth - 1);
    stream_read_next = stream_next;
    $display("%s: cycle %0d, mode %s, access %0d%%, write %0d%%, span %0d, %0d reads checked",
             name, cycle, mode.name(), access_percent, write_percent, address_span, reads_checked);
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    name = $sformatf("trm_ram_banked_w%0d_d%0d_b%0d_r%0d_w%0d", Width, Depth, Banks, ReadPorts,
                     WritePorts);
`ifdef TRM_ASAP7_MACROS
    name = {name, "_macros"};
`endif
    $display("Running %s for %0d cycles", name, Cycles);
    errors = 0;
    cycle = 0;
    mode = ModeRandom;
    expect_known = '0;
    read_valid = '0;
    read_taken = '0;
    write_taken = '0;
    read_addr = '0;
    write_valid = '0;
    write_addr = '0;
    write_data = '0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      check_reads();
      if (cycle % PhaseCycles == 0) begin
        start_phase(cycle / PhaseCycles);
      end
      drive();
      #1;
      record();
    end
    @(negedge clk_i);
    check_reads();

    $display("%s: %0d reads checked, %0d of a write in the same cycle, %0d in the cycle before",
             name, reads_checked, same_cycle_reads, previous_cycle_reads);
    $display("%s: %0d reads from a write buffer, %0d writes into a full buffer, %0d overwrites",
             name, buffered_reads, writes_into_full_buffer, buffer_overwrites);
    $display("%s: %0d reads refused, %0d held for a drain, %0d writes refused", name,
             reads_refused, reads_held_for_drain, writes_refused);
    $display("%s: %0d cycles with two reads and %0d with two writes on one bank", name,
             read_pairs_on_bank, write_pairs_on_bank);
    if (reads_checked < Cycles / 10) report_error("too few reads checked");
    if (same_cycle_reads == 0) report_error("no read of a word written in the same cycle");
    if (previous_cycle_reads == 0) report_error("no read of a word written in the cycle before");
    if (buffered_reads == 0) report_error("no read forwarded from a write buffer");
    if (writes_into_full_buffer == 0) report_error("no write into a full buffer");
    if (buffer_overwrites == 0) report_error("no write over the buffered word's row");
    if (writes_refused == 0) report_error("no write refused on a conflict");
    if (reads_held_for_drain == 0) report_error("no read held for a drain");
    if (ReadPorts > 1 && read_pairs_on_bank == 0) report_error("no two reads on one bank");
    if (WritePorts > 1 && write_pairs_on_bank == 0) report_error("no two writes on one bank");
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
