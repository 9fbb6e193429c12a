// Clock gate and synchronizer testbench

module tb_trm_clocking #(
    parameter int unsigned Stages = 3,
    parameter int unsigned Cycles = 5000
);

  localparam int unsigned Width = 4;
  localparam int unsigned ResetInterval = 700;
  localparam int unsigned WatchdogCycles = Cycles + 200;

  logic clk_i;
  logic rst_ni;
  logic en_i;
  logic test_en_i;
  logic clk_o;
  logic rst_no;
  logic [Width-1:0] d_i;
  logic [Width-1:0] q_o;

  // Reference state
  logic [Width-1:0] history[$];
  int unsigned gated_edges;
  int unsigned expect_gated_edges;
  int unsigned edges_since_release;
  bit gate_open;
  int unsigned errors;
  int unsigned resets;
  string name;

  trm_clk_gate u_clk_gate (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_o)
  );

  trm_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  trm_sync #(
      .Width (Width),
      .Stages(Stages)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (q_o)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at %0t: %s", name, $time, message);
  endtask

  // Count gated clock edges
  always @(posedge clk_o) begin
    gated_edges <= gated_edges + 1;
  end

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    name = $sformatf("trm_clocking_s%0d", Stages);
    $display("Running %s for %0d cycles", name, Cycles);
    errors = 0;
    resets = 0;
    gated_edges = 0;
    expect_gated_edges = 0;
    edges_since_release = 0;
    gate_open = 1'b0;
    rst_ni = 1'b0;
    en_i = 1'b0;
    test_en_i = 1'b0;
    d_i = '0;
    repeat (2) @(negedge clk_i);

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Reset asserts at once and releases on the second edge after rst_ni
      if (cycle % ResetInterval == 1) begin
        #2;
        rst_ni = 1'b0;
        #1;
        if (rst_no !== 1'b0 || q_o !== '0) begin
          report_error("reset not asserted at once");
        end
        history.delete();
        resets++;
      end else if (cycle % ResetInterval == 4) begin
        rst_ni = 1'b1;
        edges_since_release = 0;
      end
      if (rst_ni && rst_no !== (edges_since_release >= 2)) begin
        report_error($sformatf("rst_no %b after %0d edges", rst_no, edges_since_release));
      end

      // Synchronizer output is the input from Stages edges ago
      if (history.size() < Stages) begin
        if (q_o !== '0) begin
          report_error($sformatf("q_o %h before %0d inputs arrived", q_o, Stages));
        end
      end else if (q_o !== history[history.size()-Stages]) begin
        report_error($sformatf("q_o %h, expected %h", q_o, history[history.size()-Stages]));
      end

      // Gated clock follows the enable sampled while the clock is low
      if (clk_o !== 1'b0) begin
        report_error("gated clock high in the low phase");
      end
      if (gated_edges != expect_gated_edges) begin
        report_error($sformatf("%0d gated edges, expected %0d", gated_edges, expect_gated_edges));
        expect_gated_edges = gated_edges;
      end
      en_i = chance(50);
      test_en_i = chance(10);
      gate_open = en_i || test_en_i;
      if (gate_open) begin
        expect_gated_edges++;
      end
      d_i = Width'($urandom());
      if (rst_ni) begin
        history.push_back(d_i);
      end

      // Enable changes while the clock is high must not reach the output
      @(posedge clk_i);
      if (rst_ni) begin
        edges_since_release++;
      end
      #2;
      en_i = !en_i;
      test_en_i = 1'b0;
      #1;
      if (clk_o !== gate_open) begin
        report_error($sformatf("gated clock %b in the high phase, expected %b", clk_o, gate_open));
      end
    end

    $display("%s: %0d gated edges, %0d resets", name, gated_edges, resets);
    if (resets == 0 || gated_edges < Cycles / 4) begin
      report_error("too little activity");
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
