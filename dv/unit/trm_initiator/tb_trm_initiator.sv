// Initiator engine testbench

module tb_trm_initiator;

  import trm_pkg::*;

  localparam logic [NodeW-1:0] NodeId = 16'h0c31;
  localparam longint unsigned PageBytes = 4096;
  localparam int unsigned ProgressCycles = 5000;
  localparam int unsigned IdleLimit = 8;
  localparam int unsigned MaxLength = 65536;
  // The fence budget leaves one cycle from work to header on an idle unit
  localparam int unsigned IdleLatency = 1;
  localparam int unsigned IdleTimedMin = 50;
  localparam int unsigned MaxParked = 16;

  // ---------------------------------------------------------------------------
  // Operation and read records
  // ---------------------------------------------------------------------------

  class op_c;
    trm_cmd_t cmd;
    logic [15:0] key;
    int unsigned id;
    longint unsigned seg_remote[$];
    longint unsigned seg_local[$];
    int unsigned seg_length[$];
    bit seg_seen[$];
    int unsigned segs_left;
    int unsigned next_seg;
    bit held;
    bit handed_back;
    byte unsigned image[longint unsigned];
    // parked in the ordering unit, and how it leaves
    bit parked;
    bit dropped;
    bit notice_taken;
    longint unsigned notice_cycle;
    longint unsigned release_due;
    longint unsigned work_due;
    bit early_freed;
  endclass

  class handback_c;
    op_c op;
    longint unsigned due;
  endclass

  class read_c;
    longint unsigned addr;
    int unsigned beats;
    longint unsigned due;
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk_i;
  logic rst_ni;
  logic clk_en_i;
  logic unit_clk;
  logic idle_o;
  trm_err_t err_o;
  logic work_valid_i;
  logic work_ready_o;
  trm_work_t work_i;
  logic notice_valid_i;
  logic notice_ready_o;
  trm_issue_t notice_i;
  logic drop_valid_i;
  logic drop_ready_o;
  trm_tag_t drop_i;
  logic src_req_valid_o;
  logic src_req_ready_i;
  trm_rd_req_t src_req_o;
  logic src_data_valid_i;
  logic src_data_ready_o;
  trm_rd_data_t src_data_i;
  logic req_tx_valid_o;
  logic req_tx_ready_i;
  trm_axis_t req_tx_o;

  trm_clk_gate u_clk_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (unit_clk)
  );

  trm_initiator u_dut (
      .clk_i           (unit_clk),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .idle_o          (idle_o),
      .err_o           (err_o),
      .node_id_i       (NodeId),
      .work_valid_i    (work_valid_i),
      .work_ready_o    (work_ready_o),
      .work_i          (work_i),
      .notice_valid_i  (notice_valid_i),
      .notice_ready_o  (notice_ready_o),
      .notice_i        (notice_i),
      .drop_valid_i    (drop_valid_i),
      .drop_ready_o    (drop_ready_o),
      .drop_i          (drop_i),
      .src_req_valid_o (src_req_valid_o),
      .src_req_ready_i (src_req_ready_i),
      .src_req_o       (src_req_o),
      .src_data_valid_i(src_data_valid_i),
      .src_data_ready_o(src_data_ready_o),
      .src_data_i      (src_data_i),
      .req_tx_valid_o  (req_tx_valid_o),
      .req_tx_ready_i  (req_tx_ready_i),
      .req_tx_o        (req_tx_o)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  string name;
  string mode;
  int unsigned num_ops;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned error_percent;
  int unsigned tx_ready_percent;
  int unsigned read_ready_percent;
  int unsigned data_valid_percent;
  int unsigned work_percent;
  int unsigned share_beats;
  int unsigned share_reads;
  int unsigned resets_wanted;
  int unsigned fill_target;
  int unsigned handback_delay;
  bit gate;
  bit unaligned;
  bit idle_latency;
  int unsigned park_percent;
  int unsigned drop_percent;
  int unsigned park_min;
  int unsigned park_max;
  int unsigned expect_hits;
  bit expect_full;
  bit expect_drop_reading;
  bit expect_ahead_poison;
  bit expect_signal;
  bit early_free;
  bit expect_reuse_released;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  op_c active[logic [15:0]];
  op_c pending_op;
  bit work_presented;
  bit handback_presented;
  handback_c handbacks[$];
  int unsigned handbacks_sent;
  logic [GenW-1:0] tag_gen[NumTags];
  bit tag_busy[NumTags];
  int unsigned ops_made;
  int unsigned ops_done;
  int unsigned ops_abandoned;

  read_c reads[$];
  int unsigned beat_index;
  bit data_presented;
  int unsigned beats_out;
  logic [1:0] block_resp[longint unsigned];

  trm_axis_t packet[$];
  int unsigned packets;
  int unsigned beats_sent;
  int unsigned poisoned_beats;
  int unsigned errors_expected;
  int unsigned errors_seen;
  int unsigned errors;
  int unsigned resets_done;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned idle_run;
  int unsigned gated_cycles;
  longint unsigned fill_start_cycle;
  longint unsigned fill_start_beats;
  longint unsigned fill_end_cycle;
  longint unsigned fill_end_beats;
  bit idle_wait;
  logic [15:0] idle_key;
  longint unsigned idle_due;
  int unsigned idle_timed;

  // parked puts, notices and drops
  op_c parked_ops[$];
  op_c released_ops[$];
  op_c drop_queue[$];
  op_c ghosts[$];
  op_c all_ops[$];
  op_c notice_op;
  bit notice_presented;
  bit reuse_wanted;
  int unsigned notices_taken;
  int unsigned notices_withdrawn;
  int unsigned drops_taken;
  int unsigned drops_reading;
  int unsigned reuses_after_drop;
  int unsigned ahead_packets;
  int unsigned ahead_poisoned;
  int unsigned ahead_signals;
  int unsigned early_freed;
  int unsigned reuses_past_release;
  int unsigned notices_past_release;
  int unsigned hits_timed;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic longint unsigned random_addr();
    longint unsigned addr;
    addr = {$urandom(), $urandom()};
    // Keep clear of the top of the address space
    if (addr > 64'hffff_ffff_fff0_0000) begin
      addr = addr - 64'h0000_0000_0010_0000;
    end
    // Often start close to a page end
    if (chance(25)) begin
      addr = (addr & ~64'hfff) + PageBytes - 64'($urandom_range(1, 200));
    end
    return addr;
  endfunction

  // Host memory contents, a fixed function of the address
  function automatic byte unsigned memory_byte(longint unsigned addr);
    longint unsigned mixed;
    mixed = addr * 64'h9e37_79b9_7f4a_7c15;
    return mixed[63:56] ^ mixed[31:24] ^ addr[7:0];
  endfunction

  function automatic logic [DataW-1:0] random_beat();
    logic [DataW-1:0] value;
    for (int unsigned i = 0; i < DataW / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%s: cycle %0d: %s", name, cycle, message);
    if (errors > 20) begin
      $display("FAIL %s too many errors", name);
      $fatal(1);
    end
  endtask

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 50) begin
      return $urandom_range(1, 256);
    end else if (pick < 80) begin
      return $urandom_range(257, 4096);
    end
    return $urandom_range(4097, MaxLength);
  endfunction

  // Segments of a put at remote pages, of a get also at local pages
  function automatic void plan_segments(op_c op);
    longint unsigned remote;
    longint unsigned local_addr;
    longint unsigned left;
    longint unsigned room;
    remote = op.cmd.remote_addr;
    local_addr = op.cmd.local_addr;
    left = (op.cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL, OP_GET}) ? op.cmd.length : 0;
    while (left != 0) begin
      room = PageBytes - (remote % PageBytes);
      if (op.cmd.opcode == OP_GET && (PageBytes - (local_addr % PageBytes)) < room) begin
        room = PageBytes - (local_addr % PageBytes);
      end
      if (left < room) begin
        room = left;
      end
      op.seg_remote.push_back(remote);
      op.seg_local.push_back(local_addr);
      op.seg_length.push_back(int'(room));
      op.seg_seen.push_back(1'b0);
      remote += room;
      local_addr += room;
      left -= room;
    end
    if (op.cmd.opcode inside {OP_PUT_INLINE, OP_ATOMIC}) begin
      op.seg_remote.push_back(op.cmd.remote_addr);
      op.seg_local.push_back(0);
      op.seg_length.push_back(0);
      op.seg_seen.push_back(1'b0);
    end
    op.segs_left = op.seg_remote.size();
    op.next_seg = 0;
    op.held = (op.cmd.opcode == OP_PUT_SIGNAL) && (op.seg_remote.size() > 1);
    op.handed_back = 1'b0;
  endfunction

  // Source bytes that the initiator may read so far
  function automatic longint unsigned readable_length(op_c op);
    if (op.held && !op.handed_back) begin
      return op.cmd.length - op.seg_length[op.seg_length.size()-1];
    end
    return op.cmd.length;
  endfunction

  // The tracker's handback: the last segment alone, marked
  function automatic trm_work_t handback_work(op_c op);
    trm_work_t   work;
    int unsigned last;
    last = op.seg_remote.size() - 1;
    work = '0;
    work.cmd = op.cmd;
    work.cmd.flags.reserved = 5'b00001;
    work.cmd.length = op.seg_length[last];
    work.cmd.remote_addr = op.seg_remote[last];
    work.cmd.local_addr = op.seg_local[last];
    work.cmd.payload[255:128] = '0;
    work.tag.gen = op.key[15:PktTagW];
    work.tag.tag = op.key[TagW-1:0];
    work.queue = QueueW'(op.id);
    return work;
  endfunction

  function automatic longint unsigned payload_beats(longint unsigned remote, int unsigned length);
    return ((remote % BeatBytes) + length - 1) / BeatBytes + 1;
  endfunction

  // Make the next random command
  function automatic trm_cmd_t random_cmd();
    trm_cmd_t cmd;
    int unsigned pick;
    logic [DataW-1:0] beat;
    cmd = '0;
    cmd.dest = 16'($urandom());
    cmd.rkey = trm_rkey_t'($urandom());
    cmd.remote_addr = random_addr();
    cmd.local_addr = random_addr();
    cmd.counter = trm_ctr_ref_t'($urandom());
    cmd.event_queue = 8'($urandom());
    beat = random_beat();
    cmd.payload = beat[255:0];
    if (mode == "fill") begin
      cmd.opcode = OP_PUT;
      cmd.length = 4096;
      if (!unaligned) begin
        cmd.remote_addr[11:0] = '0;
        cmd.local_addr[11:0]  = '0;
      end
      return cmd;
    end
    // End the local page number in a long run of ones now and then, so that
    // the next page number carries far
    if (chance(3)) begin
      cmd.local_addr[37:12] = '1;
    end
    // Share the lane of both addresses, or align both, now and then
    pick = $urandom_range(99);
    if (pick < 15) begin
      cmd.local_addr[5:0] = cmd.remote_addr[5:0];
    end else if (pick < 25) begin
      cmd.local_addr[5:0]  = '0;
      cmd.remote_addr[5:0] = '0;
    end
    pick = $urandom_range(99);
    if (pick < 35) begin
      cmd.opcode = OP_PUT;
      cmd.length = random_length();
    end else if (pick < 45) begin
      cmd.opcode = OP_PUT_SIGNAL;
      cmd.length = random_length();
      cmd.flags.signal_add = 1'($urandom());
    end else if (pick < 65) begin
      cmd.opcode = OP_PUT_INLINE;
      cmd.length = $urandom_range(1, InlineBytes);
    end else if (pick < 85) begin
      cmd.opcode = OP_GET;
      cmd.length = random_length();
    end else begin
      cmd.opcode = OP_ATOMIC;
      cmd.atomic_op.wide = 1'($urandom());
      cmd.atomic_op.fetch = 1'($urandom());
      cmd.atomic_op.op = trm_aop_e'($urandom_range(0, 10));
      cmd.remote_addr[2:0] = '0;
      cmd.remote_addr[2] = cmd.atomic_op.wide ? 1'b0 : 1'($urandom());
    end
    return cmd;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet checks
  // ---------------------------------------------------------------------------

  function automatic bit block_failed(longint unsigned addr);
    longint unsigned block;
    block = addr / BeatBytes;
    return block_resp.exists(block) && block_resp[block][1];
  endfunction

  task automatic check_common(op_c op, trm_pkt_hdr_t hdr, trm_axis_t first);
    if (first.keep !== '1 || first.poison !== 1'b0) begin
      fail($sformatf("op %0d: header keep %h poison %b", op.id, first.keep, first.poison));
    end
    if (first.dest !== op.cmd.dest || hdr.dst_node !== op.cmd.dest) begin
      fail($sformatf(
           "op %0d: tdest %h dst_node %h, expected %h", op.id, first.dest, hdr.dst_node, op.cmd.dest
           ));
    end
    if (hdr.src_node !== NodeId || hdr.rkey !== op.cmd.rkey || hdr.status !== ST_OK) begin
      fail($sformatf(
           "op %0d: src_node %h rkey %h status %0d", op.id, hdr.src_node, hdr.rkey, hdr.status));
    end
    if (hdr.flags.reserved !== '0) begin
      fail($sformatf("op %0d: reserved flags %b", op.id, hdr.flags.reserved));
    end
  endtask

  task automatic check_put(op_c op, int unsigned seg, trm_pkt_hdr_t hdr, logic [255:0] upper);
    longint unsigned remote;
    longint unsigned local_addr;
    int unsigned length;
    longint unsigned beats;
    bit last;
    bit signal;
    logic [255:0] expected_upper;
    remote = op.seg_remote[seg];
    local_addr = op.seg_local[seg];
    length = op.seg_length[seg];
    last = (seg == op.seg_remote.size() - 1);
    signal = last && (op.cmd.opcode == OP_PUT_SIGNAL);
    expected_upper = '0;
    if (signal) begin
      expected_upper[127:0] = op.cmd.payload[127:0];
    end
    if (hdr.pkt_type !== PKT_PUT || hdr.remote_addr !== remote || hdr.length !== 16'(length)
        || hdr.local_addr !== '0 || hdr.atomic_op !== '0) begin
      fail($sformatf(
           "op %0d segment %0d: put header type %h addr %h length %0d, expected %h %0d",
           op.id,
           seg,
           hdr.pkt_type,
           hdr.remote_addr,
           hdr.length,
           remote,
           length
           ));
    end
    if (hdr.flags.last_segment !== last || hdr.flags.inline_data !== 1'b0
        || hdr.flags.signal !== signal
        || hdr.flags.signal_add !== (signal && op.cmd.flags.signal_add)) begin
      fail($sformatf("op %0d segment %0d: flags %b", op.id, seg, hdr.flags));
    end
    if (upper !== expected_upper) begin
      fail($sformatf("op %0d segment %0d: upper half %h", op.id, seg, upper));
    end
    beats = payload_beats(remote, length);
    if (packet.size() != beats + 1 || packet[0].last !== 1'b0) begin
      fail($sformatf(
           "op %0d segment %0d: %0d beats, expected %0d", op.id, seg, packet.size(), beats + 1));
      return;
    end

    // Check every lane of every payload beat and fill the remote image
    for (int unsigned k = 0; k < beats; k++) begin
      trm_axis_t beat;
      bit poison;
      beat   = packet[k+1];
      poison = 1'b0;
      if (beat.last !== (k == beats - 1) || beat.dest !== op.cmd.dest) begin
        fail($sformatf(
             "op %0d segment %0d beat %0d: last %b dest %h", op.id, seg, k, beat.last, beat.dest));
      end
      for (int unsigned lane = 0; lane < KeepW; lane++) begin
        longint unsigned addr;
        longint unsigned source;
        bit kept;
        addr = (remote & ~64'(BeatBytes - 1)) + 64'(k) * BeatBytes + lane;
        kept = (addr >= remote) && (addr < remote + length);
        if (beat.keep[lane] !== kept) begin
          fail($sformatf("op %0d segment %0d beat %0d: keep %h", op.id, seg, k, beat.keep));
          break;
        end
        if (!kept) begin
          if (beat.data[lane*8+:8] !== 8'h00) begin
            fail($sformatf(
                 "op %0d segment %0d beat %0d: lane %0d outside tkeep is %h",
                 op.id,
                 seg,
                 k,
                 lane,
                 beat.data[lane*8+:8]
                 ));
          end
          continue;
        end
        source = local_addr + (addr - remote);
        if (block_failed(source)) begin
          poison = 1'b1;
        end else if (beat.data[lane*8+:8] !== memory_byte(source)) begin
          fail($sformatf(
               "op %0d segment %0d beat %0d lane %0d: %h, expected %h",
               op.id,
               seg,
               k,
               lane,
               beat.data[lane*8+:8],
               memory_byte(
                   source
               )
               ));
        end
        if (op.image.exists(addr)) begin
          fail($sformatf("op %0d: remote byte %h sent twice", op.id, addr));
        end
        op.image[addr] = beat.data[lane*8+:8];
      end
      if (beat.poison !== poison) begin
        fail($sformatf(
             "op %0d segment %0d beat %0d: poison %b, expected %b",
             op.id,
             seg,
             k,
             beat.poison,
             poison
             ));
      end
      if (beat.poison) begin
        poisoned_beats++;
      end
    end
  endtask

  // Check the remote image of a finished put against the source
  task automatic check_image(op_c op);
    if (op.image.size() != op.cmd.length) begin
      fail($sformatf(
           "op %0d: %0d remote bytes written, expected %0d", op.id, op.image.size(), op.cmd.length
           ));
      return;
    end
    for (longint unsigned i = 0; i < op.cmd.length; i++) begin
      longint unsigned source;
      source = op.cmd.local_addr + i;
      if (!op.image.exists(op.cmd.remote_addr + i)) begin
        fail($sformatf("op %0d: remote byte %h missing", op.id, op.cmd.remote_addr + i));
        return;
      end
      if (!block_failed(source) && op.image[op.cmd.remote_addr+i] !== memory_byte(source)) begin
        fail($sformatf(
             "op %0d: remote byte %h holds %h, expected %h",
             op.id,
             op.cmd.remote_addr + i,
             op.image[op.cmd.remote_addr+i],
             memory_byte(
                 source
             )
             ));
        return;
      end
    end
  endtask

  task automatic check_short(op_c op, trm_pkt_hdr_t hdr, logic [255:0] upper);
    logic [255:0] expected_upper;
    int seg;
    if (packet.size() != 1 || packet[0].last !== 1'b1) begin
      fail($sformatf("op %0d: %0d beats in a header-only packet", op.id, packet.size()));
    end
    expected_upper = '0;
    seg = 0;
    unique case (op.cmd.opcode)
      OP_GET: begin
        seg = -1;
        foreach (op.seg_remote[i]) begin
          if (!op.seg_seen[i] && op.seg_remote[i] == hdr.remote_addr) begin
            seg = i;
          end
        end
        if (seg < 0) begin
          fail($sformatf("op %0d: unexpected get segment at %h", op.id, hdr.remote_addr));
          return;
        end
        if (hdr.pkt_type !== PKT_GET || hdr.length !== 16'(op.seg_length[seg])
            || hdr.local_addr !== op.seg_local[seg] || hdr.atomic_op !== '0
            || hdr.flags !== trm_pkt_flags_t'(seg == op.seg_remote.size() - 1)) begin
          fail($sformatf(
               "op %0d: get header type %h length %0d local %h flags %b",
               op.id,
               hdr.pkt_type,
               hdr.length,
               hdr.local_addr,
               hdr.flags
               ));
        end
      end
      OP_PUT_INLINE: begin
        for (int unsigned lane = 0; lane < InlineBytes; lane++) begin
          int unsigned index;
          index = (lane - op.cmd.remote_addr[4:0]) % InlineBytes;
          if (index < op.cmd.length) begin
            expected_upper[lane*8+:8] = op.cmd.payload[index*8+:8];
          end
        end
        if (hdr.pkt_type !== PKT_PUT || hdr.length !== 16'(op.cmd.length)
            || hdr.remote_addr !== op.cmd.remote_addr || hdr.local_addr !== '0
            || hdr.atomic_op !== '0 || hdr.flags.last_segment !== 1'b1
            || hdr.flags.inline_data !== 1'b1 || hdr.flags.signal !== 1'b0
            || hdr.flags.signal_add !== 1'b0) begin
          fail($sformatf(
               "op %0d: inline header type %h length %0d addr %h flags %b",
               op.id,
               hdr.pkt_type,
               hdr.length,
               hdr.remote_addr,
               hdr.flags
               ));
        end
      end
      default: begin
        expected_upper[127:0] = op.cmd.payload[127:0];
        if (hdr.pkt_type !== PKT_ATOMIC || hdr.length !== (op.cmd.atomic_op.wide ? 16'd8 : 16'd4)
            || hdr.remote_addr !== op.cmd.remote_addr || hdr.local_addr !== '0
            || hdr.atomic_op !== op.cmd.atomic_op
            || hdr.flags !== trm_pkt_flags_t'(1)) begin
          fail($sformatf(
               "op %0d: atomic header type %h length %0d op %h flags %b",
               op.id,
               hdr.pkt_type,
               hdr.length,
               hdr.atomic_op,
               hdr.flags
               ));
        end
      end
    endcase
    if (upper !== expected_upper) begin
      fail($sformatf("op %0d: upper half %h, expected %h", op.id, upper, expected_upper));
    end
    op.seg_seen[seg] = 1'b1;
  endtask

  task automatic check_packet();
    trm_pkt_hdr_t hdr;
    logic [255:0] upper;
    op_c op;
    hdr   = trm_pkt_hdr_t'(packet[0].data[HdrW-1:0]);
    upper = packet[0].data[DataW-1:HdrW];
    packets++;
    if (!active.exists(hdr.tag)) begin
      fail($sformatf("packet with unknown tag %h, type %h", hdr.tag, hdr.pkt_type));
      return;
    end
    op = active[hdr.tag];
    check_common(op, hdr, packet[0]);
    if (op.segs_left == 0 || op.next_seg >= op.seg_remote.size()) begin
      fail($sformatf("op %0d: more packets than segments", op.id));
      return;
    end
    if (op.cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL}) begin
      // Segments of one put leave in address order, the held one only once
      // it is handed back
      if (op.held && !op.handed_back && (op.next_seg == op.seg_remote.size() - 1)) begin
        fail($sformatf("op %0d: held last segment sent before its handback", op.id));
      end
      check_put(op, op.next_seg, hdr, upper);
      if (op.notice_taken && op.next_seg == 0) begin
        ahead_packets++;
        ahead_signals += hdr.flags.signal;
        foreach (packet[k]) begin
          ahead_poisoned += (k != 0 && packet[k].poison === 1'b1);
        end
      end
      op.seg_seen[op.next_seg] = 1'b1;
      op.next_seg++;
      if (op.held && !op.handed_back && (op.next_seg == op.seg_remote.size() - 1)) begin
        handback_c handback;
        handback = new();
        handback.op = op;
        handback.due = cycle + $urandom_range(1, handback_delay);
        handbacks.push_back(handback);
      end
    end else begin
      check_short(op, hdr, upper);
    end
    op.segs_left--;
    if (op.segs_left == 0) begin
      if (op.cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL}) begin
        check_image(op);
      end
      active.delete(hdr.tag);
      if (!op.early_freed) begin
        tag_busy[op.key[TagW-1:0]] = 1'b0;
      end
      ops_done++;
    end
  endtask

  // Operations with a segment to build, leaving out those that wait only for
  // their handback
  function automatic int unsigned building();
    int unsigned count;
    count = 0;
    foreach (active[key]) begin
      if (!(active[key].held && !active[key].handed_back
            && active[key].next_seg == active[key].seg_remote.size() - 1)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit in_source(op_c op, longint unsigned first, longint unsigned last);
    return op.notice_taken && first < op.cmd.local_addr + readable_length(op) &&
        last >= op.cmd.local_addr;
  endfunction

  // Check that a read lies in the source range of a put being built
  task automatic check_read(trm_rd_req_t request);
    bit found;
    longint unsigned first;
    longint unsigned last;
    if (request.addr[5:0] != 0 || request.beats == 0 || request.beats > MaxBurstBeats
        || 32'(request.addr[7:6]) + 32'(request.beats) > MaxBurstBeats) begin
      fail($sformatf("bad read %h of %0d beats", request.addr, request.beats));
    end
    first = request.addr;
    last  = request.addr + 64'(request.beats) * BeatBytes - 1;
    found = 1'b0;
    foreach (active[key]) begin
      if (active[key].cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL}
          && first < active[key].cmd.local_addr + readable_length(
              active[key]
          ) && last >= active[key].cmd.local_addr) begin
        found = 1'b1;
      end
    end
    // A parked put may be read ahead, and a dropped one may still be read
    foreach (parked_ops[i]) found |= in_source(parked_ops[i], first, last);
    foreach (released_ops[i]) found |= in_source(released_ops[i], first, last);
    foreach (drop_queue[i]) found |= in_source(drop_queue[i], first, last);
    foreach (ghosts[i]) found |= in_source(ghosts[i], first, last);
    if (work_presented) found |= in_source(pending_op, first, last);
    if (!found) begin
      fail($sformatf("read %h of %0d beats outside every source range", request.addr, request.beats
           ));
      // Name the parked puts whose source it overlaps
      foreach (all_ops[i]) begin
        if (first < all_ops[i].cmd.local_addr + all_ops[i].cmd.length
            && last >= all_ops[i].cmd.local_addr) begin
          $display("  parked op %0d tag %h length %0d notice taken %b dropped %b release %0d",
                   all_ops[i].id, all_ops[i].key, all_ops[i].cmd.length, all_ops[i].notice_taken,
                   all_ops[i].dropped, all_ops[i].release_due);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock, enable and monitors
  // ---------------------------------------------------------------------------

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Sample transfers at the rising edge
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      if (!clk_en_i && (work_ready_o || src_req_valid_o || src_data_ready_o || req_tx_valid_o
                        || notice_ready_o || drop_ready_o)) begin
        fail("handshake output high with the clock enable low");
      end
      if (idle_o && (building() != 0 || reads.size() != 0)) begin
        fail($sformatf("idle with %0d operations and %0d reads open", building(), reads.size()));
        foreach (active[key]) begin
          $display(
              "  open op %0d opcode %0d length %0d remote %h local %h, %0d of %0d segments left",
              active[key].id, active[key].cmd.opcode, active[key].cmd.length,
              active[key].cmd.remote_addr, active[key].cmd.local_addr, active[key].segs_left,
              active[key].seg_remote.size());
        end
      end

      // A one-packet operation that finds the unit idle leaves in the next cycle
      if (idle_wait && cycle == idle_due) begin
        trm_pkt_hdr_t hdr;
        hdr = trm_pkt_hdr_t'(req_tx_o.data[HdrW-1:0]);
        idle_wait = 1'b0;
        idle_timed++;
        if (!req_tx_valid_o || hdr.tag !== idle_key) begin
          fail($sformatf(
               "header of tag %h not on the request channel %0d cycle after its work",
               idle_key,
               IdleLatency
               ));
        end
      end

      // Work, new or handed back
      if (work_valid_i && work_ready_o) begin
        // A released put read ahead in full also leaves in the next cycle
        if (!handback_presented && idle_o
            && (pending_op.cmd.opcode inside {OP_PUT_INLINE, OP_ATOMIC}
                || pending_op.notice_taken)) begin
          idle_wait = 1'b1;
          idle_key  = pending_op.key;
          idle_due  = cycle + IdleLatency;
          hits_timed += pending_op.notice_taken;
        end
        if (handback_presented) begin
          handback_c handback;
          handback = handbacks.pop_front();
          handback.op.handed_back = 1'b1;
          handback_presented = 1'b0;
          handbacks_sent++;
        end else begin
          active[pending_op.key] = pending_op;
          work_presented = 1'b0;
          // Free the tag of a released read-ahead put at once now and then, as
          // the failure sweep may complete it before its packet leaves
          foreach (active[key]) begin
            if (key[TagW-1:0] == pending_op.key[TagW-1:0] && key != pending_op.key
                && active[key].notice_taken && active[key].next_seg == 0) begin
              reuses_past_release++;
            end
          end
          if (early_free && pending_op.notice_taken && chance(50)) begin
            pending_op.early_freed = 1'b1;
            tag_busy[pending_op.key[TagW-1:0]] = 1'b0;
            early_freed++;
          end
        end
        last_progress = cycle;
      end

      // Notices and drops
      if (notice_valid_i && notice_ready_o) begin
        notice_op.notice_taken = 1'b1;
        notice_op.notice_cycle = cycle;
        // Count a reused tag whose earlier put still waits to send its first packet
        foreach (active[key]) begin
          if (key[TagW-1:0] == notice_op.key[TagW-1:0] && active[key].notice_taken
              && active[key].next_seg == 0) begin
            notices_past_release++;
          end
        end
        notice_presented = 1'b0;
        notices_taken++;
        if (reuse_wanted) begin
          reuses_after_drop++;
          reuse_wanted = 1'b0;
        end
        last_progress = cycle;
      end
      if (drop_valid_i && drop_ready_o) begin
        op_c op;
        op = drop_queue.pop_front();
        drops_taken++;
        // Its reads are still out if it was read ahead less than a latency ago
        if (op.notice_taken && cycle - op.notice_cycle < latency_min) begin
          drops_reading++;
          reuse_wanted = 1'b1;
        end
        ghosts.push_back(op);
        tag_busy[op.key[TagW-1:0]] = 1'b0;
        ops_done++;
        last_progress = cycle;
      end

      // Source reads
      if (src_req_valid_o && src_req_ready_i) begin
        read_c read;
        check_read(src_req_o);
        read = new();
        read.addr = src_req_o.addr;
        read.beats = src_req_o.beats;
        read.due = cycle + $urandom_range(latency_min, latency_max);
        for (int unsigned b = 0; b < read.beats; b++) begin
          longint unsigned block;
          block = read.addr / BeatBytes + b;
          if (!block_resp.exists(block)) begin
            block_resp[block] = chance(error_percent) ?
                ($urandom_range(1) ? AxiSlvErr : AxiDecErr) : AxiOkay;
          end
        end
        reads.push_back(read);
        beats_out += read.beats;
      end

      // Source data
      if (src_data_valid_i && src_data_ready_o) begin
        if (src_data_i.resp[1]) begin
          errors_expected++;
        end
        beat_index++;
        if (beat_index == reads[0].beats) begin
          void'(reads.pop_front());
          beat_index = 0;
        end
        beats_out--;
        data_presented = 1'b0;
        last_progress  = cycle;
      end

      // Request channel
      if (req_tx_valid_o && req_tx_ready_i) begin
        packet.push_back(req_tx_o);
        beats_sent++;
        last_progress = cycle;
        if (req_tx_o.last) begin
          check_packet();
          packet.delete();
        end
      end

      // Errors
      if (err_o.valid) begin
        errors_seen++;
        if (err_o.unit !== UNIT_INITIATOR || err_o.code !== ST_SOURCE_READ) begin
          fail($sformatf("error report unit %0d code %0d", err_o.unit, err_o.code));
        end
      end

      // Emulate the control unit's clock gating
      if (gate) begin
        gated_cycles += !clk_en_i;
        // Parked operations keep the unit awake, as at the top
        if (work_valid_i || src_data_valid_i || notice_valid_i || drop_valid_i || !idle_o
            || parked_ops.size() != 0) begin
          idle_run = 0;
          clk_en_i <= 1'b1;
        end else begin
          idle_run++;
          if (idle_run >= IdleLimit) begin
            clk_en_i <= 1'b0;
          end
        end
      end

      // Measure beat fill between 10% and 90% of the operations
      if (fill_start_cycle == 0 && ops_done >= num_ops / 10) begin
        fill_start_cycle = cycle;
        fill_start_beats = beats_sent;
      end
      if (fill_end_cycle == 0 && ops_done >= num_ops * 9 / 10) begin
        fill_end_cycle = cycle;
        fill_end_beats = beats_sent;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, on the falling edge
  // ---------------------------------------------------------------------------

  task automatic drive_inputs(bit allow_work, bit force_work = 1'b0);
    // Work
    // Pause the work now and then so that the unit can go idle and be gated
    if (gate && (cycle % 2000) >= 1600 && !force_work) begin
      allow_work = 1'b0;
    end
    // Release or drop parked puts when their time comes, withdrawing a
    // notice not taken by then
    for (int i = parked_ops.size() - 1; i >= 0; i--) begin
      op_c op;
      op = parked_ops[i];
      if (op.release_due <= cycle) begin
        parked_ops.delete(i);
        if (notice_presented && notice_op == op) begin
          notice_presented = 1'b0;
          notices_withdrawn++;
        end
        if (op.dropped) begin
          drop_queue.push_back(op);
        end else begin
          op.work_due = cycle + 2;
          released_ops.push_back(op);
        end
      end
    end
    // Offer the notice of a parked put picked at random, as the ordering unit
    // keeps no order among its parking slots
    if (!notice_presented) begin
      op_c candidates[$];
      foreach (parked_ops[i]) begin
        if (!parked_ops[i].notice_taken) begin
          candidates.push_back(parked_ops[i]);
        end
      end
      if (candidates.size() != 0) begin
        notice_op = candidates[$urandom_range(candidates.size()-1)];
        notice_presented = 1'b1;
      end
    end
    notice_valid_i = notice_presented;
    if (notice_presented) begin
      notice_i = '0;
      notice_i.op.cmd = notice_op.cmd;
      notice_i.op.queue = QueueW'(notice_op.id);
      notice_i.op.status = ST_OK;
      notice_i.op.event_type = EV_COMPLETION;
      notice_i.tag.gen = notice_op.key[15:PktTagW];
      notice_i.tag.tag = notice_op.key[TagW-1:0];
    end
    drop_valid_i = (drop_queue.size() != 0);
    if (drop_valid_i) begin
      drop_i.gen = drop_queue[0].key[15:PktTagW];
      drop_i.tag = drop_queue[0].key[TagW-1:0];
    end

    // A due handback goes ahead of new work, as the tracker's does
    if (!work_presented && !handback_presented && allow_work && handbacks.size() != 0
        && handbacks[0].due <= cycle) begin
      handback_presented = 1'b1;
    end
    if (!work_presented && !handback_presented && allow_work && released_ops.size() != 0
        && released_ops[0].work_due <= cycle) begin
      pending_op = released_ops.pop_front();
      work_presented = 1'b1;
    end
    if (!work_presented && !handback_presented && allow_work && ops_made < num_ops && (force_work || chance(
            work_percent
        ))) begin
      int unsigned tag;
      tag = $urandom_range(NumTags - 1);
      if (!tag_busy[tag]) begin
        op_c op;
        op = new();
        op.cmd = random_cmd();
        op.id = ops_made;
        tag_gen[tag] = tag_gen[tag] + 1'b1;
        tag_busy[tag] = 1'b1;
        op.key = {tag_gen[tag], PktTagW'(tag)};
        plan_segments(op);
        ops_made++;
        // Park some puts behind a fence, and drop some of those
        if (op.cmd.opcode inside {OP_PUT, OP_PUT_SIGNAL} && parked_ops.size() < MaxParked
            && !force_work && chance(
                park_percent
            )) begin
          all_ops.push_back(op);
          op.parked = 1'b1;
          op.dropped = chance(drop_percent);
          op.release_due = cycle + $urandom_range(park_min, park_max);
          parked_ops.push_back(op);
        end else begin
          pending_op = op;
          work_presented = 1'b1;
        end
      end
    end
    work_valid_i = work_presented || handback_presented;
    if (handback_presented) begin
      work_i = handback_work(handbacks[0].op);
    end else if (work_presented) begin
      work_i.cmd = pending_op.cmd;
      work_i.tag.gen = pending_op.key[15:PktTagW];
      work_i.tag.tag = pending_op.key[TagW-1:0];
      work_i.queue = QueueW'(pending_op.id);
    end

    // Source data in request order after the latency
    if (!data_presented && reads.size() != 0 && reads[0].due <= cycle && chance(
            data_valid_percent
        )) begin
      longint unsigned block;
      block = reads[0].addr / BeatBytes + beat_index;
      src_data_i.resp = block_resp[block];
      src_data_i.last = (beat_index == reads[0].beats - 1);
      if (block_resp[block] == AxiOkay) begin
        for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
          src_data_i.data[lane*8+:8] = memory_byte(block * BeatBytes + lane);
        end
      end else begin
        src_data_i.data = random_beat();
      end
      data_presented = 1'b1;
    end
    src_data_valid_i = data_presented;

    // Read requests within the share of the reorder buffer
    src_req_ready_i = chance(read_ready_percent) && (reads.size() < share_reads) &&
        (!src_req_valid_o || (beats_out + 32'(src_req_o.beats) <= share_beats));

    req_tx_ready_i = chance(tx_ready_percent);
  endtask

  // Reset in mid-traffic and drop everything in flight
  task automatic reset_in_traffic();
    rst_ni = 1'b0;
    resets_done++;
    ops_abandoned += active.size();
    foreach (active[key]) begin
      tag_busy[key[TagW-1:0]] = 1'b0;
    end
    active.delete();
    if (work_presented) begin
      tag_busy[pending_op.key[TagW-1:0]] = 1'b0;
      work_presented = 1'b0;
      ops_abandoned++;
    end
    handbacks.delete();
    handback_presented = 1'b0;
    foreach (parked_ops[i]) tag_busy[parked_ops[i].key[TagW-1:0]] = 1'b0;
    foreach (released_ops[i]) tag_busy[released_ops[i].key[TagW-1:0]] = 1'b0;
    foreach (drop_queue[i]) tag_busy[drop_queue[i].key[TagW-1:0]] = 1'b0;
    ops_abandoned += parked_ops.size() + released_ops.size() + drop_queue.size();
    parked_ops.delete();
    released_ops.delete();
    drop_queue.delete();
    notice_presented = 1'b0;
    reuse_wanted = 1'b0;
    reads.delete();
    beat_index = 0;
    data_presented = 1'b0;
    beats_out = 0;
    packet.delete();
    idle_wait = 1'b0;
    clk_en_i  = 1'b1;
    $display("%s: reset at cycle %0d, %0d operations abandoned so far", name, cycle, ops_abandoned);
    repeat (3) begin
      @(negedge clk_i);
      drive_inputs(1'b0);
      #1;
      if (work_ready_o || src_req_valid_o || src_data_ready_o || req_tx_valid_o || err_o.valid
          || notice_ready_o || drop_ready_o) begin
        fail("handshake output high in reset");
      end
    end
    rst_ni = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    longint unsigned reset_at;
    if (!$value$plusargs("testname=%s", name)) name = "tb_trm_initiator";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 300;
    if (!$value$plusargs("latency_min=%d", latency_min)) latency_min = 1;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 120;
    if (!$value$plusargs("error_percent=%d", error_percent)) error_percent = 2;
    if (!$value$plusargs("tx_ready=%d", tx_ready_percent)) tx_ready_percent = 70;
    if (!$value$plusargs("read_ready=%d", read_ready_percent)) read_ready_percent = 70;
    if (!$value$plusargs("data_valid=%d", data_valid_percent)) data_valid_percent = 80;
    if (!$value$plusargs("work=%d", work_percent)) work_percent = 50;
    if (!$value$plusargs("share_beats=%d", share_beats)) share_beats = 448;
    if (!$value$plusargs("share_reads=%d", share_reads)) share_reads = 112;
    if (!$value$plusargs("resets=%d", resets_wanted)) resets_wanted = 0;
    if (!$value$plusargs("fill_target=%d", fill_target)) fill_target = 95;
    if (!$value$plusargs("handback_delay=%d", handback_delay)) handback_delay = 300;
    gate = $test$plusargs("gate");
    foreach (tag_gen[i]) begin
      tag_gen[i]  = '0;
      tag_busy[i] = 1'b0;
    end
    unaligned = $test$plusargs("unaligned");
    idle_latency = $test$plusargs("idle_latency");
    if (!$value$plusargs("park=%d", park_percent)) park_percent = 0;
    if (!$value$plusargs("drop=%d", drop_percent)) drop_percent = 0;
    if (!$value$plusargs("park_min=%d", park_min)) park_min = 100;
    if (!$value$plusargs("park_max=%d", park_max)) park_max = 1000;
    if (!$value$plusargs("expect_hits=%d", expect_hits)) expect_hits = 0;
    expect_full = $test$plusargs("expect_full");
    expect_drop_reading = $test$plusargs("expect_drop_reading");
    expect_ahead_poison = $test$plusargs("expect_ahead_poison");
    expect_signal = $test$plusargs("expect_signal");
    early_free = $test$plusargs("early_free");
    expect_reuse_released = $test$plusargs("expect_reuse_released");
    $display("%s: %s mode, %0d operations, %0d tags, read latency %0d..%0d, %0d%% error blocks",
             name, mode, num_ops, NumTags, latency_min, latency_max, error_percent);

    // Reset with inputs already toggling
    rst_ni = 1'b0;
    clk_en_i = 1'b1;
    work_valid_i = 1'b0;
    notice_valid_i = 1'b0;
    notice_i = '0;
    drop_valid_i = 1'b0;
    drop_i = '0;
    work_i = '0;
    src_req_ready_i = 1'b0;
    src_data_valid_i = 1'b0;
    src_data_i = '0;
    req_tx_ready_i = 1'b0;
    cycle = 0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    // Present work in the first cycle after reset
    drive_inputs(1'b1, 1'b1);
    if (!work_valid_i) begin
      fail("no work presented in the first cycle after reset");
    end
    reset_at = (resets_wanted != 0) ? $urandom_range(2000, 6000) : 0;
    while (ops_done + ops_abandoned < num_ops) begin
      @(negedge clk_i);
      if (resets_done < resets_wanted && cycle >= reset_at) begin
        reset_in_traffic();
        reset_at = cycle + $urandom_range(3000, 8000);
        drive_inputs(1'b1, 1'b1);
        if (!work_valid_i && ops_made < num_ops) begin
          fail("no work presented in the first cycle after reset");
        end
        continue;
      end
      drive_inputs(1'b1);
      if (cycle - last_progress > ProgressCycles) begin
        $display("FAIL %s no progress for %0d cycles with %0d operations open", name,
                 ProgressCycles, active.size());
        $fatal(1);
      end
      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d of %0d operations done, %0d packets, %0d beats, %0d poisoned",
                 name, cycle, ops_done, num_ops, packets, beats_sent, poisoned_beats);
      end
    end

    // Drain and check that the unit goes idle
    repeat (20) begin
      @(negedge clk_i);
      drive_inputs(1'b0);
    end
    if (!idle_o) begin
      fail("not idle after all packets left");
    end
    if (errors_seen != errors_expected) begin
      fail($sformatf(
           "%0d source errors reported, %0d failed beats read", errors_seen, errors_expected));
    end
    if (packet.size() != 0) begin
      fail("a packet was left open");
    end

    $display(
        "%s: %0d operations, %0d abandoned in %0d resets, %0d packets, %0d beats, %0d poisoned, %0d handbacks",
        name, ops_done, ops_abandoned, resets_done, packets, beats_sent, poisoned_beats,
        handbacks_sent);
    $display("%s: %0d inline puts and atomics timed from idle, each at most %0d cycle", name,
             idle_timed, IdleLatency);
    if (idle_latency && idle_timed < IdleTimedMin) begin
      fail($sformatf("only %0d operations timed from idle, fewer than %0d", idle_timed, IdleTimedMin
           ));
    end
    if (park_percent != 0) begin
      $display("%s: %0d notices taken, %0d withdrawn untaken, %0d drops", name, notices_taken,
               notices_withdrawn, drops_taken);
      $display("%s: %0d drops with reads out, %0d followed by a new read-ahead", name,
               drops_reading, reuses_after_drop);
      $display("%s: %0d read-ahead packets with %0d poisoned beats, %0d timed from idle", name,
               ahead_packets, ahead_poisoned, hits_timed);
      $display("%s: %0d read-ahead packets carry the signal of a one-segment put with signal",
               name, ahead_signals);
      if (notices_taken == 0 || ahead_packets == 0) begin
        fail("no put was read ahead");
      end
      if (hits_timed < expect_hits) begin
        fail($sformatf(
             "only %0d read-ahead puts timed from idle, fewer than %0d", hits_timed, expect_hits));
      end
      if (expect_full && notices_withdrawn == 0) begin
        fail("the read-ahead buffer was never full when a put was parked");
      end
      if (expect_drop_reading && (drops_reading == 0 || reuses_after_drop == 0)) begin
        fail("no drop with reads outstanding followed by another read-ahead");
      end
      $display(
          "%s: %0d tags freed early, reused by %0d works and %0d notices before the first packet of their put left",
          name, early_freed, reuses_past_release, notices_past_release);
      if (expect_reuse_released && (reuses_past_release == 0 || notices_past_release == 0)) begin
        fail("no tag was reused while its released put still waited for its first packet");
      end
      if (expect_signal && ahead_signals == 0) begin
        fail("no one-segment put with signal was read ahead");
      end
      if (expect_ahead_poison && ahead_poisoned == 0) begin
        fail("no poisoned beat in a read-ahead packet");
      end
    end
    if (parked_ops.size() != 0 || released_ops.size() != 0 || drop_queue.size() != 0) begin
      fail("parked puts left over");
    end
    if (handbacks.size() != 0 || handback_presented) begin
      fail($sformatf("%0d handbacks never taken", handbacks.size()));
    end
    if (gate) begin
      $display("%s: clock enable low for %0d cycles", name, gated_cycles);
      if (gated_cycles == 0) begin
        fail("the clock was never gated");
      end
    end
    if (mode == "fill") begin
      longint unsigned fill_permille;
      fill_permille = (fill_end_beats - fill_start_beats) * 1000
          / (fill_end_cycle - fill_start_cycle);
      $display("%s: beat fill %0d.%0d%% over cycles %0d to %0d (target %0d%%)", name,
               fill_permille / 10, fill_permille % 10, fill_start_cycle, fill_end_cycle,
               fill_target);
      if (fill_permille < fill_target * 10) begin
        fail("beat fill below the target");
      end
    end
    if (errors != 0) begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
