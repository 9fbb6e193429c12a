// Atomic integer unit testbench

module tb_trm_atomic_alu;
  import trm_pkg::*;

  localparam int unsigned OpTagW = 6;
  localparam int unsigned WordW = 64;
  localparam int unsigned HalfW = 32;
  localparam int unsigned Latency = 2;
  localparam int unsigned MaxWords = 4;
  localparam int unsigned ResetOps = 20;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogCycles = 2000000;

  localparam trm_aop_e IntegerOps[12] = '{
      AOP_ADD,
      AOP_AND,
      AOP_OR,
      AOP_XOR,
      AOP_SWAP,
      AOP_CSWAP,
      AOP_MIN_S,
      AOP_MAX_S,
      AOP_MIN_U,
      AOP_MAX_U,
      AOP_SIGNAL_SET,
      AOP_SIGNAL_ADD
  };

  localparam logic [WordW-1:0] Corners[16] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_8000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'h0000_0001_0000_0000,
      64'hFFFF_FFFF_0000_0000,
      64'hFFFF_FFFF_7FFF_FFFF,
      64'hFFFF_FFFF_8000_0000,
      64'h8000_0000_FFFF_FFFF,
      64'h7FFF_FFFF_8000_0000,
      64'h0000_0001_FFFF_FFFF
  };

  typedef struct {
    trm_atomic_op_t   op;
    logic [WordW-1:0] old;
    logic [WordW-1:0] operand;
    logic [WordW-1:0] compare;
  } operation_t;

  typedef struct {
    longint unsigned   due;
    logic [OpTagW-1:0] tag;
    logic [WordW-1:0]  new_value;
    logic [WordW-1:0]  fetched;
    operation_t        operation;
  } expect_t;

  logic                         clk_i;
  logic                         rst_ni;
  logic                         in_valid_i;
  logic            [OpTagW-1:0] in_tag_i;
  trm_atomic_op_t               in_op_i;
  logic            [ WordW-1:0] old_i;
  logic            [ WordW-1:0] operand_i;
  logic            [ WordW-1:0] compare_i;
  logic                         out_valid_o;
  logic            [OpTagW-1:0] out_tag_o;
  logic            [ WordW-1:0] new_o;
  logic            [ WordW-1:0] fetched_o;
  logic                         busy_o;

  // The old value comes from the testbench or, as the caller forwards it,
  // from the result leaving the unit in the same cycle
  logic                         forward;
  logic            [ WordW-1:0] old_drive;

  expect_t                      pending             [       $];
  logic            [ WordW-1:0] memory              [MaxWords];
  longint unsigned              last_issue          [MaxWords];
  longint unsigned              cycle;
  int unsigned                  errors;
  int unsigned                  issued;
  int unsigned                  checked;
  int unsigned                  forwarded;
  int unsigned                  dropped;
  int unsigned                  total_ops;
  logic            [OpTagW-1:0] next_tag;
  string                        name;

  // Cases that a weak stimulus would miss
  int unsigned                  compare_hits;
  int unsigned                  compare_misses;
  int unsigned                  carries_across_half;
  int unsigned                  high_halves_equal;
  int unsigned                  signs_differ;

  trm_atomic_alu #(
      .OpTagW(OpTagW)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_tag_i   (in_tag_i),
      .in_op_i    (in_op_i),
      .old_i      (old_i),
      .operand_i  (operand_i),
      .compare_i  (compare_i),
      .out_valid_o(out_valid_o),
      .out_tag_o  (out_tag_o),
      .new_o      (new_o),
      .fetched_o  (fetched_o),
      .busy_o     (busy_o)
  );

  assign old_i = forward ? new_o : old_drive;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  function automatic logic [WordW-1:0] model_new(operation_t operation);
    longint unsigned old_u;
    longint unsigned operand_u;
    longint signed   old_s;
    longint signed   operand_s;
    longint unsigned result;
    if (operation.op.wide) begin
      old_u = operation.old;
      operand_u = operation.operand;
    end else begin
      old_u = longint'(operation.old[HalfW-1:0]);
      operand_u = longint'(operation.operand[HalfW-1:0]);
    end

    // Sign-extend a 32-bit word so that one signed compare serves both sizes
    if (operation.op.wide) begin
      old_s = longint'(operation.old);
      operand_s = longint'(operation.operand);
    end else begin
      old_s = longint'(signed'(operation.old[HalfW-1:0]));
      operand_s = longint'(signed'(operation.operand[HalfW-1:0]));
    end

    case (operation.op.op)
      AOP_ADD, AOP_SIGNAL_ADD: result = old_u + operand_u;
      AOP_AND: result = old_u & operand_u;
      AOP_OR: result = old_u | operand_u;
      AOP_XOR: result = old_u ^ operand_u;
      AOP_SWAP, AOP_SIGNAL_SET: result = operand_u;
      AOP_CSWAP: begin
        if (operation.op.wide) begin
          result = (operation.old == operation.compare) ? operand_u : old_u;
        end else begin
          result = (operation.old[HalfW-1:0] == operation.compare[HalfW-1:0]) ? operand_u : old_u;
        end
      end
      AOP_MIN_S: result = (old_s <= operand_s) ? old_u : operand_u;
      AOP_MAX_S: result = (old_s >= operand_s) ? old_u : operand_u;
      AOP_MIN_U: result = (old_u <= operand_u) ? old_u : operand_u;
      AOP_MAX_U: result = (old_u >= operand_u) ? old_u : operand_u;
      default: result = 'x;
    endcase

    if (operation.op.wide) begin
      return result;
    end
    return {operation.old[WordW-1:HalfW], result[HalfW-1:0]};
  endfunction

  function automatic logic [WordW-1:0] model_fetched(operation_t operation);
    return operation.op.wide ? operation.old : {HalfW'(0), operation.old[HalfW-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Draw a value, often a corner or close to another value
  function automatic logic [WordW-1:0] pick_value(logic [WordW-1:0] other);
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 25) begin
      return Corners[$urandom_range($size(Corners)-1)];
    end else if (roll < 35) begin
      return other;
    end else if (roll < 45) begin
      return {other[WordW-1:HalfW], HalfW'($urandom)};
    end else if (roll < 55) begin
      return {HalfW'($urandom), other[HalfW-1:0]};
    end else if (roll < 60) begin
      return other + WordW'(1);
    end else if (roll < 65) begin
      return other - WordW'(1);
    end
    return {$urandom, $urandom};
  endfunction

  function automatic operation_t random_operation(logic [WordW-1:0] old);
    operation_t operation;
    operation.op = '{
        reserved: '0,
        fetch: 1'($urandom),
        wide: 1'($urandom),
        op: IntegerOps[$urandom_range($size(IntegerOps)-1)]
    };
    operation.old = old;
    operation.operand = pick_value(old);
    operation.compare = ($urandom_range(1) == 0) ? old : pick_value(old);
    return operation;
  endfunction

  task automatic count_cases(operation_t operation);
    logic [HalfW:0] low_sum;
    if (operation.op.op == AOP_CSWAP) begin
      if (operation.op.wide ? (operation.old == operation.compare) :
          (operation.old[HalfW-1:0] == operation.compare[HalfW-1:0])) begin
        compare_hits++;
      end else begin
        compare_misses++;
      end
    end
    low_sum = {1'b0, operation.old[HalfW-1:0]} + {1'b0, operation.operand[HalfW-1:0]};
    if (operation.op.wide && operation.op.op == AOP_ADD && low_sum[HalfW]) begin
      carries_across_half++;
    end
    if (operation.op.op inside {AOP_MIN_S, AOP_MAX_S, AOP_MIN_U, AOP_MAX_U}) begin
      if (operation.op.wide && operation.old[WordW-1:HalfW] == operation.operand[WordW-1:HalfW] &&
          operation.old != operation.operand) begin
        high_halves_equal++;
      end
      if (operation.old[operation.op.wide ? WordW-1 : HalfW-1] !=
          operation.operand[operation.op.wide ? WordW-1 : HalfW-1]) begin
        signs_differ++;
      end
    end
  endtask

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL %s too many errors", name);
      $fatal(1, "too many errors");
    end
  endtask

  // Present one operation for the next clock edge
  task automatic issue(input operation_t operation, input logic use_forward);
    expect_t item;
    in_valid_i = 1'b1;
    in_tag_i = next_tag;
    in_op_i = operation.op;
    forward = use_forward;
    old_drive = operation.old;
    operand_i = operation.operand;
    compare_i = operation.compare;
    item.due = cycle + Latency;
    item.tag = next_tag;
    item.new_value = model_new(operation);
    item.fetched = model_fetched(operation);
    item.operation = operation;
    pending.push_back(item);
    count_cases(operation);
    if (use_forward) begin
      forwarded++;
    end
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
    compare_i  = 'x;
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
        report_error($sformatf("no result for tag %0d", item.tag));
      end else if (out_tag_o !== item.tag || new_o !== item.new_value ||
                   fetched_o !== item.fetched) begin
        report_error($sformatf(
                     "%s%s old %h operand %h compare %h",
                     item.operation.op.op.name(),
                     item.operation.op.wide ? "" : " 32-bit",
                     item.operation.old,
                     item.operation.operand,
                     item.operation.compare
                     ));
        $display("  got tag %0d new %h fetched %h", out_tag_o, new_o, fetched_o);
        $display("  expected tag %0d new %h fetched %h", item.tag, item.new_value, item.fetched);
      end else begin
        checked++;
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

  // Independent operations on random words, with idle cycles
  task automatic run_independent(input int unsigned ops, input int unsigned busy_percent);
    int unsigned count;
    count = 0;
    $display("%s: %0d independent operations, %0d%% of cycles busy", name, ops, busy_percent);
    while (count < ops) begin
      if ($urandom_range(99) < busy_percent) begin
        issue(random_operation(pick_value({$urandom, $urandom})), 1'b0);
        count++;
      end else begin
        idle();
      end
      step();
    end
    drain();
  endtask

  // Dependent operations on a few words. An operation that enters exactly two
  // cycles after the last one on its word takes the forwarded result, and a
  // later one reads the word as the cache would hold it.
  task automatic run_words(input int unsigned ops, input int unsigned words,
                           input int unsigned busy_percent);
    int unsigned count;
    count = 0;
    $display("%s: %0d dependent operations on %0d words, %0d%% of cycles busy", name, ops, words,
             busy_percent);
    for (int unsigned w = 0; w < words; w++) begin
      memory[w] = pick_value({$urandom, $urandom});
      last_issue[w] = 0;
    end
    while (count < ops) begin
      int unsigned word;
      logic found;
      found = 1'b0;
      word  = $urandom_range(words - 1);
      for (int unsigned i = 0; i < words && !found; i++) begin
        int unsigned candidate;
        candidate = (word + i) % words;
        if (last_issue[candidate] == 0 || cycle >= last_issue[candidate] + Latency) begin
          word  = candidate;
          found = 1'b1;
        end
      end
      if (found && $urandom_range(99) < busy_percent) begin
        operation_t operation;
        logic use_forward;
        use_forward = (last_issue[word] != 0) && (cycle == last_issue[word] + Latency);
        if (use_forward && out_valid_o !== 1'b1) begin
          report_error("no result to forward");
        end
        operation = random_operation(memory[word]);
        issue(operation, use_forward);
        memory[word] = model_new(operation);
        last_issue[word] = cycle;
        count++;
      end else begin
        idle();
      end
      step();
      if (count % 5000 == 0 && in_valid_i) begin
        $display("%s: cycle %0d, %0d issued, %0d checked, %0d forwarded", name, cycle, issued,
                 checked, forwarded);
      end
    end
    drain();
  endtask

  // Reset with the pipeline full, then start an operation in the first cycle
  task automatic run_reset();
    $display("%s: reset in mid-traffic", name);
    for (int unsigned i = 0; i < ResetOps; i++) begin
      issue(random_operation({$urandom, $urandom}), 1'b0);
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
    for (int unsigned i = 0; i < 2 * Latency; i++) begin
      issue(random_operation({$urandom, $urandom}), 1'b0);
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
      name = "tb_trm_atomic_alu";
    end
    if (!$value$plusargs("ops=%d", total_ops)) begin
      total_ops = 20000;
    end
    cycle = 0;
    errors = 0;
    issued = 0;
    checked = 0;
    forwarded = 0;
    dropped = 0;
    compare_hits = 0;
    compare_misses = 0;
    carries_across_half = 0;
    high_halves_equal = 0;
    signs_differ = 0;
    next_tag = '0;
    rst_ni = 1'b0;
    idle();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    run_independent(total_ops / 4, 100);
    run_words(total_ops / 4, Latency, 100);
    run_reset();
    run_words(total_ops / 4, MaxWords, 60);
    run_independent(total_ops / 4, 30);

    $display("%s: %0d issued, %0d checked, %0d forwarded, %0d dropped by reset", name, issued,
             checked, forwarded, dropped);
    $display("%s: %0d compare-swap hits and %0d misses, %0d carries across the halves", name,
             compare_hits, compare_misses, carries_across_half);
    $display("%s: %0d min or max with equal upper halves, %0d with different signs", name,
             high_halves_equal, signs_differ);
    if (checked + dropped != issued) begin
      report_error("not every operation was checked");
    end
    if (forwarded == 0 || compare_hits == 0 || compare_misses == 0 || carries_across_half == 0 ||
        high_halves_equal == 0 || signs_differ == 0) begin
      report_error("a case was never reached");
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
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("FAIL %s watchdog expired", name);
    $fatal(1, "watchdog expired");
  end

endmodule
