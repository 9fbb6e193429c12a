// Atomic pipeline and cache testbench

module tb_trm_atomic_pipe;

  import trm_pkg::*;
  import trm_atomic_pkg::block_bucket;

  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordsPerLine = BeatBytes / WordBytes;
  localparam int unsigned LinesPerBlock = MaxBurstBytes / BeatBytes;
  localparam int unsigned FloatWord64 = 6;
  localparam int unsigned FloatWord32 = 7;
  localparam int unsigned IntWords = 6;
  localparam int unsigned BlockLsb = $clog2(MaxBurstBytes);
  localparam logic [63:0] BaseAddr = 64'h0000_0040_0000_0000;

  // Put stream of the hash collision test: one burst every StreamGap cycles,
  // each written in StreamHold cycles, like puts to a hot block
  localparam int unsigned StreamGap = 150;
  localparam int unsigned StreamHold = 400;
  localparam int unsigned FillWaitMargin = 64;
  localparam logic [63:0] QuietNan64 = 64'h7FF8_0000_0000_0000;
  localparam logic [31:0] QuietNan32 = 32'h7FC0_0000;
  localparam int unsigned HangCycles = 20000;
  localparam int unsigned PollLimit = 2000;

  // An invalidation ends this many cycles after its last write, beyond the
  // longest write-through or fill latency (interface specification, section
  // Atomic unit)
  localparam int unsigned InvalidateSlack = 32;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic dut_clk;
  logic rst_n;
  logic clk_en;
  logic idle;
  trm_err_t err;
  logic reg_req_valid;
  logic reg_req_ready;
  trm_reg_req_t reg_req;
  logic reg_rsp_valid;
  trm_reg_rsp_t reg_rsp;
  logic areq_valid;
  logic areq_ready;
  trm_areq_t areq;
  logic arsp_valid;
  logic arsp_ready;
  trm_arsp_t arsp;
  logic fill_req_valid;
  logic fill_req_ready;
  trm_rd_req_t fill_req;
  logic fill_data_valid;
  logic fill_data_ready;
  trm_rd_data_t fill_data;
  logic wt_req_valid;
  logic wt_req_ready;
  trm_wr_req_t wt_req;
  logic wt_data_valid;
  logic wt_data_ready;
  trm_wr_data_t wt_data;
  logic wt_rsp_valid;
  logic wt_rsp_ready;
  trm_wr_rsp_t wt_rsp;
  logic tm_lock_req_valid;
  logic tm_lock_req_ready;
  trm_lock_req_t tm_lock_req;
  logic tm_lock_gnt_valid;
  logic tm_lock_gnt_ready;
  logic [LockIdW-1:0] tm_lock_gnt_id;
  logic tm_lock_rel_valid;
  logic tm_lock_rel_ready;
  logic [LockIdW-1:0] tm_lock_rel_id;
  logic trk_lock_req_valid;
  logic trk_lock_req_ready;
  trm_lock_req_t trk_lock_req;
  logic trk_lock_gnt_valid;
  logic trk_lock_gnt_ready;
  logic [LockIdW-1:0] trk_lock_gnt_id;
  logic trk_lock_rel_valid;
  logic trk_lock_rel_ready;
  logic [LockIdW-1:0] trk_lock_rel_id;

  trm_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (clk_en),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  trm_atomic u_dut (
      .clk_i               (dut_clk),
      .rst_ni              (rst_n),
      .clk_en_i            (clk_en),
      .idle_o              (idle),
      .err_o               (err),
      .reg_req_valid_i     (reg_req_valid),
      .reg_req_ready_o     (reg_req_ready),
      .reg_req_i           (reg_req),
      .reg_rsp_valid_o     (reg_rsp_valid),
      .reg_rsp_o           (reg_rsp),
      .areq_valid_i        (areq_valid),
      .areq_ready_o        (areq_ready),
      .areq_i              (areq),
      .arsp_valid_o        (arsp_valid),
      .arsp_ready_i        (arsp_ready),
      .arsp_o              (arsp),
      .fill_req_valid_o    (fill_req_valid),
      .fill_req_ready_i    (fill_req_ready),
      .fill_req_o          (fill_req),
      .fill_data_valid_i   (fill_data_valid),
      .fill_data_ready_o   (fill_data_ready),
      .fill_data_i         (fill_data),
      .wt_req_valid_o      (wt_req_valid),
      .wt_req_ready_i      (wt_req_ready),
      .wt_req_o            (wt_req),
      .wt_data_valid_o     (wt_data_valid),
      .wt_data_ready_i     (wt_data_ready),
      .wt_data_o           (wt_data),
      .wt_rsp_valid_i      (wt_rsp_valid),
      .wt_rsp_ready_o      (wt_rsp_ready),
      .wt_rsp_i            (wt_rsp),
      .tm_lock_req_valid_i (tm_lock_req_valid),
      .tm_lock_req_ready_o (tm_lock_req_ready),
      .tm_lock_req_i       (tm_lock_req),
      .tm_lock_gnt_valid_o (tm_lock_gnt_valid),
      .tm_lock_gnt_ready_i (tm_lock_gnt_ready),
      .tm_lock_gnt_id_o    (tm_lock_gnt_id),
      .tm_lock_rel_valid_i (tm_lock_rel_valid),
      .tm_lock_rel_ready_o (tm_lock_rel_ready),
      .tm_lock_rel_id_i    (tm_lock_rel_id),
      .trk_lock_req_valid_i(trk_lock_req_valid),
      .trk_lock_req_ready_o(trk_lock_req_ready),
      .trk_lock_req_i      (trk_lock_req),
      .trk_lock_gnt_valid_o(trk_lock_gnt_valid),
      .trk_lock_gnt_ready_i(trk_lock_gnt_ready),
      .trk_lock_gnt_id_o   (trk_lock_gnt_id),
      .trk_lock_rel_valid_i(trk_lock_rel_valid),
      .trk_lock_rel_ready_o(trk_lock_rel_ready),
      .trk_lock_rel_id_i   (trk_lock_rel_id)
  );

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  string name;
  string mode;
  int unsigned num_ops;
  int unsigned num_lines;
  int unsigned num_words;
  int unsigned fetch_percent;
  int unsigned float_percent;
  int unsigned hot_percent;
  int unsigned cas_sources;
  int unsigned cas_percent;
  int unsigned send_percent;
  int unsigned fill_min;
  int unsigned fill_max;
  int unsigned fill_hold;
  int unsigned wt_min;
  int unsigned wt_max;
  int unsigned ready_percent;
  int unsigned arsp_percent;
  int unsigned fill_error_permille;
  int unsigned wt_error_permille;
  int unsigned reset_at;
  int unsigned lock_count;
  int unsigned stores;
  int unsigned stores_done;
  bit gating;
  bit expect_evictions;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------

  typedef struct {
    trm_atomic_op_t atomic_op;
    logic [63:0] addr;
    logic [63:0] operand;
    logic [63:0] compare;
    int source;
  } stimulus_t;

  typedef struct {
    stimulus_t stim;
    int unsigned slot;
    bit responded;
    trm_status_e status;
    logic [63:0] value;
    longint accept_cycle;
    longint response_cycle;
  } op_t;

  // An entry of a word's history: an operation in arrival order, or a value
  // stored by another writer
  typedef struct {
    bit is_store;
    int seq;
    logic [63:0] value;
  } entry_t;

  class word_history;
    entry_t entries[$];
  endclass

  typedef struct {
    logic [63:0] addr;
    logic [511:0] data;
    logic [63:0] strb;
    logic [15:0] tag;
    longint land_cycle;
    longint rsp_cycle;
    bit error;
    bit write_anyway;
    bit landed;
  } write_t;

  typedef struct {
    logic [63:0] addr;
    longint serve_cycle;
    longint deliver_cycle;
    bit served;
    logic [511:0] data;
    logic [1:0] resp;
  } fill_t;

  int unsigned errors;
  longint cycle;
  op_t ops[$];
  int slot_seq[int unsigned];
  int unsigned free_slots[$];
  word_history history[longint];
  logic [63:0] memory[longint];
  logic [63:0] preset[longint];
  stimulus_t to_send[$];
  bit random_on;
  int unsigned generated;
  int unsigned responses;
  int unsigned failures;
  int unsigned err_pulses;
  longint last_progress;
  bit in_reset;
  int unsigned resets_done;
  longint pause_until;

  // Host memory model
  fill_t fills[$];
  write_t writes[$];
  trm_wr_req_t wt_reqs[$];
  trm_wr_data_t wt_beats[$];
  longint last_land;
  int unsigned wt_done[longint];
  int unsigned wt_open[longint];
  int unsigned fills_issued;
  int unsigned wt_issued;
  int unsigned wt_errors;
  int unsigned fill_errors;
  int force_wt_error_on;
  int unsigned wt_count_word[longint];
  longint force_word;

  // Compare-swap sources
  bit cas_busy[$];
  logic [63:0] cas_expected[$];
  int unsigned cas_successes;
  logic [63:0] cas_word_addr;

  // Interlock
  int unsigned granted_blocks[longint];
  longint last_grant;
  longint fill_return[longint];
  int unsigned grant_latency_max;
  int unsigned grants;
  int unsigned frozen[longint];

  // Register accesses with their accept cycle, and host latencies measured
  // from a given cycle on
  typedef struct {
    longint accept_cycle;
    bit write;
    logic [UnitRegAddrW-1:0] addr;
    logic [RegDataW-1:0] rdata;
  } reg_access_t;

  reg_access_t reg_open[$];
  reg_access_t reg_log[$];
  longint wt_req_cycles[$];
  longint fill_req_cycles[$];
  longint latency_from;
  int unsigned wt_latency_max;
  int unsigned fill_latency_max;
  int unsigned held_cycles;
  bit held_done;

  // Coverage of the cache paths
  int unsigned evictions;
  int unsigned victim_stalls;
  int unsigned replays;
  int unsigned hazard_stalls;
  int unsigned forwards;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit chance_permille(int unsigned permille);
    return ($urandom_range(999) < permille);
  endfunction

  task automatic report_error(string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", name, cycle, message);
    if (errors > 20) begin
      $display("FAIL %s too many errors", name);
      $fatal(1, "too many errors");
    end
  endtask

  function automatic logic [63:0] line_addr(int unsigned line);
    int unsigned block;
    block = line / LinesPerBlock;
    return BaseAddr + (64'(block) << 16) + (64'(block % 3) << 40)
           + 64'((line % LinesPerBlock) * BeatBytes);
  endfunction

  function automatic longint word_key(logic [63:0] addr);
    return longint'(addr >> 3);
  endfunction

  // Deterministic start value of every word, or the value written before the test
  function automatic logic [63:0] start_value(longint key);
    logic [63:0] value;
    if (preset.exists(key)) return preset[key];
    value = 64'(key) * 64'h9E37_79B9_7F4A_7C15;
    return value ^ (value >> 29);
  endfunction

  function automatic logic [63:0] read_word(longint key);
    if (memory.exists(key)) return memory[key];
    return start_value(key);
  endfunction

  function automatic bit is_nan64(logic [63:0] bits);
    return (bits[62:52] == '1) && (bits[51:0] != '0);
  endfunction

  function automatic bit is_nan32(logic [31:0] bits);
    return (bits[30:23] == '1) && (bits[22:0] != '0);
  endfunction

  // Binary64 add of the simulator, round to nearest even
  function automatic logic [63:0] float_add64(logic [63:0] a, logic [63:0] b);
    logic [63:0] sum;
    sum = $realtobits($bitstoreal(a) + $bitstoreal(b));
    return is_nan64(sum) ? QuietNan64 : sum;
  endfunction

  // Widen a binary32 value to binary64, which is exact
  function automatic logic [63:0] widen(logic [31:0] bits);
    logic [10:0] exponent;
    logic [51:0] fraction;
    int unsigned lead;
    if (bits[30:23] == '1) return (bits[22:0] == '0) ? {bits[31], 11'h7FF, 52'b0} : QuietNan64;
    if (bits[30:23] == '0) begin
      if (bits[22:0] == '0) return {bits[31], 63'b0};
      lead = 0;
      for (int unsigned i = 0; i < 23; i++) if (bits[i]) lead = i;
      exponent = 11'(1023 - 149 + lead);
      fraction = 52'(64'(bits[22:0]) << (52 - lead));
      return {bits[31], exponent, fraction};
    end
    exponent = 11'(int'(bits[30:23]) - 127 + 1023);
    return {bits[31], exponent, bits[22:0], 29'b0};
  endfunction

  // Round a binary64 value to binary32, to nearest even
  function automatic logic [31:0] narrow(logic [63:0] bits);
    int exponent;
    logic [63:0] significand;
    logic [63:0] kept;
    logic [63:0] rest;
    int unsigned shift;
    bit up;
    if (is_nan64(bits)) return QuietNan32;
    if (bits[62:52] == '1) return {bits[63], 8'hFF, 23'b0};
    if (bits[62:52] == '0) return {bits[63], 31'b0};
    exponent = int'(bits[62:52]) - 1023 + 127;
    significand = {11'b0, 1'b1, bits[51:0]};
    if (exponent >= 255) return {bits[63], 8'hFF, 23'b0};

    // Keep 24 bits for a normal result, fewer below the smallest exponent
    shift = (exponent >= 1) ? 29 : 29 + 1 - exponent;
    if (shift >= 60) return {bits[63], 31'b0};
    kept = significand >> shift;
    rest = significand & ((64'd1 << shift) - 1);
    up   = rest[shift-1] && ((rest & ((64'd1 << (shift - 1)) - 1)) != 0 || kept[0]);

    // The carry of the rounding moves into the exponent, up to infinity
    if (exponent >= 1) return {bits[63], 31'({8'(exponent), kept[22:0]} + 31'(up))};
    return {bits[63], 31'(kept + 64'(up))};
  endfunction

  // A binary32 sum in binary64 rounds once more to the correct binary32 result
  function automatic logic [31:0] float_add32(logic [31:0] a, logic [31:0] b);
    return narrow(float_add64(widen(a), widen(b)));
  endfunction

  function automatic bit is_wide(trm_atomic_op_t atomic_op);
    return atomic_op.wide || (atomic_op.op inside {AOP_SIGNAL_SET, AOP_SIGNAL_ADD});
  endfunction

  // New value of an operand of 32 or 64 bits
  function automatic logic [63:0] operate(trm_atomic_op_t atomic_op, bit wide, logic [63:0] old,
                                          logic [63:0] operand, logic [63:0] compare);
    logic [63:0] result;
    logic signed [63:0] old_signed;
    logic signed [63:0] operand_signed;
    if (!wide) begin
      old = {32'b0, old[31:0]};
      operand = {32'b0, operand[31:0]};
      compare = {32'b0, compare[31:0]};
    end
    old_signed = wide ? $signed(old) : 64'($signed(old[31:0]));
    operand_signed = wide ? $signed(operand) : 64'($signed(operand[31:0]));
    case (atomic_op.op)
      AOP_ADD, AOP_SIGNAL_ADD: result = old + operand;
      AOP_AND: result = old & operand;
      AOP_OR: result = old | operand;
      AOP_XOR: result = old ^ operand;
      AOP_SWAP, AOP_SIGNAL_SET: result = operand;
      AOP_CSWAP: result = (old == compare) ? operand : old;
      AOP_MIN_S: result = (operand_signed < old_signed) ? operand : old;
      AOP_MAX_S: result = (operand_signed > old_signed) ? operand : old;
      AOP_MIN_U: result = (operand < old) ? operand : old;
      AOP_MAX_U: result = (operand > old) ? operand : old;
      AOP_FADD:
      result = wide ? float_add64(old, operand) : 64'(float_add32(old[31:0], operand[31:0]));
      default: result = old;
    endcase
    return wide ? result : {32'b0, result[31:0]};
  endfunction

  // Apply an operation to the whole 64-bit word
  function automatic logic [63:0] apply(stimulus_t stim, logic [63:0] word);
    logic [31:0] half;
    logic [63:0] result;
    if (is_wide(stim.atomic_op)) begin
      return operate(stim.atomic_op, 1'b1, word, stim.operand, stim.compare);
    end
    half   = stim.addr[2] ? word[63:32] : word[31:0];
    result = operate(stim.atomic_op, 1'b0, 64'(half), stim.operand, stim.compare);
    return stim.addr[2] ? {result[31:0], word[31:0]} : {word[63:32], result[31:0]};
  endfunction

  function automatic logic [63:0] fetched_of(stimulus_t stim, logic [63:0] word);
    if (is_wide(stim.atomic_op)) return word;
    return stim.addr[2] ? {32'b0, word[63:32]} : {32'b0, word[31:0]};
  endfunction

  function automatic string describe(stimulus_t stim);
    return $sformatf(
        "%s%s%s addr %h operand %h compare %h",
        stim.atomic_op.op.name(),
        stim.atomic_op.wide ? "64" : "32",
        stim.atomic_op.fetch ? " fetch" : "",
        stim.addr,
        stim.operand,
        stim.compare
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Operation generator
  // ---------------------------------------------------------------------------

  function automatic logic [63:0] random_double();
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    case ($urandom_range(
        19
    ))
      0: value[62:0] = '0;
      1: value[62:52] = '1;
      2: value[62:52] = '0;
      default: value[62:52] = 11'(1023 - 12 + $urandom_range(24));
    endcase
    return value;
  endfunction

  function automatic logic [31:0] random_single();
    logic [31:0] value;
    value = $urandom();
    case ($urandom_range(
        19
    ))
      0: value[30:0] = '0;
      1: value[30:23] = '1;
      2: value[30:23] = '0;
      default: value[30:23] = 8'(127 - 8 + $urandom_range(16));
    endcase
    return value;
  endfunction

  // Pick an integer word of the lines in use, avoiding frozen words
  function automatic logic [63:0] pick_int_addr(bit wide);
    logic [63:0] addr;
    int unsigned tries;
    tries = 0;
    do begin
      int unsigned line;
      int unsigned word;
      line = $urandom_range(num_lines - 1);
      word = $urandom_range(((num_words < IntWords) ? num_words : IntWords) - 1);
      addr = line_addr(line) + 64'(word * WordBytes);
      if (!wide && chance(50)) addr = addr + 4;
      tries++;
    end while ((frozen.exists(
        word_key(addr)
    ) || word_key(
        addr
    ) == word_key(
        cas_word_addr
    )) && tries < 50);
    return addr;
  endfunction

  function automatic stimulus_t random_stimulus();
    stimulus_t   stim;
    int unsigned pick;
    stim = '{atomic_op: '0, addr: '0, operand: '0, compare: '0, source: -1};
    stim.atomic_op.fetch = chance(fetch_percent);
    stim.atomic_op.wide = chance(50);

    // Floating-point adds to their own words
    if (chance(float_percent)) begin
      int unsigned line;
      line = $urandom_range(num_lines - 1);
      stim.atomic_op.op = AOP_FADD;
      if (stim.atomic_op.wide) begin
        stim.addr = line_addr(line) + 64'(FloatWord64 * WordBytes);
        stim.operand = random_double();
      end else begin
        stim.addr = line_addr(line) + 64'(FloatWord32 * WordBytes) + (chance(50) ? 4 : 0);
        stim.operand = {$urandom(), random_single()};
      end
      if (frozen.exists(word_key(stim.addr))) stim.addr = pick_int_addr(stim.atomic_op.wide);
      if (frozen.exists(word_key(stim.addr)) || stim.atomic_op.op != AOP_FADD) begin
        stim.atomic_op.op = AOP_ADD;
      end
      return stim;
    end

    pick = $urandom_range(99);
    if (pick < 30) stim.atomic_op.op = AOP_ADD;
    else if (pick < 36) stim.atomic_op.op = AOP_AND;
    else if (pick < 42) stim.atomic_op.op = AOP_OR;
    else if (pick < 48) stim.atomic_op.op = AOP_XOR;
    else if (pick < 54) stim.atomic_op.op = AOP_SWAP;
    else if (pick < 70) stim.atomic_op.op = AOP_CSWAP;
    else if (pick < 74) stim.atomic_op.op = AOP_MIN_S;
    else if (pick < 78) stim.atomic_op.op = AOP_MAX_S;
    else if (pick < 82) stim.atomic_op.op = AOP_MIN_U;
    else if (pick < 86) stim.atomic_op.op = AOP_MAX_U;
    else if (pick < 93) stim.atomic_op.op = AOP_SIGNAL_ADD;
    else stim.atomic_op.op = AOP_SIGNAL_SET;
    if (stim.atomic_op.op inside {AOP_SIGNAL_SET, AOP_SIGNAL_ADD}) begin
      stim.atomic_op.wide  = 1'b1;
      stim.atomic_op.fetch = 1'b0;
    end
    stim.addr = pick_int_addr(stim.atomic_op.wide);
    stim.operand = chance(50) ? {$urandom(), $urandom()} : 64'($urandom_range(7));
    stim.compare = chance(50) ? 64'($urandom_range(3)) : {$urandom(), $urandom()};
    return stim;
  endfunction

  function automatic stimulus_t fetch_add(logic [63:0] addr, logic [63:0] operand, bit wide);
    stimulus_t stim;
    stim = '{atomic_op: '0, addr: addr, operand: operand, compare: '0, source: -1};
    stim.atomic_op.op = AOP_ADD;
    stim.atomic_op.wide = wide;
    stim.atomic_op.fetch = 1'b1;
    return stim;
  endfunction

  // Next operation of the random traffic, or none this cycle
  function automatic bit next_random(output stimulus_t stim);
    if (!random_on || generated >= num_ops || !chance(send_percent)) return 1'b0;

    // Pause now and then, long enough for the unit to drain and be gated
    if (cycle < pause_until) return 1'b0;
    if (gating && generated % 50 == 49) pause_until = cycle + 600;

    // A compare-swap source with nothing outstanding retries on its word
    if (cas_sources != 0 && chance(cas_percent)) begin
      for (int s = 0; s < cas_sources; s++) begin
        if (!cas_busy[s]) begin
          stim = '{
              atomic_op: '0,
              addr: cas_word_addr,
              operand: cas_expected[s] + 1,
              compare: cas_expected[s],
              source: s
          };
          stim.atomic_op.op = AOP_CSWAP;
          stim.atomic_op.wide = 1'b1;
          stim.atomic_op.fetch = 1'b1;
          cas_busy[s] = 1'b1;
          generated++;
          return 1'b1;
        end
      end
    end

    // Dependent fetch-adds on the first word keep its line busy
    if (chance(hot_percent) && !frozen.exists(word_key(line_addr(0)))) begin
      stim = fetch_add(line_addr(0), 64'($urandom_range(1, 9)), 1'b1);
      generated++;
      return 1'b1;
    end

    stim = random_stimulus();
    generated++;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and gating
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned idle_run;
  int unsigned gated_cycles;
  logic any_input_valid;

  assign any_input_valid = areq_valid || fill_data_valid || wt_rsp_valid || reg_req_valid
                           || tm_lock_req_valid || tm_lock_rel_valid || trk_lock_req_valid
                           || trk_lock_rel_valid;

  // Gate like the control unit, and wake on any input valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_en   <= 1'b1;
      idle_run <= 0;
    end else begin
      idle_run <= idle ? idle_run + 1 : 0;
      if (any_input_valid) begin
        clk_en <= 1'b1;
      end else if (gating && idle && (idle_run > 4) && chance(30)) begin
        clk_en <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor: every transfer at the clock edge
  // ---------------------------------------------------------------------------

  bit areq_fire;
  bit fill_req_fire;
  bit fill_data_fire;
  bit wt_req_fire;
  bit wt_data_fire;
  bit wt_rsp_fire;
  bit reg_req_fire;
  bit tm_req_fire;
  bit tm_gnt_fire;
  bit tm_rel_fire;
  bit trk_req_fire;
  bit trk_gnt_fire;
  bit trk_rel_fire;

  function automatic longint block_of(logic [63:0] addr);
    return longint'(addr >> BlockLsb);
  endfunction

  // Word written by a write-through, from its strobes
  function automatic longint written_word(logic [63:0] addr, logic [63:0] strb, output bit ok);
    int first;
    int last;
    first = -1;
    last  = -1;
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) begin
        if (first < 0) first = b;
        last = b;
      end
    end
    ok = (first >= 0) && ((last - first == 3 && first % 4 == 0) || (last - first == 7
          && first % 8 == 0)) && ($countones(strb) == last - first + 1);
    return word_key(addr + 64'(first < 0 ? 0 : first));
  endfunction

  always @(posedge clk) begin
    cycle++;
    areq_fire = areq_valid && areq_ready;
    fill_req_fire = fill_req_valid && fill_req_ready;
    fill_data_fire = fill_data_valid && fill_data_ready;
    wt_req_fire = wt_req_valid && wt_req_ready;
    wt_data_fire = wt_data_valid && wt_data_ready;
    wt_rsp_fire = wt_rsp_valid && wt_rsp_ready;
    reg_req_fire = reg_req_valid && reg_req_ready;
    tm_req_fire = tm_lock_req_valid && tm_lock_req_ready;
    tm_gnt_fire = tm_lock_gnt_valid && tm_lock_gnt_ready;
    tm_rel_fire = tm_lock_rel_valid && tm_lock_rel_ready;
    trk_req_fire = trk_lock_req_valid && trk_lock_req_ready;
    trk_gnt_fire = trk_lock_gnt_valid && trk_lock_gnt_ready;
    trk_rel_fire = trk_lock_rel_valid && trk_lock_rel_ready;

    // Nothing is offered or taken in reset, nor while the clock is gated
    if ((!rst_n || !clk_en) && (areq_ready || arsp_valid || fill_req_valid || fill_data_ready
        || wt_req_valid || wt_data_valid || wt_rsp_ready || reg_req_ready || reg_rsp_valid
        || tm_lock_req_ready || tm_lock_gnt_valid || tm_lock_rel_ready || trk_lock_req_ready
        || trk_lock_gnt_valid || trk_lock_rel_ready)) begin
      report_error($sformatf("a valid or ready is high %s", !rst_n ? "in reset" : "while gated"));
    end
    if (!clk_en) gated_cycles++;

    if (rst_n) begin
      // Idle only with nothing outstanding
      if (idle && (slot_seq.size() != 0 || fills.size() != 0 || writes.size() != 0
                   || wt_reqs.size() != 0 || wt_beats.size() != 0)) begin
        report_error($sformatf(
                     "idle with %0d atomics, %0d fills and %0d writes outstanding",
                     slot_seq.size(),
                     fills.size(),
                     writes.size() + wt_reqs.size()
                     ));
      end

      // Arrivals
      if (areq_fire) begin
        op_t op;
        longint key;
        op.stim = to_send.pop_front();
        op.slot = areq.slot;
        op.responded = 1'b0;
        op.status = ST_OK;
        op.value = '0;
        op.accept_cycle = cycle;
        op.response_cycle = 0;
        if (op.stim.addr != areq.addr) report_error("areq changed before it was taken");
        key = word_key(op.stim.addr);
        if (!history.exists(key)) history[key] = new();
        history[key].entries.push_back('{is_store: 1'b0, seq: ops.size(), value: '0});
        slot_seq[areq.slot] = ops.size();
        ops.push_back(op);
      end

      // Results
      if (arsp_valid && arsp_ready) begin
        int seq;
        if (!slot_seq.exists(int'(arsp.slot))) begin
          report_error($sformatf("result for slot %0d with nothing outstanding", arsp.slot));
        end else begin
          seq = slot_seq[int'(arsp.slot)];
          slot_seq.delete(int'(arsp.slot));
          free_slots.push_back(arsp.slot);
          ops[seq].responded = 1'b1;
          ops[seq].status = arsp.status;
          ops[seq].value = arsp.value;
          ops[seq].response_cycle = cycle;
          responses++;
          last_progress = cycle;
          if (responses % 1000 == 0) begin
            $display("%s: %0d results by cycle %0d, %0d failed", name, responses, cycle, failures);
          end
          if (arsp.status == ST_ATOMIC_HOST) begin
            failures++;
            if (fill_error_permille == 0 && wt_error_permille == 0 && force_wt_error_on < 0) begin
              report_error($sformatf("%s failed with no host error", describe(ops[seq].stim)));
            end
          end else if (arsp.status != ST_OK) begin
            report_error($sformatf("status %s", arsp.status.name()));
          end
          if (ops[seq].stim.source >= 0) begin
            int s;
            s = ops[seq].stim.source;
            cas_busy[s] = 1'b0;
            if (arsp.status == ST_OK) begin
              if (arsp.value == ops[seq].stim.compare) begin
                cas_expected[s] = ops[seq].stim.operand;
                cas_successes++;
              end else begin
                cas_expected[s] = arsp.value;
              end
            end
          end
        end
      end
      if (err.valid) begin
        err_pulses++;
        if (err.unit != UNIT_ATOMIC || err.code != ST_ATOMIC_HOST) report_error("bad error report");
      end

      // Fills: never for a line with a write-through outstanding, nor inside a granted lock
      if (fill_req_fire) begin
        fill_t  fill;
        longint line;
        line = longint'(fill_req.addr >> 6);
        if (fill_req.addr[5:0] != '0 || fill_req.beats != 1) report_error("fill is not one line");
        if (wt_open.exists(line) && wt_open[line] != 0) begin
          report_error(
              $sformatf(
              "fill of %h with %0d write-throughs outstanding", fill_req.addr, wt_open[line]));
        end
        if (granted_blocks.exists(block_of(fill_req.addr))) begin
          report_error($sformatf("fill of %h inside a granted lock", fill_req.addr));
        end
        fill.addr = fill_req.addr;
        fill.serve_cycle = cycle + $urandom_range(fill_min, fill_max);
        fill.deliver_cycle = fill.serve_cycle + $urandom_range(0, 4) + fill_hold;
        fill.served = 1'b0;
        fill.data = '0;
        fill.resp = chance_permille(fill_error_permille) ? (chance(50) ? AxiSlvErr : AxiDecErr) :
            AxiOkay;
        fills.push_back(fill);
        fills_issued++;
      end
      if (fill_data_fire) begin
        fill_return[longint'(fills[0].addr>>6)] = cycle;
        void'(fills.pop_front());
      end

      // Write-throughs pair a request with its beat
      if (wt_req_fire) begin
        wt_reqs.push_back(wt_req);
        if (granted_blocks.exists(block_of(wt_req.addr))) begin
          report_error($sformatf("write-through to %h inside a granted lock", wt_req.addr));
        end
      end
      if (wt_data_fire) wt_beats.push_back(wt_data);
      while (wt_reqs.size() != 0 && wt_beats.size() != 0) begin
        write_t write;
        trm_wr_req_t request;
        trm_wr_data_t beat;
        bit ok;
        longint key;
        request = wt_reqs.pop_front();
        beat = wt_beats.pop_front();
        if (request.addr[5:0] != '0 || request.beats != 1 || !beat.last) begin
          report_error("write-through is not one beat");
        end
        key = written_word(request.addr, beat.strb, ok);
        if (!ok) report_error($sformatf("write-through strobes %h", beat.strb));
        write.addr = request.addr;
        write.data = beat.data;
        write.strb = beat.strb;
        write.tag = request.tag;
        write.land_cycle = cycle + $urandom_range(wt_min, wt_max);
        if (write.land_cycle <= last_land) write.land_cycle = last_land + 1;
        last_land = write.land_cycle;
        write.rsp_cycle = write.land_cycle + $urandom_range(0, 3);
        write.error = chance_permille(wt_error_permille);
        if (force_wt_error_on >= 0 && key == force_word) begin
          if (!wt_count_word.exists(key)) wt_count_word[key] = 0;
          if (wt_count_word[key] == force_wt_error_on) write.error = 1'b1;
          wt_count_word[key]++;
        end
        write.write_anyway = chance(50);
        write.landed = 1'b0;
        writes.push_back(write);
        if (!wt_open.exists(longint'(request.addr >> 6))) wt_open[longint'(request.addr>>6)] = 0;
        wt_open[longint'(request.addr>>6)]++;
        wt_issued++;
      end
      if (wt_rsp_fire) begin
        write_t write;
        bit ok;
        longint key;
        write = writes.pop_front();
        key   = written_word(write.addr, write.strb, ok);
        if (!wt_done.exists(key)) wt_done[key] = 0;
        wt_done[key]++;
        wt_open[longint'(write.addr>>6)]--;
        last_progress = cycle;
      end

      // Interlock
      grants += int'(tm_gnt_fire) + int'(trk_gnt_fire);

      // Register accesses, answered one at a time
      if (reg_rsp_valid) begin
        reg_access_t done_access;
        if (reg_open.size() == 0) begin
          report_error("register response with no request");
        end else begin
          done_access = reg_open.pop_front();
          done_access.rdata = reg_rsp.rdata;
          reg_log.push_back(done_access);
          if (!done_access.write && done_access.addr == AtoRegInvalidate
              && !done_access.rdata[0]) begin
            held_done = 1'b1;
          end
        end
      end
      if (reg_req_fire) begin
        reg_open.push_back('{accept_cycle: cycle, write: reg_req.write, addr: reg_req.addr,
                           rdata: '0});
      end

      // Cycles in which the host or the result side holds a transfer back,
      // until INVALIDATE first reads done
      if (cycle >= latency_from && !held_done && ((wt_req_valid && !wt_req_ready)
          || (wt_data_valid && !wt_data_ready) || (fill_req_valid && !fill_req_ready)
          || (arsp_valid && !arsp_ready))) begin
        held_cycles++;
      end

      // Host latencies from each request handshake to its answer
      if (wt_req_fire) wt_req_cycles.push_back(cycle);
      if (wt_rsp_fire && wt_req_cycles.size() != 0) begin
        longint issued;
        issued = wt_req_cycles.pop_front();
        if (cycle >= latency_from && cycle - issued > wt_latency_max) begin
          wt_latency_max = int'(cycle - issued);
        end
      end
      if (fill_req_fire) fill_req_cycles.push_back(cycle);
      if (fill_data_fire && fill_req_cycles.size() != 0) begin
        longint issued;
        issued = fill_req_cycles.pop_front();
        if (cycle >= latency_from && cycle - issued > fill_latency_max) begin
          fill_latency_max = int'(cycle - issued);
        end
      end
    end
  end

  // Coverage of the cache paths, read from inside the design only to count them
  always @(posedge dut_clk) begin
    if (rst_n) begin
      if (u_dut.u_lines.alloc_i && u_dut.u_lines.ready_q[u_dut.u_lines.alloc_line_i]) evictions++;
      if (u_dut.u_lookup.do_miss && !u_dut.u_lookup.alloc) victim_stalls++;
      if (u_dut.u_lookup.take_replay) replays++;
      if (u_dut.u_lookup.do_hit && u_dut.u_exec.hazard_o) hazard_stalls++;
      if (u_dut.u_lookup.issue && (u_dut.u_exec.fwd_result || u_dut.u_exec.fwd_last)) forwards++;
    end
  end

  // ---------------------------------------------------------------------------
  // Host memory and the atomic source
  // ---------------------------------------------------------------------------

  // Apply a landed write to memory, byte by byte
  task automatic land(write_t write);
    for (int w = 0; w < WordsPerLine; w++) begin
      longint key;
      logic [63:0] word;
      if (write.strb[w*8+:8] == '0) continue;
      key  = word_key(write.addr + 64'(w * WordBytes));
      word = read_word(key);
      for (int b = 0; b < 8; b++) begin
        if (write.strb[w*8+b]) word[b*8+:8] = write.data[w*64+b*8+:8];
      end
      memory[key] = word;
    end
  endtask

  task automatic reset_host();
    fills.delete();
    writes.delete();
    wt_reqs.delete();
    wt_beats.delete();
    wt_open.delete();
    wt_req_cycles.delete();
    fill_req_cycles.delete();
    last_land = 0;
    fill_data_valid = 1'b0;
    wt_rsp_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      areq_valid = 1'b0;
    end else begin
      // Serve fills at their time, which may pass writes still in flight
      foreach (fills[i]) begin
        if (!fills[i].served && cycle >= fills[i].serve_cycle) begin
          for (int w = 0; w < WordsPerLine; w++) begin
            fills[i].data[w*64+:64] = read_word(word_key(fills[i].addr + 64'(w * WordBytes)));
          end
          fills[i].served = 1'b1;
        end
      end
      if (fill_data_valid && fill_data_fire) fill_data_valid = 1'b0;
      if (!fill_data_valid && fills.size() != 0 && fills[0].served
          && cycle >= fills[0].deliver_cycle) begin
        fill_data.data  = (fills[0].resp == AxiOkay) ? fills[0].data : {16{$urandom()}};
        fill_data.resp  = fills[0].resp;
        fill_data.last  = 1'b1;
        fill_data_valid = 1'b1;
        if (fills[0].resp != AxiOkay) fill_errors++;
      end

      // Land writes in order, and answer them in order
      foreach (writes[i]) begin
        if (!writes[i].landed && cycle >= writes[i].land_cycle) begin
          if (!writes[i].error || writes[i].write_anyway) land(writes[i]);
          writes[i].landed = 1'b1;
        end
      end
      if (wt_rsp_valid && wt_rsp_fire) wt_rsp_valid = 1'b0;
      if (!wt_rsp_valid && writes.size() != 0 && writes[0].landed
          && cycle >= writes[0].rsp_cycle) begin
        wt_rsp.tag   = writes[0].tag;
        wt_rsp.resp  = writes[0].error ? (chance(50) ? AxiSlvErr : AxiDecErr) : AxiOkay;
        wt_rsp_valid = 1'b1;
        if (writes[0].error) wt_errors++;
      end

      fill_req_ready = chance(ready_percent);
      wt_req_ready = chance(ready_percent);
      wt_data_ready = chance(ready_percent);
      arsp_ready = chance(arsp_percent);

      // Present the next operation once a slot is free
      if (areq_valid && areq_fire) areq_valid = 1'b0;
      if (!areq_valid && !in_reset) begin
        stimulus_t stim;
        bit have;
        have = 1'b0;
        if (to_send.size() != 0 && free_slots.size() != 0) begin
          have = 1'b1;
        end else if (free_slots.size() != 0 && next_random(stim)) begin
          to_send.push_back(stim);
          have = 1'b1;
        end
        if (have) begin
          areq.slot = RspSlotW'(free_slots.pop_front());
          areq.atomic_op = to_send[0].atomic_op;
          areq.addr = to_send[0].addr;
          areq.operand = to_send[0].operand;
          areq.compare = to_send[0].compare;
          areq_valid = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  task automatic access (input bit write, input logic [UnitRegAddrW-1:0] addr,
                         input logic [RegDataW-1:0] wdata, output trm_reg_rsp_t rsp);
    int unsigned waited;
    @(negedge clk);
    reg_req = '{write: write, window: WIN_ATOMIC, addr: addr, wdata: wdata, wstrb: 4'hf};
    reg_req_valid = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(reg_req_valid && reg_req_ready) && waited < PollLimit);
    @(negedge clk);
    reg_req_valid = 1'b0;
    waited = 0;
    while (!reg_rsp_valid && waited < PollLimit) begin
      @(posedge clk);
      waited++;
    end
    if (!reg_rsp_valid) $fatal(1, "FAIL %s no register response at %h", name, addr);
    rsp = reg_rsp;
    @(posedge clk);
  endtask

  // Invalidate the cache and wait until that is done
  task automatic invalidate(output int unsigned polls);
    trm_reg_rsp_t rsp;
    access (1'b1, AtoRegInvalidate, 32'h1, rsp);
    if (rsp.error) report_error("INVALIDATE write failed");
    polls = 0;
    do begin
      access (1'b0, AtoRegInvalidate, '0, rsp);
      polls++;
      if (rsp.rdata[RegDataW-1:1] != '0) report_error("INVALIDATE reads reserved bits");
    end while (rsp.rdata[0] && polls < PollLimit);
    if (rsp.rdata[0]) report_error("invalidation never ends");
  endtask

  // Write INVALIDATE and return the cycle in which the write was accepted.
  // Host latencies count from that cycle on.
  task automatic request_invalidate(output longint accepted);
    trm_reg_rsp_t rsp;
    int unsigned  logged;
    @(negedge clk);
    logged = reg_log.size();
    access (1'b1, AtoRegInvalidate, 32'h1, rsp);
    if (rsp.error) report_error("INVALIDATE write failed");
    @(negedge clk);
    accepted = reg_log[logged].accept_cycle;
    if (!reg_log[logged].write) report_error("the register log lost the INVALIDATE write");
    $display("%s: INVALIDATE written in cycle %0d", name, accepted);
  endtask

  // Poll INVALIDATE until it reads done, and return the accept cycle of the
  // first read that did
  task automatic poll_invalidate(output longint done_at);
    trm_reg_rsp_t rsp;
    int unsigned  polls;
    polls = 0;
    do begin
      access (1'b0, AtoRegInvalidate, '0, rsp);
      polls++;
    end while (rsp.rdata[0] && polls < PollLimit);
    if (rsp.rdata[0]) report_error("invalidation never ends");
    @(negedge clk);
    done_at = reg_log[reg_log.size()-1].accept_cycle;
    $display("%s: INVALIDATE read done in cycle %0d after %0d polls", name, done_at, polls);
  endtask

  // Every read of INVALIDATE accepted from the stated bound on reads done,
  // with the bound taken from the host latencies seen since the last write
  task automatic check_invalidate_bound(longint last_write);
    longint bound;
    int unsigned latency;
    int unsigned late_reads;
    latency = (wt_latency_max > fill_latency_max) ? wt_latency_max : fill_latency_max;
    bound = last_write + longint'(latency) + InvalidateSlack + longint'(held_cycles);
    late_reads = 0;
    foreach (reg_log[i]) begin
      if (!reg_log[i].write && reg_log[i].addr == AtoRegInvalidate
          && reg_log[i].accept_cycle >= last_write) begin
        if (reg_log[i].accept_cycle >= bound) late_reads++;
        if (reg_log[i].accept_cycle >= bound && reg_log[i].rdata[0]) begin
          report_error($sformatf(
                       "INVALIDATE reads pending in cycle %0d, past the bound %0d (write in %0d, longest write-through %0d, longest fill %0d)",
                       reg_log[i].accept_cycle,
                       bound,
                       last_write,
                       wt_latency_max,
                       fill_latency_max
                       ));
        end
      end
    end
    $display(
        "%s: bound cycle %0d (write in %0d, longest write-through %0d, longest fill %0d, %0d cycles held)",
        name, bound, last_write, wt_latency_max, fill_latency_max, held_cycles);
  endtask

  // Fetch-add zero through the cache and expect the given word
  task automatic read_through(logic [63:0] addr, logic [63:0] expected, string what);
    int unsigned first;
    bit found;
    first = ops.size() + to_send.size();
    to_send.push_back(fetch_add(addr, '0, 1'b1));
    found = 1'b0;
    while (!found) begin
      @(posedge clk);
      for (int unsigned seq = first; seq < ops.size(); seq++) begin
        if (ops[seq].stim.addr == addr && ops[seq].responded) begin
          found = 1'b1;
          if (ops[seq].status != ST_OK || ops[seq].value != expected) begin
            report_error($sformatf("%s fetched %h, expected %h", what, ops[seq].value, expected));
          end else begin
            $display("%s: %s fetched %h as expected", name, what, expected);
          end
          break;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------

  function automatic int unsigned outstanding();
    return slot_seq.size() + to_send.size() + int'(areq_valid);
  endfunction

  // Stop a run that makes no progress with work outstanding, in any phase
  always @(posedge clk) begin
    if (rst_n && (outstanding() != 0) && (cycle - last_progress > HangCycles)) begin
      $display(
          "%s: %0d outstanding, %0d fills and %0d writes at the host, no result or write-through for %0d cycles",
          name, slot_seq.size(), fills.size(), writes.size(), HangCycles);
      $fatal(1, "FAIL %s cycle watchdog", name);
    end
  end

  task automatic wait_quiet(string what);
    longint start;
    start = cycle;
    while (outstanding() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > HangCycles && cycle - start > HangCycles) begin
        $display("%s: %0d outstanding, %0d fills and %0d writes at the host, idle %0b", name,
                 slot_seq.size(), fills.size(), writes.size(), idle);
        $fatal(1, "FAIL %s hung waiting for %s", name, what);
      end
    end
  endtask

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while ((!idle || writes.size() != 0 || fills.size() != 0) && waited < HangCycles) begin
      @(posedge clk);
      waited++;
    end
    if (!idle) report_error("the unit is not idle once everything has finished");
  endtask

  // Wait until every operation on a word has its result
  task automatic wait_word(longint key);
    bit open;
    do begin
      @(posedge clk);
      open = 1'b0;
      foreach (to_send[i]) if (word_key(to_send[i].addr) == key) open = 1'b1;
      foreach (slot_seq[slot]) if (word_key(ops[slot_seq[slot]].stim.addr) == key) open = 1'b1;
    end while (open);
  endtask

  // Record a value that another writer stored, behind every operation that
  // reached memory before it
  function automatic void record_store(longint key, int unsigned preceding, logic [63:0] value);
    int unsigned seen;
    int position;
    if (!history.exists(key)) history[key] = new();
    seen = 0;
    position = 0;
    while (position < history[key].entries.size() && seen < preceding) begin
      if (!history[key].entries[position].is_store) seen++;
      position++;
    end
    while (position < history[key].entries.size() && history[key].entries[position].is_store) begin
      position++;
    end
    history[key].entries.insert(position, '{is_store: 1'b1, seq: -1, value: value});
  endfunction

  // ---------------------------------------------------------------------------
  // Serial order check
  // ---------------------------------------------------------------------------

  // Every fetched value must be the word before it in arrival order. A failed
  // operation may or may not have taken effect, and an operation without a
  // result (cut off by a reset) likewise. Write-throughs carry only the bytes
  // of their operation, so a failed 64-bit operation can also survive in one
  // half of the word, where a later 32-bit operation wrote its own result.
  task automatic check_serial(bit check_memory);
    int unsigned words_checked;
    words_checked = 0;
    foreach (history[key]) begin
      logic [63:0] candidates[$];
      candidates.push_back(start_value(key));
      foreach (history[key].entries[i]) begin
        entry_t entry;
        logic [63:0] next[$];
        entry = history[key].entries[i];
        if (entry.is_store) begin
          candidates = '{entry.value};
          continue;
        end
        if (ops[entry.seq].responded && ops[entry.seq].status == ST_OK) begin
          foreach (candidates[c]) begin
            if (!ops[entry.seq].stim.atomic_op.fetch || fetched_of(
                    ops[entry.seq].stim, candidates[c]
                ) == ops[entry.seq].value) begin
              logic [63:0] result;
              result = apply(ops[entry.seq].stim, candidates[c]);
              if (!(result inside {next})) next.push_back(result);
            end
          end
          if (next.size() == 0) begin
            report_error($sformatf(
                         "%s fetched %h, which fits no serial order (word was %p)",
                         describe(
                             ops[entry.seq].stim
                         ),
                         ops[entry.seq].value,
                         candidates
                         ));
            next.push_back(apply(ops[entry.seq].stim, ops[entry.seq].value));
          end
        end else begin
          next = candidates;
          foreach (candidates[c]) begin
            logic [63:0] result;
            logic [63:0] mixed  [3];
            result   = apply(ops[entry.seq].stim, candidates[c]);
            mixed[0] = result;
            mixed[1] = {result[63:32], candidates[c][31:0]};
            mixed[2] = {candidates[c][63:32], result[31:0]};
            foreach (mixed[m]) if (!(mixed[m] inside {next})) next.push_back(mixed[m]);
          end
        end
        candidates = next;
      end
      if (check_memory && !(read_word(key) inside {candidates})) begin
        report_error($sformatf(
                     "memory at %h ends with %h, not a serial result %p",
                     key << 3,
                     read_word(
                         key
                     ),
                     candidates
                     ));
      end
      words_checked++;
    end
    $display("%s: serial order checked on %0d words", name, words_checked);
  endtask

  // Read every word through the cache, expecting what memory holds
  task automatic sweep();
    int unsigned first;
    first = ops.size();
    foreach (history[key]) to_send.push_back(fetch_add(64'(key) << 3, '0, 1'b1));
    wait_quiet("the final reads");
    for (int unsigned seq = first; seq < ops.size(); seq++) begin
      if (ops[seq].status == ST_OK && ops[seq].value != read_word(
              word_key(ops[seq].stim.addr)
          )) begin
        report_error($sformatf(
                     "final read of %h gave %h where memory holds %h",
                     ops[seq].stim.addr,
                     ops[seq].value,
                     read_word(
                         word_key(ops[seq].stim.addr)
                     )
                     ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed parts
  // ---------------------------------------------------------------------------

  // Issue a dependent stream on one word and measure the writeback interval
  task automatic measure(string what, stimulus_t stim, int unsigned count, real target);
    longint first_cycle;
    longint last_cycle;
    int unsigned seen;
    int unsigned skip;
    real rate;
    to_send.push_back(stim);
    wait_quiet({what, " warm-up"});
    repeat (count) to_send.push_back(stim);
    skip = count / 10;
    seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (wt_req_valid && wt_req_ready && wt_req.addr == {stim.addr[63:6], 6'b0}) begin
        seen++;
        if (seen == skip) first_cycle = cycle;
        last_cycle = cycle;
      end
    end
    rate = real'(last_cycle - first_cycle) / real'(count - skip);
    $display("%s: %s rate %0.3f cycles per operation over %0d operations (target %0.1f)", name,
             what, rate, count - skip, target);
    if (rate > target + 0.01)
      report_error($sformatf("%s rate %0.3f misses %0.1f", what, rate, target));
    wait_quiet(what);
  endtask

  // A lock of one writer on a block, with a write of some of its words
  task automatic lock_once(bit tracker, int unsigned block_line, output int unsigned latency,
                           input logic [63:0] put_addr = '1, input logic [63:0] put_value = '0);
    logic [63:0] block_addr;
    longint start;
    logic [LockIdW-1:0] id;
    longint keys[$];
    int unsigned prior[$];
    logic [63:0] values[$];
    block_addr = line_addr(block_line);
    @(negedge clk);
    if (tracker) begin
      trk_lock_req.block = block_addr[63:BlockLsb];
      trk_lock_req_valid = 1'b1;
      do @(posedge clk); while (!(trk_lock_req_valid && trk_lock_req_ready));
      start = cycle;
      @(negedge clk);
      trk_lock_req_valid = 1'b0;
      trk_lock_gnt_ready = 1'b1;
      do @(posedge clk); while (!(trk_lock_gnt_valid && trk_lock_gnt_ready));
      id = trk_lock_gnt_id;
    end else begin
      tm_lock_req.block = block_addr[63:BlockLsb];
      tm_lock_req_valid = 1'b1;
      do @(posedge clk); while (!(tm_lock_req_valid && tm_lock_req_ready));
      start = cycle;
      @(negedge clk);
      tm_lock_req_valid = 1'b0;
      tm_lock_gnt_ready = 1'b1;
      do @(posedge clk); while (!(tm_lock_gnt_valid && tm_lock_gnt_ready));
      id = tm_lock_gnt_id;
    end
    latency = cycle - start;
    last_grant = cycle;

    // Nothing of the block may be in flight once it is granted
    if (granted_blocks.exists(block_of(block_addr))) granted_blocks[block_of(block_addr)]++;
    else granted_blocks[block_of(block_addr)] = 1;
    foreach (wt_open[line]) begin
      if ((line >> 2) == block_of(block_addr) && wt_open[line] != 0) begin
        report_error($sformatf("lock on %h granted with write-throughs outstanding", block_addr));
      end
    end
    foreach (fills[i]) begin
      if (block_of(fills[i].addr) == block_of(block_addr)) begin
        report_error($sformatf("lock on %h granted with a fill outstanding", block_addr));
      end
    end

    // Write the given word, or some words with the busy one among them now and then
    if (put_addr != '1) begin
      keys.push_back(word_key(put_addr));
      prior.push_back(wt_done.exists(word_key(put_addr)) ? wt_done[word_key(put_addr)] : 0);
      values.push_back(put_value);
    end
    for (int unsigned n = 0; n < 3 && put_addr == '1; n++) begin
      logic [63:0] addr;
      longint key;
      if (n == 0 && chance(50)) addr = line_addr(0);
      else addr = block_addr + 64'($urandom_range(LinesPerBlock * WordsPerLine - 1) * WordBytes);
      if (block_of(addr) != block_of(block_addr)) continue;
      key = word_key(addr);
      keys.push_back(key);
      prior.push_back(wt_done.exists(key) ? wt_done[key] : 0);
      values.push_back({$urandom(), $urandom()});
    end
    @(negedge clk);
    if (tracker) trk_lock_gnt_ready = 1'b0;
    else tm_lock_gnt_ready = 1'b0;
    repeat ($urandom_range(5, 40)) @(posedge clk);
    foreach (keys[i]) begin
      memory[keys[i]] = values[i];
      record_store(keys[i], prior[i], values[i]);
    end
    granted_blocks[block_of(block_addr)]--;
    if (granted_blocks[block_of(block_addr)] == 0) granted_blocks.delete(block_of(block_addr));

    // Release after the writes
    @(negedge clk);
    if (tracker) begin
      trk_lock_rel_id = id;
      trk_lock_rel_valid = 1'b1;
      do @(posedge clk); while (!(trk_lock_rel_valid && trk_lock_rel_ready));
      @(negedge clk);
      trk_lock_rel_valid = 1'b0;
    end else begin
      tm_lock_rel_id = id;
      tm_lock_rel_valid = 1'b1;
      do @(posedge clk); while (!(tm_lock_rel_valid && tm_lock_rel_ready));
      @(negedge clk);
      tm_lock_rel_valid = 1'b0;
    end
  endtask

  // Locks on the busy line and its neighbours while fetch-adds keep arriving
  task automatic lock_traffic();
    int unsigned bound;
    bound = wt_max + 64;
    fork
      begin
        for (int unsigned n = 0; n < lock_count; n++) begin
          int unsigned latency;
          repeat ($urandom_range(20, 200)) @(posedge clk);
          lock_once(1'b0, chance(70) ? 0 : $urandom_range(num_lines - 1), latency);
          if (latency > grant_latency_max) grant_latency_max = latency;
          if (latency > bound) begin
            report_error($sformatf("grant took %0d cycles, more than %0d", latency, bound));
          end
        end
      end
      begin
        for (int unsigned n = 0; n < lock_count / 2; n++) begin
          int unsigned latency;
          repeat ($urandom_range(50, 400)) @(posedge clk);
          lock_once(1'b1, $urandom_range(num_lines - 1), latency);
          if (latency > grant_latency_max) grant_latency_max = latency;
        end
      end
    join
  endtask

  // Processor stores to words that atomics have left, each followed by an invalidation
  task automatic store_traffic();
    for (int unsigned n = 0; n < stores; n++) begin
      logic [63:0] addr;
      logic [63:0] value;
      int unsigned polls;
      longint key;
      repeat ($urandom_range(100, 400)) @(posedge clk);
      // Mostly a word beside the busy one, so its line stays cached
      addr = line_addr(chance(70) ? 0 : $urandom_range(num_lines - 1));
      addr = addr + 64'($urandom_range(1, IntWords - 1) * WordBytes);
      key = word_key(addr);
      frozen[key] = 1;
      wait_word(key);

      // Store, let the neighbours keep the line busy, then invalidate
      value = {$urandom(), $urandom()};
      memory[key] = value;
      record_store(key, 1 << 30, value);
      repeat ($urandom_range(0, 50)) @(posedge clk);
      invalidate(polls);
      stores_done++;
      frozen.delete(key);
      to_send.push_back(fetch_add(addr, '0, 1'b1));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    trm_reg_rsp_t rsp;
    int unsigned  polls;
    if (!$value$plusargs("testname=%s", name)) name = "trm_atomic_pipe";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 3000;
    if (!$value$plusargs("lines=%d", num_lines)) num_lines = 3 * CacheLines / 2;
    if (!$value$plusargs("words=%d", num_words)) num_words = WordsPerLine;
    if (!$value$plusargs("fetch=%d", fetch_percent)) fetch_percent = 85;
    if (!$value$plusargs("float=%d", float_percent)) float_percent = 15;
    if (!$value$plusargs("hot=%d", hot_percent)) hot_percent = 10;
    if (!$value$plusargs("cas_sources=%d", cas_sources)) cas_sources = 0;
    if (!$value$plusargs("cas=%d", cas_percent)) cas_percent = 40;
    if (!$value$plusargs("send=%d", send_percent)) send_percent = 70;
    if (!$value$plusargs("fill_min=%d", fill_min)) fill_min = 10;
    if (!$value$plusargs("fill_max=%d", fill_max)) fill_max = 120;
    if (!$value$plusargs("fill_hold=%d", fill_hold)) fill_hold = 0;
    if (!$value$plusargs("wt_min=%d", wt_min)) wt_min = 5;
    if (!$value$plusargs("wt_max=%d", wt_max)) wt_max = 150;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("arsp_ready=%d", arsp_percent)) arsp_percent = 85;
    if (!$value$plusargs("fill_error=%d", fill_error_permille)) fill_error_permille = 0;
    if (!$value$plusargs("wt_error=%d", wt_error_permille)) wt_error_permille = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("locks=%d", lock_count)) lock_count = 0;
    if (!$value$plusargs("stores=%d", stores)) stores = 0;
    stores_done = 0;
    gating = $test$plusargs("gating");
    expect_evictions = $test$plusargs("expect_evictions");
    force_wt_error_on = -1;

    errors = 0;
    cycle = 0;
    generated = 0;
    responses = 0;
    failures = 0;
    err_pulses = 0;
    last_progress = 0;
    in_reset = 1'b0;
    resets_done = 0;
    pause_until = 0;
    random_on = 1'b0;
    cas_successes = 0;
    grant_latency_max = 0;
    grants = 0;
    gated_cycles = 0;
    evictions = 0;
    victim_stalls = 0;
    replays = 0;
    hazard_stalls = 0;
    forwards = 0;
    fills_issued = 0;
    wt_issued = 0;
    wt_errors = 0;
    fill_errors = 0;
    last_land = 0;
    for (int unsigned s = 0; s < RspSlots; s++) free_slots.push_back(s);
    cas_word_addr = (cas_sources != 0) ? line_addr(0) + 8 : '1;
    for (int s = 0; s < cas_sources; s++) begin
      cas_busy.push_back(1'b0);
      cas_expected.push_back('0);
    end

    // Floating-point words start as ordinary numbers
    for (int unsigned line = 0; line < num_lines; line++) begin
      logic [63:0] single;
      preset[word_key(line_addr(line)+64'(FloatWord64*WordBytes))] =
          $realtobits(real'($urandom_range(1, 1000)) / 8.0);
      single = {
        narrow($realtobits(real'($urandom_range(1, 1000)) / 4.0)),
        narrow($realtobits(real'($urandom_range(1, 1000)) / 16.0))
      };
      preset[word_key(line_addr(line)+64'(FloatWord32*WordBytes))] = single;
    end

    // Power-on reset with a falling edge before the first clock edge
    rst_n = 1'b1;
    reg_req_valid = 1'b0;
    reg_req = '0;
    areq_valid = 1'b0;
    areq = '0;
    arsp_ready = 1'b0;
    fill_req_ready = 1'b0;
    fill_data_valid = 1'b0;
    fill_data = '0;
    wt_req_ready = 1'b0;
    wt_data_ready = 1'b0;
    wt_rsp_valid = 1'b0;
    wt_rsp = '0;
    tm_lock_req_valid = 1'b0;
    tm_lock_req = '0;
    tm_lock_gnt_ready = 1'b0;
    tm_lock_rel_valid = 1'b0;
    tm_lock_rel_id = '0;
    trk_lock_req_valid = 1'b0;
    trk_lock_req = '0;
    trk_lock_gnt_ready = 1'b0;
    trk_lock_rel_valid = 1'b0;
    trk_lock_rel_id = '0;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("%s: %s traffic, %0d operations on %0d lines of a %0d-line cache", name, mode,
             num_ops, num_lines, CacheLines);

    // Registers in the first cycle after reset
    access (1'b0, AtoRegStatus, '0, rsp);
    if (rsp.error || rsp.rdata != '0) report_error($sformatf("STATUS after reset %p", rsp));

    case (mode)
      "rate": begin
        ready_percent = 100;
        arsp_percent  = 100;
        measure("64-bit fetch-add on one word", fetch_add(line_addr(1), 64'd3, 1'b1), 400, 2.0);
        begin
          stimulus_t stim;
          stim =
              fetch_add(line_addr(2) + 64'(FloatWord64 * WordBytes), 64'h3FF8_0000_0000_0000, 1'b1);
          stim.atomic_op.op = AOP_FADD;
          measure("binary64 add on one word", stim, 200, 6.0);
          stim = fetch_add(line_addr(3) + 64'(FloatWord32 * WordBytes) + 4, 64'h3FC0_0000, 1'b0);
          stim.atomic_op.op = AOP_FADD;
          measure("binary32 add on one word", stim, 100, 6.0);
        end
        begin
          longint first_cycle;
          int unsigned count;
          real rate;
          for (int unsigned w = 0; w < 8; w++)
          to_send.push_back(fetch_add(line_addr(4) + 8 * w, 1, 1'b1));
          wait_quiet("warm-up of the line");
          count = 0;
          for (int unsigned n = 0; n < 400; n++) begin
            to_send.push_back(fetch_add(line_addr(4) + 64'(8 * (n % 8)), 1, 1'b1));
          end
          while (count < 400) begin
            @(posedge clk);
            if (wt_req_valid && wt_req_ready) begin
              count++;
              if (count == 40) first_cycle = cycle;
            end
          end
          rate = real'(cycle - first_cycle) / 360.0;
          $display("%s: fetch-adds on different words rate %0.3f cycles per operation", name, rate);
          if (rate > 1.01)
            report_error($sformatf("different words at %0.3f, not every cycle", rate));
          wait_quiet("different words");
        end
      end

      // A line whose fill is in flight at the request is marked. The fill
      // returns a word read before a store, which is never used: the line is
      // invalidated when the fill returns and filled again. An atomic to an
      // uncached line goes on meanwhile.
      "invalidate_fill": begin
        logic [63:0] first_line;
        logic [63:0] second_line;
        logic [63:0] stored_addr;
        logic [63:0] stored_value;
        longint first_fills[$];
        longint first_returns[$];
        longint second_fills[$];
        longint written;
        longint done_at;
        int unsigned first_seq;
        bit watching;
        first_line = line_addr(5);
        second_line = line_addr(6);
        stored_addr = first_line + 8;
        stored_value = 64'h5A5A_0123_4567_89AB;
        fill_min = 10;
        fill_max = 10;
        fill_hold = 300;
        wt_min = 40;
        wt_max = 40;
        ready_percent = 100;
        arsp_percent = 100;
        first_seq = ops.size();
        watching = 1'b1;

        // Note the fills of both lines and the returns of the first
        fork
          begin
            logic [63:0] requested[$];
            while (watching) begin
              @(posedge clk);
              if (fill_data_valid && fill_data_ready && requested.size() != 0) begin
                if (requested.pop_front() == first_line) first_returns.push_back(cycle);
              end
              if (fill_req_valid && fill_req_ready) begin
                requested.push_back(fill_req.addr);
                if (fill_req.addr == first_line) first_fills.push_back(cycle);
                if (fill_req.addr == second_line) second_fills.push_back(cycle);
              end
            end
          end
        join_none

        // Miss, let the fill read the old word, then store and invalidate
        to_send.push_back(fetch_add(first_line + 16, 64'd1, 1'b1));
        while (first_fills.size() == 0) @(posedge clk);
        $display("%s: first fill requested in cycle %0d", name, first_fills[0]);
        repeat (20) @(posedge clk);
        memory[word_key(stored_addr)] = stored_value;
        record_store(word_key(stored_addr), 1 << 30, stored_value);
        latency_from = cycle;
        wt_latency_max = 0;
        held_cycles = 0;
        held_done = 1'b0;
        fill_latency_max = 0;
        request_invalidate(written);
        access (1'b0, AtoRegInvalidate, '0, rsp);
        if (!rsp.rdata[0]) report_error("INVALIDATE reads done while a marked fill is out");

        // An atomic to another line goes on while the invalidation is pending
        to_send.push_back(fetch_add(second_line + 8, 64'd1, 1'b1));
        poll_invalidate(done_at);
        check_invalidate_bound(written);
        read_through(stored_addr, stored_value, "the stored word after the invalidation");
        wait_quiet("the fetch-adds around the invalidation");
        watching = 1'b0;

        $display("%s: first line filled %0d times, first fill returned in cycle %0d", name,
                 first_fills.size(), (first_returns.size() != 0) ? first_returns[0] : -1);
        $display("%s: second line's fill requested in cycle %0d", name,
                 (second_fills.size() != 0) ? second_fills[0] : -1);
        if (first_returns.size() == 0 || done_at <= first_returns[0]) begin
          report_error("the invalidation was done before the marked line's fill returned");
        end
        if (first_fills.size() != 2 || first_returns.size() == 0
            || first_fills[1] <= first_returns[0]) begin
          report_error($sformatf(
                       "the marked line was filled %0d times, not once more after its fill returned",
                       first_fills.size()
                       ));
        end
        if (second_fills.size() == 0 || first_returns.size() == 0
            || second_fills[0] >= first_returns[0]) begin
          report_error("the atomic to an unmarked line waited for the marked line");
        end
        if (ops[first_seq].status != ST_OK || ops[first_seq+1].status != ST_OK) begin
          report_error("a fetch-add around the invalidation failed");
        end
      end

      // Fetch-adds on one word, one every two cycles and each written through
      // in 400, keep about 200 write-throughs outstanding on its line. An
      // invalidation still ends within its bound, an atomic to another line
      // goes on, the stream goes on, and the line is filled again only after
      // every write-through has been answered. With +twice a second line is
      // filled after the first write, a word of it stored, and INVALIDATE
      // written again while the first invalidation is pending.
      "invalidate_stream": begin
        logic [63:0] hot_addr;
        logic [63:0] stored_addr;
        logic [63:0] stored_value;
        logic [63:0] other_addr;
        logic [63:0] other_stored;
        longint hot_line;
        longint other_line;
        longint first_write;
        longint last_write;
        longint done_at;
        longint refill;
        longint other_fill;
        longint other_answered;
        int unsigned outstanding_target;
        int unsigned open_at_write;
        int unsigned hot_after_done;
        int unsigned other_seq;
        bit twice;
        bit unmarked_goes_on;
        bit streaming;
        bit watching;
        twice = $test$plusargs("twice");
        unmarked_goes_on = $test$plusargs("unmarked_goes_on");
        hot_addr = line_addr(1);
        stored_addr = hot_addr + 8;
        stored_value = 64'hC0DE_0000_1111_2222;
        other_addr = line_addr(2) + 16;
        other_stored = line_addr(2) + 24;
        hot_line = longint'(hot_addr >> 6);
        other_line = longint'(other_addr >> 6);
        outstanding_target = (RspSlots * 3 / 4 < 196) ? RspSlots * 3 / 4 : 196;
        wt_min = 400;
        wt_max = 400;
        fill_min = 40;
        fill_max = 40;
        if (!$test$plusargs("held")) begin
          ready_percent = 100;
          arsp_percent  = 100;
        end
        refill = 0;
        other_fill = 0;
        other_answered = 0;
        hot_after_done = 0;
        done_at = 0;
        first_write = 0;
        other_seq = '1;
        streaming = 1'b1;
        watching = 1'b1;

        // The stream, and a watch on fills and on the other line's write-through
        fork
          while (streaming) begin
            @(negedge clk);
            if (to_send.size() < 4) begin
              to_send.push_back(fetch_add(hot_addr, 64'($urandom_range(1, 9)), 1'b1));
            end
          end
          while (watching) begin
            @(posedge clk);
            if (fill_req_valid && fill_req_ready && first_write != 0) begin
              if (longint'(fill_req.addr >> 6) == hot_line && refill == 0) begin
                refill = cycle;
                $display(
                    "%s: line of the stream filled again in cycle %0d with %0d of its write-throughs open",
                    name, cycle, wt_open.exists(hot_line) ? wt_open[hot_line] : 0);
              end
              if (longint'(fill_req.addr >> 6) == other_line && other_fill == 0) other_fill = cycle;
            end
            if (wt_rsp_valid && wt_rsp_ready && other_seq < ops.size()
                && int'(wt_rsp.tag) == int'(ops[other_seq].slot) && other_answered == 0
                && !ops[other_seq].responded) begin
              other_answered = cycle;
            end
          end
        join_none

        // Reach the steady state of the stream
        while (!(wt_open.exists(
            hot_line
        ) && wt_open[hot_line] >= outstanding_target)) begin
          @(posedge clk);
        end

        // Store a word of the cached line that no atomic uses, then invalidate
        memory[word_key(stored_addr)] = stored_value;
        record_store(word_key(stored_addr), 1 << 30, stored_value);
        open_at_write = wt_open[hot_line];
        latency_from = cycle;
        wt_latency_max = 0;
        held_cycles = 0;
        held_done = 1'b0;
        fill_latency_max = 0;
        request_invalidate(first_write);
        last_write = first_write;
        $display("%s: %0d write-throughs of the stream's line open at the write", name,
                 open_at_write);

        // An atomic to an uncached line goes on while the invalidation is pending
        other_seq = ops.size() + to_send.size();
        to_send.push_back(fetch_add(other_addr, 64'd1, 1'b1));

        if (twice) begin
          // Once the other line is filled and its fetch-add issued, store a
          // word of it and write INVALIDATE again while the first is pending
          trm_reg_rsp_t rsp_pending;
          while (other_fill == 0 || !wt_open.exists(
              other_line
          ) || wt_open[other_line] == 0) begin
            @(posedge clk);
          end
          memory[word_key(other_stored)] = stored_value ^ 64'hFFFF;
          record_store(word_key(other_stored), 1 << 30, stored_value ^ 64'hFFFF);
          access (1'b0, AtoRegInvalidate, '0, rsp_pending);
          if (!rsp_pending.rdata[0]) begin
            report_error(
                "the first invalidation ended before the second write, so the test shows nothing");
          end
          latency_from = cycle;
          wt_latency_max = 0;
          held_cycles = 0;
          held_done = 1'b0;
          fill_latency_max = 0;
          request_invalidate(last_write);
        end

        poll_invalidate(done_at);
        check_invalidate_bound(last_write);
        $display("%s: invalidation read done %0d cycles after the last write", name,
                 done_at - last_write);

        // The stored words come from memory, and the stream goes on
        read_through(stored_addr, stored_value, "the stored word of the stream's line");
        if (twice) begin
          read_through(other_stored, stored_value ^ 64'hFFFF,
                       "the word stored between the two writes");
          if (other_answered == 0 || done_at <= other_answered) begin
            report_error(
                "the invalidation was done before the line marked by the second write drained");
          end
        end
        repeat (600) @(posedge clk);
        streaming = 1'b0;
        wait_quiet("the stream after the invalidation");
        watching = 1'b0;
        foreach (ops[seq]) begin
          if (ops[seq].stim.addr == hot_addr && ops[seq].response_cycle > done_at) hot_after_done++;
        end

        $display("%s: %0d fetch-adds of the stream answered after the invalidation", name,
                 hot_after_done);
        if (open_at_write < outstanding_target) begin
          report_error($sformatf("only %0d write-throughs open at the write", open_at_write));
        end
        if (hot_after_done == 0) report_error("the stream stopped after the invalidation");
        if (refill == 0 || refill <= first_write)
          report_error("the stream's line was never filled again");
        // The other atomic arrives before the stream fills the wait storage
        // in the full configuration, and then must not wait for the marked
        // line. In the reduced one it finds the storage full and waits.
        $display(
            "%s: atomic to an uncached line taken in cycle %0d, its fill requested in cycle %0d",
            name, ops[other_seq].accept_cycle, other_fill);
        if (other_fill == 0) report_error("the atomic to an uncached line was never filled");
        if (unmarked_goes_on && other_fill - ops[other_seq].accept_cycle > 64) begin
          report_error("the atomic to an uncached line waited for the invalidation");
        end
      end

      // A lock asked for while a fill of the line is in flight waits for the fill
      "lock_fill": begin
        logic [63:0] addr;
        logic [63:0] value;
        longint fill_issue;
        int unsigned latency;
        int unsigned seq;
        addr = line_addr(5) + 16;
        value = 64'h0123_4567_89AB_CDEF;
        fill_min = 200;
        fill_max = 200;
        ready_percent = 100;
        seq = ops.size();
        to_send.push_back(fetch_add(addr, 64'd1, 1'b1));
        do
        @(posedge clk);
        while (!(fill_req_valid && fill_req_ready && fill_req.addr == line_addr(
            5
        )));
        fill_issue = cycle;
        repeat (20) @(posedge clk);
        lock_once(1'b0, 5, latency, addr, value);
        $display("%s: fill issued at cycle %0d, lock granted at %0d, fill returned at %0d", name,
                 fill_issue, last_grant, fill_return[longint'(line_addr(5)>>6)]);
        if (!fill_return.exists(
                longint'(line_addr(5) >> 6)
            ) || last_grant <= fill_return[longint'(line_addr(
                5
            )>>6)]) begin
          report_error("the lock was granted before the fill returned");
        end
        wait_quiet("the fetch-add behind the lock");
        if (ops[seq].status != ST_OK || ops[seq].value != value) begin
          report_error(
              $sformatf(
              "the fetch-add after the put fetched %h, not the put's %h", ops[seq].value, value));
        end
      end

      // A put stream on one block keeps its ticket bucket busy, and an atomic
      // misses on another block of the same bucket. The fill closes the
      // bucket, so it waits for at most the tickets already out. With
      // +pairs=N there are N such streams and N atomics at once, and with
      // +same_block each stream writes the atomic's own block.
      "collision": begin
        logic [63:0] atomic_addr[$];
        logic [63:0] stream_addr[$];
        longint arrive[$];
        longint issue[$];
        int unsigned pairs;
        bit same_block;
        int unsigned stream_grants;
        int unsigned stream_locks;
        int unsigned first_seq;
        bit stop;
        if (!$value$plusargs("pairs=%d", pairs)) pairs = 1;
        same_block = $test$plusargs("same_block");
        for (int unsigned i = 0; i < pairs; i++) begin
          logic [63:0] atomic;
          logic [63:0] stream;
          atomic = line_addr(LinesPerBlock * (6 + i)) + 8;
          stream = same_block ? atomic : (atomic ^ 64'h0001_0100);
          stream[BlockLsb-1:0] = '0;
          if (block_bucket(
                  atomic[63:BlockLsb]
              ) != block_bucket(
                  stream[63:BlockLsb]
              ) || (!same_block && atomic[63:BlockLsb] == stream[63:BlockLsb])) begin
            $fatal(1, "FAIL %s the two blocks of pair %0d do not collide", name, i);
          end
          atomic_addr.push_back(atomic);
          stream_addr.push_back(stream);
          arrive.push_back(0);
          issue.push_back(0);
        end
        ready_percent = 100;
        fill_min = 20;
        fill_max = 20;
        stream_grants = 0;
        stream_locks = 0;
        stop = 1'b0;
        first_seq = ops.size();
        fork
          // A put burst to each stream block every StreamGap cycles, each
          // returned after StreamHold
          begin
            longint release_due[$];
            logic [LockIdW-1:0] release_id[$];
            int unsigned next_pair;
            next_pair = 0;
            while (!stop || release_due.size() != 0) begin
              @(negedge clk);
              if (!stop && cycle % (StreamGap / pairs) == 0 && !tm_lock_req_valid) begin
                tm_lock_req.block = stream_addr[next_pair][63:BlockLsb];
                tm_lock_req_valid = 1'b1;
                next_pair = (next_pair + 1) % pairs;
              end
              tm_lock_gnt_ready = 1'b1;
              if (!tm_lock_rel_valid && release_due.size() != 0 && release_due[0] <= cycle) begin
                tm_lock_rel_id = release_id.pop_front();
                void'(release_due.pop_front());
                tm_lock_rel_valid = 1'b1;
              end
              @(posedge clk);
              if (tm_lock_req_valid && tm_lock_req_ready) begin
                @(negedge clk);
                tm_lock_req_valid = 1'b0;
                @(posedge clk);
              end
              if (tm_lock_gnt_valid && tm_lock_gnt_ready) begin
                stream_grants++;
                if (!u_dut.u_lock.gnt_ticket_o[0]) stream_locks++;
                release_id.push_back(tm_lock_gnt_id);
                release_due.push_back(cycle + StreamHold);
              end
              if (tm_lock_rel_valid && tm_lock_rel_ready) begin
                @(negedge clk);
                tm_lock_rel_valid = 1'b0;
              end
            end
            tm_lock_gnt_ready = 1'b0;
          end

          // The atomics arrive once every bucket is never empty
          begin
            int unsigned arrived;
            int unsigned issued;
            repeat (4 * StreamHold) @(posedge clk);
            foreach (atomic_addr[i]) to_send.push_back(fetch_add(atomic_addr[i], 64'd1, 1'b1));
            arrived = 0;
            issued  = 0;
            while (issued < pairs) begin
              @(posedge clk);
              if (areq_valid && areq_ready) begin
                foreach (atomic_addr[i]) begin
                  if (areq.addr == atomic_addr[i]) arrive[i] = cycle;
                end
              end
              if (fill_req_valid && fill_req_ready) begin
                foreach (atomic_addr[i]) begin
                  if (fill_req.addr[63:6] == atomic_addr[i][63:6] && issue[i] == 0) begin
                    issue[i] = cycle;
                    issued++;
                  end
                end
              end
            end
            repeat (4 * StreamHold) @(posedge clk);
            stop = 1'b1;
          end
        join
        $display("%s: %0d stream grants, %0d of them locks", name, stream_grants, stream_locks);
        foreach (atomic_addr[i]) begin
          $display("%s: fill %0d issued %0d cycles after its miss", name, i, issue[i] - arrive[i]);
          if (issue[i] - arrive[i] > longint'(StreamHold + FillWaitMargin)) begin
            report_error($sformatf(
                         "fill %0d waited %0d cycles behind a %0d-cycle write latency",
                         i,
                         issue[i] - arrive[i],
                         StreamHold
                         ));
          end
        end
        wait_quiet("the atomics in the busy buckets");
        for (int unsigned seq = first_seq; seq < ops.size(); seq++) begin
          if (ops[seq].status != ST_OK) report_error($sformatf("atomic %0d failed", seq));
        end
      end

      // A write ticket is granted on a block with no line, and an atomic then
      // misses on it: its fill waits for the ticket and reads the put's data
      "ticket_fill": begin
        logic [63:0] addr;
        logic [63:0] value;
        int unsigned latency;
        int unsigned seq;
        longint returned;
        addr = line_addr(7) + 24;
        value = 64'hFEDC_BA98_7654_3210;
        ready_percent = 100;
        seq = ops.size();
        returned = 0;
        fork
          begin
            lock_once(1'b1, 7, latency, addr, value);
            returned = cycle;
          end
          begin
            do @(posedge clk); while (!(trk_lock_gnt_valid && trk_lock_gnt_ready));
            if (!u_dut.u_lock.gnt_ticket_o[1])
              report_error("the put on an uncached block took a lock");
            to_send.push_back(fetch_add(addr, 64'd1, 1'b1));
          end
        join
        wait_quiet("the fetch-add behind the ticket");
        if (ops[seq].status != ST_OK || ops[seq].value != value) begin
          report_error($sformatf(
                       "the fetch-add after the ticketed put fetched %h, not the put's %h",
                       ops[seq].value,
                       value
                       ));
        end
      end

      "wt_error_burst": begin
        logic [63:0] addr;
        addr = line_addr(0);
        wt_min = 60;
        wt_max = 60;
        ready_percent = 100;
        to_send.push_back(fetch_add(addr, 64'd1, 1'b1));
        wait_quiet("warm-up");

        // The second of eight back-to-back fetch-adds fails its write-through
        force_word = word_key(addr);
        force_wt_error_on = 1 + (wt_count_word.exists(force_word) ? wt_count_word[force_word] : 0);
        repeat (8) to_send.push_back(fetch_add(addr, 64'd1, 1'b1));
        wait_quiet("the failing burst");
        repeat (8) to_send.push_back(fetch_add(addr, 64'd1, 1'b1));
        wait_quiet("the burst after the error");
        if (failures != 1) report_error($sformatf("%0d failures, expected exactly one", failures));
        for (int unsigned seq = 1; seq < ops.size(); seq++) begin
          bit failed;
          failed = (ops[seq].status != ST_OK);
          if (failed != (seq == 2))
            report_error($sformatf("operation %0d has status %s", seq, ops[seq].status.name()));
        end
      end

      default: begin
        random_on = 1'b1;
        fork
          if (reset_at != 0) begin
            wait (ops.size() >= reset_at);
            @(negedge clk);
            $display("%s: reset with %0d operations open at cycle %0d", name, slot_seq.size(),
                     cycle);
            in_reset = 1'b1;
            rst_n = 1'b0;
            areq_valid = 1'b0;
            repeat (3) @(negedge clk);
            reset_host();
            slot_seq.delete();
            free_slots.delete();
            for (int unsigned s = 0; s < RspSlots; s++) free_slots.push_back(s);
            to_send.delete();
            for (int s = 0; s < cas_sources; s++) cas_busy[s] = 1'b0;
            resets_done++;
            rst_n = 1'b1;
            in_reset = 1'b0;
          end
          if (lock_count != 0) lock_traffic();
          if (stores != 0) store_traffic();
        join
        wait (generated >= num_ops);
        wait_quiet("the random traffic");
      end
    endcase

    // Everything must finish and leave the unit idle
    random_on = 1'b0;
    wait_quiet("the end of traffic");
    wait_idle();
    check_serial(1'b1);
    sweep();
    wait_idle();
    check_serial(1'b1);

    // The cache empties on request
    invalidate(polls);
    access (1'b0, AtoRegStatus, '0, rsp);
    if (rsp.error || rsp.rdata != '0) report_error($sformatf("STATUS after invalidation %p", rsp));
    access (1'b0, 20'h00008, '0, rsp);
    if (!rsp.error) report_error("unmapped read did not fail");

    // Every operation has exactly one result, and every failure one report
    foreach (ops[seq]) begin
      if (!ops[seq].responded && resets_done == 0)
        report_error($sformatf("operation %0d lost", seq));
    end
    if (err_pulses != failures)
      report_error($sformatf("%0d error reports for %0d failures", err_pulses, failures));

    // Each failed fill fails the operation that missed, and each failed write-through its own
    if (resets_done == 0 && failures != fill_errors + wt_errors) begin
      report_error(
          $sformatf(
          "%0d failures for %0d fill and %0d write-through errors", failures, fill_errors, wt_errors
          ));
    end
    if (cas_sources != 0) begin
      logic [63:0] expected;
      expected = start_value(word_key(cas_word_addr)) + 64'(cas_successes);
      $display("%s: %0d compare-swaps succeeded from %0d sources", name, cas_successes,
               cas_sources);
      if (resets_done == 0 && read_word(word_key(cas_word_addr)) != expected) begin
        report_error(
            $sformatf(
            "compare-swap word holds %h, expected %h", read_word(word_key(cas_word_addr)), expected
            ));
      end
    end
    if (stores != 0) begin
      $display("%s: %0d stores, each followed by an invalidation", name, stores_done);
      if (stores_done != stores)
        report_error($sformatf("%0d of %0d stores made", stores_done, stores));
    end
    if (lock_count != 0) begin
      $display("%s: %0d locks granted, slowest grant %0d cycles with write-throughs up to %0d",
               name, grants, grant_latency_max, wt_max);
    end
    if (expect_evictions && (evictions == 0 || victim_stalls == 0)) begin
      report_error("no eviction waited for a busy line");
    end
    if (gating) begin
      $display("%s: clock gated for %0d cycles", name, gated_cycles);
      if (gated_cycles == 0) report_error("the clock was never gated");
    end

    $display(
        "%s: %0d operations, %0d results, %0d failed, %0d fills (%0d failed), %0d write-throughs (%0d failed)",
        name, ops.size(), responses, failures, fills_issued, fill_errors, wt_issued, wt_errors);
    $display(
        "%s: %0d evictions, %0d misses waiting for a victim, %0d replays, %0d hazard stalls, %0d forwarded",
        name, evictions, victim_stalls, replays, hazard_stalls, forwards);
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
