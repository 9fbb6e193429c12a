// Reference model and scoreboard

typedef enum int {
  RIGHT_READ   = 0,
  RIGHT_WRITE  = 1,
  RIGHT_ATOMIC = 2
} tb_right_e;

// One command as software posted it, and what the model predicts for it
class tb_op;
  int unsigned serial;
  int unsigned engine;
  int unsigned queue;
  int unsigned ring_index;
  trm_cmd_t cmd;
  int target;
  int unsigned epoch;
  trm_status_e allowed[$];

  // Set by a test that knows a triggered operation was released after a fence took effect
  bit released_behind_fence;

  // Released at its post, so it keeps the post's place in its queue's order
  bit kept_place;

  // Position of its completion among the events that its engine's software has read
  int unsigned event_index;
  bit optional;
  bit any_status;
  bit any_error;
  bit silent;
  bit completed;
  trm_status_e status;
  longint unsigned posted_cycle;
  longint unsigned completed_cycle;

  // Byte ranges that hold the operation's result once it succeeds
  int check_engine[$];
  addr_t check_addr[$];
  addr_t check_count[$];

  // Signal word of a put with signal, while the model expects it written
  bit signal_pending;
  addr_t signal_addr;

  // Atomic word and fetched value
  addr_t atomic_addr;
  longint unsigned fetched;
  bit fetched_known;

  function automatic string describe();
    return $sformatf(
        "op %0d node%0d q%0d idx%0d %s dest %0d len %0d remote 0x%0h local 0x%0h",
        serial,
        node_of(
            engine
        ),
        queue,
        ring_index,
        cmd.opcode.name(),
        cmd.dest,
        cmd.length,
        cmd.remote_addr,
        cmd.local_addr
    );
  endfunction

  function automatic bit allows(trm_status_e value);
    foreach (allowed[k]) begin
      if (allowed[k] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void allow(trm_status_e value);
    if (!allows(value)) allowed.push_back(value);
  endfunction

  function automatic string allowed_names();
    string text = any_error ? "any error" : "";
    foreach (allowed[k]) begin
      text = {text, (text == "") ? "" : "|", allowed[k].name()};
    end
    return text;
  endfunction

  // A triggered operation is ordered at its release, which the model cannot see unless the
  // test marks it
  function automatic bit orders_under_fence();
    return cmd.opcode inside {OP_PUT, OP_PUT_INLINE, OP_PUT_SIGNAL, OP_ATOMIC} &&
        (!cmd.flags.triggered || released_behind_fence || kept_place);
  endfunction
endclass

// Atomics on one word of one target
class tb_atomic_word;
  int unsigned target;
  addr_t word;
  int unsigned width;
  longint unsigned initial_value;
  tb_op log[$];

  function automatic void remove(tb_op op);
    foreach (log[k]) begin
      if (log[k] == op) begin
        log.delete(k);
        return;
      end
    end
  endfunction
endclass

// Floating-point add, round to nearest even, with the default quiet NaN
function automatic bit [63:0] fp64_add(bit [63:0] a, bit [63:0] b);
  bit [63:0] sum = $realtobits($bitstoreal(a) + $bitstoreal(b));
  if (sum[62:52] == 11'h7FF && sum[51:0] != 0) return 64'h7FF8_0000_0000_0000;
  return sum;
endfunction

// Round an FP64 value that is the exact sum of two FP32 values back to FP32
function automatic bit [31:0] fp32_from_fp64(bit [63:0] value);
  bit sign = value[63];
  int exponent = int'(value[62:52]) - 1023;
  bit [63:0] mantissa = {11'd0, 1'b1, value[51:0]};
  int shift;
  bit [63:0] kept;
  bit [63:0] rest;
  bit [63:0] half;
  if (value[62:52] == 11'h7FF) begin
    return (value[51:0] != 0) ? 32'h7FC0_0000 : {sign, 8'hFF, 23'd0};
  end
  if (value[62:0] == 0) return {sign, 31'd0};
  shift = (exponent >= -126) ? 29 : 29 + (-126 - exponent);
  if (shift > 60) return {sign, 31'd0};
  kept = mantissa >> shift;
  rest = mantissa & ((64'd1 << shift) - 1);
  half = 64'd1 << (shift - 1);
  if (rest > half || (rest == half && kept[0])) kept++;
  if (exponent >= -126) begin
    if (kept == (64'd1 << 24)) begin
      kept >>= 1;
      exponent++;
    end
    if (exponent > 127) return {sign, 8'hFF, 23'd0};
    return {sign, 8'(exponent + 127), kept[22:0]};
  end
  return {sign, kept[30:0]};
endfunction

function automatic bit [31:0] fp32_add(bit [31:0] a, bit [31:0] b);
  real sum = $bitstoreal(fp64_of_fp32(a)) + $bitstoreal(fp64_of_fp32(b));
  return fp32_from_fp64($realtobits(sum));
endfunction

// Exact widening of an FP32 value
function automatic bit [63:0] fp64_of_fp32(bit [31:0] value);
  bit sign = value[31];
  int exponent = int'(value[30:23]);
  bit [22:0] fraction = value[22:0];
  if (exponent == 255) begin
    return (fraction != 0) ? {sign, 11'h7FF, 1'b1, 51'd0} : {sign, 11'h7FF, 52'd0};
  end
  if (exponent == 0) begin
    if (fraction == 0) return {sign, 63'd0};
    // Normalize a subnormal
    exponent = -126;
    while (!fraction[22]) begin
      fraction <<= 1;
      exponent--;
    end
    fraction <<= 1;
    return {sign, 11'(exponent - 1 + 1023), fraction, 29'd0};
  end
  return {sign, 11'(exponent - 127 + 1023), fraction, 29'd0};
endfunction

class tb_model;
  tb_memory expected[NumEngines];

  // Software-visible state of each engine, as programmed
  trm_region_t regions[NumEngines][NumRegions];
  bit region_known[NumEngines][NumRegions];
  longint unsigned success[NumEngines][NumCounters];
  longint unsigned failure[NumEngines][NumCounters];
  bit counter_known[NumEngines][NumCounters];

  // Destination failure, by initiator engine and target node
  bit failed_certain[NumEngines][NumEngines];
  bit failed_any[NumEngines][NumEngines];

  // Nodes outside the fabric marked failed, by initiator engine and node number
  bit failed_outside[bit [31:0]];

  // Areas that the engine writes on its own, skipped by the stray write check
  addr_t engine_area_base[NumEngines][$];
  addr_t engine_area_limit[NumEngines][$];

  // Operations
  tb_op ops[bit [63:0]];
  tb_op history[$];
  int unsigned fence_epoch[NumEngines][NumQueues];
  int unsigned next_serial;
  int unsigned completions;
  int unsigned failures_seen;
  int unsigned events_seen[NumEngines];
  trm_event_t other_events[NumEngines][$];

  // Position of the last queue disabled event of each queue among its engine's events
  int unsigned disabled_event_index[NumEngines][NumQueues];

  // Atomics by target engine and word, and atomics posted to each 8-byte word
  tb_atomic_word atomic_words[bit [71:0]];
  int unsigned atomic_posts[bit [71:0]];

  function new();
    foreach (expected[engine]) begin
      expected[engine] = new($sformatf("model of node%0d", node_of(engine)));
    end
    foreach (region_known[engine, entry]) begin
      region_known[engine][entry] = 1'b0;
    end
    foreach (counter_known[engine, index]) begin
      counter_known[engine][index] = 1'b0;
    end
  endfunction

  function automatic bit [63:0] key_of(int unsigned engine, int unsigned queue,
                                       int unsigned ring_index);
    return {16'(engine), 16'(queue), 16'(0), 16'(ring_index)};
  endfunction

  // Host processor stores, seen by both the memory and the model
  function automatic void host_store(int unsigned engine, addr_t addr,
                                     const ref byte unsigned data[]);
    host_memory[engine].write_bytes(addr, data);
    expected[engine].write_bytes(addr, data);
  endfunction

  function automatic void host_store_line(int unsigned engine, addr_t addr, line_t data);
    host_memory[engine].write_line(addr, data, '1);
    expected[engine].write_line(addr, data, '1);
  endfunction

  function automatic void fill_random(int unsigned engine, addr_t addr, addr_t count);
    byte unsigned data[];
    data = new[count];
    foreach (data[k]) data[k] = byte'($urandom);
    host_store(engine, addr, data);
  endfunction

  function automatic void add_engine_area(int unsigned engine, addr_t base, addr_t count);
    engine_area_base[engine].push_back(base);
    engine_area_limit[engine].push_back(base + count);
  endfunction

  // Protection check at the target, in the order key, bounds, rights
  function automatic trm_status_e check_region(int unsigned target, trm_rkey_t rkey, addr_t addr,
                                               addr_t count, tb_right_e right);
    trm_region_t region;
    logic [65:0] segment_end;
    logic [65:0] region_end;
    if (rkey.index >= NumRegions) begin
      return ST_KEY;
    end
    if (!region_known[target][rkey.index]) begin
      tb_error($sformatf(
               "model: node%0d region %0d used before it was written", node_of(target), rkey.index
               ));
    end
    region = regions[target][rkey.index];
    if (!region.rights.valid || region.check != rkey.check) begin
      return ST_KEY;
    end
    segment_end = 66'(addr) + 66'(count);
    region_end  = 66'(region.base) + 66'(region.length);
    if (addr < region.base || segment_end > region_end) begin
      return ST_BOUNDS;
    end
    case (right)
      RIGHT_READ: if (!region.rights.read) return ST_RIGHTS;
      RIGHT_WRITE: if (!region.rights.write) return ST_RIGHTS;
      default: if (!region.rights.atomic) return ST_RIGHTS;
    endcase
    return ST_OK;
  endfunction

  // Line-aligned span of a byte range, as a burst reads or writes it
  function automatic axi_resp_t line_error(int unsigned engine, addr_t addr, addr_t count,
                                           bit write);
    addr_t first = addr & ~addr_t'(LineBytes - 1);
    return host_memory[engine].access_error(first, lines_spanned(addr, count) * LineBytes, write);
  endfunction

  function automatic bit malformed(const ref trm_cmd_t cmd);
    bit triggered = cmd.flags.triggered;
    if (cmd.flags.reserved != 0) return 1'b1;
    case (cmd.opcode)
      OP_NOP: return 1'b0;
      OP_PUT, OP_PUT_SIGNAL, OP_GET: return cmd.length == 0;
      OP_PUT_INLINE: return cmd.length == 0 || cmd.length > (triggered ? 16 : InlineBytes);
      OP_ATOMIC: begin
        if (cmd.atomic_op.reserved != 0) return 1'b1;
        if (!(cmd.atomic_op.op inside {[AOP_ADD : AOP_FADD]})) return 1'b1;
        if (cmd.atomic_op.wide)
          return cmd.remote_addr[2:0] != 0 || (cmd.atomic_op.fetch && cmd.local_addr[2:0] != 0);
        return cmd.remote_addr[1:0] != 0 || (cmd.atomic_op.fetch && cmd.local_addr[1:0] != 0);
      end
      OP_FENCE, OP_QUIET, OP_CTR_ADD, OP_CTR_SET: return triggered;
      default: return 1'b1;
    endcase
  endfunction

  // Predict status and memory effects when software posts a command
  function automatic tb_op post(int unsigned engine, int unsigned queue, int unsigned ring_index,
                                trm_cmd_t cmd, bit optional = 1'b0);
    tb_op op = new();
    bit [63:0] key = key_of(engine, queue, ring_index);
    op.serial = next_serial++;
    op.engine = engine;
    op.queue = queue;
    op.ring_index = ring_index;
    op.cmd = cmd;
    op.optional = optional;
    op.silent = !cmd.flags.event_on_success;
    op.posted_cycle = cycle;
    op.target = engine_of(cmd.dest);
    op.epoch = fence_epoch[engine][queue];
    if (ops.exists(key)) begin
      tb_error($sformatf("model: ring slot reused while %s is open", ops[key].describe()));
    end
    ops[key] = op;
    history.push_back(op);
    if (cmd.opcode == OP_ATOMIC && op.target >= 0) begin
      bit [71:0] word_key = {8'(op.target), cmd.remote_addr & ~addr_t'(7)};
      atomic_posts[word_key] = atomic_posts.exists(word_key) ? atomic_posts[word_key] + 1 : 1;
    end

    if (malformed(cmd)) begin
      op.allow(ST_MALFORMED);
      return op;
    end
    case (cmd.opcode)
      OP_PUT, OP_PUT_INLINE, OP_PUT_SIGNAL: predict_put(op);
      OP_GET: predict_get(op);
      OP_ATOMIC: predict_atomic(op);
      OP_FENCE: begin
        fence_epoch[engine][queue]++;
        op.allow(ST_OK);
      end
      OP_CTR_ADD: begin
        success[engine][cmd.counter.index] += cmd.payload[63:0];
        op.allow(ST_OK);
      end
      OP_CTR_SET: begin
        success[engine][cmd.counter.index] = cmd.payload[63:0];
        counter_known[engine][cmd.counter.index] = 1'b1;
        op.allow(ST_OK);
      end
      default: op.allow(ST_OK);
    endcase
    return op;
  endfunction

  // A target that is not a node of the fabric, or failed before the post, fails the operation
  function automatic bit destination_failed(tb_op op);
    if (op.target < 0 && failed_outside.exists({16'(op.engine), op.cmd.dest})) begin
      op.allow(ST_DEST_FAILED);
      return 1'b1;
    end
    if (op.target < 0 && phantom_delay_min.exists(op.cmd.dest)) begin
      op.allow(ST_OK);
      return 1'b1;
    end
    if (op.target < 0) begin
      tb_error($sformatf("model: %s names no engine of the fabric", op.describe()));
      return 1'b1;
    end
    if (failed_certain[op.engine][op.target]) begin
      op.allow(ST_DEST_FAILED);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void predict_put(tb_op op);
    addr_t remote = op.cmd.remote_addr;
    addr_t offset = 0;
    addr_t remaining = op.cmd.length;
    bit inline_data = (op.cmd.opcode == OP_PUT_INLINE);
    bit with_signal = (op.cmd.opcode == OP_PUT_SIGNAL);
    bit failed = 1'b0;
    if (destination_failed(op)) return;
    while (remaining > 0) begin
      addr_t count = PageBytes - (remote % PageBytes);
      trm_status_e status;
      if (count > remaining) count = remaining;

      // Keep an inline put whole, since it travels in one packet across a 4 KB boundary
      if (inline_data) count = remaining;

      // Check the signal word with the last segment of a put with signal
      if (with_signal && count == remaining) begin
        status = signal_status(op);
        if (status != ST_OK) begin
          op.allow(status);
          failed = 1'b1;
        end
      end

      // Leave the last segment open when the put failed, because it may be held back
      if (with_signal && count == remaining && failed) begin
        for (addr_t k = 0; k < count; k++) begin
          if (host_memory[op.target].access_error(
                  (remote + k) & ~addr_t'(LineBytes - 1), LineBytes, 1'b1
              ) == AxiOkay) begin
            expected[op.target].mark_unknown(remote + k, 1);
          end
        end
        if (check_region(
                op.target, op.cmd.rkey, remote, count, RIGHT_WRITE
            ) == ST_OK && line_error(
                op.engine, op.cmd.local_addr + offset, count, 1'b0
            ) != AxiOkay) begin
          op.allow(ST_POISON);
        end
        break;
      end
      status = check_region(op.target, op.cmd.rkey, remote, count, RIGHT_WRITE);
      if (status == ST_OK && !inline_data && line_error(
              op.engine, op.cmd.local_addr + offset, count, 1'b0
          ) != AxiOkay) begin
        status = ST_POISON;
      end
      if (status == ST_OK && line_error(op.target, remote, count, 1'b1) != AxiOkay) begin
        status = ST_TARGET_WRITE;
      end
      case (status)
        ST_OK: begin
          for (addr_t k = 0; k < count; k++) begin
            byte unsigned value;
            if (inline_data) begin
              value = op.cmd.payload[8*(offset+k)+:8];
            end else begin
              value = expected[op.engine].read_byte(op.cmd.local_addr + offset + k);
            end
            expected[op.target].write_byte(remote + k, value);
          end
          op.check_engine.push_back(op.target);
          op.check_addr.push_back(remote);
          op.check_count.push_back(count);
        end
        ST_TARGET_WRITE: begin
          // Bursts outside the faulting lines may land, the faulting ones never do
          for (addr_t k = 0; k < count; k++) begin
            if (host_memory[op.target].access_error(
                    (remote + k) & ~addr_t'(LineBytes - 1), LineBytes, 1'b1
                ) == AxiOkay) begin
              expected[op.target].mark_unknown(remote + k, 1);
            end
          end
          op.allow(status);
          failed = 1'b1;
        end
        default: begin
          op.allow(status);
          failed = 1'b1;
        end
      endcase
      remote += count;
      offset += count;
      remaining -= count;
    end

    // Store or add the signal only when every byte of the data was written
    if (with_signal && !failed) predict_signal(op);
    if (op.allowed.size() == 0) op.allow(ST_OK);
  endfunction

  // Check the signal address against the put's region and the host error ranges
  function automatic trm_status_e signal_status(tb_op op);
    addr_t signal = op.cmd.payload[PaySignalAddrLsb+:64];
    trm_status_e status = check_region(op.target, op.cmd.rkey, signal, 8, RIGHT_WRITE);
    if (status == ST_OK && (line_error(
            op.target, signal, 8, 1'b0
        ) != AxiOkay || line_error(
            op.target, signal, 8, 1'b1
        ) != AxiOkay)) begin
      tb_error(
          $sformatf(
          "model: %s has its signal word in a host error range, which no test uses", op.describe()
          ));
    end
    return status;
  endfunction

  function automatic void predict_signal(tb_op op);
    addr_t signal = op.cmd.payload[PaySignalAddrLsb+:64];
    longint unsigned value = op.cmd.payload[PaySignalValueLsb+:64];
    if (op.cmd.flags.signal_add) value += expected[op.target].read_word(signal, 8);
    expected[op.target].write_word(signal, value, 8);
    op.signal_pending = 1'b1;
    op.signal_addr = signal;

    // Check a stored signal at completion, an added one only at the end
    if (!op.cmd.flags.signal_add) begin
      op.check_engine.push_back(op.target);
      op.check_addr.push_back(signal);
      op.check_count.push_back(8);
    end
  endfunction

  function automatic void predict_get(tb_op op);
    addr_t remote = op.cmd.remote_addr;
    addr_t local_addr = op.cmd.local_addr;
    addr_t remaining = op.cmd.length;
    if (destination_failed(op)) return;
    while (remaining > 0) begin
      addr_t count = PageBytes - (remote % PageBytes);
      trm_status_e status;

      // Gets are cut at the 4 KB boundaries of both addresses
      if (count > PageBytes - (local_addr % PageBytes))
        count = PageBytes - (local_addr % PageBytes);
      if (count > remaining) count = remaining;
      status = check_region(op.target, op.cmd.rkey, remote, count, RIGHT_READ);
      if (status == ST_OK && line_error(op.target, remote, count, 1'b0) != AxiOkay) begin
        status = ST_TARGET_READ;
      end
      if (status == ST_OK && line_error(op.engine, local_addr, count, 1'b1) != AxiOkay) begin
        status = ST_LOCAL_WRITE;
      end
      case (status)
        ST_OK: begin
          for (addr_t k = 0; k < count; k++) begin
            expected[op.engine].write_byte(local_addr + k, expected[op.target].read_byte(remote + k
                                           ));
          end
          op.check_engine.push_back(op.engine);
          op.check_addr.push_back(local_addr);
          op.check_count.push_back(count);
        end
        ST_TARGET_READ, ST_LOCAL_WRITE: begin
          for (addr_t k = 0; k < count; k++) begin
            if (host_memory[op.engine].access_error(
                    (local_addr + k) & ~addr_t'(LineBytes - 1), LineBytes, 1'b1
                ) == AxiOkay) begin
              expected[op.engine].mark_unknown(local_addr + k, 1);
            end
          end
          op.allow(status);
        end
        default: op.allow(status);
      endcase
      remote += count;
      local_addr += count;
      remaining -= count;
    end
    if (op.allowed.size() == 0) op.allow(ST_OK);
  endfunction

  function automatic void predict_atomic(tb_op op);
    int unsigned width = op.cmd.atomic_op.wide ? 8 : 4;
    addr_t word = op.cmd.remote_addr;
    trm_status_e status;
    if (destination_failed(op)) return;
    status = check_region(op.target, op.cmd.rkey, word, width, RIGHT_ATOMIC);
    if (status == ST_OK && (line_error(
            op.target, word, width, 1'b0
        ) != AxiOkay || line_error(
            op.target, word, width, 1'b1
        ) != AxiOkay)) begin
      status = ST_ATOMIC_HOST;
    end
    if (status == ST_OK && op.cmd.atomic_op.fetch && line_error(
            op.engine, op.cmd.local_addr, width, 1'b1
        ) != AxiOkay) begin
      op.allow(ST_LOCAL_WRITE);
    end
    op.allow(status);
    if (status != ST_OK) return;

    // The serial order check decides the word and the fetched values
    op.atomic_addr = word;
    if (!atomic_words.exists({8'(op.target), word})) begin
      tb_atomic_word entry = new();
      entry.target = op.target;
      entry.word = word;
      entry.width = width;
      entry.initial_value = expected[op.target].read_word(word, width);
      atomic_words[{8'(op.target), word}] = entry;
    end
    atomic_words[{8'(op.target), word}].log.push_back(op);
    expected[op.target].mark_unknown(word, width);
    if (op.cmd.atomic_op.fetch) begin
      expected[op.engine].mark_unknown(op.cmd.local_addr, width);
    end
  endfunction

  // Completion event from an engine's event ring
  function automatic void on_event(int unsigned engine, int unsigned event_queue,
                                   trm_event_t event_entry);
    bit [63:0] key;
    tb_op op;
    events_seen[engine]++;
    note_progress();
    if (event_entry.reserved != 0 || event_entry.reserved_lo != 0) begin
      tb_error(
          $sformatf(
          "node%0d event queue %0d: reserved event bytes are not zero", node_of(engine), event_queue
          ));
    end
    if (event_entry.event_type != EV_COMPLETION) begin
      if (event_entry.event_type == EV_QUEUE_DISABLED && event_entry.queue < NumQueues) begin
        disabled_event_index[engine][event_entry.queue] = events_seen[engine];
      end
      other_events[engine].push_back(event_entry);
      tb_info($sformatf(
              "node%0d event queue %0d: %s for queue %0d index %0d, status %s",
              node_of(
                  engine
              ),
              event_queue,
              event_entry.event_type.name(),
              event_entry.queue,
              event_entry.ring_index,
              event_entry.status.name()
              ));
      return;
    end
    key = key_of(engine, event_entry.queue, event_entry.ring_index);
    if (!ops.exists(key)) begin
      tb_error($sformatf(
               "node%0d event queue %0d: completion of queue %0d index %0d matches no open operation",
               node_of(
                   engine
               ),
               event_queue,
               event_entry.queue,
               event_entry.ring_index
               ));
      return;
    end
    op = ops[key];
    if (event_queue != op.cmd.event_queue) begin
      tb_error($sformatf(
               "%s: event in queue %0d, command names %0d",
               op.describe(),
               event_queue,
               op.cmd.event_queue
               ));
    end
    if (event_entry.opcode != op.cmd.opcode || event_entry.dest != op.cmd.dest ||
        event_entry.counter != op.cmd.counter || event_entry.length != op.cmd.length ||
        event_entry.local_addr != op.cmd.local_addr ||
        event_entry.remote_addr != op.cmd.remote_addr) begin
      tb_error($sformatf(
               "%s: event fields differ from the command (opcode %0h dest %0d counter %0h length %0d local 0x%0h remote 0x%0h)",
               op.describe(),
               event_entry.opcode,
               event_entry.dest,
               event_entry.counter,
               event_entry.length,
               event_entry.local_addr,
               event_entry.remote_addr
               ));
    end
    op.event_index = events_seen[engine];
    if (event_entry.status == ST_OK && op.silent) begin
      tb_error($sformatf(
               "%s: successful completion wrote an event it did not ask for", op.describe()));
    end
    complete(op, event_entry.status);
  endfunction

  function automatic bit status_allowed(tb_op op, trm_status_e status);
    if (op.allows(status) || op.any_status) return 1'b1;
    if (op.any_error && status != ST_OK) return 1'b1;
    if (status == ST_DEST_FAILED && op.target >= 0 && failed_any[op.engine][op.target]) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void complete(tb_op op, trm_status_e status);
    bit [63:0] key = key_of(op.engine, op.queue, op.ring_index);
    op.completed = 1'b1;
    op.status = status;
    op.completed_cycle = cycle;
    ops.delete(key);
    completions++;
    if (status != ST_OK) failures_seen++;
    if (!status_allowed(op, status)) begin
      tb_error(
          $sformatf(
          "%s: completed with %s, expected %s", op.describe(), status.name(), op.allowed_names()));
    end else begin
      tb_info($sformatf("%s: completed with %s", op.describe(), status.name()));
    end

    // Counters
    if (op.cmd.counter.enable && !(op.cmd.opcode inside {OP_CTR_ADD, OP_CTR_SET})) begin
      if (status == ST_OK) success[op.engine][op.cmd.counter.index]++;
      else failure[op.engine][op.cmd.counter.index]++;
    end

    // Quiet: every earlier operation of its queue has completed, except a triggered one that
    // may still wait in its counter's list. One released at its post keeps the post's place.
    if (op.cmd.opcode == OP_QUIET && status == ST_OK) begin
      foreach (ops[other]) begin
        if (ops[other].engine == op.engine && ops[other].queue == op.queue &&
            ops[other].serial < op.serial && !ops[other].silent &&
            (!ops[other].cmd.flags.triggered || ops[other].kept_place)) begin
          tb_error($sformatf("%s: quiet completed before %s", op.describe(), ops[other].describe()
                   ));
        end
      end
    end

    // A completed put is remotely visible and a completed get has landed
    if (status == ST_OK) begin
      foreach (op.check_engine[k]) begin
        string difference;
        int unsigned count = expected[op.check_engine[k]].compare_range(
            host_memory[op.check_engine[k]], op.check_addr[k], op.check_count[k], difference
        );
        if (count != 0) begin
          tb_error(
              $sformatf(
              "%s: %0d bytes differ at completion, first at %s", op.describe(), count, difference));
        end
      end
      if (op.cmd.opcode == OP_ATOMIC && op.cmd.atomic_op.fetch) begin
        op.fetched =
            host_memory[op.engine].read_word(op.cmd.local_addr, op.cmd.atomic_op.wide ? 8 : 4);
        op.fetched_known = 1'b1;
      end
    end else begin
      // A failed atomic leaves no trace in the serial order
      if (op.cmd.opcode == OP_ATOMIC && op.target >= 0 && atomic_words.exists(
              {8'(op.target), op.atomic_addr}
          )) begin
        atomic_words[{8'(op.target), op.atomic_addr}].remove(op);
      end
    end
  endfunction

  // A post whose threshold had passed is released in its post's place: every fence of its queue
  // before the post orders it, and every later fence and quiet covers it
  function automatic void release_at_once(tb_op op);
    op.kept_place = 1'b1;
  endfunction

  // A post released from its counter's list takes its place when it leaves the ordering unit.
  // Call it once every fence and quiet of the queue that must order it has taken effect and
  // before any later one does.
  function automatic void released_from_list(tb_op op);
    op.epoch = fence_epoch[op.engine][op.queue];
    op.released_behind_fence = 1'b1;
  endfunction

  // A stored post of a queue being disabled completes exactly once as cancelled and writes
  // nothing. Call it while the post is still stored, so host memory holds the bytes before it.
  function automatic void expect_swept(tb_op op);
    op.allowed = '{ST_CANCELLED};
    op.any_status = 1'b0;
    op.any_error = 1'b0;
    op.optional = 1'b0;
    if (op.target >= 0 && op.cmd.opcode inside {OP_PUT, OP_PUT_INLINE}) begin
      for (addr_t k = 0; k < op.cmd.length; k++) begin
        expected[op.target].write_byte(op.cmd.remote_addr + k, host_memory[op.target].read_byte(
                                       op.cmd.remote_addr + k));
      end
    end
    op.check_engine.delete();
    op.check_addr.delete();
    op.check_count.delete();
  endfunction

  // A queue was disabled: what is still buffered may be cancelled, and either way its effects
  // can no longer be told
  function automatic void allow_cancelled(int unsigned engine, int unsigned queue);
    foreach (ops[key]) begin
      if (ops[key].engine == engine && ops[key].queue == queue) begin
        forget_effects(ops[key]);
        ops[key].allow(ST_CANCELLED);
      end
    end
  endfunction

  // Drop an open operation whose completion can no longer be seen
  function automatic void retire(tb_op op);
    ops.delete(key_of(op.engine, op.queue, op.ring_index));
  endfunction

  // Open operations that the test must still see complete
  function automatic int unsigned open_required();
    int unsigned count = 0;
    foreach (ops[key]) begin
      if (!ops[key].optional && !ops[key].silent) count++;
    end
    return count;
  endfunction

  function automatic void report_open(int unsigned limit);
    int unsigned shown = 0;
    foreach (ops[key]) begin
      if (shown < limit) begin
        $display("  open: %s%s%s", ops[key].describe(), ops[key].optional ? " (optional)" : "",
                 ops[key].silent ? " (no event asked)" : "");
      end
      shown++;
    end
    $display("  %0d operations open, %0d completed", shown, completions);
  endfunction

  // The transport declared a node failed to an engine, or software marked it
  function automatic void declare_failed(int unsigned engine, int unsigned target, bit certain);
    failed_any[engine][target] = 1'b1;
    if (certain) failed_certain[engine][target] = 1'b1;
    foreach (ops[key]) begin
      if (ops[key].engine == engine && ops[key].target == int'(target)) begin
        forget_effects(ops[key]);
        ops[key].allow(ST_DEST_FAILED);
      end
    end
  endfunction

  // A node outside the fabric was marked failed at an engine
  function automatic void declare_outside_failed(int unsigned engine, int unsigned node);
    failed_outside[{16'(engine), 16'(node)}] = 1'b1;
    foreach (ops[key]) begin
      if (ops[key].engine == engine && ops[key].target < 0 && ops[key].cmd.dest == 16'(node)) begin
        forget_effects(ops[key]);
        ops[key].allow(ST_DEST_FAILED);
      end
    end
  endfunction

  function automatic void clear_outside_failed(int unsigned engine, int unsigned node);
    if (failed_outside.exists({16'(engine), 16'(node)})) begin
      failed_outside.delete({16'(engine), 16'(node)});
    end
  endfunction

  function automatic void clear_failed(int unsigned engine, int unsigned target);
    failed_any[engine][target] = 1'b0;
    failed_certain[engine][target] = 1'b0;
  endfunction

  // A node cut off from the fabric: its own work may never complete
  function automatic void isolate(int unsigned engine);
    foreach (ops[key]) begin
      if (ops[key].engine == engine) begin
        ops[key].optional = 1'b1;
        forget_effects(ops[key]);
      end
    end
  endfunction

  // A request that the target must refuse: it fails with an error and changes no remote byte.
  // Call it right after the post, while host memory still holds the bytes before the operation.
  function automatic void predict_rejected(tb_op op);
    op.allowed.delete();
    op.any_error = 1'b1;
    if (op.target < 0) return;
    case (op.cmd.opcode)
      OP_PUT, OP_PUT_INLINE, OP_PUT_SIGNAL: begin
        for (addr_t k = 0; k < op.cmd.length; k++) begin
          expected[op.target].write_byte(op.cmd.remote_addr + k, host_memory[op.target].read_byte(
                                         op.cmd.remote_addr + k));
        end
        if (op.signal_pending) begin
          for (addr_t k = 0; k < 8; k++) begin
            expected[op.target].write_byte(op.signal_addr + k, host_memory[op.target].read_byte(
                                           op.signal_addr + k));
          end
          op.signal_pending = 1'b0;
        end
      end
      OP_GET:  expected[op.engine].mark_unknown(op.cmd.local_addr, op.cmd.length);
      OP_ATOMIC: begin
        int unsigned width = op.cmd.atomic_op.wide ? 8 : 4;
        if (atomic_words.exists({8'(op.target), op.atomic_addr})) begin
          atomic_words[{8'(op.target), op.atomic_addr}].remove(op);
        end
        expected[op.target].write_word(op.cmd.remote_addr, host_memory[op.target].read_word(
                                       op.cmd.remote_addr, width), width);
      end
      default: ;
    endcase
    op.check_engine.delete();
    op.check_addr.delete();
    op.check_count.delete();
  endfunction

  // Software cleared a queue's enable bit. What was not issued may be cancelled, and what was not
  // fetched never completes, so every open operation of the queue becomes optional.
  function automatic void disable_queue(int unsigned engine, int unsigned queue);
    foreach (ops[key]) begin
      if (ops[key].engine == engine && ops[key].queue == queue) begin
        ops[key].allow(ST_CANCELLED);
        ops[key].optional = 1'b1;
        forget_effects(ops[key]);
      end
    end
  endfunction

  // The queue reported disabled with its consumer index: every fetched operation has completed
  // and none after it may. Forget the rest, since enabling the queue restarts its ring indexes.
  function automatic void queue_disabled(int unsigned engine, int unsigned queue,
                                         bit [15:0] consumer);
    bit [63:0] unfetched[$];
    tb_op succeeded[$];
    foreach (ops[key]) begin
      if (ops[key].engine == engine && ops[key].queue == queue) begin
        if (16'(ops[key].ring_index - consumer) < 16'h8000) begin
          unfetched.push_back(key);
        end else if (ops[key].silent) begin
          // A fetched command that writes no event has succeeded, since a failure writes one
          ops[key].optional = 1'b0;
          succeeded.push_back(ops[key]);
        end else begin
          tb_error($sformatf(
                   "%s: fetched but open after the queue reported disabled", ops[key].describe()));
        end
      end
    end
    foreach (unfetched[k]) ops.delete(unfetched[k]);
    foreach (succeeded[k]) complete(succeeded[k], ST_OK);
  endfunction

  // Whether a command lies at or after a consumer index, so its data never reached the engine
  function automatic bit unfetched(tb_op op, bit [15:0] consumer);
    return 16'(op.ring_index - consumer) < 16'h8000;
  endfunction

  // Take the unfetched atomics of a disabled queue out of the serial order of their words
  function automatic void drop_unfetched_atomics(int unsigned engine, int unsigned queue,
                                                 bit [15:0] consumer);
    foreach (ops[key]) begin
      tb_op op = ops[key];
      if (op.engine != engine || op.queue != queue || op.cmd.opcode != OP_ATOMIC ||
          !unfetched(op, consumer) || op.target < 0) begin
        continue;
      end
      if (atomic_words.exists({8'(op.target), op.atomic_addr})) begin
        atomic_words[{8'(op.target), op.atomic_addr}].remove(op);
      end
    end
  endfunction

  // Results of an operation that may be cut short can no longer be told
  function automatic void forget_effects(tb_op op);
    if (op.signal_pending && op.target >= 0) begin
      expected[op.target].mark_unknown(op.signal_addr, 8);
      op.signal_pending = 1'b0;
    end
    foreach (op.check_engine[k]) begin
      expected[op.check_engine[k]].mark_unknown(op.check_addr[k], op.check_count[k]);
    end
    op.check_engine.delete();
    op.check_addr.delete();
    op.check_count.delete();
  endfunction

  // An engine was reset: its own work is lost and work towards it may end either way
  function automatic void engine_reset(int unsigned engine);
    bit [63:0] lost_keys[$];
    bit [31:0] cleared_outside[$];
    foreach (ops[key]) begin
      tb_op op = ops[key];
      if (op.engine == engine) begin
        forget_effects(op);
        lost_keys.push_back(key);
      end else if (op.target == int'(engine)) begin
        // It may meet the old session, the new one before set-up, or the failure notice
        forget_effects(op);
        op.optional   = 1'b1;
        op.any_status = 1'b1;
        if (op.cmd.counter.enable) counter_known[op.engine][op.cmd.counter.index] = 1'b0;
      end
    end
    foreach (lost_keys[k]) ops.delete(lost_keys[k]);
    for (int entry = 0; entry < NumRegions; entry++) region_known[engine][entry] = 1'b0;
    for (int index = 0; index < NumCounters; index++) counter_known[engine][index] = 1'b0;
    for (int target = 0; target < NumEngines; target++) clear_failed(engine, target);
    foreach (failed_outside[key]) if (key[31:16] == 16'(engine)) cleared_outside.push_back(key);
    foreach (cleared_outside[k]) failed_outside.delete(cleared_outside[k]);
    for (int queue = 0; queue < NumQueues; queue++) fence_epoch[engine][queue] = 0;
    other_events[engine].delete();
    for (int other = 0; other < NumEngines; other++) begin
      if (other != int'(engine)) declare_failed(other, engine, 1'b0);
    end
  endfunction

  // Memory of every engine against the model, and no write outside known areas
  function automatic void check_memories();
    for (int engine = 0; engine < NumEngines; engine++) begin
      int unsigned differences = 0;
      int unsigned strays = 0;
      tb_memory model_memory = expected[engine];
      tb_memory real_memory = host_memory[engine];
      foreach (model_memory.lines[index]) begin
        string difference;
        int unsigned count = model_memory.compare_range(
            real_memory, index << LineShift, LineBytes, difference
        );
        if (count != 0 && differences < 5) begin
          tb_error($sformatf("memory: %0d bytes differ, first at %s", count, difference));
        end
        differences += count;
      end
      foreach (real_memory.lines[index]) begin
        if (!model_memory.lines.exists(index) && !in_engine_area(engine, index << LineShift)) begin
          if (strays < 5) begin
            tb_error($sformatf(
                     "memory: node%0d line 0x%0h was written outside every known area",
                     node_of(
                         engine
                     ),
                     index << LineShift
                     ));
          end
          strays++;
        end
      end
      tb_info($sformatf(
              "memory of node%0d: %0d lines checked, %0d bytes differ, %0d stray lines",
              node_of(
                  engine
              ),
              expected[engine].lines.size(),
              differences,
              strays
              ));
    end
  endfunction

  function automatic bit in_engine_area(int unsigned engine, addr_t addr);
    for (int k = 0; k < engine_area_base[engine].size(); k++) begin
      if (addr >= engine_area_base[engine][k] && addr < engine_area_limit[engine][k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // No post-fence write lands before a pre-fence one to that destination
  function automatic void check_fences();
    int unsigned pairs = 0;
    foreach (history[later]) begin
      tb_op second_op = history[later];
      if (!second_op.completed || second_op.status != ST_OK || !second_op.orders_under_fence() ||
          second_op.epoch == 0) begin
        continue;
      end
      foreach (history[earlier]) begin
        tb_op first_op = history[earlier];
        longint unsigned earlier_first, earlier_last, later_first, later_last;
        if (first_op.engine != second_op.engine || first_op.queue != second_op.queue ||
            first_op.target != second_op.target || first_op.epoch >= second_op.epoch ||
            !first_op.completed || first_op.status != ST_OK || !first_op.orders_under_fence() ||
            first_op.serial > second_op.serial) begin
          continue;
        end
        if (!write_span(
                first_op, earlier_first, earlier_last
            ) || !write_span(
                second_op, later_first, later_last
            )) begin
          continue;
        end
        pairs++;
        if (later_first <= earlier_last) begin
          tb_error($sformatf(
                   "fence: %s landed at %0d, before %s finished landing at %0d",
                   second_op.describe(),
                   later_first,
                   first_op.describe(),
                   earlier_last
                   ));
        end
      end
    end
    tb_info($sformatf("fence order: %0d pairs checked", pairs));
  endfunction

  function automatic bit write_span(tb_op op, output longint unsigned first,
                                    output longint unsigned last);
    addr_t addr = op.cmd.remote_addr;
    addr_t count = (op.cmd.opcode == OP_ATOMIC) ? (op.cmd.atomic_op.wide ? 8 : 4) : op.cmd.length;
    if (op.target < 0) return 1'b0;

    // Writes to a word that several atomics share cannot be told apart
    if (op.cmd.opcode == OP_ATOMIC && atomic_posts[{8'(op.target), addr & ~addr_t'(7)}] > 1) begin
      return 1'b0;
    end
    return host_memory[op.target].landing_span(addr, count, first, last);
  endfunction

  // Fetched values of the atomics on each word fit one serial order
  function automatic void check_atomics();
    foreach (atomic_words[key]) begin
      tb_atomic_word entry = atomic_words[key];
      longint unsigned final_value = host_memory[entry.target].read_word(entry.word, entry.width);
      bit open_ops = 1'b0;
      tb_op done_ops[$];
      tb_op maybe_ops[$];
      bit fits = 1'b0;

      // An operation that was lost with its engine, or cut off from the fabric, may or may not
      // have reached the word
      foreach (entry.log[k]) begin
        tb_op op = entry.log[k];
        if (op.completed) done_ops.push_back(op);
        else if (op.optional || !ops.exists(key_of(op.engine, op.queue, op.ring_index)) ||
                 ops[key_of(op.engine, op.queue, op.ring_index)] != op) begin
          maybe_ops.push_back(op);
        end else open_ops = 1'b1;
      end
      if (!open_ops && maybe_ops.size() <= 4) begin
        for (int unsigned subset = 0; subset < (1 << maybe_ops.size()) && !fits; subset++) begin
          tb_op tried[$] = done_ops;
          foreach (maybe_ops[k]) if (subset[k]) tried.push_back(maybe_ops[k]);
          fits = serial_order(entry.initial_value, tried, final_value, entry.width);
        end
      end
      if (maybe_ops.size() > 4) open_ops = 1'b1;
      if (open_ops) begin
        tb_info($sformatf(
                "atomics: node%0d word 0x%0h still has open operations, not checked",
                node_of(
                    entry.target
                ),
                entry.word
                ));
        continue;
      end
      if (!fits) begin
        tb_error($sformatf(
                 "atomics: node%0d word 0x%0h: %0d operations from 0x%0h to 0x%0h fit no serial order",
                 node_of(
                     entry.target
                 ),
                 entry.word,
                 entry.log.size(),
                 entry.initial_value,
                 final_value
                 ));
        foreach (entry.log[k]) begin
          $display("  %s %s operand 0x%0h compare 0x%0h fetched %s0x%0h", entry.log[k].describe(),
                   entry.log[k].cmd.atomic_op.op.name(), entry.log[k].cmd.payload[63:0],
                   entry.log[k].cmd.payload[127:64], entry.log[k].fetched_known ? "" : "(unknown) ",
                   entry.log[k].fetched);
        end
      end else begin
        tb_info($sformatf(
                "atomics: node%0d word 0x%0h: %0d operations fit one serial order, %0d of them lost",
                node_of(
                    entry.target
                ),
                entry.word,
                entry.log.size(),
                maybe_ops.size()
                ));
      end
    end
  endfunction

  // Depth-first search for an order, with an explicit stack. An operation whose fetched value is
  // the current value and which leaves it unchanged (a failed compare-swap, say) changes nothing
  // wherever it fits, so it is placed at once without trying the others. This keeps racing
  // compare-swaps from blowing up the search. An operation without a fetched value may be needed
  // later to change the word, so it never takes this shortcut.
  function automatic bit serial_order(longint unsigned initial_value, tb_op log[$],
                                      longint unsigned final_value, int unsigned width);
    localparam int unsigned StepLimit = 200000;
    int unsigned count = log.size();
    bit used[];
    bit forced[];
    int choice[];
    longint unsigned value[];
    int depth = 0;
    int unsigned steps = 0;
    used = new[count];
    forced = new[count + 1];
    choice = new[count + 1];
    value = new[count + 1];
    value[0] = initial_value;
    choice[0] = -1;
    if (count == 0) return initial_value == final_value;
    while (depth >= 0 && steps < StepLimit) begin
      int next = -1;
      steps++;
      if (depth == int'(count)) begin
        if (value[depth] == final_value) return 1'b1;
        depth--;
        if (depth >= 0) used[choice[depth]] = 1'b0;
        continue;
      end

      // Take an unchanging step first, else try the next candidate
      if (choice[depth] < 0) begin
        forced[depth] = 1'b0;
        for (int k = 0; k < int'(count); k++) begin
          if (!used[k] && log[k].fetched_known && log[k].fetched == value[depth] && apply_atomic(
                  log[k].cmd, value[depth], width
              ) == value[depth]) begin
            next = k;
            forced[depth] = 1'b1;
            break;
          end
        end
      end
      if (next < 0 && !forced[depth]) begin
        for (int k = choice[depth] + 1; k < int'(count); k++) begin
          if (!used[k] && (!log[k].fetched_known || log[k].fetched == value[depth])) begin
            next = k;
            break;
          end
        end
      end
      if (next < 0) begin
        choice[depth] = -1;
        forced[depth] = 1'b0;
        depth--;
        if (depth >= 0) used[choice[depth]] = 1'b0;
        continue;
      end
      choice[depth] = next;
      used[next] = 1'b1;
      value[depth+1] = apply_atomic(log[next].cmd, value[depth], width);
      depth++;
      choice[depth] = -1;
    end
    if (steps >= StepLimit) begin
      tb_info($sformatf("atomics: serial order search stopped after %0d steps", StepLimit));
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned apply_atomic(trm_cmd_t cmd, longint unsigned old,
                                                   int unsigned width);
    longint unsigned operand = cmd.payload[63:0];
    longint unsigned compare = cmd.payload[127:64];
    longint unsigned mask = (width == 8) ? '1 : 64'hFFFF_FFFF;
    longint unsigned result;
    longint signed   old_signed;
    longint signed   operand_signed;
    operand &= mask;
    compare &= mask;
    old &= mask;
    old_signed = (width == 8) ? longint'(old) : longint'(int'(old[31:0]));
    operand_signed = (width == 8) ? longint'(operand) : longint'(int'(operand[31:0]));
    case (cmd.atomic_op.op)
      AOP_ADD: result = old + operand;
      AOP_AND: result = old & operand;
      AOP_OR: result = old | operand;
      AOP_XOR: result = old ^ operand;
      AOP_SWAP: result = operand;
      AOP_CSWAP: result = (old == compare) ? operand : old;
      AOP_MIN_S: result = (old_signed < operand_signed) ? old : operand;
      AOP_MAX_S: result = (old_signed > operand_signed) ? old : operand;
      AOP_MIN_U: result = (old < operand) ? old : operand;
      AOP_MAX_U: result = (old > operand) ? old : operand;
      AOP_FADD: result = (width == 8) ? fp64_add(old, operand) : fp32_add(old[31:0], operand[31:0]);
      default: result = old;
    endcase
    return result & mask;
  endfunction
endclass
