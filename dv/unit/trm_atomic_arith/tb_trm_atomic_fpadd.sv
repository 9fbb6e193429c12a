// Atomic floating-point adder testbench

module tb_trm_atomic_fpadd;
  import trm_pkg::*;

  localparam int unsigned OpTagW = 8;
  localparam int unsigned WordW = 64;
  localparam int unsigned HalfW = 32;
  localparam int unsigned Latency = 6;
  localparam int unsigned Chains = 6;
  localparam int unsigned ResetOps = 40;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogSlack = 10000;

  typedef struct {
    logic             wide;
    logic [WordW-1:0] a;
    logic [WordW-1:0] b;
    logic [WordW-1:0] expected;
    int unsigned      line;
    string            file;
  } vector_t;

  typedef struct {
    longint unsigned   due;
    logic [OpTagW-1:0] tag;
    logic [WordW-1:0]  new_value;
    logic [WordW-1:0]  fetched;
    vector_t           vector;
  } expect_t;

  logic                         clk_i;
  logic                         rst_ni;
  logic                         in_valid_i;
  logic            [OpTagW-1:0] in_tag_i;
  trm_atomic_op_t               in_op_i;
  logic            [ WordW-1:0] old_i;
  logic            [ WordW-1:0] operand_i;
  logic                         out_valid_o;
  logic            [OpTagW-1:0] out_tag_o;
  logic            [ WordW-1:0] new_o;
  logic            [ WordW-1:0] fetched_o;
  logic                         busy_o;

  // The old value comes from the testbench or, as the caller forwards it,
  // from the result leaving the adder in the same cycle
  logic                         forward;
  logic            [ WordW-1:0] old_drive;

  vector_t                      vectors32       [$];
  vector_t                      vectors64       [$];
  vector_t                      chain32         [$];
  vector_t                      chain64         [$];
  expect_t                      pending         [$];
  longint unsigned              cycle;
  int unsigned                  errors;
  int unsigned                  issued;
  int unsigned                  checked;
  int unsigned                  forwarded;
  int unsigned                  dropped;
  int unsigned                  nan_results;
  logic            [OpTagW-1:0] next_tag;
  int unsigned                  watchdog_cycles;
  string                        name;

  trm_atomic_fpadd #(
      .OpTagW(OpTagW)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_tag_i   (in_tag_i),
      .in_op_i    (in_op_i),
      .old_i      (old_i),
      .operand_i  (operand_i),
      .out_valid_o(out_valid_o),
      .out_tag_o  (out_tag_o),
      .new_o      (new_o),
      .fetched_o  (fetched_o),
      .busy_o     (busy_o)
  );

  assign old_i = forward ? new_o : old_drive;

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL %s too many errors", name);
      $fatal(1, "too many errors");
    end
  endtask

  // Read one vector file, skipping its header comments
  task automatic load(input string plusarg, input logic wide, ref vector_t list[$]);
    string path;
    string text;
    int handle;
    int unsigned number;
    if (!$value$plusargs({plusarg, "=%s"}, path)) begin
      $display("FAIL %s no +%s given", name, plusarg);
      $fatal(1, "missing vector file");
    end
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("FAIL %s cannot open %s", name, path);
      $fatal(1, "missing vector file");
    end
    number = 0;
    forever begin
      vector_t vector;
      if ($fgets(text, handle) == 0) break;
      number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      if ($sscanf(text, "%h %h %h", vector.a, vector.b, vector.expected) != 3) begin
        report_error($sformatf("%s:%0d cannot be read", path, number));
        continue;
      end
      vector.wide = wide;
      vector.line = number;
      vector.file = path;
      list.push_back(vector);
    end
    $fclose(handle);
    if (list.size() == 0) begin
      $display("FAIL %s no vectors in %s", name, path);
      $fatal(1, "empty vector file");
    end
    $display("%s: %0d vectors from %s", name, list.size(), path);
  endtask

  // Present one operation for the next clock edge
  task automatic issue(input vector_t vector, input logic use_forward,
                       input logic [HalfW-1:0] upper);
    expect_t item;
    in_valid_i = 1'b1;
    in_tag_i = next_tag;
    in_op_i = '{reserved: '0, fetch: 1'($urandom), wide: vector.wide, op: AOP_FADD};
    forward = use_forward;
    if (vector.wide) begin
      old_drive = vector.a;
      operand_i = vector.b;
      item.new_value = vector.expected;
      item.fetched = vector.a;
    end else begin
      // Upper halves of a binary32 add are not part of it
      old_drive = {upper, vector.a[HalfW-1:0]};
      operand_i = {HalfW'($urandom), vector.b[HalfW-1:0]};
      item.new_value = {upper, vector.expected[HalfW-1:0]};
      item.fetched = {HalfW'(0), vector.a[HalfW-1:0]};
    end
    if (use_forward) begin
      forwarded++;
    end
    item.due = cycle + Latency;
    item.tag = next_tag;
    item.vector = vector;
    pending.push_back(item);
    next_tag++;
    issued++;
  endtask

  task automatic idle();
    in_valid_i = 1'b0;
    forward    = 1'b0;
    in_tag_i   = 'x;
    in_op_i    = 'x;
    old_drive  = 'x;
    operand_i  = 'x;
  endtask

  // Compare the outputs with the oldest pending operation
  task automatic check_outputs();
    if (pending.size() != 0 && pending[0].due < cycle) begin
      report_error($sformatf("result of tag %0d missing", pending[0].tag));
      void'(pending.pop_front());
    end
    if (pending.size() != 0 && pending[0].due == cycle) begin
      expect_t item;
      item = pending.pop_front();
      if (out_valid_o !== 1'b1) begin
        report_error($sformatf("no result for %s:%0d", item.vector.file, item.vector.line));
      end else if (out_tag_o !== item.tag || new_o !== item.new_value ||
                   fetched_o !== item.fetched) begin
        report_error(
            $sformatf(
            "%s:%0d %h + %h", item.vector.file, item.vector.line, item.vector.a, item.vector.b));
        $display("  got tag %0d new %h fetched %h", out_tag_o, new_o, fetched_o);
        $display("  expected tag %0d new %h fetched %h", item.tag, item.new_value, item.fetched);
      end else begin
        checked++;
        if (item.vector.expected inside {64'h7FF8_0000_0000_0000, 64'h7FC0_0000}) begin
          nan_results++;
        end
      end
    end else if (out_valid_o !== 1'b0) begin
      report_error("result with no operation");
    end
  endtask

  // Advance one cycle and check the outputs after the edge
  task automatic step();
    @(negedge clk_i);
    check_outputs();
  endtask

  task automatic drain();
    idle();
    repeat (Latency + 2) step();
    if (pending.size() != 0) begin
      report_error($sformatf("%0d results never came", pending.size()));
      pending.delete();
    end
  endtask

  // Run both formats' independent vectors in random order, with idle cycles
  task automatic run_independent(input int unsigned busy_percent);
    int unsigned index32;
    int unsigned index64;
    index32 = 0;
    index64 = 0;
    $display("%s: independent vectors, %0d%% of cycles busy", name, busy_percent);
    while (index32 < vectors32.size() || index64 < vectors64.size()) begin
      if ($urandom_range(99) < busy_percent) begin
        logic pick_wide;
        pick_wide = (index32 >= vectors32.size()) || (index64 < vectors64.size() && 1'($urandom));
        if (pick_wide) begin
          issue(vectors64[index64], 1'b0, HalfW'($urandom));
          index64++;
        end else begin
          issue(vectors32[index32], 1'b0, HalfW'($urandom));
          index32++;
        end
      end else begin
        idle();
      end
      step();
      if ((index32 + index64) % 2000 == 0 && in_valid_i) begin
        $display("%s: cycle %0d, %0d issued, %0d checked", name, cycle, issued, checked);
      end
    end
    drain();
  endtask

  // Run interleaved dependent chains at one operation a cycle. A line that
  // continues its chain takes the old value forwarded from the adder output.
  task automatic run_chains(ref vector_t list[$]);
    logic [HalfW-1:0] upper[Chains];
    $display("%s: %0d dependent operations from %s", name, list.size(), list[0].file);
    foreach (list[i]) begin
      int unsigned chain;
      logic continues;
      chain = i % Chains;
      continues = (i >= Chains) && (list[i].a == list[i-Chains].expected);
      if (!continues) begin
        upper[chain] = HalfW'($urandom);
      end
      issue(list[i], continues, upper[chain]);
      if (continues && out_valid_o !== 1'b1) begin
        report_error("no result to forward");
      end
      step();
    end
    drain();
  endtask

  // Reset with the pipeline full, then start an operation in the first cycle
  task automatic run_reset();
    $display("%s: reset in mid-traffic", name);
    for (int unsigned i = 0; i < ResetOps; i++) begin
      issue(vectors64[$urandom_range(vectors64.size()-1)], 1'b0, '0);
      step();
    end
    #2;
    rst_ni = 1'b0;
    dropped += pending.size();
    pending.delete();
    repeat (2) begin
      @(negedge clk_i);
      if (out_valid_o !== 1'b0 || busy_o !== 1'b0) begin
        report_error("result or busy in reset");
      end
    end
    rst_ni = 1'b1;
    for (int unsigned i = 0; i < Latency; i++) begin
      issue(vectors32[$urandom_range(vectors32.size()-1)], 1'b0, HalfW'($urandom));
      step();
    end
    drain();
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  initial begin
    if (!$value$plusargs("testname=%s", name)) begin
      name = "tb_trm_atomic_fpadd";
    end
    cycle = 0;
    errors = 0;
    issued = 0;
    checked = 0;
    forwarded = 0;
    dropped = 0;
    nan_results = 0;
    watchdog_cycles = 0;
    next_tag = '0;
    rst_ni = 1'b0;
    idle();

    load("vectors32", 1'b0, vectors32);
    load("vectors64", 1'b1, vectors64);
    load("chain32", 1'b0, chain32);
    load("chain64", 1'b1, chain64);
    watchdog_cycles = 4 * (vectors32.size() + vectors64.size() + chain32.size() + chain64.size()) +
        WatchdogSlack;

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    run_independent(100);
    run_chains(chain64);
    run_chains(chain32);
    run_reset();
    run_independent(40);

    $display("%s: %0d issued, %0d checked, %0d forwarded, %0d dropped by reset, %0d NaN results",
             name, issued, checked, forwarded, dropped, nan_results);
    if (checked + dropped != issued) begin
      report_error("not every operation was checked");
    end
    if (forwarded == 0 || nan_results == 0) begin
      report_error("no forwarded operation or no NaN result");
    end
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    wait (watchdog_cycles != 0);
    repeat (watchdog_cycles) @(posedge clk_i);
    $display("FAIL %s watchdog expired", name);
    $fatal(1, "watchdog expired");
  end

endmodule
