// Target memory engine testbench

module tb_trm_target_memory;

  import trm_pkg::*;

  localparam logic [NodeW-1:0] NodeId = 16'h0a5c;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned MaxLockIds = 2 ** LockIdW;
  localparam int unsigned MaxHeldSlots = 4;
  localparam int unsigned HoldCycles = 300;
  localparam int unsigned HoldDoneCycles = 4000;
  localparam int unsigned HoldDrainCycles = 1000;
  localparam int unsigned HoldDonePuts = 200;

  typedef enum int {
    KIND_PUT,
    KIND_INLINE,
    KIND_ATOMIC,
    KIND_FAILED,
    KIND_GET
  } kind_e;

  typedef struct {
    kind_e        kind;
    int unsigned  slot;
    trm_pkt_hdr_t hdr;
    logic [255:0] upper;
    trm_status_e  check;
    bit           poisoned;
    bit           malformed;
    int unsigned  bursts_expected;
    int unsigned  bursts_done;
    bit           write_error;
    bit           signal;
    bit           signal_sent;
    bit           page_cross;
    bit [1:0]     cross_errors;
    bit           arsp_seen;
    trm_status_e  arsp_status;
    logic [63:0]  arsp_value;
  } req_t;

  typedef struct {
    trm_wr_req_t      req;
    int unsigned      beat;
    int               owner;
    logic [AddrW-1:8] block;
  } burst_t;

  typedef struct {
    trm_wr_rsp_t      rsp;
    longint           due;
    int               owner;
    logic [AddrW-1:8] block;
  } bresp_t;

  typedef struct {
    logic [AddrW-1:8] block;
    longint           due;
  } grant_t;

  typedef struct {
    trm_arsp_t rsp;
    longint    due;
  } arsp_entry_t;

  typedef struct {
    trm_rd_req_t req;
    int unsigned beat;
    longint      due;
  } read_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                         clk_i;
  logic                         unit_clk;
  bit                           gating;
  logic                         rst_ni;
  logic                         clk_en_i;
  logic                         idle_o;
  trm_err_t                     err_o;
  logic                         reg_req_valid_i;
  logic                         reg_req_ready_o;
  trm_reg_req_t                 reg_req_i;
  logic                         reg_rsp_valid_o;
  trm_reg_rsp_t                 reg_rsp_o;
  logic                         slot_valid_o;
  logic                         slot_ready_i;
  logic          [RspSlotW-1:0] slot_o;
  logic                         treq_valid_i;
  logic                         treq_ready_o;
  trm_treq_t                    treq_i;
  logic                         beat_valid_i;
  logic                         beat_ready_o;
  trm_beat_t                    beat_i;
  logic                         wr_req_valid_o;
  logic                         wr_req_ready_i;
  trm_wr_req_t                  wr_req_o;
  logic                         wr_data_valid_o;
  logic                         wr_data_ready_i;
  trm_wr_data_t                 wr_data_o;
  logic                         wr_rsp_valid_i;
  logic                         wr_rsp_ready_o;
  trm_wr_rsp_t                  wr_rsp_i;
  logic                         rd_req_valid_o;
  logic                         rd_req_ready_i;
  trm_rd_req_t                  rd_req_o;
  logic                         rd_data_valid_i;
  logic                         rd_data_ready_o;
  trm_rd_data_t                 rd_data_i;
  logic                         areq_valid_o;
  logic                         areq_ready_i;
  trm_areq_t                    areq_o;
  logic                         arsp_valid_i;
  logic                         arsp_ready_o;
  trm_arsp_t                    arsp_i;
  logic                         lock_req_valid_o;
  logic                         lock_req_ready_i;
  trm_lock_req_t                lock_req_o;
  logic                         lock_gnt_valid_i;
  logic                         lock_gnt_ready_o;
  logic          [ LockIdW-1:0] lock_gnt_id_i;
  logic                         lock_rel_valid_o;
  logic                         lock_rel_ready_i;
  logic          [ LockIdW-1:0] lock_rel_id_o;
  logic                         rsp_tx_valid_o;
  logic                         rsp_tx_ready_i;
  trm_axis_t                    rsp_tx_o;

  trm_target_memory u_dut (
      .clk_i           (unit_clk),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .idle_o          (idle_o),
      .err_o           (err_o),
      .node_id_i       (NodeId),
      .reg_req_valid_i (reg_req_valid_i),
      .reg_req_ready_o (reg_req_ready_o),
      .reg_req_i       (reg_req_i),
      .reg_rsp_valid_o (reg_rsp_valid_o),
      .reg_rsp_o       (reg_rsp_o),
      .slot_valid_o    (slot_valid_o),
      .slot_ready_i    (slot_ready_i),
      .slot_o          (slot_o),
      .treq_valid_i    (treq_valid_i),
      .treq_ready_o    (treq_ready_o),
      .treq_i          (treq_i),
      .beat_valid_i    (beat_valid_i),
      .beat_ready_o    (beat_ready_o),
      .beat_i          (beat_i),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .wr_data_valid_o (wr_data_valid_o),
      .wr_data_ready_i (wr_data_ready_i),
      .wr_data_o       (wr_data_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_ready_o  (wr_rsp_ready_o),
      .wr_rsp_i        (wr_rsp_i),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_data_valid_i (rd_data_valid_i),
      .rd_data_ready_o (rd_data_ready_o),
      .rd_data_i       (rd_data_i),
      .areq_valid_o    (areq_valid_o),
      .areq_ready_i    (areq_ready_i),
      .areq_o          (areq_o),
      .arsp_valid_i    (arsp_valid_i),
      .arsp_ready_o    (arsp_ready_o),
      .arsp_i          (arsp_i),
      .lock_req_valid_o(lock_req_valid_o),
      .lock_req_ready_i(lock_req_ready_i),
      .lock_req_o      (lock_req_o),
      .lock_gnt_valid_i(lock_gnt_valid_i),
      .lock_gnt_ready_o(lock_gnt_ready_o),
      .lock_gnt_id_i   (lock_gnt_id_i),
      .lock_rel_valid_o(lock_rel_valid_o),
      .lock_rel_ready_i(lock_rel_ready_i),
      .lock_rel_id_o   (lock_rel_id_o),
      .rsp_tx_valid_o  (rsp_tx_valid_o),
      .rsp_tx_ready_i  (rsp_tx_ready_i),
      .rsp_tx_o        (rsp_tx_o)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  string                   name;
  int unsigned             errors;
  longint                  cycle;
  longint                  last_progress;
  int unsigned             num_requests;
  int unsigned             issued;
  int unsigned             answered;
  int unsigned             resets;
  int unsigned             mid_reset_at;
  int unsigned             poison_percent;
  int unsigned             error_percent;
  int unsigned             failed_percent;
  int unsigned             atomic_percent;
  int unsigned             inline_percent;
  int unsigned             cross_percent;
  int unsigned             stat_crosses;
  int unsigned             stat_cross_errors  [4];
  int unsigned             ready_percent;
  int unsigned             valid_percent;
  int unsigned             max_b_latency;
  int unsigned             max_grant_delay;
  bit                      in_reset;
  bit                      hold_results;
  bit                      hold_done;
  int unsigned             held_rsp_taken;
  int unsigned             held_rsp_refused;

  req_t                    reqs               [int];
  int                      byte_owner         [logic          [     63:0]];
  logic        [      7:0] byte_value         [logic          [     63:0]];
  int unsigned             byte_writes        [logic          [     63:0]];
  bit                      slot_busy          [int unsigned];
  int unsigned             held_slots         [$];
  logic        [     63:0] next_addr;
  int unsigned             next_tag;

  trm_beat_t               beat_q             [$];
  trm_areq_t               areq_expected      [$];
  burst_t                  bursts             [$];
  bresp_t                  bresps             [$];
  grant_t                  grants             [$];
  bit                      lock_held          [int unsigned];
  logic        [AddrW-1:8] lock_block         [int unsigned];
  int unsigned             block_held         [logic          [AddrW-1:8]];
  int unsigned             block_writing      [logic          [AddrW-1:8]];
  int unsigned             block_written      [logic          [AddrW-1:8]];
  arsp_entry_t             arsps              [$];
  read_t                   reads              [$];
  bit                      read_pending;
  int                      payload_tag;
  int unsigned             payload_beat;
  int unsigned             read_errors_rsp;
  int unsigned             signal_percent;
  int unsigned             stat_signals;
  int unsigned             stat_signals_sent;
  int unsigned             stat_gets;
  int unsigned             stat_read_beats;
  int unsigned             get_percent;
  int unsigned             read_error_percent;
  logic        [     63:0] memory_seed;

  bit                      treq_pending;
  bit                      beat_pending;
  bit                      bresp_pending;
  bit                      grant_pending;
  bit                      arsp_pending;
  bit                      reg_pending;
  int unsigned             reg_outstanding;
  int unsigned             write_errors_sent;
  int unsigned             err_reports;
  int unsigned             write_error_acks;
  int unsigned             stat_bursts;
  int unsigned             stat_beats;
  int unsigned             stat_poisoned;

  // Puts whose payload the front end marked malformed from one beat on, each
  // followed by a clean put, and the locks that the written puts must take
  int unsigned             malformed_percent;
  bit                      clean_put_next;
  int unsigned             stat_malformed     [3];
  int unsigned             stat_malformed_poisoned;
  int unsigned             stat_clean_behind;
  int unsigned             lock_requests;
  int unsigned             locks_expected;
  int unsigned             stat_locks;

  // Line-rate run: long puts only, a fixed write latency, and the fewest
  // grants that must be held at once
  bit                      long_puts;
  int unsigned             fixed_latency;
  int unsigned             min_grants;
  int unsigned             max_grants_held;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
    if (errors > 20) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host memory read by gets: contents and read errors follow from the address
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] memory_byte(logic [63:0] addr);
    logic [63:0] mixed;
    mixed = (addr ^ memory_seed) * 64'h9e37_79b9_7f4a_7c15;
    return mixed[63:56];
  endfunction

  function automatic bit read_fails(logic [63:0] beat_addr);
    logic [63:0] mixed;
    mixed = ((beat_addr >> 6) ^ ~memory_seed) * 64'hc2b2_ae3d_27d4_eb4f;
    return (int'(mixed[63:57]) % 100) < int'(read_error_percent);
  endfunction

  // ---------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------

  // Place a segment after the previous one, inside one 4 KB page
  function automatic logic [63:0] place_segment(int unsigned length);
    logic [63:0] start;
    start = next_addr + 64'($urandom_range(3) == 0 ? $urandom_range(300) : 0);
    if ((int'(start[11:0]) + length) > MaxSegBytes) begin
      start = {start[63:12] + 1'b1, 12'h000} + 64'($urandom_range(MaxSegBytes - length));
    end
    next_addr = start + 64'(length);
    return start;
  endfunction

  // Place an inline put of at least two bytes across the next 4 KB boundary,
  // or at times across a larger power of two so that the page number carries
  // through many bits
  function automatic logic [63:0] place_across_page(int unsigned length);
    logic [63:0] align;
    logic [63:0] boundary;
    logic [63:0] start;
    align = chance(25) ? (64'd1 << (12 + $urandom_range(40, 4))) : 64'(MaxSegBytes);
    boundary = (next_addr + 64'(InlineBytes) + align - 1) & ~(align - 1);
    start = boundary - 64'($urandom_range(length - 1, 1));
    next_addr = start + 64'(length);
    return start;
  endfunction

  function automatic int unsigned write_delay();
    return (fixed_latency != 0) ? fixed_latency : $urandom_range(max_b_latency);
  endfunction

  function automatic int unsigned random_length();
    if (long_puts) return MaxSegBytes;
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: return $urandom_range(64, 1);
      4, 5, 6: return $urandom_range(512, 65);
      7, 8: return $urandom_range(4096, 513);
      default: return MaxSegBytes;
    endcase
  endfunction

  function automatic int unsigned bursts_of(logic [63:0] start, int unsigned length);
    logic [63:0] last;
    last = start + 64'(length) - 1;
    return int'(last[63:8] - start[63:8]) + 1;
  endfunction

  // Build the next request for a held slot, with its payload and expectations
  task automatic make_request();
    req_t               r;
    int unsigned        length;
    logic        [63:0] start;
    int unsigned        poison_beat;
    int unsigned        fault_beat;
    int unsigned        num_beats;

    r = '{kind: KIND_PUT, check: ST_OK, arsp_status: ST_OK, default: '0};
    r.slot = held_slots.pop_front();
    r.hdr = '0;
    r.upper = {random64(), random64(), random64(), random64()};
    r.hdr.src_node = 16'($urandom());
    r.hdr.dst_node = NodeId;
    r.hdr.tag = trm_pkt_tag_t'(next_tag[15:0]);
    next_tag++;
    r.hdr.rkey = trm_rkey_t'($urandom());
    r.hdr.local_addr = random64();
    r.check = ST_OK;

    if (!clean_put_next && chance(failed_percent)) begin
      r.kind = KIND_FAILED;
      case ($urandom_range(
          3
      ))
        0: r.hdr.pkt_type = PKT_PUT;
        1: r.hdr.pkt_type = PKT_GET;
        2: r.hdr.pkt_type = PKT_ATOMIC;
        default: r.hdr.pkt_type = trm_pkt_type_e'(8'h40 + 8'($urandom_range(15)));
      endcase
      case ($urandom_range(
          2
      ))
        0: r.check = ST_KEY;
        1: r.check = ST_BOUNDS;
        default: r.check = ST_RIGHTS;
      endcase
      r.hdr.remote_addr = random64();
      r.hdr.length = 16'($urandom_range(4096, 1));
    end else if (!clean_put_next && chance(get_percent)) begin
      r.kind = KIND_GET;
      r.hdr.pkt_type = PKT_GET;
      r.hdr.flags.last_segment = 1'($urandom());
      length = random_length();
      r.hdr.remote_addr = {random64() >> 12, 12'($urandom_range(MaxSegBytes - length))};
      r.hdr.length = 16'(length);
      stat_gets++;
    end else if (!clean_put_next && chance(atomic_percent)) begin
      trm_pkt_atomic_t fields;
      r.kind = KIND_ATOMIC;
      r.hdr.pkt_type = PKT_ATOMIC;
      r.hdr.atomic_op = trm_atomic_op_t'({2'b00, 1'($urandom()), 1'b1, 4'($urandom_range(10))});
      r.hdr.remote_addr = random64() & ~64'h7;
      r.hdr.length = 16'd8;
      fields = trm_pkt_atomic_t'(r.upper);
      areq_expected.push_back('{slot: RspSlotW'(r.slot), atomic_op: r.hdr.atomic_op,
                              addr: r.hdr.remote_addr, operand: fields.operand,
                              compare: fields.compare});
    end else if (!clean_put_next && chance(inline_percent)) begin
      r.kind = KIND_INLINE;
      r.hdr.pkt_type = PKT_PUT;
      r.hdr.flags.inline_data = 1'b1;
      r.hdr.flags.last_segment = 1'b1;
      length = $urandom_range(InlineBytes, 1);
      if (chance(cross_percent)) begin
        length = $urandom_range(InlineBytes, 2);
        r.page_cross = 1'b1;
        r.cross_errors = 2'($urandom());
        start = place_across_page(length);
        stat_crosses++;
      end else begin
        start = place_segment(length);
      end
      r.hdr.remote_addr = start;
      r.hdr.length = 16'(length);
      r.bursts_expected = bursts_of(start, length);
      for (int unsigned i = 0; i < length; i++) begin
        logic [63:0] a;
        a = start + 64'(i);
        byte_owner[a] = int'(r.hdr.tag);
        byte_value[a] = r.upper[8*a[4:0]+:8];
        byte_writes[a] = 0;
      end
    end else begin
      logic [63:0] base;
      r.kind = KIND_PUT;
      r.hdr.pkt_type = PKT_PUT;
      r.hdr.flags.last_segment = 1'($urandom());

      // The last segment of a put with signal carries the signal
      if (chance(signal_percent)) begin
        r.signal = 1'b1;
        r.hdr.flags.last_segment = 1'b1;
        r.hdr.flags.signal = 1'b1;
        r.hdr.flags.signal_add = 1'($urandom());
        r.upper[255:128] = '0;
        stat_signals++;
      end
      length = random_length();
      start = place_segment(length);
      r.hdr.remote_addr = start;
      r.hdr.length = 16'(length);
      r.bursts_expected = bursts_of(start, length);
      base = {start[63:6], 6'd0};
      num_beats = int'(((start + 64'(length) - 1) >> 6) - (start >> 6)) + 1;
      poison_beat = chance(poison_percent) ? $urandom_range(num_beats - 1) : num_beats;
      if (clean_put_next) begin
        poison_beat = num_beats;
        stat_clean_behind++;
      end
      r.poisoned = (poison_beat < num_beats);
      if (r.poisoned) begin
        stat_poisoned++;
      end

      // Mark the first, a middle or the last beat malformed, and every beat after it
      fault_beat = num_beats;
      if (!clean_put_next && issued + 2 <= num_requests && chance(malformed_percent)) begin
        int unsigned place;
        place = $urandom_range(2);
        if (num_beats == 1) place = 0;
        if (place == 1 && num_beats == 2) place = 2;
        unique case (place)
          0: fault_beat = 0;
          1: fault_beat = $urandom_range(num_beats - 2, 1);
          default: fault_beat = num_beats - 1;
        endcase
        stat_malformed[place]++;
        r.malformed = 1'b1;
        if (r.poisoned) stat_malformed_poisoned++;
      end
      clean_put_next = r.malformed;
      for (int unsigned k = 0; k < num_beats; k++) begin
        trm_beat_t b;
        for (int unsigned w = 0; w < DataW / 64; w++) begin
          b.data[64*w+:64] = random64();
        end
        b.keep = '0;
        for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
          logic [63:0] a;
          a = base + 64'(64 * k + lane);
          if (a >= start && a < start + 64'(length)) begin
            b.keep[lane]   = 1'b1;
            byte_owner[a]  = int'(r.hdr.tag);
            byte_value[a]  = b.data[8*lane+:8];
            byte_writes[a] = 0;
          end
        end
        b.poison = (k == poison_beat);
        b.malformed = (k >= fault_beat);
        b.last   = (k == num_beats - 1);
        beat_q.push_back(b);
      end
    end

    treq_i.hdr = r.hdr;
    treq_i.upper = r.upper;
    treq_i.slot = RspSlotW'(r.slot);
    treq_i.check = r.check;
    treq_i.has_payload = (r.kind == KIND_PUT);
    reqs[int'(r.hdr.tag)] = r;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of each transfer
  // ---------------------------------------------------------------------------

  task automatic on_slot();
    int unsigned s;
    s = int'(slot_o);
    if (slot_busy.exists(s) && slot_busy[s]) begin
      report_error($sformatf("slot %0d offered while in use", s));
    end
    slot_busy[s] = 1'b1;
    held_slots.push_back(s);
  endtask

  task automatic on_treq();
    req_t r;
    r = reqs[int'(treq_i.hdr.tag)];
    issued++;
    if (r.kind == KIND_ATOMIC) begin
      // expectation queued at generation
    end
    last_progress = cycle;
  endtask

  // Atomics leave in arrival order, and a signal only after its data is written
  task automatic on_areq();
    trm_areq_t expected;
    int        owner;
    owner = -1;
    foreach (reqs[t]) begin
      if (reqs[t].slot == int'(areq_o.slot) && slot_busy[reqs[t].slot]) owner = t;
    end
    if (owner < 0) begin
      report_error($sformatf("atomic request for slot %0d without a request", areq_o.slot));
      return;
    end
    if (reqs[owner].kind == KIND_ATOMIC) begin
      if (areq_expected.size() == 0) begin
        report_error("atomic request without an atomic");
        return;
      end
      expected = areq_expected.pop_front();
    end else begin
      trm_pkt_signal_t fields;
      req_t r;
      r = reqs[owner];
      fields = trm_pkt_signal_t'(r.upper);
      expected = '0;
      expected.slot = RspSlotW'(r.slot);
      expected.atomic_op.wide = 1'b1;
      expected.atomic_op.op = r.hdr.flags.signal_add ? AOP_SIGNAL_ADD : AOP_SIGNAL_SET;
      expected.addr = fields.addr;
      expected.operand = fields.value;
      if (!r.signal || r.signal_sent || r.poisoned || r.malformed || r.write_error) begin
        report_error($sformatf("signal request for slot %0d that must not signal", r.slot));
      end
      if (r.bursts_done != r.bursts_expected) begin
        report_error($sformatf(
                     "signal after %0d of %0d write responses", r.bursts_done, r.bursts_expected));
      end
      reqs[owner].signal_sent = 1'b1;
      stat_signals_sent++;
    end
    if (areq_o !== expected) begin
      report_error($sformatf("atomic request %p, expected %p", areq_o, expected));
    end
    arsps.push_back('{
                    rsp: '{
                        slot: areq_o.slot,
                        status: chance(10) ? ST_ATOMIC_HOST : ST_OK,
                        value: random64()
                    },
                    due: cycle + longint'($urandom_range(40))});
  endtask

  task automatic on_arsp();
    foreach (reqs[t]) begin
      if ((reqs[t].kind == KIND_ATOMIC || reqs[t].signal_sent)
          && reqs[t].slot == int'(arsp_i.slot) && slot_busy[reqs[t].slot]) begin
        reqs[t].arsp_seen   = 1'b1;
        reqs[t].arsp_status = arsp_i.status;
        reqs[t].arsp_value  = arsp_i.value;
      end
    end
  endtask

  task automatic on_lock_req();
    int unsigned held;
    held = 0;
    foreach (lock_held[id]) begin
      held += lock_held[id];
    end
    if (held + grants.size() >= MaxLockIds) begin
      report_error($sformatf("more than %0d grants requested", MaxLockIds));
    end
    grants.push_back('{block: lock_req_o.block,
                     due: cycle + longint'($urandom_range(max_grant_delay))});
    stat_locks++;
    lock_requests++;
  endtask

  task automatic on_lock_gnt();
    grant_t g;
    int unsigned id;
    g = grants.pop_front();
    id = int'(lock_gnt_id_i);
    lock_held[id] = 1'b1;
    lock_block[id] = g.block;
    begin
      int unsigned held;
      held = 0;
      foreach (lock_held[i]) held += lock_held[i];
      if (held > max_grants_held) max_grants_held = held;
    end
    if (!block_held.exists(g.block)) begin
      block_held[g.block] = 0;
      block_writing[g.block] = 0;
      block_written[g.block] = 0;
    end
    block_held[g.block]++;
  endtask

  // A lock is released only after a write to its block has its response. The
  // bursts of one block are counted, because the unit may pair them with its
  // locks of that block in any order.
  task automatic on_lock_rel();
    int unsigned id;
    logic [AddrW-1:8] block;
    id = int'(lock_rel_id_o);
    if (!lock_held.exists(id) || !lock_held[id]) begin
      report_error($sformatf("release of lock %0d that is not held", id));
      return;
    end
    block = lock_block[id];
    if (block_written[block] == 0) begin
      report_error($sformatf("lock %0d released before a write response of its block", id));
    end else begin
      block_written[block]--;
      block_writing[block]--;
    end
    block_held[block]--;
    lock_held[id] = 1'b0;
  endtask

  task automatic on_wr_req();
    burst_t        b;
    logic   [63:0] a;
    a = wr_req_o.addr;
    if (a[5:0] != 0 || wr_req_o.beats == 0 || int'(wr_req_o.beats) > MaxBurstBeats) begin
      report_error($sformatf("bad burst at %h of %0d beats", a, wr_req_o.beats));
    end
    if (int'(a[7:6]) + int'(wr_req_o.beats) > MaxBurstBeats) begin
      report_error($sformatf("burst at %h of %0d beats crosses 256 bytes", a, wr_req_o.beats));
    end

    // Every burst needs a granted lock of its own on its block
    if (!block_held.exists(a[63:8]) || block_writing[a[63:8]] >= block_held[a[63:8]]) begin
      report_error($sformatf("burst at %h written without a lock", a));
    end else begin
      block_writing[a[63:8]]++;
    end
    b.req   = wr_req_o;
    b.beat  = 0;
    b.owner = -1;
    b.block = a[63:8];
    bursts.push_back(b);
    stat_bursts++;
  endtask

  task automatic on_wr_data();
    burst_t b;
    bit     any;
    if (bursts.size() == 0) begin
      report_error("write data before its request");
      return;
    end
    b   = bursts[0];
    any = 1'b0;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      logic [63:0] a;
      a = b.req.addr + 64'(64 * b.beat + lane);
      if (wr_data_o.strb[lane]) begin
        any = 1'b1;
        if (!byte_owner.exists(a) || !reqs.exists(byte_owner[a])) begin
          report_error($sformatf("write to %h outside every put", a));
        end else begin
          if (b.owner < 0) begin
            b.owner = byte_owner[a];
          end else if (b.owner != byte_owner[a]) begin
            report_error($sformatf("burst at %h mixes two segments", b.req.addr));
          end
          if (reqs[byte_owner[a]].poisoned || reqs[byte_owner[a]].malformed) begin
            report_error($sformatf("write to %h of a poisoned or malformed segment", a));
          end
          if (byte_writes[a] != 0) begin
            report_error($sformatf("byte %h written twice", a));
          end
          if (wr_data_o.data[8*lane+:8] !== byte_value[a]) begin
            report_error($sformatf(
                         "byte %h is %h, expected %h", a, wr_data_o.data[8*lane+:8], byte_value[a]
                         ));
          end
          byte_writes[a]++;
        end
      end
    end
    if (!any) begin
      report_error($sformatf("beat %0d of burst at %h has no strobes", b.beat, b.req.addr));
    end
    if (wr_data_o.last != (b.beat == int'(b.req.beats) - 1)) begin
      report_error("write last flag misplaced");
    end
    stat_beats++;
    b.beat++;
    if (b.beat == int'(b.req.beats)) begin
      bit fails;
      fails = chance(error_percent);

      // Fail the low or high page's burst of an inline put across 4 KB as planned
      if (b.owner >= 0 && reqs.exists(b.owner) && reqs[b.owner].page_cross) begin
        logic [63:0] start;
        start = reqs[b.owner].hdr.remote_addr;
        fails = (b.req.addr[63:12] == start[63:12]) ? reqs[b.owner].cross_errors[0]
            : reqs[b.owner].cross_errors[1];
      end
      void'(bursts.pop_front());
      bresps.push_back(
          '{rsp: '{tag: b.req.tag, resp: fails ? (chance(50) ? AxiSlvErr : AxiDecErr) : AxiOkay},
          due: cycle + longint'(write_delay()), owner: b.owner, block: b.block});
    end else begin
      bursts[0] = b;
    end
  endtask

  task automatic on_wr_rsp(bresp_t e);
    if (e.owner >= 0 && reqs.exists(e.owner)) begin
      reqs[e.owner].bursts_done++;
      if (e.rsp.resp != AxiOkay) begin
        reqs[e.owner].write_error = 1'b1;
      end
    end
    if (e.rsp.resp != AxiOkay) begin
      write_errors_sent++;
    end
    block_written[e.block]++;
  endtask

  task automatic on_rd_req();
    logic [63:0] a;
    a = rd_req_o.addr;
    if (a[5:0] != 0 || rd_req_o.beats == 0 || int'(rd_req_o.beats) > MaxBurstBeats
        || int'(a[7:6]) + int'(rd_req_o.beats) > MaxBurstBeats) begin
      report_error($sformatf("bad read at %h of %0d beats", a, rd_req_o.beats));
    end
    reads.push_back('{req: rd_req_o, beat: 0,
                    due: cycle + longint'($urandom_range(max_b_latency))});
  endtask

  // Check one payload beat of a get response against host memory
  task automatic on_payload();
    req_t             r;
    logic [     63:0] local_base;
    logic [     63:0] local_addr;
    logic [     63:0] remote;
    logic [KeepW-1:0] keep;
    bit               poison;
    r = reqs[payload_tag];
    local_base = {r.hdr.local_addr[63:6], 6'd0} + 64'(64 * payload_beat);
    keep = '0;
    poison = 1'b0;
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      local_addr = local_base + 64'(lane);
      if (local_addr >= r.hdr.local_addr && local_addr < r.hdr.local_addr + 64'(r.hdr.length)) begin
        keep[lane] = 1'b1;
        remote = r.hdr.remote_addr + (local_addr - r.hdr.local_addr);
        poison |= read_fails({remote[63:6], 6'd0});
        if (rsp_tx_o.data[8*lane+:8] !== memory_byte(remote)) begin
          report_error($sformatf(
                       "get byte at %h is %h, expected %h",
                       remote,
                       rsp_tx_o.data[8*lane+:8],
                       memory_byte(
                           remote
                       )
                       ));
        end
      end
    end
    if (keep == '0) begin
      report_error("get payload beat beyond the segment");
    end
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      if ((!keep[lane] || !rsp_tx_o.keep[lane]) && rsp_tx_o.data[8*lane+:8] !== 8'h00) begin
        report_error($sformatf("get payload lane %0d outside the segment is %h, not zero", lane,
                               rsp_tx_o.data[8*lane+:8]));
        break;
      end
    end
    if (rsp_tx_o.keep != keep || rsp_tx_o.poison != poison || rsp_tx_o.dest != r.hdr.src_node) begin
      report_error($sformatf(
                   "get payload beat %0d keep %h poison %b, expected %h %b",
                   payload_beat,
                   rsp_tx_o.keep,
                   rsp_tx_o.poison,
                   keep,
                   poison
                   ));
    end
    payload_beat++;
    if (rsp_tx_o.last != ((local_base + 64) >= r.hdr.local_addr + 64'(r.hdr.length))) begin
      report_error("get payload last flag misplaced");
    end
    if (rsp_tx_o.last) begin
      slot_busy[r.slot] = 1'b0;
      reqs.delete(payload_tag);
      payload_tag = -1;
      answered++;
      last_progress = cycle;
    end
  endtask

  // Compare a response with the model of its request
  task automatic on_rsp();
    trm_pkt_hdr_t           h;
    trm_pkt_atomic_t        u;
    req_t                   r;
    trm_pkt_type_e          expected_type;
    trm_status_e            expected_status;
    logic            [63:0] expected_value;
    h = trm_pkt_hdr_t'(rsp_tx_o.data[HdrW-1:0]);
    u = trm_pkt_atomic_t'(rsp_tx_o.data[DataW-1:HdrW]);
    if (!reqs.exists(int'(h.tag))) begin
      report_error($sformatf("response with unknown tag %h", h.tag));
      return;
    end
    r = reqs[int'(h.tag)];
    expected_value = '0;
    case (r.hdr.pkt_type)
      PKT_PUT: expected_type = PKT_ACK;
      PKT_GET: expected_type = PKT_GET_RSP;
      PKT_ATOMIC: expected_type = PKT_ATOMIC_RSP;
      default: expected_type = PKT_ACK;
    endcase
    case (r.kind)
      KIND_FAILED: expected_status = r.check;
      KIND_GET: begin
        logic [63:0] first;
        logic [63:0] last;
        expected_status = ST_OK;
        first = {r.hdr.remote_addr[63:6], 6'd0};
        last = r.hdr.remote_addr + 64'(r.hdr.length) - 1;
        for (logic [63:0] b = first; b <= last; b += 64) begin
          if (read_fails(b)) expected_status = ST_TARGET_READ;
        end
        if (expected_status == ST_TARGET_READ) read_errors_rsp++;
      end
      KIND_ATOMIC: begin
        if (!r.arsp_seen) begin
          report_error("atomic response before its result");
        end
        expected_status = r.arsp_status;
        expected_value  = r.arsp_value;
      end
      default: begin
        if (r.malformed || r.poisoned) begin
          expected_status = r.malformed ? ST_BAD_REQUEST : ST_POISON;
          if (r.bursts_done != 0) begin
            report_error("poisoned or malformed segment was written");
          end
          if (r.signal_sent) begin
            report_error("signal sent for a poisoned or malformed segment");
          end
        end else begin
          locks_expected += r.bursts_expected;
          expected_status = r.write_error ? ST_TARGET_WRITE : ST_OK;
          if (r.page_cross) begin
            stat_cross_errors[r.cross_errors]++;
          end
          if (r.signal && !r.write_error) begin
            if (!r.signal_sent || !r.arsp_seen) begin
              report_error("acknowledgement before the signal's write");
            end
            expected_status = r.arsp_status;
          end else if (r.signal_sent) begin
            report_error("signal sent for a failed segment");
          end
          if (r.bursts_done != r.bursts_expected) begin
            report_error($sformatf(
                         "ack after %0d of %0d write responses", r.bursts_done, r.bursts_expected));
          end
          for (int unsigned i = 0; i < int'(r.hdr.length); i++) begin
            logic [63:0] a;
            a = r.hdr.remote_addr + 64'(i);
            if (byte_writes[a] != 1) begin
              report_error($sformatf("byte %h written %0d times", a, byte_writes[a]));
              break;
            end
          end
        end
      end
    endcase
    if (expected_status == ST_TARGET_WRITE) begin
      write_error_acks++;
    end
    if (h.pkt_type != expected_type || h.src_node != NodeId || h.dst_node != r.hdr.src_node
        || h.remote_addr != r.hdr.remote_addr || h.length != r.hdr.length
        || h.atomic_op != r.hdr.atomic_op || h.local_addr != r.hdr.local_addr
        || h.flags != '0 || h.rkey != '0) begin
      report_error($sformatf("response header %p for request %p", h, r.hdr));
    end
    if (h.status != expected_status) begin
      report_error($sformatf("status %s, expected %s", h.status.name(), expected_status.name()));
    end
    if (u.operand != expected_value || u.compare != '0 || u.reserved != '0) begin
      report_error($sformatf("response upper half %h", u));
    end
    if (rsp_tx_o.keep != '1 || rsp_tx_o.last != (r.kind != KIND_GET)
        || rsp_tx_o.dest != r.hdr.src_node || rsp_tx_o.poison != 1'b0) begin
      report_error("response sideband wrong");
    end
    if (r.kind == KIND_GET) begin
      payload_tag  = int'(h.tag);
      payload_beat = 0;
    end else begin
      slot_busy[r.slot] = 1'b0;
      reqs.delete(int'(h.tag));
      answered++;
      last_progress = cycle;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Response channel fields held still while nothing is offered
  // ---------------------------------------------------------------------------

  trm_axis_t   last_rsp_tx;
  bit          last_rsp_valid;
  int unsigned rsp_falls;
  int unsigned rsp_toggles;

  always @(posedge clk_i) begin
    if (!in_reset && !rsp_tx_valid_o) begin
      if (last_rsp_valid) rsp_falls++;
      if (rsp_tx_o !== last_rsp_tx) begin
        rsp_toggles++;
        if (rsp_toggles <= 4) begin
          report_error($sformatf("response fields changed while tvalid is low (%s)",
                                 last_rsp_valid ? "in the cycle it fell" : "in a later cycle"));
        end
      end
    end
    last_rsp_tx = rsp_tx_o;
    last_rsp_valid = rsp_tx_valid_o && !in_reset;
  end

  // ---------------------------------------------------------------------------
  // Monitor: sample every transfer at the clock edge
  // ---------------------------------------------------------------------------

  always @(posedge clk_i) begin
    cycle++;
    if (in_reset) begin
      if (slot_valid_o || treq_ready_o || beat_ready_o || wr_req_valid_o || wr_data_valid_o
          || wr_rsp_ready_o || areq_valid_o || arsp_ready_o || lock_req_valid_o
          || lock_gnt_ready_o || lock_rel_valid_o || rsp_tx_valid_o || reg_req_ready_o
          || reg_rsp_valid_o || rd_req_valid_o || rd_data_ready_o || err_o.valid) begin
        report_error("valid or ready high in reset");
      end
    end else begin
      if (idle_o && issued > answered) begin
        report_error("idle with requests in flight");
      end
      if (reg_rsp_valid_o) begin
        if (reg_outstanding == 0) begin
          report_error("register response without a request");
        end else begin
          reg_outstanding--;
        end
        if (!reg_rsp_o.error || reg_rsp_o.rdata != '0) begin
          report_error("register access did not fail");
        end
      end
      if (reg_req_valid_i && reg_req_ready_o) begin
        reg_pending = 1'b0;
        reg_outstanding++;
      end
      if (err_o.valid) begin
        err_reports++;
        if (err_o.unit != UNIT_TARGET_MEMORY || !(err_o.code inside {ST_TARGET_WRITE, ST_TARGET_READ})) begin
          report_error($sformatf("error report %p", err_o));
        end
      end
      if (slot_valid_o && slot_ready_i) on_slot();
      if (treq_valid_i && treq_ready_o) begin
        on_treq();
        treq_pending = 1'b0;
      end
      if (beat_valid_i && beat_ready_o) begin
        void'(beat_q.pop_front());
        beat_pending = 1'b0;
      end
      if (areq_valid_o && areq_ready_i) on_areq();
      if (arsp_valid_i && arsp_ready_o) begin
        on_arsp();
        arsp_pending = 1'b0;
      end
      if (lock_req_valid_o && lock_req_ready_i) on_lock_req();
      if (lock_gnt_valid_i && lock_gnt_ready_o) begin
        on_lock_gnt();
        grant_pending = 1'b0;
      end
      if (lock_rel_valid_o && lock_rel_ready_i) on_lock_rel();
      if (hold_done && clk_en_i && wr_rsp_valid_i) begin
        if (wr_rsp_ready_o) held_rsp_taken++;
        else held_rsp_refused++;
      end
      if (wr_rsp_valid_i && wr_rsp_ready_o) begin
        bresp_t e;
        e = bresps[0];
        void'(bresps.pop_front());
        on_wr_rsp(e);
        bresp_pending = 1'b0;
      end
      if (wr_req_valid_o && wr_req_ready_i) on_wr_req();
      if (wr_data_valid_o && wr_data_ready_i) on_wr_data();
      if (rsp_tx_valid_o && rsp_tx_ready_i) begin
        if (payload_tag >= 0) on_payload();
        else on_rsp();
      end
      if (rd_req_valid_o && rd_req_ready_i) on_rd_req();
      if (rd_data_valid_i && rd_data_ready_o) begin
        stat_read_beats++;
        reads[0].beat++;
        if (reads[0].beat == int'(reads[0].req.beats)) void'(reads.pop_front());
        read_pending = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers: change inputs away from the clock edge
  // ---------------------------------------------------------------------------

  // Gate the unit's clock as the control unit would, changing the enable while
  // the clock is low
  assign unit_clk = clk_i && clk_en_i;

  task automatic drive_inputs();
    if (gating) begin
      clk_en_i = clk_en_i ? !chance(5) : chance(30);
    end
    slot_ready_i = (held_slots.size() < MaxHeldSlots) && chance(ready_percent);
    wr_req_ready_i = chance(ready_percent);
    wr_data_ready_i = chance(ready_percent);
    areq_ready_i = chance(ready_percent);
    lock_req_ready_i = chance(ready_percent);
    lock_rel_ready_i = chance(ready_percent);
    rsp_tx_ready_i = chance(ready_percent);
    rd_req_ready_i = chance(ready_percent);

    // Hold every way out of the done queue, and take grants back as the
    // atomic unit does
    if (hold_done) begin
      rsp_tx_ready_i = 1'b0;
      areq_ready_i = 1'b0;
      lock_rel_ready_i = 1'b1;
    end

    // Read data in request order once due
    if (!read_pending && reads.size() != 0 && reads[0].due <= cycle && chance(valid_percent)) begin
      logic [63:0] a;
      a = reads[0].req.addr + 64'(64 * reads[0].beat);
      for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
        rd_data_i.data[8*lane+:8] = memory_byte(a + 64'(lane));
      end
      rd_data_i.resp = read_fails(a) ? (chance(50) ? AxiSlvErr : AxiDecErr) : AxiOkay;
      rd_data_i.last = (reads[0].beat == int'(reads[0].req.beats) - 1);
      read_pending   = 1'b1;
    end
    rd_data_valid_i = read_pending;

    // Next request once a slot is held
    if (!treq_pending && held_slots.size() != 0 && (issued + 1 <= num_requests) && chance(
            valid_percent
        )) begin
      if (reqs.size() + 1 < 65536) begin
        make_request();
        treq_pending = 1'b1;
      end
    end
    treq_valid_i = treq_pending;

    if (!beat_pending && beat_q.size() != 0 && chance(valid_percent)) begin
      beat_i = beat_q[0];
      beat_pending = 1'b1;
    end
    beat_valid_i = beat_pending;

    // Write responses in any order once due
    if (!bresp_pending) begin
      int picked;
      picked = -1;
      foreach (bresps[i]) begin
        if (bresps[i].due <= cycle && (picked < 0 || chance(30))) begin
          picked = i;
        end
      end
      if (picked > 0) begin
        bresp_t e;
        e = bresps[picked];
        bresps.delete(picked);
        bresps.push_front(e);
        picked = 0;
      end
      if (picked == 0) begin
        wr_rsp_i = bresps[0].rsp;
        bresp_pending = 1'b1;
      end
    end
    wr_rsp_valid_i = bresp_pending;

    // Grants in request order with a free lock number
    if (!grant_pending && grants.size() != 0 && grants[0].due <= cycle) begin
      int free_id;
      free_id = -1;
      for (int unsigned id = 0; id < MaxLockIds; id++) begin
        if (free_id < 0 && (!lock_held.exists(id) || !lock_held[id])) begin
          free_id = int'(id);
        end
      end
      if (free_id >= 0) begin
        lock_gnt_id_i = LockIdW'(free_id);
        grant_pending = 1'b1;
      end
    end
    lock_gnt_valid_i = grant_pending;

    if (!arsp_pending && !hold_results) begin
      foreach (arsps[i]) begin
        if (!arsp_pending && arsps[i].due <= cycle) begin
          arsp_i = arsps[i].rsp;
          arsps.delete(i);
          arsp_pending = 1'b1;
          break;
        end
      end
    end
    arsp_valid_i = arsp_pending;

    if (!reg_pending && chance(1)) begin
      reg_req_i.write = 1'($urandom());
      reg_req_i.window = WIN_TARGET;
      reg_req_i.addr = UnitRegAddrW'($urandom_range(255) * 4);
      reg_req_i.wdata = $urandom();
      reg_req_i.wstrb = 4'hf;
      reg_pending = 1'b1;
    end
    reg_req_valid_i = reg_pending;
  endtask

  // Offer a register access in the first cycle after reset
  task automatic present_register_access();
    reg_req_i.write = 1'($urandom());
    reg_req_i.window = WIN_TARGET;
    reg_req_i.addr = UnitRegAddrW'($urandom_range(255) * 4);
    reg_req_i.wdata = $urandom();
    reg_req_i.wstrb = 4'hf;
    reg_pending = 1'b1;
    reg_req_valid_i = 1'b1;
  endtask

  task automatic clear_model();
    treq_pending = 1'b0;
    beat_pending = 1'b0;
    bresp_pending = 1'b0;
    grant_pending = 1'b0;
    arsp_pending = 1'b0;
    reg_pending = 1'b0;
    reg_outstanding = 0;
    reqs.delete();
    slot_busy.delete();
    held_slots.delete();
    beat_q.delete();
    areq_expected.delete();
    bursts.delete();
    bresps.delete();
    grants.delete();
    lock_held.delete();
    block_held.delete();
    block_writing.delete();
    block_written.delete();
    arsps.delete();
    reads.delete();
    read_pending = 1'b0;
    payload_tag = -1;
    read_errors_rsp = 0;
    rd_data_valid_i = 1'b0;
    issued = 0;
    answered = 0;
    write_errors_sent = 0;
    err_reports = 0;
    clean_put_next = 1'b0;
    lock_requests = 0;
    locks_expected = 0;
    write_error_acks = 0;
    treq_valid_i = 1'b0;
    beat_valid_i = 1'b0;
    wr_rsp_valid_i = 1'b0;
    lock_gnt_valid_i = 1'b0;
    arsp_valid_i = 1'b0;
    reg_req_valid_i = 1'b0;
  endtask

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Take back every free slot and wait for the unit to go idle
  task automatic take_back_slots();
    repeat (RspSlots + 300) begin
      @(negedge clk_i);
      drive_inputs();
      slot_ready_i = 1'b1;
      treq_valid_i = 1'b0;
      if (idle_o && !slot_valid_o && reg_outstanding == 0 && !reg_pending) break;
    end
    slot_ready_i = 1'b0;
    if (held_slots.size() != RspSlots) begin
      report_error($sformatf("%0d slots free at the end, expected %0d", held_slots.size(), RspSlots
                   ));
    end
    #1;
    if (!idle_o) report_error("not idle after the last response");
  endtask

  // Fill every response slot with an atomic and hold the results back, so
  // that only the atomics in flight keep the unit busy
  task automatic hold_atomic_results();
    int unsigned held;
    longint      start;
    $display("%s: %0d atomics with their results held back", name, RspSlots);
    failed_percent = 0;
    get_percent = 0;
    atomic_percent = 100;
    hold_results = 1'b1;
    num_requests += RspSlots;
    held = 0;
    start = cycle;
    while (held < HoldCycles) begin
      @(negedge clk_i);
      drive_inputs();
      if (issued == num_requests && areq_expected.size() == 0 && !areq_valid_o) begin
        held++;
        if (idle_o) begin
          report_error($sformatf("idle with %0d atomics waiting for results", issued - answered));
          break;
        end
      end
      if (cycle - start > longint'(WatchdogCycles)) begin
        $fatal(1, "FAIL %s atomics not sent after %0d cycles", name, WatchdogCycles);
      end
    end
    hold_results = 1'b0;
    start = cycle;
    while (answered < num_requests) begin
      @(negedge clk_i);
      drive_inputs();
      if (cycle - start > longint'(WatchdogCycles)) begin
        $fatal(1, "FAIL %s %0d of %0d atomics answered", name, answered, num_requests);
      end
    end
    $display("%s: idle low for %0d cycles with only atomics outstanding", name, held);
  endtask

  // Write puts, a part of them with signal, while neither acknowledgements nor
  // signals can leave, and check that every write response is taken at once
  task automatic hold_done_output();
    longint      start;
    int unsigned segments;
    $display("%s: %0d puts written with the response channel and the atomic input held", name,
             HoldDonePuts);
    failed_percent = 0;
    get_percent = 0;
    atomic_percent = 0;
    inline_percent = 0;
    malformed_percent = 0;
    poison_percent = 0;
    signal_percent = 30;
    held_rsp_taken = 0;
    held_rsp_refused = 0;
    hold_done = 1'b1;
    num_requests += HoldDonePuts;
    repeat (HoldDoneCycles) begin
      @(negedge clk_i);
      drive_inputs();
    end

    // Give the writes issued late in the window their host latency, still held
    start = cycle;
    while ((bresps.size() != 0 || bursts.size() != 0) && cycle - start < HoldDrainCycles) begin
      @(negedge clk_i);
      drive_inputs();
    end
    $display("%s: %0d write responses taken, %0d refused, %0d left with the host, %0d answered",
             name, held_rsp_taken, held_rsp_refused, bresps.size(), answered);
    if (held_rsp_refused != 0) begin
      report_error($sformatf("%0d write responses refused while the done output was held",
                             held_rsp_refused));
    end

    // Every put that holds a slot and a segment entry must have been written
    segments = HoldDonePuts;
    if (RspSlots - MaxHeldSlots < segments) segments = RspSlots - MaxHeldSlots;
    if (trm_target_memory_pkg::WriteSegs < segments) segments = trm_target_memory_pkg::WriteSegs;
    if (held_rsp_taken < segments) begin
      report_error($sformatf("%0d write responses taken while the done output was held, expected %0d or more",
                             held_rsp_taken, segments));
    end
    if (bresps.size() != 0 || bursts.size() != 0) begin
      report_error("writes left unanswered while the done output was held");
    end
    hold_done = 1'b0;
    start = cycle;
    while (answered < num_requests) begin
      @(negedge clk_i);
      drive_inputs();
      if (cycle - start > longint'(WatchdogCycles)) begin
        $fatal(1, "FAIL %s %0d of %0d requests answered", name, answered, num_requests);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("testname=%s", name)) begin
      name = "trm_target_memory";
    end
    if (!$value$plusargs("requests=%d", num_requests)) num_requests = 600;
    if (!$value$plusargs("mid_reset=%d", mid_reset_at)) mid_reset_at = 0;
    if (!$value$plusargs("inline_cross=%d", cross_percent)) cross_percent = 0;
    gating = $test$plusargs("gating");
    hold_results = 1'b0;
    hold_done = 1'b0;
    held_rsp_taken = 0;
    held_rsp_refused = 0;
    poison_percent = 8;
    if (!$value$plusargs("malformed=%d", malformed_percent)) malformed_percent = 4;
    stat_malformed = '{default: 0};
    stat_malformed_poisoned = 0;
    stat_clean_behind = 0;
    error_percent = 4;
    failed_percent = 8;
    atomic_percent = 12;
    inline_percent = 30;
    ready_percent = 40 + $urandom_range(60);
    valid_percent = 50 + $urandom_range(50);
    max_b_latency = 20 + $urandom_range(200);
    max_grant_delay = $urandom_range(30);
    get_percent = 20;
    signal_percent = 15;
    stat_signals = 0;
    stat_signals_sent = 0;
    read_error_percent = 2;
    memory_seed = random64();
    stat_gets = 0;
    stat_read_beats = 0;
    stat_crosses = 0;
    stat_cross_errors = '{default: 0};
    max_grants_held = 0;
    long_puts = $test$plusargs("long_puts");
    if ($value$plusargs("write_latency=%d", fixed_latency)) max_b_latency = fixed_latency;
    else fixed_latency = 0;
    if (!$value$plusargs("min_grants=%d", min_grants)) min_grants = 0;
    if (long_puts) begin
      poison_percent = 0;
      malformed_percent = 0;
      error_percent = 0;
      failed_percent = 0;
      atomic_percent = 0;
      inline_percent = 0;
      get_percent = 0;
      signal_percent = 0;
      read_error_percent = 0;
      ready_percent = 100;
      valid_percent = 100;
      max_grant_delay = 0;
    end
    $display(
        "%s: %0d requests, ready %0d%%, valid %0d%%, write latency up to %0d, grant delay up to %0d",
        name, num_requests, ready_percent, valid_percent, max_b_latency, max_grant_delay);

    errors = 0;
    cycle = 0;
    resets = 0;
    next_tag = $urandom_range(1000);
    next_addr = {16'h0000, 16'($urandom()), 32'h0000_0000};
    clk_en_i = 1'b1;
    rd_req_ready_i = 1'b0;
    rd_data_valid_i = 1'b0;
    rd_data_i = '0;
    treq_i = '0;
    beat_i = '0;
    wr_rsp_i = '0;
    arsp_i = '0;
    reg_req_i = '0;
    lock_gnt_id_i = '0;
    clear_model();
    in_reset = 1'b1;
    rst_ni = 1'b0;
    slot_ready_i = 1'b0;
    wr_req_ready_i = 1'b0;
    wr_data_ready_i = 1'b0;
    areq_ready_i = 1'b0;
    lock_req_ready_i = 1'b0;
    lock_rel_ready_i = 1'b0;
    rsp_tx_ready_i = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    in_reset = 1'b0;
    last_progress = cycle;
    present_register_access();

    // Random traffic until every request is answered
    while (answered < num_requests || issued < num_requests) begin
      @(negedge clk_i);
      if (mid_reset_at != 0 && resets == 0 && answered >= mid_reset_at) begin
        $display("%s: reset in traffic at cycle %0d with %0d requests in flight", name, cycle,
                 reqs.size());
        rst_ni   = 1'b0;
        in_reset = 1'b1;
        resets++;
        clear_model();
        repeat (2) begin
          drive_inputs();
          treq_valid_i = 1'b0;
          @(negedge clk_i);
        end
        rst_ni = 1'b1;
        in_reset = 1'b0;
        last_progress = cycle;
        drive_inputs();
        present_register_access();
        continue;
      end
      drive_inputs();
      if (cycle - last_progress > longint'(WatchdogCycles)) begin
        $fatal(1, "FAIL %s no progress for %0d cycles, %0d of %0d answered", name, WatchdogCycles,
               answered, num_requests);
      end
      if (answered % 100 == 0 && answered != 0 && rsp_tx_valid_o && rsp_tx_ready_i) begin
        $display("%s: cycle %0d, %0d answered, %0d bursts, %0d beats, %0d locks", name, cycle,
                 answered, stat_bursts, stat_beats, stat_locks);
      end
    end

    // Drain, then hold atomic results while every slot is taken
    gating   = 1'b0;
    clk_en_i = 1'b1;
    take_back_slots();
    hold_atomic_results();
    take_back_slots();
    if ($test$plusargs("hold_done")) begin
      hold_done_output();
      take_back_slots();
    end
    foreach (lock_held[id]) begin
      if (lock_held[id]) report_error($sformatf("lock %0d never released", id));
    end
    if (grants.size() != 0 || bursts.size() != 0 || bresps.size() != 0) begin
      report_error("locks or writes left over");
    end
    if (lock_requests != locks_expected) begin
      report_error($sformatf("%0d lock requests, expected %0d for the segments written",
                             lock_requests, locks_expected));
    end
    if (err_reports != write_error_acks + read_errors_rsp) begin
      report_error(
          $sformatf(
          "%0d error reports for %0d failed writes", err_reports, write_error_acks + read_errors_rsp
          ));
    end
    if (stat_bursts == 0 || (!long_puts && (stat_poisoned == 0 || write_errors_sent == 0
        || stat_gets == 0 || stat_signals_sent == 0))) begin
      report_error("too little traffic");
    end
    if (cross_percent != 0) begin
      $display(
          "%s: %0d inline puts across 4 KB, write errors none %0d, low %0d, high %0d, both %0d",
          name, stat_crosses, stat_cross_errors[0], stat_cross_errors[1], stat_cross_errors[2],
          stat_cross_errors[3]);
      foreach (stat_cross_errors[i]) begin
        if (stat_cross_errors[i] == 0) begin
          report_error($sformatf("no inline put across 4 KB with error pattern %0d", i));
        end
      end
    end
    $display("%s: %0d puts with signal, %0d signals written", name, stat_signals,
             stat_signals_sent);
    $display("%s: %0d gets, %0d read beats, %0d read errors", name, stat_gets, stat_read_beats,
             read_errors_rsp);
    $display("%s: %0d requests, %0d bursts, %0d beats, %0d locks, %0d poisoned, %0d write errors",
             name, num_requests, stat_bursts, stat_beats, stat_locks, stat_poisoned,
             write_errors_sent);
    $display("%s: malformed from the first beat %0d, a middle beat %0d, the last beat %0d, %0d also poisoned, %0d clean puts behind",
             name, stat_malformed[0], stat_malformed[1], stat_malformed[2],
             stat_malformed_poisoned, stat_clean_behind);
    if (malformed_percent >= 20 && (stat_malformed[0] == 0 || stat_malformed[1] == 0
        || stat_malformed[2] == 0 || stat_malformed_poisoned == 0)) begin
      report_error("some malformed form was never sent");
    end
    $display("%s: %0d falls of the response tvalid, %0d cycles with a field changed while low",
             name, rsp_falls, rsp_toggles);
    if (rsp_falls == 0) report_error("the response tvalid never fell");
    $display("%s: at most %0d grants held at once", name, max_grants_held);
    if (max_grants_held < min_grants) begin
      report_error($sformatf("at most %0d grants held at once, fewer than %0d", max_grants_held,
                             min_grants));
    end
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
