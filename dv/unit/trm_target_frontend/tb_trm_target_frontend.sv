// Target front end testbench

module tb_trm_target_frontend;

  import trm_pkg::*;

  localparam logic [NodeW-1:0] NodeId = 16'h0a17;
  localparam int unsigned ProgressCycles = 3000;
  localparam int unsigned IdleLimit = 8;
  localparam int unsigned LiveEntries = (NumRegions < 48) ? NumRegions : 48;
  localparam int unsigned MaxSlotsHeld = 16;
  localparam int unsigned FaultReportCycles = 100;
  localparam int unsigned PreloadCycles = 24;

  // Malformed forms that a faulty remote engine could send
  typedef enum int unsigned {
    FORM_GOOD,
    FORM_UNKNOWN_TYPE,
    FORM_PUT_PAGE_CROSS,
    FORM_PUT_LENGTH_ZERO,
    FORM_PUT_LENGTH_LONG,
    FORM_PUT_NO_PAYLOAD,
    FORM_PUT_SIGNAL_MISALIGNED,
    FORM_INLINE_LENGTH,
    FORM_INLINE_PAYLOAD,
    FORM_GET_REMOTE_CROSS,
    FORM_GET_LOCAL_CROSS,
    FORM_GET_LENGTH,
    FORM_GET_PAYLOAD,
    FORM_GET_FLAGS,
    FORM_ATOMIC_OP,
    FORM_ATOMIC_SIZE,
    FORM_ATOMIC_ALIGN,
    FORM_ATOMIC_RESERVED,
    FORM_ATOMIC_PAYLOAD,
    FORM_HEADER_KEEP,
    FORM_HEADER_POISON,
    FORM_PAYLOAD_KEEP_FIRST,
    FORM_PAYLOAD_SHORT,
    FORM_PAYLOAD_LONG,
    FORM_PAYLOAD_KEEP_MIDDLE,
    FORM_PAYLOAD_KEEP_LAST,
    NumForms
  } form_e;

  typedef struct {
    logic [19:0] check;
    logic [3:0]  rights;
    logic [63:0] base;
    logic [63:0] length;
  } entry_t;

  // One packet on the request channel and what the checks must make of it
  class packet_c;
    int unsigned id;
    trm_axis_t beats[$];
    trm_pkt_hdr_t hdr;
    logic [255:0] upper;
    bit has_payload;
    int unsigned form;
    trm_beat_t expect_out[$];
    trm_status_e options[$];
    bit resolved;
    trm_status_e status;
    int unsigned slot;
    int unsigned forwarded;
    bit done;
    bit payload_broken;
    bit behind;
    longint unsigned rx_end;
    longint unsigned out_end;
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
  logic reg_req_valid_i;
  logic reg_req_ready_o;
  trm_reg_req_t reg_req_i;
  logic reg_rsp_valid_o;
  trm_reg_rsp_t reg_rsp_o;
  logic req_rx_valid_i;
  logic req_rx_ready_o;
  trm_axis_t req_rx_i;
  logic slot_valid_i;
  logic slot_ready_o;
  logic [RspSlotW-1:0] slot_i;
  logic treq_valid_o;
  logic treq_ready_i;
  trm_treq_t treq_o;
  logic beat_valid_o;
  logic beat_ready_i;
  trm_beat_t beat_o;

  trm_clk_gate u_clk_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (unit_clk)
  );

  trm_target_frontend u_dut (
      .clk_i          (unit_clk),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .idle_o         (idle_o),
      .err_o          (err_o),
      .node_id_i      (NodeId),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_o      (reg_rsp_o),
      .req_rx_valid_i (req_rx_valid_i),
      .req_rx_ready_o (req_rx_ready_o),
      .req_rx_i       (req_rx_i),
      .slot_valid_i   (slot_valid_i),
      .slot_ready_o   (slot_ready_o),
      .slot_i         (slot_i),
      .treq_valid_o   (treq_valid_o),
      .treq_ready_i   (treq_ready_i),
      .treq_o         (treq_o),
      .beat_valid_o   (beat_valid_o),
      .beat_ready_i   (beat_ready_i),
      .beat_o         (beat_o)
  );

  // ---------------------------------------------------------------------------
  // Settings and model state
  // ---------------------------------------------------------------------------

  string name;
  string mode;
  int unsigned num_packets;
  int unsigned rx_valid_percent;
  int unsigned slot_percent;
  int unsigned treq_ready_percent;
  int unsigned beat_ready_percent;
  int unsigned reg_percent;
  int unsigned reg_wait_bound;
  int unsigned resets_wanted;
  int unsigned rate_target;
  bit gate;

  entry_t table_model[NumRegions];
  int unsigned live[$];
  bit is_live[NumRegions];
  logic [5:0] written[NumRegions];

  // register access in flight
  bit reg_presented;
  trm_reg_req_t reg_request;
  bit reg_open;
  longint unsigned reg_accept_cycle;
  bit reg_expect_error;
  logic [31:0] reg_expect_rdata;
  bit reg_pending_write;
  int unsigned reg_entry;
  int unsigned reg_field;
  logic [31:0] reg_value;
  int unsigned rewrite_step;
  int unsigned rewrite_entry;

  // request channel
  packet_c to_send[$];
  packet_c sending;
  int unsigned send_beat;
  bit rx_presented;
  packet_c headers[$];
  packet_c payload_packets[$];
  trm_err_t err_seen[$];
  int unsigned slots_free[$];
  bit slot_presented;
  int unsigned packets_made;
  int unsigned packets_done;
  int unsigned packets_abandoned;
  int unsigned status_count[16];
  int unsigned form_count[NumForms];
  int unsigned malformed_percent;
  int unsigned forced_form;
  int unsigned malformed_forwards[NumForms];
  int unsigned payload_reports[NumForms];
  packet_c faults_due[$];
  bit good_put_next;
  int unsigned good_puts_behind;
  int unsigned good_puts_passed;
  int unsigned beats_forwarded;
  int unsigned beats_dropped;
  int unsigned reg_reads;
  int unsigned reg_writes;
  int unsigned reg_errors;
  int unsigned raced;
  int unsigned max_reg_latency;

  int unsigned errors;
  int unsigned resets_done;
  int unsigned idle_run;
  int unsigned gated_cycles;
  longint unsigned cycle;
  longint unsigned last_progress;
  longint unsigned last_register_progress;
  longint unsigned first_take;
  longint unsigned last_take;
  int unsigned beats_taken;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic void mark_done(packet_c packet);
    if (!packet.done) begin
      packet.done = 1'b1;
      packets_done++;
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s: cycle %0d: %s", name, cycle, message);
    if (errors > 20) begin
      $display("FAIL %s too many errors", name);
      $fatal(1);
    end
  endfunction

  // Whether a request keeps to the packet format, from the header beat and
  // whether the packet has payload beats
  function automatic bit well_formed(trm_axis_t header, bit has_payload);
    trm_pkt_hdr_t hdr;
    logic [255:0] upper;
    int unsigned length;
    int unsigned size;
    hdr = trm_pkt_hdr_t'(header.data[HdrW-1:0]);
    upper = header.data[DataW-1:DataW/2];
    length = int'(hdr.length);
    if (header.keep !== '1 || header.poison !== 1'b0) return 1'b0;
    unique case (hdr.pkt_type)
      PKT_PUT: begin
        if (hdr.flags.inline_data) begin
          return length >= 1 && length <= InlineBytes && !has_payload && !hdr.flags.signal;
        end
        if (hdr.flags.signal && upper[2:0] != 0) return 1'b0;
        return length >= 1 && length <= MaxSegBytes && int'(hdr.remote_addr % 4096) + length <= 4096
            && has_payload;
      end
      PKT_GET: begin
        return length >= 1 && length <= MaxSegBytes && int'(hdr.remote_addr % 4096) + length <= 4096
            && int'(hdr.local_addr % 4096) + length <= 4096 && !has_payload
            && !hdr.flags.inline_data && !hdr.flags.signal;
      end
      PKT_ATOMIC: begin
        size = hdr.atomic_op.wide ? 8 : 4;
        return int'(hdr.atomic_op.op) <= 10 && hdr.atomic_op.reserved == 0 && length == size
            && hdr.remote_addr % size == 0 && !has_payload && !hdr.flags.inline_data
            && !hdr.flags.signal;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Expected outcome of the checks, in the order format, key, bounds, rights
  function automatic trm_status_e expected_status(entry_t entry, packet_c packet);
    trm_pkt_hdr_t hdr;
    logic [255:0] upper;
    logic [65:0] region_end;
    trm_rights_t rights;
    bit in_region;
    bit right;
    hdr   = packet.hdr;
    upper = packet.upper;
    if (!well_formed(packet.beats[0], packet.has_payload)) begin
      return ST_BAD_REQUEST;
    end
    rights = trm_rights_t'(entry.rights);
    if (32'(hdr.rkey.index) >= NumRegions || !rights.valid || entry.check !== hdr.rkey.check) begin
      return ST_KEY;
    end
    region_end = 66'(entry.base) + 66'(entry.length);
    in_region = (hdr.remote_addr >= entry.base)
        && (66'(hdr.remote_addr) + 66'(hdr.length) <= region_end);
    if (hdr.pkt_type == PKT_PUT && hdr.flags.signal) begin
      in_region = in_region && (upper[63:0] >= entry.base) && (66'(upper[63:0]) + 66'd8 <= region_end);
    end
    if (!in_region) begin
      return ST_BOUNDS;
    end
    unique case (hdr.pkt_type)
      PKT_PUT: right = rights.write;
      PKT_GET: right = rights.read;
      PKT_ATOMIC: right = rights.atomic;
      default: right = 1'b0;
    endcase
    return right ? ST_OK : ST_RIGHTS;
  endfunction

  function automatic entry_t with_field(entry_t entry, int unsigned field, logic [31:0] value);
    unique case (field)
      0: entry.check = value[19:0];
      1: entry.rights = value[3:0];
      2: entry.base[31:0] = value;
      3: entry.base[63:32] = value;
      4: entry.length[31:0] = value;
      default: entry.length[63:32] = value;
    endcase
    return entry;
  endfunction

  function automatic logic [31:0] field_value(entry_t entry, int unsigned field);
    unique case (field)
      0: return 32'(entry.check);
      1: return 32'(entry.rights);
      2: return entry.base[31:0];
      3: return entry.base[63:32];
      4: return entry.length[31:0];
      default: return entry.length[63:32];
    endcase
  endfunction

  function automatic entry_t random_entry();
    entry_t entry;
    entry.check  = 20'($urandom());
    entry.rights = {1'b1, 3'($urandom())};
    if (chance(40)) begin
      entry.rights[2:0] = 3'b111;
    end
    entry.length = 64'($urandom_range(1, 1 << 20));
    if (chance(5)) begin
      entry.length = 64'hffff_ffff_ffff_ffff - 64'($urandom_range(0, 3));
    end else if (chance(5)) begin
      entry.length = 0;
    end
    entry.base = random64();
    // Put some regions at the top of the address space
    if (chance(10)) begin
      entry.base = 64'hffff_ffff_ffff_ffff - 64'($urandom_range(0, 1 << 16));
    end
    return entry;
  endfunction

  // Pick an address around the region, often exactly at an edge
  function automatic logic [63:0] pick_addr(entry_t entry, int unsigned length);
    unique case ($urandom_range(
        9
    ))
      0: return entry.base;
      1: return entry.base + entry.length - 64'(length);
      2: return entry.base + entry.length - 64'(length) + 1;
      3: return entry.base - 1;
      4: return random64();
      default: begin
        if (entry.length > 64'(length)) begin
          return entry.base + (random64() % (entry.length - 64'(length) + 1));
        end
        return entry.base;
      end
    endcase
  endfunction

  // Lanes of a put segment in its payload beat k
  function automatic logic [KeepW-1:0] segment_keep(trm_pkt_hdr_t hdr, int unsigned k);
    logic [KeepW-1:0] keep;
    longint unsigned first;
    longint unsigned last;
    first = longint'(hdr.remote_addr[5:0]);
    last  = first + longint'(hdr.length) - 1;
    for (int unsigned lane = 0; lane < KeepW; lane++) begin
      longint unsigned offset;
      offset = 64 * longint'(k) + lane;
      keep[lane] = (offset >= first) && (offset <= last);
    end
    return keep;
  endfunction

  // Beats that a passed put must be forwarded as: the shape its header gives,
  // malformed from the first beat that breaks it, padded or cut
  function automatic void expect_forwarded(packet_c packet);
    int unsigned shape_beats;
    int unsigned sent;
    bit broken;
    packet.expect_out.delete();
    if (packet.hdr.pkt_type != PKT_PUT || packet.hdr.flags.inline_data || !packet.has_payload
        || packet.hdr.length == 0 || packet.hdr.length > MaxSegBytes) begin
      return;
    end
    shape_beats = (32'(packet.hdr.remote_addr[5:0]) + 32'(packet.hdr.length) - 1) / BeatBytes + 1;
    sent = packet.beats.size() - 1;
    broken = 1'b0;
    for (int unsigned k = 0; k < shape_beats; k++) begin
      trm_beat_t beat;
      beat.keep = segment_keep(packet.hdr, k);
      beat.last = (k == shape_beats - 1);
      if (k < sent) begin
        trm_axis_t in;
        bit unsound;
        in = packet.beats[k+1];
        unsound = (in.keep !== beat.keep) || (in.last !== beat.last);
        beat.data = in.data;
        beat.poison = in.poison;
        beat.malformed = broken || unsound;
        broken |= unsound;
      end else begin
        beat.data = '0;
        beat.poison = 1'b0;
        beat.malformed = 1'b1;
        broken = 1'b1;
      end
      packet.expect_out.push_back(beat);
    end
    packet.payload_broken = broken || (sent > shape_beats);
  endfunction

  // Find a live entry that a put can pass, with an address two pages inside it
  function automatic bit writable_target(output int unsigned index, output logic [63:0] addr);
    int unsigned found[$];
    foreach (live[i]) begin
      entry_t entry;
      trm_rights_t rights;
      entry  = table_model[live[i]];
      rights = trm_rights_t'(entry.rights);
      if (rights.valid && rights.write && entry.length >= 64'(4 * 4096)
          && entry.base <= 64'hffff_ffff_ffff_ffff - entry.length) begin
        found.push_back(live[i]);
      end
    end
    if (found.size() == 0) return 1'b0;
    index = found[$urandom_range(found.size()-1)];
    addr  = table_model[index].base + 64'(2 * 4096) + 64'($urandom_range(4095));
    return 1'b1;
  endfunction

  // Make a random request packet
  function automatic packet_c random_packet();
    packet_c packet;
    trm_pkt_hdr_t hdr;
    logic [255:0] upper;
    int unsigned index;
    int unsigned payload_beats;
    int unsigned pick;
    entry_t entry;
    form_e form;
    bit aimed;
    logic [63:0] aimed_addr;
    bit payload_form;
    packet = new();
    packet.id = packets_made;
    hdr = '0;
    upper = {random64(), random64(), random64(), random64()};
    // The source node tells apart the error reports of different packets
    hdr.src_node = 16'(packet.id);
    hdr.dst_node = NodeId;
    hdr.tag = trm_pkt_tag_t'($urandom());
    pick = $urandom_range(99);
    if (pick < 85) begin
      index = live[$urandom_range(live.size()-1)];
    end else if (pick < 95 || NumRegions == 4096) begin
      index = $urandom_range(NumRegions - 1);
    end else begin
      index = $urandom_range(NumRegions, 4095);
    end
    if (index < NumRegions && rewrite_step != 0 && chance(40)) begin
      index = rewrite_entry;
    end
    // Aim at a live region once it is written, or anywhere for any other entry
    entry = (index < NumRegions && is_live[index] && (&written[index])) ? table_model[index]
        : random_entry();
    // An index beyond the table may alias a live entry in the low bits
    if (index >= NumRegions && is_live[index%NumRegions] && (&written[index%NumRegions])
        && chance(50)) begin
      entry = table_model[index%NumRegions];
    end
    hdr.rkey.index = 12'(index);
    hdr.rkey.check = chance(85) ? entry.check : 20'($urandom());
    form = FORM_GOOD;
    if (mode != "rate" && forced_form != 0 && chance(50)) begin
      form = form_e'(forced_form);
    end else if (mode != "rate" && forced_form == 0 && chance(malformed_percent)) begin
      form = form_e'($urandom_range(1, NumForms - 1));
    end
    if (good_put_next) begin
      form = FORM_GOOD;
    end
    payload_form = (form >= FORM_PAYLOAD_KEEP_FIRST);

    // Aim a broken payload, and the put behind it, at a region that the put passes
    aimed = 1'b0;
    if ((payload_form || good_put_next) && chance(80)) begin
      int unsigned aimed_index;
      aimed = writable_target(aimed_index, aimed_addr);
      if (aimed) begin
        hdr.rkey.index = 12'(aimed_index);
        hdr.rkey.check = table_model[aimed_index].check;
      end
    end
    packet.form = form;
    form_count[form]++;
    payload_beats = 0;
    pick = $urandom_range(99);
    if (mode == "rate") begin
      pick = (packets_made < num_packets / 2) ? 40 : 0;
    end
    unique case (form)
      FORM_GOOD: ;
      FORM_UNKNOWN_TYPE: pick = 100;
      FORM_INLINE_LENGTH, FORM_INLINE_PAYLOAD: pick = 40;
      FORM_GET_REMOTE_CROSS, FORM_GET_LOCAL_CROSS, FORM_GET_LENGTH, FORM_GET_PAYLOAD,
      FORM_GET_FLAGS:
      pick = 60;
      FORM_ATOMIC_OP, FORM_ATOMIC_SIZE, FORM_ATOMIC_ALIGN, FORM_ATOMIC_RESERVED,
      FORM_ATOMIC_PAYLOAD:
      pick = 80;
      FORM_HEADER_KEEP, FORM_HEADER_POISON: pick = $urandom_range(94);
      default: pick = 0;
    endcase
    if (good_put_next) begin
      pick = 0;
    end

    // Build a request that keeps to the packet format
    if (pick < 35) begin
      hdr.pkt_type = PKT_PUT;
      hdr.length   = 16'($urandom_range(1, MaxSegBytes));
      if (mode == "rate") begin
        hdr.length = 16'(MaxSegBytes);
      end
      hdr.remote_addr = pick_addr(entry, hdr.length);
      if (aimed) begin
        hdr.remote_addr = aimed_addr;
      end
      if (mode == "rate") begin
        hdr.remote_addr[11:0] = '0;
      end
      if (form inside {FORM_PAYLOAD_SHORT, FORM_PAYLOAD_KEEP_LAST}) begin
        // At least two beats, so that the packet can end early or break its last beat
        hdr.remote_addr[11:0] = 12'($urandom_range(0, 4096 - 128));
        hdr.length = 16'($urandom_range(128, 4096 - int'(hdr.remote_addr[11:0])));
      end
      if (form == FORM_PAYLOAD_KEEP_MIDDLE) begin
        // At least three beats, so that one lies between the first and the last
        hdr.remote_addr[11:0] = 12'($urandom_range(0, 4096 - 192));
        hdr.length = 16'($urandom_range(192, 4096 - int'(hdr.remote_addr[11:0])));
      end
      if (int'(hdr.remote_addr[11:0]) + int'(hdr.length) > 4096) begin
        hdr.length = 16'(4096 - int'(hdr.remote_addr[11:0]));
      end
      payload_beats = (32'(hdr.remote_addr[5:0]) + 32'(hdr.length) - 1) / BeatBytes + 1;
      hdr.flags.last_segment = 1'($urandom());
      if (chance(25) || form == FORM_PUT_SIGNAL_MISALIGNED) begin
        hdr.flags.signal = 1'b1;
        hdr.flags.signal_add = 1'($urandom());
        upper[63:0] = pick_addr(entry, 8);
        upper[2:0] = '0;
      end
    end else if (pick < 55) begin
      hdr.pkt_type = PKT_PUT;
      hdr.flags.inline_data = 1'b1;
      hdr.flags.last_segment = 1'b1;
      hdr.length = 16'($urandom_range(1, InlineBytes));
      hdr.remote_addr = pick_addr(entry, hdr.length);
    end else if (pick < 75) begin
      int unsigned room;
      hdr.pkt_type = PKT_GET;
      hdr.length = 16'($urandom_range(1, MaxSegBytes));
      hdr.remote_addr = pick_addr(entry, hdr.length);
      hdr.local_addr = random64();
      room = 4096 - int'(hdr.remote_addr[11:0]);
      if (4096 - int'(hdr.local_addr[11:0]) < room) room = 4096 - int'(hdr.local_addr[11:0]);
      if (int'(hdr.length) > room) hdr.length = 16'(room);
    end else if (pick < 95) begin
      hdr.pkt_type = PKT_ATOMIC;
      hdr.atomic_op = trm_atomic_op_t'($urandom());
      hdr.atomic_op.reserved = '0;
      hdr.atomic_op.op = trm_aop_e'($urandom_range(0, 10));
      hdr.length = hdr.atomic_op.wide ? 16'd8 : 16'd4;
      hdr.remote_addr = pick_addr(entry, hdr.length);
      hdr.remote_addr = hdr.remote_addr & ~64'(hdr.length - 1);
    end else begin
      // A packet type that no request has, sometimes with payload
      hdr.pkt_type = trm_pkt_type_e'($urandom_range(4, 255));
      if (chance(30)) hdr.pkt_type = PKT_NONE;
      if (chance(30)) hdr.pkt_type = PKT_ACK;
      hdr.length = 16'($urandom_range(1, 64));
      hdr.remote_addr = pick_addr(entry, hdr.length);
      payload_beats = $urandom_range(0, 2);
    end

    // Break the header as the form asks
    unique case (form)
      FORM_PUT_PAGE_CROSS: begin
        hdr.length = 16'(4096 - int'(hdr.remote_addr[11:0]) + $urandom_range(1, 64));
        payload_beats = $urandom_range(1, 3);
      end
      FORM_PUT_LENGTH_ZERO: begin
        hdr.length = '0;
        payload_beats = 1;
      end
      FORM_PUT_LENGTH_LONG: begin
        hdr.length = 16'($urandom_range(MaxSegBytes + 1, 65535));
        payload_beats = $urandom_range(1, 3);
      end
      FORM_PUT_NO_PAYLOAD: payload_beats = 0;
      FORM_PUT_SIGNAL_MISALIGNED: upper[2:0] = 3'($urandom_range(1, 7));
      FORM_INLINE_LENGTH:
      hdr.length = chance(30) ? '0 : 16'($urandom_range(InlineBytes + 1, 65535));
      FORM_INLINE_PAYLOAD: payload_beats = $urandom_range(1, 2);
      FORM_GET_REMOTE_CROSS:
      hdr.length = 16'(4096 - int'(hdr.remote_addr[11:0]) + $urandom_range(1, 64));
      FORM_GET_LOCAL_CROSS: begin
        hdr.remote_addr[11:0] = '0;
        hdr.length = 16'($urandom_range(2, MaxSegBytes));
        hdr.local_addr[11:0] = 12'(4096 - $urandom_range(1, int'(hdr.length) - 1));
      end
      FORM_GET_LENGTH: hdr.length = chance(30) ? '0 : 16'($urandom_range(MaxSegBytes + 1, 65535));
      FORM_GET_PAYLOAD: payload_beats = $urandom_range(1, 2);
      FORM_GET_FLAGS: begin
        if (chance(50)) hdr.flags.inline_data = 1'b1;
        else hdr.flags.signal = 1'b1;
      end
      FORM_ATOMIC_OP: hdr.atomic_op.op = trm_aop_e'($urandom_range(11, 15));
      FORM_ATOMIC_SIZE: begin
        hdr.length = hdr.atomic_op.wide ? 16'd4 : 16'd8;
        if (chance(30)) hdr.length = 16'($urandom_range(9, 65535));
        hdr.remote_addr[2:0] = '0;
      end
      FORM_ATOMIC_ALIGN:
      hdr.remote_addr[2:0] = hdr.atomic_op.wide ?
          3'($urandom_range(1, 7)) : {1'($urandom()), 2'($urandom_range(1, 3))};
      FORM_ATOMIC_RESERVED: hdr.atomic_op.reserved = 2'($urandom_range(1, 3));
      FORM_ATOMIC_PAYLOAD: payload_beats = $urandom_range(1, 2);
      default: ;
    endcase

    packet.hdr   = hdr;
    packet.upper = upper;
    packet.beats.push_back('{data: {upper, hdr}, keep: '1, last: (payload_beats == 0),
                           dest: NodeId, poison: 1'b0});
    if (form == FORM_HEADER_KEEP) begin
      packet.beats[0].keep[$urandom_range(KeepW-1)] = 1'b0;
    end
    if (form == FORM_HEADER_POISON) begin
      packet.beats[0].poison = 1'b1;
    end

    // Payload beats with the segment's keep, then broken as the form asks
    begin
      int unsigned sent_beats;
      sent_beats = payload_beats;
      if (form == FORM_PAYLOAD_SHORT) sent_beats = $urandom_range(1, payload_beats - 1);
      if (form == FORM_PAYLOAD_LONG) sent_beats = payload_beats + $urandom_range(1, 3);
      for (int unsigned k = 0; k < sent_beats; k++) begin
        trm_axis_t beat;
        for (int unsigned i = 0; i < DataW / 32; i++) begin
          beat.data[i*32+:32] = $urandom();
        end
        beat.data[63:0] = {32'(k), 32'(packet.id)};
        beat.keep = (hdr.pkt_type == PKT_PUT && k < payload_beats) ?
            segment_keep(hdr, k) : {$urandom(), $urandom()};
        beat.last = (k == sent_beats - 1);
        beat.dest = NodeId;
        beat.poison = chance(5);
        packet.beats.push_back(beat);
      end
      if (form inside {FORM_PAYLOAD_KEEP_FIRST, FORM_PAYLOAD_KEEP_MIDDLE, FORM_PAYLOAD_KEEP_LAST})
          begin
        int unsigned k;
        unique case (form)
          FORM_PAYLOAD_KEEP_FIRST: k = 1;
          FORM_PAYLOAD_KEEP_MIDDLE: k = $urandom_range(2, sent_beats - 1);
          default: k = sent_beats;
        endcase
        packet.beats[k].keep[$urandom_range(KeepW-1)] ^= 1'b1;
      end
    end
    packet.has_payload = (packet.beats.size() > 1);
    expect_forwarded(packet);
    if (good_put_next) begin
      packet.behind = 1'b1;
      good_puts_behind++;
    end
    good_put_next = payload_form;

    // A header form must break the format, and a payload form must not
    if (form != FORM_GOOD && (well_formed(
            packet.beats[0], packet.has_payload
        ) != payload_form)) begin
      fail($sformatf("packet %0d: form %s built wrongly", packet.id, form.name()));
    end
    return packet;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  task automatic check_treq();
    packet_c packet;
    bit allowed;
    if (headers.size() == 0) begin
      fail("treq with no header outstanding");
      return;
    end
    packet = headers.pop_front();
    if (treq_o.hdr !== packet.hdr || treq_o.upper !== packet.upper) begin
      fail($sformatf("packet %0d: treq header %h, expected %h", packet.id, treq_o.hdr, packet.hdr));
    end
    if (32'(treq_o.slot) != packet.slot || treq_o.has_payload !== packet.has_payload) begin
      fail($sformatf(
           "packet %0d: treq slot %0d payload %b, expected %0d %b",
           packet.id,
           treq_o.slot,
           treq_o.has_payload,
           packet.slot,
           packet.has_payload
           ));
    end
    allowed = 1'b0;
    foreach (packet.options[i]) begin
      if (treq_o.check === packet.options[i]) begin
        allowed = 1'b1;
      end
    end
    if (packet.resolved && treq_o.check !== packet.status) begin
      allowed = 1'b0;
    end
    if (!allowed) begin
      fail($sformatf(
           "packet %0d: check %0d, expected %0d (%0d options)",
           packet.id,
           treq_o.check,
           packet.options[0],
           packet.options.size()
           ));
    end
    packet.resolved = 1'b1;
    packet.status   = treq_o.check;
    status_count[treq_o.check]++;

    // Every failed check is reported once, in header order. Only reports of
    // payload faults not yet matched may come before it.
    if (treq_o.check != ST_OK) begin
      int found;
      found = -1;
      foreach (err_seen[i]) begin
        if (found < 0 && err_seen[i].info === report_info(packet)) found = i;
      end
      if (found < 0) begin
        fail($sformatf("packet %0d: no error report for status %0d", packet.id, treq_o.check));
      end else begin
        if (err_seen[found].unit !== UNIT_TARGET_FRONTEND || err_seen[found].code !== treq_o.check)
            begin
          fail($sformatf(
               "packet %0d: error report unit %0d code %0d",
               packet.id,
               err_seen[found].unit,
               err_seen[found].code
               ));
        end
        for (int i = 0; i < found; i++) begin
          if (!fault_expected(err_seen[i].info)) begin
            fail($sformatf("packet %0d: error report with info %h out of order", packet.id,
                           err_seen[i].info));
          end
        end
        err_seen.delete(found);
      end
    end

    // A passed put with a broken payload owes a report of its own
    if (treq_o.check == ST_OK && packet.hdr.pkt_type == PKT_PUT && packet.payload_broken) begin
      faults_due.push_back(packet);
    end
    if (packet.behind && treq_o.check == ST_OK) begin
      good_puts_passed++;
    end
    if (slots_free.size() < MaxSlotsHeld) begin
      slots_free.push_back(packet.slot);
    end
    if (!packet.has_payload) begin
      mark_done(packet);
    end
  endtask

  function automatic logic [31:0] report_info(packet_c packet);
    return {packet.hdr.src_node, 4'h0, packet.hdr.rkey.index};
  endfunction

  function automatic bit fault_expected(logic [31:0] info);
    foreach (faults_due[i]) begin
      if (report_info(faults_due[i]) === info) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Match the oldest payload fault with its report, which must follow soon
  // after the packet has left both channels
  task automatic retire_faults();
    while (faults_due.size() != 0) begin
      packet_c packet;
      int found;
      packet = faults_due[0];
      found  = -1;
      foreach (err_seen[i]) begin
        if (found < 0 && err_seen[i].info === report_info(packet)) found = i;
      end
      if (found < 0) begin
        if (packet.rx_end != 0 && packet.out_end != 0
            && cycle > packet.rx_end + FaultReportCycles
            && cycle > packet.out_end + FaultReportCycles) begin
          fail($sformatf("packet %0d (form %0d): no report of its broken payload", packet.id,
                         packet.form));
          void'(faults_due.pop_front());
          continue;
        end
        return;
      end
      if (err_seen[found].unit !== UNIT_TARGET_FRONTEND || err_seen[found].code !== ST_BAD_REQUEST)
          begin
        fail($sformatf("packet %0d: payload fault reported with unit %0d code %0d", packet.id,
                       err_seen[found].unit, err_seen[found].code));
      end
      payload_reports[packet.form]++;
      err_seen.delete(found);
      void'(faults_due.pop_front());
    end
  endtask

  // Settle whether a payload packet was forwarded
  function automatic bit may_fail(packet_c packet);
    if (packet.resolved) begin
      return packet.status != ST_OK || packet.hdr.pkt_type != PKT_PUT;
    end
    foreach (packet.options[i]) begin
      if (packet.options[i] != ST_OK || packet.hdr.pkt_type != PKT_PUT) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit may_pass(packet_c packet);
    if (packet.hdr.pkt_type != PKT_PUT) begin
      return 1'b0;
    end
    if (packet.resolved) begin
      return packet.status == ST_OK;
    end
    foreach (packet.options[i]) begin
      if (packet.options[i] == ST_OK) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_beat();
    int unsigned id;
    packet_c packet;
    trm_beat_t expected;
    id = beat_o.data[31:0];
    // A new packet's first beat carries its number, and packets ahead of it
    // must have been dropped
    if (payload_packets.size() == 0 || payload_packets[0].forwarded == 0) begin
      while (payload_packets.size() != 0 && payload_packets[0].id != id) begin
        packet = payload_packets.pop_front();
        if (!may_fail(packet)) begin
          fail($sformatf("packet %0d: payload not forwarded", packet.id));
        end
        beats_dropped += packet.beats.size() - 1;
        mark_done(packet);
      end
    end
    if (payload_packets.size() == 0) begin
      fail($sformatf("beat of unknown packet %0d", id));
      return;
    end
    packet = payload_packets[0];
    if (!may_pass(packet)) begin
      fail($sformatf("packet %0d: payload forwarded after a failed check", packet.id));
    end
    if (packet.forwarded >= packet.expect_out.size()) begin
      fail($sformatf("packet %0d: too many beats", packet.id));
      return;
    end
    expected = packet.expect_out[packet.forwarded];
    if (beat_o.data !== expected.data || beat_o.keep !== expected.keep
        || beat_o.poison !== expected.poison || beat_o.malformed !== expected.malformed
        || beat_o.last !== expected.last) begin
      fail($sformatf(
           "packet %0d (form %0d) beat %0d: data, keep, flags or last differ (poison %b malformed %b last %b, expected %b %b %b)",
           packet.id,
           packet.form,
           packet.forwarded,
           beat_o.poison,
           beat_o.malformed,
           beat_o.last,
           expected.poison,
           expected.malformed,
           expected.last
           ));
    end
    if (beat_o.malformed) begin
      malformed_forwards[packet.form]++;
    end
    packet.forwarded++;
    beats_forwarded++;
    if (beat_o.last) begin
      packet.out_end = cycle;
      void'(payload_packets.pop_front());
      mark_done(packet);
    end
  endtask

  // Retire payload packets that the design dropped once their fate is known
  task automatic retire_dropped();
    while (payload_packets.size() != 0 && payload_packets[0].resolved
           && payload_packets[0].forwarded == 0 && !may_pass(
        payload_packets[0]
    )) begin
      beats_dropped += payload_packets[0].beats.size() - 1;
      mark_done(payload_packets.pop_front());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock and monitors
  // ---------------------------------------------------------------------------

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      if (!clk_en_i && (req_rx_ready_o || slot_ready_o || treq_valid_o || beat_valid_o
                        || reg_req_ready_o || reg_rsp_valid_o)) begin
        fail("handshake output high with the clock enable low");
      end
      if (idle_o && (headers.size() != 0 || reg_open || (sending != null && send_beat != 0))) begin
        fail("idle with work open");
      end

      // Open packets must move whatever the register bus does, and so must an open access
      if (cycle - last_progress > ProgressCycles
          || cycle - last_register_progress > ProgressCycles) begin
        $display("FAIL %s no progress for %0d cycles, %0d headers open, enable %b", name,
                 ProgressCycles, headers.size(), clk_en_i);
        $display("  made %0d done %0d abandoned %0d sending %b reg %b%b slots %0d idle %b",
                 packets_made, packets_done, packets_abandoned, sending != null, reg_presented,
                 reg_open, slots_free.size(), idle_o);
        $fatal(1);
      end

      // Register responses, before lookups of this edge
      if (reg_rsp_valid_o) begin
        last_register_progress = cycle;
        if (!reg_open) begin
          fail("register response with no request");
        end else begin
          if (reg_rsp_o.error !== reg_expect_error
              || (!reg_request.write && reg_rsp_o.rdata !== reg_expect_rdata)) begin
            fail($sformatf(
                 "register %s at %h: rdata %h error %b, expected %h %b",
                 reg_request.write ? "write" : "read",
                 reg_request.addr,
                 reg_rsp_o.rdata,
                 reg_rsp_o.error,
                 reg_expect_rdata,
                 reg_expect_error
                 ));
          end
          if (cycle - reg_accept_cycle > reg_wait_bound) begin
            fail($sformatf("register access took %0d cycles", cycle - reg_accept_cycle));
          end
          if (cycle - reg_accept_cycle > max_reg_latency) begin
            max_reg_latency = cycle - reg_accept_cycle;
          end
          if (reg_pending_write) begin
            table_model[reg_entry] = with_field(table_model[reg_entry], reg_field, reg_value);
            written[reg_entry][reg_field] = 1'b1;
          end
          reg_open = 1'b0;
          reg_pending_write = 1'b0;
        end
      end

      // Errors come before the treq of their header
      if (err_o.valid) begin
        err_seen.push_back(err_o);
      end

      // Request channel
      if (slot_valid_i && slot_ready_o && !(req_rx_valid_i && req_rx_ready_o && send_beat == 0))
          begin
        fail("slot taken without a header");
      end
      if (req_rx_valid_i && req_rx_ready_o) begin
        last_progress = cycle;
        beats_taken++;
        if (first_take == 0) begin
          first_take = cycle;
        end
        last_take = cycle;
        if (send_beat == 0) begin
          entry_t entry;
          if (!(slot_valid_i && slot_ready_o)) begin
            fail($sformatf("packet %0d: header taken without a slot", sending.id));
          end
          sending.slot = slot_i;
          void'(slots_free.pop_front());
          slot_presented = 1'b0;
          entry = table_model[sending.hdr.rkey.index[RegionW-1:0]];
          sending.options.push_back(expected_status(entry, sending));
          // A write in flight to the same entry may or may not be seen
          if (reg_pending_write && reg_entry == 32'(sending.hdr.rkey.index)) begin
            trm_status_e other;
            other = expected_status(with_field(entry, reg_field, reg_value), sending);
            if (other != sending.options[0]) begin
              sending.options.push_back(other);
              raced++;
            end
          end
          headers.push_back(sending);
          if (sending.has_payload) begin
            payload_packets.push_back(sending);
          end
        end
        send_beat++;
        rx_presented = 1'b0;
        if (send_beat == sending.beats.size()) begin
          sending.rx_end = cycle;
          sending   = null;
          send_beat = 0;
        end
      end

      // Register requests, after lookups of this edge
      if (reg_req_valid_i && reg_req_ready_o) begin
        reg_presented = 1'b0;
        reg_open = 1'b1;
        reg_accept_cycle = cycle;
        last_register_progress = cycle;
      end

      if (treq_valid_o && $isunknown(treq_o)) begin
        $display("X treq hdr %h upper %h slot %h check %h pay %h", treq_o.hdr, treq_o.upper,
                 treq_o.slot, treq_o.check, treq_o.has_payload);
      end
      if (treq_valid_o && treq_ready_i) begin
        check_treq();
        last_progress = cycle;
      end
      if (beat_valid_o && beat_ready_i) begin
        check_beat();
        last_progress = cycle;
      end
      retire_dropped();
      retire_faults();

      // Count stalls only while a packet or a register access is open
      if (sending == null && headers.size() == 0 && payload_packets.size() == 0) begin
        last_progress = cycle;
      end
      if (!reg_presented && !reg_open) begin
        last_register_progress = cycle;
      end

      // Emulate the control unit's clock gating
      if (gate) begin
        gated_cycles += !clk_en_i;
        if (req_rx_valid_i || reg_req_valid_i || reg_open || !idle_o) begin
          idle_run = 0;
          clk_en_i <= 1'b1;
        end else begin
          idle_run++;
          if (idle_run >= IdleLimit) begin
            clk_en_i <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, on the falling edge
  // ---------------------------------------------------------------------------

  // Start a register access: reads, stray offsets, and entry rewrites
  task automatic start_register();
    int unsigned entry;
    int unsigned field;
    int unsigned pick;
    reg_request = '0;
    reg_request.window = WIN_REGION;
    reg_request.wstrb = 4'hf;
    reg_expect_error = 1'b0;
    reg_expect_rdata = '0;
    reg_pending_write = 1'b0;
    if (rewrite_step == 0 && chance(20)) begin
      rewrite_entry = live[$urandom_range(live.size()-1)];
      rewrite_step  = 1;
    end
    if (rewrite_step != 0) begin
      // Rewrite a live entry: valid bit off, new fields, valid bit on
      entry_t fresh;
      fresh = random_entry();
      entry = rewrite_entry;
      unique case (rewrite_step)
        2: field = 0;
        3: field = 2;
        4: field = 3;
        5: field = 4;
        6: field = 5;
        default: field = 1;
      endcase
      reg_request.write = 1'b1;
      reg_request.wdata = field_value(fresh, field);
      if (rewrite_step == 1) begin
        reg_request.wdata = 32'(table_model[entry].rights & 4'h7);
      end
      rewrite_step = (rewrite_step == 7) ? 0 : rewrite_step + 1;
    end else begin
      pick = $urandom_range(99);
      if (pick < 15) begin
        // Offsets, windows and entries that hold no register
        reg_request.write = 1'($urandom());
        reg_request.addr  = 20'($urandom());
        reg_request.wdata = $urandom();
        unique case ($urandom_range(
            3
        ))
          0: reg_request.addr[4:0] = 5'h18 + 5'($urandom_range(7));
          1: reg_request.addr[1:0] = 2'($urandom_range(1, 3));
          2: reg_request.window = WIN_COUNTER;
          default: begin
            if (NumRegions == 4096) begin
              reg_request.addr[19:17] = 3'($urandom_range(1, 7));
            end else begin
              reg_request.addr[19:5] = 15'($urandom_range(NumRegions, 32767));
            end
          end
        endcase
        reg_expect_error = 1'b1;
        reg_errors++;
        reg_presented = 1'b1;
        return;
      end else if (pick < 45) begin
        // Write a register of an entry that is not live, keeping it invalid
        do begin
          entry = $urandom_range(NumRegions - 1);
        end while (is_live[entry]);
        field = $urandom_range(5);
        reg_request.write = 1'b1;
        reg_request.wdata = $urandom();
        if (field == 1) begin
          reg_request.wdata[3] = 1'b0;
        end
      end else begin
        // Read a register that has been written
        entry = $urandom_range(NumRegions - 1);
        field = $urandom_range(5);
        if (!written[entry][field]) begin
          entry = live[$urandom_range(live.size()-1)];
        end
        reg_request.write = 1'b0;
      end
    end
    reg_request.addr = 20'(entry * RegionStride + field * 4);
    if (reg_request.write) begin
      reg_pending_write = 1'b1;
      reg_entry = entry;
      reg_field = field;
      reg_value = reg_request.wdata;
      reg_writes++;
    end else begin
      reg_expect_rdata = field_value(table_model[entry], field);
      reg_reads++;
    end
    reg_presented = 1'b1;
  endtask

  task automatic drive_inputs(bit allow_traffic);
    // Request channel
    if (!rx_presented) begin
      if (sending == null && allow_traffic && packets_made < num_packets) begin
        if (to_send.size() == 0) begin
          to_send.push_back(random_packet());
          packets_made++;
        end
        sending   = to_send.pop_front();
        send_beat = 0;
      end
      if (sending != null && chance(rx_valid_percent)) begin
        rx_presented = 1'b1;
      end
    end
    req_rx_valid_i = rx_presented;
    if (rx_presented) begin
      req_rx_i = sending.beats[send_beat];
    end

    // Response slots, sometimes none for long stretches
    if (!slot_presented && slots_free.size() != 0 && chance(slot_percent)) begin
      slot_presented = 1'b1;
    end
    slot_valid_i = slot_presented;
    if (slot_presented) begin
      slot_i = RspSlotW'(slots_free[0]);
    end

    // Register bus
    if (!reg_presented && !reg_open && allow_traffic && chance(reg_percent)) begin
      start_register();
    end
    reg_req_valid_i = reg_presented;
    if (reg_presented) begin
      reg_req_i = reg_request;
    end

    treq_ready_i = chance(treq_ready_percent);
    beat_ready_i = chance(beat_ready_percent);
  endtask

  // Write one register and wait for its response
  task automatic write_register(int unsigned entry, int unsigned field, logic [31:0] value);
    reg_request = '0;
    reg_request.write = 1'b1;
    reg_request.window = WIN_REGION;
    reg_request.addr = 20'(entry * RegionStride + field * 4);
    reg_request.wdata = value;
    reg_request.wstrb = 4'hf;
    reg_expect_error = 1'b0;
    reg_pending_write = 1'b1;
    reg_entry = entry;
    reg_field = field;
    reg_value = value;
    reg_presented = 1'b1;
    reg_req_valid_i = 1'b1;
    reg_req_i = reg_request;
    while (reg_presented || reg_open) begin
      @(negedge clk_i);
      drive_inputs(1'b0);
    end
  endtask

  // Every valid bit resets to zero, while the fields keep what they held
  function automatic void table_after_reset();
    foreach (table_model[entry]) begin
      table_model[entry].rights[3] = 1'b0;
    end
  endfunction

  // Send requests from the first cycle after reset, before any entry is written
  task automatic traffic_before_load(int unsigned cycles);
    int unsigned saved_rx_valid;
    int unsigned saved_reg;
    saved_rx_valid = rx_valid_percent;
    saved_reg = reg_percent;
    rx_valid_percent = 100;
    reg_percent = 0;
    drive_inputs(1'b1);
    repeat (cycles) begin
      @(negedge clk_i);
      drive_inputs(1'b1);
    end
    rx_valid_percent = saved_rx_valid;
    reg_percent = saved_reg;
  endtask

  // Write the live entries, with no clearing of the others
  task automatic load_table();
    foreach (live[i]) begin
      entry_t entry;
      entry = random_entry();
      write_register(live[i], 0, 32'(entry.check));
      write_register(live[i], 2, entry.base[31:0]);
      write_register(live[i], 3, entry.base[63:32]);
      write_register(live[i], 4, entry.length[31:0]);
      write_register(live[i], 5, entry.length[63:32]);
      write_register(live[i], 1, 32'(entry.rights));
    end
  endtask

  task automatic reset_in_traffic();
    rst_ni = 1'b0;
    resets_done++;
    begin
      bit open_ids[int unsigned];
      foreach (headers[i]) if (!headers[i].done) open_ids[headers[i].id] = 1'b1;
      foreach (payload_packets[i])
      if (!payload_packets[i].done) open_ids[payload_packets[i].id] = 1'b1;
      if (sending != null && !sending.done) open_ids[sending.id] = 1'b1;
      packets_abandoned += open_ids.size();
    end
    headers.delete();
    payload_packets.delete();
    err_seen.delete();
    faults_due.delete();
    good_put_next = 1'b0;
    sending = null;
    send_beat = 0;
    rx_presented = 1'b0;
    reg_presented = 1'b0;
    reg_open = 1'b0;
    reg_pending_write = 1'b0;
    rewrite_step = 0;
    slot_presented = 1'b0;
    slots_free.delete();
    for (int unsigned slot = 0; slot < MaxSlotsHeld; slot++) begin
      slots_free.push_back($urandom_range(RspSlots - 1));
    end
    clk_en_i = 1'b1;
    $display("%s: reset at cycle %0d", name, cycle);
    repeat (3) begin
      @(negedge clk_i);
      drive_inputs(1'b0);
      #1;
      if (req_rx_ready_o || slot_ready_o || treq_valid_o || beat_valid_o || reg_req_ready_o
          || reg_rsp_valid_o || err_o.valid) begin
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
    if (!$value$plusargs("testname=%s", name)) name = "tb_trm_target_frontend";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("packets=%d", num_packets)) num_packets = 2000;
    if (!$value$plusargs("rx_valid=%d", rx_valid_percent)) rx_valid_percent = 80;
    if (!$value$plusargs("slot=%d", slot_percent)) slot_percent = 70;
    if (!$value$plusargs("treq_ready=%d", treq_ready_percent)) treq_ready_percent = 70;
    if (!$value$plusargs("beat_ready=%d", beat_ready_percent)) beat_ready_percent = 70;
    if (!$value$plusargs("reg=%d", reg_percent)) reg_percent = 10;
    if (!$value$plusargs("reg_wait_bound=%d", reg_wait_bound)) reg_wait_bound = 8;
    if (!$value$plusargs("resets=%d", resets_wanted)) resets_wanted = 0;
    if (!$value$plusargs("rate_target=%d", rate_target)) rate_target = 95;
    if (!$value$plusargs("malformed=%d", malformed_percent)) malformed_percent = 15;
    if (!$value$plusargs("form=%d", forced_form)) forced_form = 0;
    gate = $test$plusargs("gate");
    $display("%s: %s mode, %0d packets, %0d regions, %0d live", name, mode, num_packets,
             NumRegions, LiveEntries);

    // Choose the live entries, both ends of the table among them
    live.push_back(0);
    live.push_back(NumRegions - 1);
    while (live.size() < LiveEntries) begin
      int unsigned entry;
      entry = $urandom_range(NumRegions - 1);
      if (!(entry inside {live})) begin
        live.push_back(entry);
      end
    end
    foreach (live[i]) begin
      is_live[live[i]] = 1'b1;
    end
    foreach (written[i]) begin
      written[i] = '0;
    end
    for (int unsigned slot = 0; slot < MaxSlotsHeld; slot++) begin
      slots_free.push_back($urandom_range(RspSlots - 1));
    end

    rst_ni = 1'b0;
    clk_en_i = 1'b1;
    req_rx_valid_i = 1'b0;
    req_rx_i = '0;
    slot_valid_i = 1'b0;
    slot_i = '0;
    reg_req_valid_i = 1'b0;
    reg_req_i = '0;
    treq_ready_i = 1'b0;
    beat_ready_i = 1'b0;
    cycle = 0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    table_after_reset();

    // Load the table behind requests that every entry must refuse
    traffic_before_load(PreloadCycles);
    load_table();
    $display("%s: table loaded at cycle %0d", name, cycle);
    if (mode == "rate") begin
      rx_valid_percent = 100;
      slot_percent = 100;
      treq_ready_percent = 100;
      beat_ready_percent = 100;
      reg_percent = 0;
      first_take = 0;
      beats_taken = 0;
    end

    reset_at = (resets_wanted != 0) ? cycle + $urandom_range(1000, 4000) : 0;
    last_progress = cycle;
    while (packets_done + packets_abandoned < num_packets || sending != null) begin
      @(negedge clk_i);
      if (resets_done < resets_wanted && cycle >= reset_at) begin
        reset_in_traffic();
        table_after_reset();
        traffic_before_load(PreloadCycles);
        load_table();
        reset_at = cycle + $urandom_range(2000, 5000);
        continue;
      end
      // Starve the slots now and then
      drive_inputs(!(gate && (cycle % 1500) >= 1200));
      if (mode != "rate" && (cycle % 1000) >= 900) begin
        slot_valid_i = 1'b0;
      end
      if (cycle % 5000 == 0) begin
        $display("%s: cycle %0d, %0d of %0d packets done, %0d beats forwarded, %0d dropped", name,
                 cycle, packets_done, num_packets, beats_forwarded, beats_dropped);
      end
    end

    repeat (20) begin
      @(negedge clk_i);
      drive_inputs(1'b0);
    end
    if (!idle_o) begin
      fail("not idle at the end");
      $display("  expect %b hdr %0d status %0d beat %0d decision %0d check %b table %b",
               u_dut.expect_header_q, u_dut.header_count, u_dut.status_count, u_dut.beat_count,
               u_dut.decision_count, u_dut.check_busy, u_dut.table_busy);
    end
    retire_faults();
    if (headers.size() != 0 || payload_packets.size() != 0 || err_seen.size() != 0
        || faults_due.size() != 0) begin
      fail($sformatf(
           "%0d headers, %0d payloads, %0d error reports and %0d payload faults left over",
           headers.size(),
           payload_packets.size(),
           err_seen.size(),
           faults_due.size()
           ));
    end

    $display("%s: %0d packets, %0d abandoned in %0d resets", name, packets_done, packets_abandoned,
             resets_done);
    $display("%s: status ok %0d, key %0d, bounds %0d, rights %0d, bad request %0d", name,
             status_count[ST_OK], status_count[ST_KEY], status_count[ST_BOUNDS],
             status_count[ST_RIGHTS], status_count[ST_BAD_REQUEST]);
    for (int unsigned f = 1; f < NumForms; f++) begin
      form_e shown;
      shown = form_e'(f);
      if (form_count[f] != 0) begin
        $display("%s: form %s sent %0d times, %0d malformed beats forwarded, %0d payload faults reported",
                 name, shown.name(), form_count[f], malformed_forwards[f], payload_reports[f]);
      end
    end
    $display("%s: %0d beats forwarded, %0d dropped, %0d register reads, %0d writes, %0d strays",
             name, beats_forwarded, beats_dropped, reg_reads, reg_writes, reg_errors);
    $display("%s: %0d lookups raced a register write, longest register access %0d cycles", name,
             raced, max_reg_latency);
    if (gate) begin
      $display("%s: clock enable low for %0d cycles", name, gated_cycles);
      if (gated_cycles == 0) begin
        fail("the clock was never gated");
      end
    end
    if (mode == "rate") begin
      longint unsigned permille;
      permille = 64'(beats_taken) * 1000 / (last_take - first_take + 1);
      $display("%s: %0d beats taken in %0d cycles, %0d.%0d%% (target %0d%%)", name, beats_taken,
               last_take - first_take + 1, permille / 10, permille % 10, rate_target);
      if (permille < rate_target * 10) begin
        fail("request channel rate below the target");
      end
    end else if (forced_form != 0) begin
      // The form's own outcome must have been reached
      if (form_count[forced_form] == 0) begin
        fail("the form was never sent");
      end else if (forced_form >= FORM_PAYLOAD_KEEP_FIRST) begin
        $display("%s: %0d well-formed puts right behind a broken payload, %0d of them passed", name,
                 good_puts_behind, good_puts_passed);
        if (malformed_forwards[forced_form] == 0 || payload_reports[forced_form] == 0) begin
          fail("no broken payload was forwarded malformed and reported");
        end
        if (good_puts_passed == 0) fail("no well-formed put behind a broken payload passed");
      end else if (status_count[ST_BAD_REQUEST] == 0) begin
        fail("no request failed as malformed");
      end
    end else if (status_count[ST_OK] == 0 || status_count[ST_KEY] == 0
                 || status_count[ST_BOUNDS] == 0 || status_count[ST_RIGHTS] == 0
                 || (malformed_percent != 0 && status_count[ST_BAD_REQUEST] == 0)) begin
      fail("some check outcome was never reached");
    end
    if (errors != 0) begin
      $display("FAIL %s %0d errors", name, errors);
      $fatal(1);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
