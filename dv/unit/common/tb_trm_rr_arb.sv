// Round-robin arbiter testbench

module tb_trm_rr_arb #(
    parameter int unsigned N = 5,
    parameter int unsigned Cycles = 20000
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned ResetInterval = 4000;
  localparam int unsigned WatchdogCycles = Cycles + 200;

  logic clk_i;
  logic rst_ni;
  logic [N-1:0] req_i;
  logic advance_i;
  logic [N-1:0] gnt_o;
  logic [IdxWidth-1:0] gnt_idx_o;
  logic gnt_valid_o;

  // Reference pointer: the search starts one above the last taken grant
  int unsigned last_taken;
  int unsigned errors;
  int unsigned grants_taken;
  int unsigned resets;
  int unsigned req_percent;
  int unsigned taken[N];
  string name;

  trm_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .advance_i  (advance_i),
      .gnt_o      (gnt_o),
      .gnt_idx_o  (gnt_idx_o),
      .gnt_valid_o(gnt_valid_o)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at %0t: %s", name, $time, message);
  endtask

  // Compare the grant with a search from the pointer
  task automatic check_and_update();
    int winner;
    logic [N-1:0] expect_gnt;
    winner = -1;
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned candidate;
      candidate = (last_taken + step) % N;
      if (winner < 0 && req_i[candidate]) begin
        winner = int'(candidate);
      end
    end
    expect_gnt = '0;
    if (winner >= 0) begin
      expect_gnt[winner] = 1'b1;
    end
    if (gnt_valid_o !== (winner >= 0)) begin
      report_error($sformatf("gnt_valid %b for req %b", gnt_valid_o, req_i));
    end
    if (gnt_o !== expect_gnt) begin
      report_error($sformatf("gnt %b, expected %b for req %b", gnt_o, expect_gnt, req_i));
    end
    if (winner >= 0 && 32'(gnt_idx_o) != winner) begin
      report_error($sformatf("gnt_idx %0d, expected %0d", gnt_idx_o, winner));
    end
    if (advance_i && winner >= 0) begin
      last_taken = winner;
      taken[winner]++;
      grants_taken++;
    end
  endtask

  // Drive requests, holding some until granted
  task automatic drive_random();
    for (int unsigned i = 0; i < N; i++) begin
      if (!(req_i[i] && !(gnt_o[i] && advance_i)) || chance(10)) begin
        req_i[i] = chance(req_percent);
      end
    end
    #1;
    advance_i = gnt_valid_o && chance(70);
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    name = $sformatf("trm_rr_arb_n%0d", N);
    $display("Running %s for %0d cycles", name, Cycles);
    errors = 0;
    grants_taken = 0;
    resets = 0;
    last_taken = N - 1;
    foreach (taken[i]) taken[i] = 0;
    rst_ni = 1'b0;
    req_i = '0;
    advance_i = 1'b0;
    req_percent = 50;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle % PhaseCycles == 0) begin
        req_percent = (cycle / PhaseCycles % 4 == 3) ? 100 : 5 + 30 * $urandom_range(3);
        $display("%s: cycle %0d, request rate %0d%%, %0d grants taken", name, cycle, req_percent,
                 grants_taken);
      end

      // Reset in mid-traffic, then request in the first cycle after it
      if (cycle % ResetInterval == ResetInterval - 1) begin
        #2;
        rst_ni = 1'b0;
        last_taken = N - 1;
        resets++;
        repeat (2) @(negedge clk_i);
        rst_ni = 1'b1;
      end

      drive_random();
      #1;
      check_and_update();
    end

    // Check that every requester was served
    for (int unsigned i = 0; i < N; i++) begin
      if (taken[i] == 0) begin
        report_error($sformatf("requester %0d never served", i));
      end
    end
    $display("%s: %0d grants taken, %0d resets", name, grants_taken, resets);
    if (grants_taken < Cycles / 10 || resets == 0) begin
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
