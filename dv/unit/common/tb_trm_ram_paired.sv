// Pseudo-two-port RAM wrapper testbench

module tb_trm_ram_paired #(
    parameter int unsigned Width  = 32,
    parameter int unsigned Depth  = 256,
    parameter int unsigned Cycles = 20000
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned WatchdogCycles = Cycles + 200;
  localparam int unsigned StreamLag = 16;
  localparam int unsigned StreamWarmup = StreamLag + 20;
  localparam int unsigned MinStreamPercent = 95;

  typedef enum int unsigned {
    ModeRandom,
    ModeRuns,
    ModeLoneWrites,
    ModeSameAddress,
    ModeStream,
    NumModes
  } mode_e;

  logic clk_i;
  logic rst_ni;
  logic read_valid;
  logic read_ready;
  logic [AddrWidth-1:0] read_addr;
  logic [Width-1:0] read_data;
  logic write_valid;
  logic write_ready;
  logic [AddrWidth-1:0] write_addr;
  logic [Width-1:0] write_data;
  logic read_taken;
  logic write_taken;

  trm_ram_paired #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_valid_i (read_valid),
      .read_ready_o (read_ready),
      .read_addr_i  (read_addr),
      .read_data_o  (read_data),
      .write_valid_i(write_valid),
      .write_ready_o(write_ready),
      .write_addr_i (write_addr),
      .write_data_i (write_data)
  );

  // Reference memory, holding only words written so far
  logic [Width-1:0] model[int unsigned];
  logic expect_known;
  logic [Width-1:0] expect_data;
  int unsigned last_written[int unsigned];
  int unsigned cycle;
  int unsigned errors;
  string name;

  // Traffic settings of the current phase
  mode_e mode;
  int unsigned access_percent;
  int unsigned write_percent;
  int unsigned address_span;
  int unsigned write_run_left;
  int unsigned read_run_left;
  int unsigned stream_cycles;
  int unsigned stream_next;
  int unsigned stream_read_next;
  int unsigned stream_reads;
  int unsigned stream_writes;

  // Cases seen
  int unsigned reads_checked;
  int unsigned same_cycle_reads;
  int unsigned previous_cycle_reads;
  int unsigned pending_reads;
  int unsigned held_reads;
  int unsigned lone_merges;
  int unsigned collisions;
  int unsigned reads_refused;
  int unsigned writes_refused;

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

  function automatic logic [AddrWidth-1:0] random_address();
    return AddrWidth'($urandom_range(address_span - 1));
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
  endtask

  // Check the data of the read taken in the last cycle
  task automatic check_read();
    if (expect_known) begin
      reads_checked++;
      if (read_data !== expect_data) begin
        report_error($sformatf("read %h, expected %h", read_data, expect_data));
      end
    end
    expect_known = 1'b0;
  endtask

  // Offer a new request where the last one was taken
  task automatic drive();
    if (!write_valid || write_taken) begin
      write_data = random_word();
      case (mode)
        ModeStream: begin
          write_valid = 1'b1;
          write_addr  = AddrWidth'(stream_next % Depth);
        end
        ModeRuns: begin
          write_valid = chance(access_percent);
          if (write_valid && write_run_left == 0) begin
            write_addr = random_address();
            write_run_left = $urandom_range(1, 8);
          end else if (write_valid) begin
            write_addr = AddrWidth'((32'(write_addr) + 1) % Depth);
          end
          if (write_valid) write_run_left--;
        end
        ModeLoneWrites: begin
          write_valid = chance(access_percent);
          write_addr  = random_address();
        end
        default: begin
          write_valid = chance(access_percent) && chance(write_percent);
          write_addr  = random_address();
        end
      endcase
    end
    if (!read_valid || read_taken) begin
      case (mode)
        ModeStream: begin
          read_valid = (stream_cycles >= StreamLag);
          read_addr  = AddrWidth'((stream_read_next + Depth - StreamLag) % Depth);
        end
        ModeRuns: begin
          read_valid = chance(access_percent);
          if (read_valid && read_run_left == 0) begin
            read_addr = random_address();
            read_run_left = $urandom_range(1, 8);
          end else if (read_valid) begin
            read_addr = AddrWidth'((32'(read_addr) + 1) % Depth);
          end
          if (read_valid) read_run_left--;
        end
        ModeSameAddress: begin
          read_valid = chance(80);
          read_addr  = chance(60) ? write_addr : random_address();
        end
        default: begin
          read_valid = chance(access_percent);
          read_addr  = random_address();
        end
      endcase
    end
  endtask

  // Record this cycle's handshakes in the model and the case counts
  task automatic record();
    read_taken  = read_valid && read_ready;
    write_taken = write_valid && write_ready;
    if (read_valid && !read_ready) reads_refused++;
    if (write_valid && !write_ready) writes_refused++;
    if (u_dut.read_want && u_dut.write_side_want) collisions++;
    if (u_dut.flush && !u_dut.pending_full) lone_merges++;

    // A read sees the write of its own cycle
    if (write_taken) begin
      model[32'(write_addr)] = write_data;
    end
    if (read_taken) begin
      expect_known = model.exists(32'(read_addr));
      if (expect_known) begin
        expect_data = model[32'(read_addr)];
      end
      if (write_taken && write_addr == read_addr) same_cycle_reads++;
      if (last_written.exists(32'(read_addr)) && last_written[32'(read_addr)] + 1 == cycle) begin
        previous_cycle_reads++;
      end
      if (u_dut.read_from_pending) pending_reads++;
      if (u_dut.read_from_held && !u_dut.read_from_pending) held_reads++;
    end
    if (write_taken) begin
      last_written[32'(write_addr)] = cycle;
    end

    // Count the stream's progress
    if (mode == ModeStream) begin
      if (write_taken) begin
        stream_next++;
        if (stream_cycles >= StreamWarmup) stream_writes++;
      end
      if (read_taken) stream_read_next++;
      if (read_taken && stream_cycles >= StreamWarmup) stream_reads++;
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
      report_error($sformatf("stream below %0d%% of one entry per cycle on a side", MinStreamPercent
                   ));
    end
  endtask

  // Choose the traffic of the next phase
  task automatic start_phase(int unsigned phase);
    if (mode == ModeStream && stream_cycles > StreamWarmup) begin
      end_stream();
    end
    mode = mode_e'((phase == 0) ? ModeRuns : phase % NumModes);
    access_percent = 30 + 20 * $urandom_range(3);
    write_percent = (phase == 0) ? 90 : 30 + 20 * $urandom_range(2);
    address_span = chance(50) ? Depth : 8;
    write_run_left = 0;
    read_run_left = 0;
    stream_cycles = 0;
    stream_reads = 0;
    stream_writes = 0;
    stream_next = 2 * $urandom_range(Depth / 2 - 1);
    stream_read_next = stream_next;
    $display("%s: cycle %0d, mode %s, access %0d%%, write %0d%%, span %0d, %0d reads checked",
             name, cycle, mode.name(), access_percent, write_percent, address_span, reads_checked);
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    name = $sformatf("trm_ram_paired_w%0d_d%0d", Width, Depth);
`ifdef TRM_ASAP7_MACROS
    name = {name, "_macros"};
`endif
    $display("Running %s for %0d cycles", name, Cycles);
    errors = 0;
    cycle = 0;
    mode = ModeRandom;
    expect_known = 1'b0;
    read_valid = 1'b0;
    read_taken = 1'b0;
    read_addr = '0;
    write_valid = 1'b0;
    write_taken = 1'b0;
    write_addr = '0;
    write_data = '0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      check_read();
      if (cycle % PhaseCycles == 0) begin
        start_phase(cycle / PhaseCycles);
      end
      drive();
      #1;
      record();
    end
    @(negedge clk_i);
    check_read();

    $display("%s: %0d reads checked, %0d of a write in the same cycle, %0d in the cycle before",
             name, reads_checked, same_cycle_reads, previous_cycle_reads);
    $display("%s: %0d reads from the pending row, %0d from the held row, %0d lone halves merged",
             name, pending_reads, held_reads, lone_merges);
    $display("%s: %0d cycles with both sides on the macro, %0d reads and %0d writes refused", name,
             collisions, reads_refused, writes_refused);
    if (reads_checked < Cycles / 10) report_error("too few reads checked");
    if (same_cycle_reads == 0) report_error("no read of a word written in the same cycle");
    if (previous_cycle_reads == 0) report_error("no read of a word written in the cycle before");
    if (pending_reads == 0) report_error("no read forwarded from the pending row");
    if (held_reads == 0) report_error("no read from the held row");
    if (lone_merges == 0) report_error("no lone half merged");
    if (collisions == 0) report_error("no cycle with both sides on the macro");
    if (reads_refused == 0 || writes_refused == 0) report_error("no read or no write refused");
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
