// Coherence interlock testbench

module tb_trm_atomic_lock;

  import trm_pkg::*;

  localparam int unsigned NumWriters = 2;
  localparam int unsigned NumLines = CacheLines;
  localparam int unsigned LineLsb = $clog2(BeatBytes);
  localparam int unsigned BlockLsb = $clog2(MaxBurstBytes);
  localparam int unsigned LocksPerWriter = 2 ** LockIdW;
  localparam int unsigned NumLocks = NumWriters * LocksPerWriter;
  localparam int unsigned NumBlocks = 6;
  localparam int unsigned WatchdogCycles = 2000;
  localparam int unsigned FastGrantCycles = 3;
  localparam int unsigned RateCycles = 400;

  typedef logic [AddrW-1:BlockLsb] block_t;

  logic clk_i;
  logic rst_ni;
  logic clk_en_i;
  logic [NumWriters-1:0] req_valid_i;
  logic [NumWriters-1:0] req_ready_o;
  trm_lock_req_t req_i[NumWriters];
  logic [NumWriters-1:0] gnt_valid_o;
  logic [NumWriters-1:0] gnt_ready_i;
  logic [LockIdW-1:0] gnt_id_o[NumWriters];
  logic [NumWriters-1:0] rel_valid_i;
  logic [NumWriters-1:0] rel_ready_o;
  logic [LockIdW-1:0] rel_id_i[NumWriters];
  logic [NumLines-1:0] line_valid_i;
  logic [AddrW-1:LineLsb] line_addr_i[NumLines];
  logic [NumLines-1:0] line_busy_i;
  logic [NumLines-1:0] line_inval_o;
  logic [NumLocks-1:0] lock_active_o;
  logic [AddrW-1:BlockLsb] lock_block_o[NumLocks];
  logic busy_o;

  trm_atomic_lock #(
      .NumWriters(NumWriters),
      .NumLines  (NumLines)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_en_i     (clk_en_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .gnt_valid_o  (gnt_valid_o),
      .gnt_ready_i  (gnt_ready_i),
      .gnt_id_o     (gnt_id_o),
      .rel_valid_i  (rel_valid_i),
      .rel_ready_o  (rel_ready_o),
      .rel_id_i     (rel_id_i),
      .line_valid_i (line_valid_i),
      .line_addr_i  (line_addr_i),
      .line_busy_i  (line_busy_i),
      .line_inval_o (line_inval_o),
      .lock_active_o(lock_active_o),
      .lock_block_o (lock_block_o),
      .busy_o       (busy_o)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  string name;
  int unsigned errors;
  longint cycle;
  longint last_progress;
  int unsigned num_locks;
  int unsigned requested[NumWriters];
  int unsigned granted[NumWriters];
  int unsigned released[NumWriters];
  bit req_pending[NumWriters];
  bit rel_pending[NumWriters];
  block_t pending_blocks[NumWriters][$];
  longint pending_since[NumWriters][$];
  bit held[NumWriters][LocksPerWriter];
  block_t held_block[NumWriters][LocksPerWriter];
  longint release_at[NumWriters][LocksPerWriter];
  block_t pool[NumBlocks];
  int unsigned req_percent;
  int unsigned busy_percent;
  int unsigned hold_cycles;
  bit lines_frozen;
  bit mid_reset;
  int unsigned resets;
  bit fast_phase;
  int unsigned slow_grants;

  // What the lines looked like when the unit last decided
  logic [NumLines-1:0] prev_valid;
  logic [NumLines-1:0] prev_busy;
  logic [NumLines-1:0] prev_inval;
  logic [AddrW-1:LineLsb] prev_addr[NumLines];

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
    if (errors > 20) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  // A block is locked from its request until its release
  function automatic bit block_locked(block_t block);
    for (int unsigned w = 0; w < NumWriters; w++) begin
      foreach (pending_blocks[w][i]) begin
        if (pending_blocks[w][i] == block) return 1'b1;
      end
      for (int unsigned id = 0; id < LocksPerWriter; id++) begin
        if (held[w][id] && held_block[w][id] == block) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic block_t line_block(int unsigned line);
    return line_addr_i[line][AddrW-1:BlockLsb];
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  task automatic on_grant(int unsigned w);
    int unsigned id;
    block_t block;
    id = int'(gnt_id_o[w]);
    if (pending_blocks[w].size() == 0) begin
      report_error($sformatf("writer %0d grant without a request", w));
      return;
    end
    block = pending_blocks[w].pop_front();
    if (fast_phase && cycle - pending_since[w][0] > longint'(FastGrantCycles)) begin
      slow_grants++;
    end
    void'(pending_since[w].pop_front());
    if (held[w][id]) begin
      report_error($sformatf("writer %0d lock %0d granted twice", w, id));
    end
    if (!lock_active_o[w*LocksPerWriter+id] || lock_block_o[w*LocksPerWriter+id] != block) begin
      report_error($sformatf("writer %0d lock %0d names the wrong block", w, id));
    end

    // The grant was decided at the last edge: no line of the block was busy
    // then, and every valid one was dropped
    for (int unsigned i = 0; i < NumLines; i++) begin
      if (prev_valid[i] && prev_addr[i][AddrW-1:BlockLsb] == block) begin
        if (prev_busy[i]) begin
          report_error($sformatf("lock on %h granted with line %0d busy", block, i));
        end
        if (!prev_inval[i]) begin
          report_error($sformatf("line %0d of %h left valid by the grant", i, block));
        end
      end
    end
    held[w][id] = 1'b1;
    held_block[w][id] = block;
    release_at[w][id] = cycle + longint'($urandom_range(hold_cycles));
    granted[w]++;
    last_progress = cycle;
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      if (req_ready_o != '0 || gnt_valid_o != '0 || rel_ready_o != '0) begin
        report_error("valid or ready high in reset");
      end
    end else begin
      for (int unsigned w = 0; w < NumWriters; w++) begin
        if (gnt_valid_o[w] && gnt_ready_i[w]) begin
          on_grant(w);
        end
        if (req_valid_i[w] && req_ready_o[w]) begin
          int unsigned outstanding;
          outstanding = requested[w] - released[w];
          if (outstanding >= LocksPerWriter) begin
            report_error($sformatf("writer %0d has more than %0d locks", w, LocksPerWriter));
          end
          pending_blocks[w].push_back(req_i[w].block);
          pending_since[w].push_back(cycle);
          requested[w]++;
          req_pending[w] = 1'b0;
        end
        if (rel_valid_i[w] && rel_ready_o[w]) begin
          held[w][rel_id_i[w]] = 1'b0;
          released[w]++;
          rel_pending[w] = 1'b0;
        end
      end

      // Apply invalidation and keep what the unit saw
      for (int unsigned i = 0; i < NumLines; i++) begin
        if (line_inval_o[i] && line_busy_i[i]) begin
          report_error($sformatf("busy line %0d invalidated", i));
        end
      end
      prev_valid = line_valid_i;
      prev_busy  = line_busy_i;
      prev_inval = line_inval_o;
      prev_addr  = line_addr_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Lines change as the operation pipeline would change them: nothing new
  // starts on a block that is locked or asked for
  task automatic drive_lines();
    int unsigned line;
    block_t block;
    line_valid_i = line_valid_i & ~prev_inval;
    if (lines_frozen) begin
      line_busy_i = '0;
      return;
    end
    for (int unsigned i = 0; i < NumLines; i++) begin
      if (line_busy_i[i] && chance(20)) begin
        line_busy_i[i] = 1'b0;
      end
    end
    if (chance(busy_percent)) begin
      line = $urandom_range(NumLines - 1);
      if (!line_valid_i[line]) begin
        block = pool[$urandom_range(NumBlocks-1)];
        if (!block_locked(block)) begin
          line_addr_i[line]  = {block, 2'($urandom())};
          line_valid_i[line] = 1'b1;
          line_busy_i[line]  = 1'b1;
        end
      end else if (!line_busy_i[line] && !block_locked(line_block(line))) begin
        line_busy_i[line] = 1'b1;
      end
    end
  endtask

  task automatic drive_writers();
    logic [NumWriters-1:0] gnt_ready;
    logic [NumWriters-1:0] req_valid;
    logic [NumWriters-1:0] rel_valid;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      gnt_ready[w] = chance(fast_phase ? 100 : 70);
      if (!req_pending[w] && requested[w] < num_locks && chance(req_percent)) begin
        req_i[w].block = pool[$urandom_range(NumBlocks-1)];
        req_pending[w] = 1'b1;
      end
      req_valid[w] = req_pending[w];
      if (!rel_pending[w]) begin
        for (int unsigned id = 0; id < LocksPerWriter; id++) begin
          if (!rel_pending[w] && held[w][id] && release_at[w][id] <= cycle) begin
            rel_id_i[w] = LockIdW'(id);
            rel_pending[w] = 1'b1;
          end
        end
      end
      rel_valid[w] = rel_pending[w];
    end

    // Drive whole vectors, so that every bit changes in one update
    gnt_ready_i = gnt_ready;
    req_valid_i = req_valid;
    rel_valid_i = rel_valid;
  endtask

  // Reset in traffic: every lock and line is dropped, and both writers ask
  // for a lock in the first cycle after reset
  task automatic reset_in_traffic();
    $display("%s: reset in traffic at cycle %0d", name, cycle);
    rst_ni = 1'b0;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      pending_blocks[w].delete();
      pending_since[w].delete();
      req_pending[w] = 1'b0;
      rel_pending[w] = 1'b0;
      for (int unsigned id = 0; id < LocksPerWriter; id++) held[w][id] = 1'b0;
      requested[w] = granted[w];
      released[w]  = granted[w];
    end
    line_valid_i = '0;
    line_busy_i  = '0;
    prev_inval   = '0;
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;
    resets++;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      req_i[w].block = pool[$urandom_range(NumBlocks-1)];
      req_pending[w] = 1'b1;
    end
    req_valid_i   = '1;
    rel_valid_i   = '0;
    last_progress = cycle;
  endtask

  task automatic run_until_done();
    while ((requested[0] < num_locks) || (requested[1] < num_locks) || (released[0] < num_locks)
           || (released[1] < num_locks)) begin
      @(negedge clk_i);
      if (mid_reset && resets == 0 && granted[0] > num_locks / 2) begin
        reset_in_traffic();
        continue;
      end
      drive_lines();
      drive_writers();
      if (cycle - last_progress > longint'(WatchdogCycles)) begin
        $fatal(1, "FAIL %s no grant for %0d cycles", name, WatchdogCycles);
      end
    end
  endtask

  task automatic reset_counts();
    for (int unsigned w = 0; w < NumWriters; w++) begin
      requested[w] = 0;
      granted[w]   = 0;
      released[w]  = 0;
    end
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    if (!$value$plusargs("testname=%s", name)) begin
      name = "trm_atomic_lock";
    end
    if (!$value$plusargs("locks=%d", num_locks)) num_locks = 2000;
    mid_reset = $test$plusargs("mid_reset");
    resets = 0;
    errors = 0;
    cycle = 0;
    slow_grants = 0;
    for (int unsigned b = 0; b < NumBlocks; b++) begin
      pool[b] = block_t'({$urandom(), $urandom()});
    end
    clk_en_i = 1'b1;
    rst_ni = 1'b0;
    req_valid_i = '0;
    gnt_ready_i = '0;
    rel_valid_i = '0;
    line_valid_i = '0;
    line_busy_i = '0;
    prev_inval = '0;
    for (int unsigned i = 0; i < NumLines; i++) line_addr_i[i] = '0;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      req_i[w] = '0;
      rel_id_i[w] = '0;
      req_pending[w] = 1'b0;
      rel_pending[w] = 1'b0;
      for (int unsigned id = 0; id < LocksPerWriter; id++) held[w][id] = 1'b0;
    end
    reset_counts();
    lines_frozen = 1'b0;
    fast_phase   = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    last_progress = cycle;

    // Racing locks on few blocks, with lines that atomics keep busy
    req_percent = 60;
    busy_percent = 40;
    hold_cycles = 40;
    $display("%s: %0d locks per writer on %0d blocks with busy lines", name, num_locks, NumBlocks);
    run_until_done();
    $display("%s: cycle %0d, %0d and %0d locks granted", name, cycle, granted[0], granted[1]);

    // Idle lines and short holds: grants must come within a few cycles, one a cycle
    reset_counts();
    lines_frozen = 1'b1;
    fast_phase   = 1'b1;
    req_percent  = 100;
    hold_cycles  = 2;
    begin
      longint start;
      start = cycle;
      run_until_done();
      $display("%s: %0d uncontended locks per writer in %0d cycles, %0d slow grants", name,
               num_locks, cycle - start, slow_grants);
      if (cycle - start > longint'(2 * num_locks) + longint'(RateCycles)) begin
        report_error("locks slower than one every two cycles per writer");
      end
      if (slow_grants != 0) begin
        report_error($sformatf("%0d grants later than %0d cycles", slow_grants, FastGrantCycles));
      end
    end

    repeat (5) @(negedge clk_i);
    if (busy_o) report_error("busy after every lock is released");
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
