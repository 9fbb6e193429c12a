// FIFO and skid buffer testbench

module tb_trm_fifo #(
    parameter int unsigned Width  = 16,
    parameter int unsigned Depth  = 5,
    parameter int unsigned Kind   = 0,
    parameter int unsigned Cycles = 20000
);

  // Designs under test
  localparam int unsigned KindFlops = 0;
  localparam int unsigned KindRam = 1;
  localparam int unsigned KindSkid = 2;

  // The skid buffer holds two words and has no flush or count
  localparam int unsigned Capacity = (Kind == KindSkid) ? 2 : Depth;
  localparam bit HasFlush = (Kind != KindSkid);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned ResetInterval = 3000;
  localparam int unsigned StreamCycles = 1000;
  localparam int unsigned WatchdogCycles = Cycles + StreamCycles + Depth + 200;

  logic clk_i;
  logic rst_ni;
  logic flush_i;
  logic in_valid_i;
  logic in_ready_o;
  logic [Width-1:0] in_data_i;
  logic out_valid_o;
  logic out_ready_i;
  logic [Width-1:0] out_data_o;
  logic [CountWidth-1:0] count_o;

  logic [Width-1:0] model[$];
  bit ready_armed;
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned flushes;
  int unsigned resets;
  int unsigned in_percent;
  int unsigned out_percent;
  string name;

  if (Kind == KindRam) begin : gen_ram
    trm_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready_o),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data_o),
        .count_o    (count_o)
    );
  end else if (Kind == KindSkid) begin : gen_skid
    trm_skid #(
        .Width(Width)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready_o),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data_o)
    );

    // Count words in the model instead
    assign count_o = CountWidth'(model.size());

    // verilator lint_off UNUSEDSIGNAL
    logic unused_flush;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_flush = flush_i;
  end else begin : gen_flops
    trm_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready_o),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data_o),
        .count_o    (count_o)
    );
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

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at %0t: %s", name, $time, message);
  endtask

  // Compare the outputs with the model, then apply this cycle's transfers
  task automatic check_and_update();
    bit expect_ready;
    bit push;
    bit pop;
    expect_ready = ready_armed && (model.size() < Capacity);
    if (in_ready_o !== expect_ready) begin
      report_error($sformatf("in_ready %b, expected %b", in_ready_o, expect_ready));
    end
    if (out_valid_o !== (model.size() != 0)) begin
      report_error($sformatf("out_valid %b with %0d stored", out_valid_o, model.size()));
    end
    if (32'(count_o) != model.size()) begin
      report_error($sformatf("count %0d, expected %0d", count_o, model.size()));
    end
    if (out_valid_o && model.size() != 0 && out_data_o !== model[0]) begin
      report_error($sformatf("out_data %h, expected %h", out_data_o, model[0]));
    end
    push = in_valid_i && in_ready_o;
    pop  = out_valid_o && out_ready_i;
    if (flush_i) begin
      model.delete();
      flushes++;
    end else begin
      if (pop && model.size() != 0) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(in_data_i);
        pushes++;
      end
    end
    ready_armed = 1'b1;
  endtask

  // Drive one cycle of random traffic
  task automatic drive_random();
    in_valid_i  = chance(in_percent);
    in_data_i   = random_word();
    out_ready_i = chance(out_percent);
    flush_i     = HasFlush && chance(1) && chance(20);
  endtask

  // Reset in mid-traffic, with inputs still toggling
  task automatic reset_in_traffic();
    #2;
    rst_ni = 1'b0;
    model.delete();
    ready_armed = 1'b0;
    resets++;
    repeat (2) begin
      @(negedge clk_i);
      drive_random();
      #1;
      if (in_ready_o !== 1'b0 || out_valid_o !== 1'b0 || count_o !== '0) begin
        report_error("outputs not idle in reset");
      end
    end
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    case (Kind)
      KindFlops: name = $sformatf("trm_fifo_w%0d_d%0d", Width, Depth);
      KindRam:   name = $sformatf("trm_fifo_ram_w%0d_d%0d", Width, Depth);
      default:   name = $sformatf("trm_skid_w%0d", Width);
    endcase
`ifdef TRM_ASAP7_MACROS
    name = {name, "_macros"};
`endif
    $display("Running %s for %0d cycles", name, Cycles);
    errors = 0;
    pushes = 0;
    pops = 0;
    flushes = 0;
    resets = 0;
    ready_armed = 1'b0;
    rst_ni = 1'b0;
    flush_i = 1'b0;
    in_valid_i = 1'b0;
    in_data_i = '0;
    out_ready_i = 1'b0;
    in_percent = 50;
    out_percent = 50;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    ready_armed = 1'b1;

    // Random traffic in phases of fixed rates
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        in_percent  = 10 + 30 * $urandom_range(3);
        out_percent = 10 + 30 * $urandom_range(3);
        $display("%s: cycle %0d, input %0d%%, output %0d%%, %0d pushed, %0d popped", name, cycle,
                 in_percent, out_percent, pushes, pops);
      end
      if (cycle % ResetInterval == ResetInterval - 1) begin
        reset_in_traffic();
        // Try an access in the first cycle after reset
        drive_random();
        in_valid_i = 1'b1;
        flush_i = 1'b0;
      end else begin
        @(negedge clk_i);
        drive_random();
      end
      #1;
      check_and_update();
    end

    // Fill up, then stream at full rate through the stored words
    while (model.size() < Capacity) begin
      @(negedge clk_i);
      in_valid_i  = 1'b1;
      in_data_i   = random_word();
      out_ready_i = 1'b0;
      flush_i     = 1'b0;
      #1;
      check_and_update();
    end
    begin
      int unsigned start_pops;
      start_pops = pops;
      for (int unsigned cycle = 0; cycle < StreamCycles; cycle++) begin
        @(negedge clk_i);
        in_valid_i  = 1'b1;
        in_data_i   = random_word();
        out_ready_i = 1'b1;
        flush_i     = 1'b0;
        #1;
        check_and_update();
      end
      $display("%s: %0d words in %0d cycles at full rate", name, pops - start_pops, StreamCycles);
      if (pops - start_pops < StreamCycles - 2) begin
        report_error("output below one word per cycle");
      end
    end

    $display("%s: %0d pushed, %0d popped, %0d flushes, %0d resets", name, pushes, pops, flushes,
             resets);
    if (pushes < Cycles / 10 || (HasFlush && flushes == 0) || resets == 0) begin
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
