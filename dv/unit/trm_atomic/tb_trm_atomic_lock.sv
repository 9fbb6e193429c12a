// Coherence interlock testbench

module tb_trm_atomic_lock;

  import trm_pkg::*;
  import trm_atomic_pkg::*;

  localparam int unsigned NumLines = CacheLines;
  localparam int unsigned NumBlocks = 6;
  localparam int unsigned TicketLimit = 2 ** TicketCountW - 1;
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
  logic [NumWriters-1:0] gnt_ticket_o;
  logic [NumWriters-1:0] rel_valid_i;
  logic [NumWriters-1:0] rel_ready_o;
  logic [LockIdW-1:0] rel_id_i[NumWriters];
  logic [NumLines-1:0] line_valid_i;
  logic [AddrW-1:LineLsb] line_addr_i[NumLines];
  logic [NumLines-1:0] line_busy_i;
  logic [NumLines-1:0] line_inval_o;
  logic [NumLines-1:0] fill_wait_i;
  logic [BucketW-1:0] fill_wait_bucket_i[NumLines];
  logic [AddrW-1:BlockLsb] fill_block_i;
  logic fill_clear_o;
  logic [NumLocks-1:0] lock_active_o;
  logic [NumLocks-1:0] lock_granted_o;
  logic [AddrW-1:BlockLsb] lock_block_o[NumLocks];
  logic busy_o;

  trm_atomic_lock #(
      .NumLines(NumLines)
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
      .gnt_ticket_o (gnt_ticket_o),
      .rel_valid_i  (rel_valid_i),
      .rel_ready_o  (rel_ready_o),
      .rel_id_i     (rel_id_i),
      .line_valid_i (line_valid_i),
      .line_addr_i  (line_addr_i),
      .line_busy_i  (line_busy_i),
      .line_inval_o (line_inval_o),
      .fill_wait_i       (fill_wait_i),
      .fill_wait_bucket_i(fill_wait_bucket_i),
      .fill_block_i      (fill_block_i),
      .fill_clear_o      (fill_clear_o),
      .lock_active_o     (lock_active_o),
      .lock_granted_o    (lock_granted_o),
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
  int unsigned ticket_grants;
  int unsigned lock_grants;
  int unsigned closed_locks;
  bit req_pending[NumWriters];
  bit rel_pending[NumWriters];
  bit gnt_seen[NumWriters];
  block_t pending_blocks[NumWriters][$];
  longint pending_since[NumWriters][$];
  bit held[NumWriters][GrantsPerWriter];
  bit fired[NumWriters][GrantsPerWriter];
  bit held_ticket[NumWriters][GrantsPerWriter];
  block_t held_block[NumWriters][GrantsPerWriter];
  longint release_at[NumWriters][GrantsPerWriter];
  int unsigned tickets[TicketBuckets];
  block_t pool[NumBlocks];
  int unsigned pool_size;
  int unsigned req_percent;
  int unsigned busy_percent;
  int unsigned hold_cycles;
  bit lines_frozen;
  bit mid_reset;
  int unsigned resets;
  bit fast_phase;
  int unsigned slow_grants;

  // A fill waiting for its bucket, on a line allocated to its block
  bit fill_waiting;
  int unsigned fill_line;
  bit filling[NumLines];
  int unsigned fills_issued;
  int unsigned fills_waited;

  // What the lines looked like when the unit last decided
  logic [NumLines-1:0] prev_valid;
  logic [NumLines-1:0] prev_busy;
  logic [NumLines-1:0] prev_inval;
  logic [AddrW-1:LineLsb] prev_addr[NumLines];
  bit prev_filling[NumLines];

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

  // Operations and fills never enter a block that a lock covers or asks
  // for, as the pipeline reads it from the interlock
  function automatic bit block_locked(block_t block);
    for (int unsigned k = 0; k < NumLocks; k++) begin
      if (lock_active_o[k] && lock_block_o[k] == block) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fills hold only for granted locks on their block
  function automatic bit block_granted(block_t block);
    for (int unsigned k = 0; k < NumLocks; k++) begin
      if (lock_granted_o[k] && lock_block_o[k] == block) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A fill that waits closes its bucket
  function automatic bit bucket_closed(block_t block);
    for (int unsigned i = 0; i < NumLines; i++) begin
      if (prev_filling[i] && block_bucket(prev_addr[i][AddrW-1:BlockLsb]) == block_bucket(block)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic block_t line_block(int unsigned line);
    return line_addr_i[line][AddrW-1:BlockLsb];
  endfunction

  function automatic int unsigned tickets_total();
    int unsigned total;
    total = 0;
    foreach (tickets[b]) total += tickets[b];
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  // A new grant was decided at the last edge, against the lines seen then
  task automatic on_decide(int unsigned w);
    int unsigned id;
    block_t block;
    bit ticket;
    id = int'(gnt_id_o[w]);
    ticket = gnt_ticket_o[w];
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
      report_error($sformatf("writer %0d grant %0d given twice", w, id));
    end

    if (ticket) begin
      // No line, fill or work on the block, and its bucket open with room
      for (int unsigned i = 0; i < NumLines; i++) begin
        if (prev_valid[i] && prev_addr[i][AddrW-1:BlockLsb] == block) begin
          report_error($sformatf("ticket on %h with line %0d allocated", block, i));
        end
      end
      if (bucket_closed(block)) begin
        report_error($sformatf("ticket on %h in a closed bucket", block));
      end
      tickets[block_bucket(block)]++;
      if (tickets[block_bucket(block)] > TicketLimit) begin
        report_error($sformatf("bucket %0d holds %0d tickets", block_bucket(block),
                               tickets[block_bucket(block)]));
      end
      ticket_grants++;
    end else begin
      bit named;
      // No line of the block busy, and every cached one dropped
      for (int unsigned i = 0; i < NumLines; i++) begin
        if (prev_valid[i] && prev_addr[i][AddrW-1:BlockLsb] == block) begin
          if (prev_busy[i]) begin
            report_error($sformatf("lock on %h granted with line %0d busy", block, i));
          end
          if (!prev_inval[i] && !prev_filling[i]) begin
            report_error($sformatf("line %0d of %h left valid by the grant", i, block));
          end
        end
      end
      named = 1'b0;
      for (int unsigned k = w * LocksPerWriter; k < (w + 1) * LocksPerWriter; k++) begin
        if (lock_active_o[k] && lock_block_o[k] == block) named = 1'b1;
      end
      if (!named) report_error($sformatf("writer %0d lock on %h names no active lock", w, block));
      lock_grants++;
      if (bucket_closed(block)) begin
        bit cached;
        cached = 1'b0;
        for (int unsigned i = 0; i < NumLines; i++) begin
          if (prev_valid[i] && prev_addr[i][AddrW-1:BlockLsb] == block) cached = 1'b1;
        end
        if (!cached) closed_locks++;
      end
    end
    held[w][id] = 1'b1;
    fired[w][id] = 1'b0;
    held_ticket[w][id] = ticket;
    held_block[w][id] = block;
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
        if (gnt_valid_o[w] && !gnt_seen[w]) begin
          on_decide(w);
          gnt_seen[w] = 1'b1;
        end
        if (gnt_valid_o[w] && gnt_ready_i[w]) begin
          int unsigned id;
          id = int'(gnt_id_o[w]);
          fired[w][id] = 1'b1;
          release_at[w][id] = cycle + longint'($urandom_range(hold_cycles));
          gnt_seen[w] = 1'b0;
        end
        if (req_valid_i[w] && req_ready_o[w]) begin
          int unsigned outstanding;
          outstanding = requested[w] - released[w];
          if (outstanding >= GrantsPerWriter) begin
            report_error($sformatf("writer %0d has more than %0d grants", w, GrantsPerWriter));
          end
          pending_blocks[w].push_back(req_i[w].block);
          pending_since[w].push_back(cycle);
          requested[w]++;
          req_pending[w] = 1'b0;
        end
        if (rel_valid_i[w] && rel_ready_o[w]) begin
          int unsigned id;
          id = int'(rel_id_i[w]);
          if (!held[w][id] || !fired[w][id]) report_error($sformatf("writer %0d releases %0d", w, id));
          if (held_ticket[w][id]) tickets[block_bucket(held_block[w][id])]--;
          held[w][id] = 1'b0;
          fired[w][id] = 1'b0;
          released[w]++;
          rel_pending[w] = 1'b0;
        end
      end

      // A fill issues only when no ticket it knows of is in its bucket
      if (fill_waiting && fill_clear_o && tickets[block_bucket(fill_block_i)] != 0) begin
        report_error($sformatf("fill of %h clear with %0d tickets in its bucket", fill_block_i,
                               tickets[block_bucket(fill_block_i)]));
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
      prev_filling = filling;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Lines change as the operation pipeline would change them. A miss
  // allocates a line at once and issues its fill once the bucket is empty
  // and no lock covers the block, and the line is then busy.
  task automatic drive_lines();
    int unsigned line;
    block_t block;
    for (int unsigned i = 0; i < NumLines; i++) begin
      if (prev_inval[i] && !filling[i]) line_valid_i[i] = 1'b0;
    end
    if (fill_waiting) begin
      if (fill_clear_o && !block_granted(line_block(fill_line))) begin
        line_busy_i[fill_line] = 1'b1;
        filling[fill_line] = 1'b0;
        fill_waiting = 1'b0;
        fills_issued++;
      end else begin
        fills_waited++;
      end
    end
    if (lines_frozen) begin
      line_busy_i = '0;
      drive_fill_inputs();
      return;
    end
    for (int unsigned i = 0; i < NumLines; i++) begin
      if (line_busy_i[i] && !filling[i] && chance(20)) begin
        line_busy_i[i] = 1'b0;
      end
    end
    if (chance(busy_percent)) begin
      line = $urandom_range(NumLines - 1);
      if (!line_valid_i[line]) begin
        block = pool[$urandom_range(pool_size-1)];
        if (!fill_waiting && !block_locked(block)) begin
          bit present;
          present = 1'b0;
          for (int unsigned i = 0; i < NumLines; i++) begin
            if (line_valid_i[i] && line_block(i) == block) present = 1'b1;
          end
          if (!present) begin
            line_addr_i[line] = {block, 2'($urandom())};
            line_valid_i[line] = 1'b1;
            line_busy_i[line] = 1'b1;
            filling[line] = 1'b1;
            fill_line = line;
            fill_waiting = 1'b1;
          end
        end
      end else if (!filling[line] && !line_busy_i[line] && !block_locked(line_block(line))) begin
        line_busy_i[line] = 1'b1;
      end
    end
    drive_fill_inputs();
  endtask

  // A filling line is allocated and busy, and its fill closes its bucket
  task automatic drive_fill_inputs();
    for (int unsigned i = 0; i < NumLines; i++) begin
      fill_wait_i[i] = filling[i];
      fill_wait_bucket_i[i] = block_bucket(line_block(i));
    end
    fill_block_i = line_block(fill_line);
  endtask

  task automatic drive_writers();
    logic [NumWriters-1:0] gnt_ready;
    logic [NumWriters-1:0] req_valid;
    logic [NumWriters-1:0] rel_valid;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      gnt_ready[w] = chance(fast_phase ? 100 : 70);
      if (!req_pending[w] && requested[w] < num_locks
          && (requested[w] - released[w]) < GrantsPerWriter && chance(req_percent)) begin
        req_i[w].block = pool[$urandom_range(pool_size-1)];
        req_pending[w] = 1'b1;
      end
      req_valid[w] = req_pending[w];
      if (!rel_pending[w]) begin
        for (int unsigned id = 0; id < GrantsPerWriter; id++) begin
          if (!rel_pending[w] && held[w][id] && fired[w][id] && release_at[w][id] <= cycle) begin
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

  // Reset in traffic: every grant and line is dropped, and both writers ask
  // in the first cycle after reset
  task automatic reset_in_traffic();
    $display("%s: reset in traffic at cycle %0d", name, cycle);
    rst_ni = 1'b0;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      pending_blocks[w].delete();
      pending_since[w].delete();
      req_pending[w] = 1'b0;
      rel_pending[w] = 1'b0;
      gnt_seen[w] = 1'b0;
      for (int unsigned id = 0; id < GrantsPerWriter; id++) held[w][id] = 1'b0;
      requested[w] = granted[w];
      released[w]  = granted[w];
    end
    foreach (tickets[b]) tickets[b] = 0;
    line_valid_i = '0;
    line_busy_i  = '0;
    prev_inval   = '0;
    fill_waiting = 1'b0;
    fill_wait_i = '0;
    for (int unsigned i = 0; i < NumLines; i++) filling[i] = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;
    resets++;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      req_i[w].block = pool[$urandom_range(pool_size-1)];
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

  // Both writers ask for tickets on one block and keep them: the bucket
  // fills, the writers are held rather than given locks, and they go on
  // once tickets come back
  task automatic overflow_bucket();
    longint stalled;
    reset_counts();
    lines_frozen = 1'b1;
    fast_phase = 1'b0;
    req_percent = 100;
    hold_cycles = 0;
    pool_size = 1;
    num_locks = GrantsPerWriter;
    lock_grants = 0;
    ticket_grants = 0;
    for (int unsigned w = 0; w < NumWriters; w++) begin
      for (int unsigned id = 0; id < GrantsPerWriter; id++) release_at[w][id] = longint'(64'h3fff_ffff_ffff_ffff);
    end
    stalled = 0;
    while (stalled < 100) begin
      int unsigned granted_before;
      granted_before = granted[0] + granted[1];
      @(negedge clk_i);
      for (int unsigned w = 0; w < NumWriters; w++) begin
        for (int unsigned id = 0; id < GrantsPerWriter; id++) begin
          if (held[w][id] && fired[w][id]) release_at[w][id] = longint'(64'h3fff_ffff_ffff_ffff);
        end
      end
      drive_lines();
      drive_writers();
      stalled = (granted[0] + granted[1] == granted_before) ? stalled + 1 : 0;
    end
    $display("%s: bucket full at %0d tickets, %0d locks, %0d of %0d requests waiting", name,
             tickets_total(), lock_grants, requested[0] + requested[1] - granted[0] - granted[1],
             requested[0] + requested[1]);
    if (lock_grants != 0) report_error("a full bucket gave locks instead of holding the writers");
    // Writers are held once any bucket held 252 tickets in the cycle before
    if (tickets_total() + 2 * NumWriters <= TicketLimit) begin
      report_error($sformatf("writers held with only %0d tickets out", tickets_total()));
    end
    if (granted[0] + granted[1] == requested[0] + requested[1]) begin
      report_error("no writer was held by the full bucket");
    end

    // Return every ticket and let the held requests through
    for (int unsigned w = 0; w < NumWriters; w++) begin
      for (int unsigned id = 0; id < GrantsPerWriter; id++) release_at[w][id] = cycle;
    end
    last_progress = cycle;
    run_until_done();
    pool_size = NumBlocks;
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

    // Two blocks of the pool share a bucket
    pool[1] = pool[0] ^ block_t'(64'h0101);
    if (block_bucket(pool[1]) != block_bucket(pool[0])) $fatal(1, "FAIL %s no collision", name);
    pool_size = NumBlocks;
    ticket_grants = 0;
    lock_grants = 0;
    closed_locks = 0;
    fills_issued = 0;
    fills_waited = 0;
    fill_waiting = 1'b0;
    fill_line = 0;
    fill_wait_i = '0;
    fill_block_i = '0;
    for (int unsigned i = 0; i < NumLines; i++) fill_wait_bucket_i[i] = '0;
    foreach (tickets[b]) tickets[b] = 0;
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
      gnt_seen[w] = 1'b0;
      for (int unsigned id = 0; id < GrantsPerWriter; id++) begin
        held[w][id] = 1'b0;
        fired[w][id] = 1'b0;
      end
    end
    for (int unsigned i = 0; i < NumLines; i++) filling[i] = 1'b0;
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
    $display("%s: %0d grants per writer on %0d blocks with busy lines", name, num_locks, NumBlocks);
    run_until_done();
    $display("%s: cycle %0d, %0d and %0d granted, %0d tickets, %0d locks, %0d locks in closed buckets, %0d fills, %0d cycles of fills waiting",
             name, cycle, granted[0], granted[1], ticket_grants, lock_grants, closed_locks,
             fills_issued, fills_waited);
    if (ticket_grants == 0 || lock_grants == 0 || closed_locks == 0 || fills_waited == 0) begin
      report_error("tickets, locks, closed buckets or waiting fills not exercised");
    end

    // Wait for the last fill, then empty the cache
    while (fill_waiting) begin
      @(negedge clk_i);
      drive_lines();
      drive_writers();
    end
    @(negedge clk_i);
    line_valid_i = '0;
    line_busy_i  = '0;

    // A full bucket holds the writers
    overflow_bucket();

    // An empty cache and short holds: every grant is a ticket within a few
    // cycles, one a cycle
    reset_counts();
    lock_grants = 0;
    lines_frozen = 1'b1;
    fast_phase   = 1'b1;
    req_percent  = 100;
    hold_cycles  = 2;
    begin
      longint start;
      start = cycle;
      run_until_done();
      $display("%s: %0d uncontended grants per writer in %0d cycles, %0d slow grants", name,
               num_locks, cycle - start, slow_grants);
      if (cycle - start > longint'(2 * num_locks) + longint'(RateCycles)) begin
        report_error("grants slower than one every two cycles per writer");
      end
      if (slow_grants != 0) begin
        report_error($sformatf("%0d grants later than %0d cycles", slow_grants, FastGrantCycles));
      end
      if (lock_grants != 0) begin
        report_error($sformatf("%0d locks given with no line in the cache", lock_grants));
      end
    end

    repeat (5) @(negedge clk_i);
    if (busy_o) report_error("busy after every grant is returned");
    if (tickets_total() != 0) report_error("tickets left after every grant is returned");
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
