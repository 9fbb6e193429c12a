// Packets on the fabric and their format rules

class tb_packet;
  int unsigned serial;
  int unsigned source;
  int destination;
  int unsigned traffic_class;
  int unsigned source_session;
  int unsigned destination_session;
  int request_session;
  longint unsigned due;
  line_t data[$];
  strobe_t keep[$];
  bit poison[$];
  bit [NodeW-1:0] dest[$];

  function automatic trm_pkt_hdr_t header();
    return trm_pkt_hdr_t'(data[0][HdrW-1:0]);
  endfunction

  function automatic string describe();
    trm_pkt_hdr_t hdr = header();
    return $sformatf(
        "%s from node%0d to node%0d tag %0d.%0d remote 0x%0h length %0d status %0d",
        hdr.pkt_type.name(),
        hdr.src_node,
        hdr.dst_node,
        hdr.tag.tag,
        hdr.tag.gen,
        hdr.remote_addr,
        hdr.length,
        hdr.status
    );
  endfunction
endclass

// Test hook that may change packets on their way through the fabric, as a faulty engine would
// send them. The keys of the requests it changed mark responses that must carry an error.
virtual class tb_fabric_hook;
  bit changed[bit [95:0]];

  pure virtual function void edit(tb_packet packet);
endclass

tb_fabric_hook fabric_hook;

// When a packet between two nodes for a remote address was sent or delivered
typedef struct {
  bit [15:0]       initiator;
  bit [15:0]       target;
  addr_t           remote;
  longint unsigned cycle;
} tb_packet_time_t;

// Checks every packet that leaves an engine, and pairs requests with responses
class tb_packet_monitor;
  trm_pkt_hdr_t open_requests[bit [95:0]];
  int open_targets[bit [95:0]];
  int unsigned open_sessions[bit [95:0]];
  addr_t next_segment[bit [31:0]];
  int unsigned requests_between[bit [31:0]];
  int unsigned requests_seen;
  int unsigned responses_seen;
  int unsigned poisoned_beats;
  int unsigned inline_page_crossings;
  tb_packet_time_t requests_sent_at[$];
  tb_packet_time_t requests_delivered_at[$];
  tb_packet_time_t responses_delivered_at[$];

  function automatic bit [95:0] request_key(bit [15:0] initiator, trm_pkt_tag_t tag, addr_t remote);
    return {initiator, 16'(tag), remote};
  endfunction

  function automatic void packet_error(tb_packet packet, string message);
    tb_error($sformatf("packet %s: %s", packet.describe(), message));
  endfunction

  // Payload beats and byte lanes of a block placed by the address of its bytes
  function automatic void check_payload(tb_packet packet, addr_t addr, addr_t count, string what);
    int unsigned beats = lines_spanned(addr, count);
    if (packet.data.size() != beats + 1) begin
      packet_error(packet, $sformatf(
                   "%0d beats, %s needs %0d payload beats", packet.data.size(), what, beats));
      return;
    end
    for (int unsigned k = 0; k < beats; k++) begin
      strobe_t expected_keep = range_strobe((addr >> LineShift) + k, addr, count);
      if (packet.keep[k+1] != expected_keep) begin
        packet_error(
            packet, $sformatf(
            "payload beat %0d has tkeep %h, expected %h", k, packet.keep[k+1], expected_keep));
      end
      for (int lane = 0; lane < LineBytes; lane++) begin
        if (!expected_keep[lane] && packet.data[k+1][8*lane+:8] != 0) begin
          packet_error(packet, $sformatf(
                       "payload beat %0d lane %0d outside tkeep is not zero", k, lane));
          break;
        end
      end
    end
  endfunction

  // Allow only an inline put across a 4 KB boundary of the remote address, as it is never cut
  function automatic void check_segment(tb_packet packet, trm_pkt_hdr_t hdr);
    bit inline_put = hdr.pkt_type == PKT_PUT && hdr.flags.inline_data;
    bit crosses = (hdr.remote_addr % PageBytes) + hdr.length > PageBytes;
    if (hdr.length == 0 || hdr.length > MaxSegBytes) begin
      packet_error(packet, "segment length outside 1 to 4096");
    end else if (crosses && !inline_put) begin
      packet_error(packet, "segment crosses a 4 KB boundary of the remote address");
    end
    if (crosses && inline_put) inline_page_crossings++;
  endfunction

  function automatic void on_sent(tb_packet packet);
    trm_pkt_hdr_t hdr = packet.header();
    bit request = packet.traffic_class == ClassRequest;

    // Common rules of every packet
    if (packet.keep[0] != '1 || packet.poison[0]) begin
      packet_error(packet, "header beat needs tkeep all ones and tuser zero");
    end
    foreach (packet.dest[k]) begin
      if (packet.dest[k] != packet.dest[0]) packet_error(packet, "tdest changes inside the packet");
      if (k > 0 && packet.poison[k]) poisoned_beats++;
    end
    if (hdr.dst_node != packet.dest[0]) packet_error(packet, "dst_node differs from tdest");
    if (hdr.src_node != node_of(packet.source)) packet_error(packet, "src_node is not the sender");
    if (hdr.flags.reserved != 0) packet_error(packet, "reserved flag bits set");
    if (request && !(hdr.pkt_type inside {PKT_PUT, PKT_GET, PKT_ATOMIC})) begin
      packet_error(packet, "not a request type on the request class");
      return;
    end
    if (!request && !(hdr.pkt_type inside {PKT_ACK, PKT_GET_RSP, PKT_ATOMIC_RSP})) begin
      packet_error(packet, "not a response type on the response class");
      return;
    end

    case (hdr.pkt_type)
      PKT_PUT: begin
        check_segment(packet, hdr);
        if (hdr.flags.inline_data) begin
          if (packet.data.size() != 1 || hdr.length > InlineBytes) begin
            packet_error(packet, "inline put must be one beat of at most 32 bytes");
          end
          if (!hdr.flags.last_segment) packet_error(packet, "inline put without the last flag");
          for (int k = 0; k < InlineBytes; k++) begin
            addr_t lane_offset = (k - hdr.remote_addr % InlineBytes + InlineBytes) % InlineBytes;
            if (lane_offset >= hdr.length && packet.data[0][HdrW+8*k+:8] != 0) begin
              packet_error(packet, $sformatf("inline byte %0d outside the data is not zero", k));
              break;
            end
          end
        end else begin
          check_payload(packet, hdr.remote_addr, hdr.length, "the segment");
        end
        check_segment_order(packet, hdr);
      end
      PKT_GET: begin
        check_segment(packet, hdr);
        if ((hdr.local_addr % PageBytes) + hdr.length > PageBytes) begin
          packet_error(packet, "get segment crosses a 4 KB boundary of the local address");
        end
        if (packet.data.size() != 1) packet_error(packet, "get request has payload");
      end
      PKT_ATOMIC: begin
        if (packet.data.size() != 1) packet_error(packet, "atomic request has payload");
        if (!hdr.flags.last_segment) packet_error(packet, "atomic request without the last flag");
        if (hdr.length != (hdr.atomic_op.wide ? 8 : 4)) begin
          packet_error(packet, "atomic length does not match its width");
        end
      end
      PKT_GET_RSP: begin
        if (hdr.status == ST_OK) check_payload(packet, hdr.local_addr, hdr.length, "the get data");
      end
      default: begin
        if (packet.data.size() != 1) packet_error(packet, "response has payload");
      end
    endcase

    if (request) begin
      requests_seen++;
      requests_sent_at.push_back('{hdr.src_node, hdr.dst_node, hdr.remote_addr, cycle});
      if (requests_between.exists({hdr.src_node, hdr.dst_node})) begin
        requests_between[{hdr.src_node, hdr.dst_node}]++;
      end else begin
        requests_between[{hdr.src_node, hdr.dst_node}] = 1;
      end
    end else begin
      responses_seen++;
      match_response(packet, hdr);
    end
  endfunction

  // Segments of one put leave in address order
  function automatic void check_segment_order(tb_packet packet, trm_pkt_hdr_t hdr);
    bit [31:0] key = {16'(packet.source), 16'(hdr.tag)};
    if (next_segment.exists(key) && next_segment[key] != hdr.remote_addr) begin
      packet_error(packet, $sformatf(
                   "segment out of address order, expected remote 0x%0h", next_segment[key]));
    end
    if (hdr.flags.last_segment) next_segment.delete(key);
    else next_segment[key] = hdr.remote_addr + hdr.length;
  endfunction

  // A request that reached its target is answered exactly once, with its fields copied
  function automatic void on_delivered(tb_packet packet);
    trm_pkt_hdr_t hdr = packet.header();
    bit [95:0] key;
    if (packet.traffic_class != ClassRequest) begin
      responses_delivered_at.push_back('{hdr.dst_node, hdr.src_node, hdr.remote_addr, cycle});
      return;
    end
    requests_delivered_at.push_back('{hdr.src_node, hdr.dst_node, hdr.remote_addr, cycle});
    key = request_key(hdr.src_node, hdr.tag, hdr.remote_addr);
    if (open_requests.exists(key)) begin
      packet_error(packet, "a request with this tag and address is already open at the target");
    end
    open_requests[key] = hdr;
    open_targets[key]  = packet.destination;
    open_sessions[key] = packet.source_session;
  endfunction

  function automatic void match_response(tb_packet packet, trm_pkt_hdr_t hdr);
    bit [95:0] key = request_key(hdr.dst_node, hdr.tag, hdr.remote_addr);
    trm_pkt_hdr_t request;
    trm_pkt_type_e answer;
    if (!open_requests.exists(key)) begin
      packet_error(packet, "response to no open request");
      return;
    end
    request = open_requests[key];
    packet.request_session = open_sessions[key];
    open_requests.delete(key);
    open_targets.delete(key);
    open_sessions.delete(key);
    case (request.pkt_type)
      PKT_GET: answer = PKT_GET_RSP;
      PKT_ATOMIC: answer = PKT_ATOMIC_RSP;
      default: answer = PKT_ACK;
    endcase
    if (hdr.pkt_type != answer || hdr.length != request.length ||
        hdr.atomic_op != request.atomic_op || hdr.local_addr != request.local_addr ||
        hdr.src_node != request.dst_node) begin
      packet_error(packet,
                   "response does not copy its request's type, length, atomic_op or local_addr");
    end
    if (fabric_hook != null && fabric_hook.changed.exists(key)) begin
      if (hdr.status == ST_OK) packet_error(packet, "a malformed request was answered OK");
    end else if (!(hdr.status inside {ST_OK, ST_KEY, ST_BOUNDS, ST_RIGHTS, ST_POISON,
                                      ST_TARGET_WRITE, ST_TARGET_READ, ST_ATOMIC_HOST})) begin
      packet_error(packet, "response status is not one a target gives");
    end
  endfunction

  // Requests held by a reset or failed target will never be answered
  function automatic void forget_target(int unsigned engine);
    bit [95:0] keys[$];
    foreach (open_targets[key]) begin
      if (open_targets[key] == int'(engine)) keys.push_back(key);
    end
    foreach (keys[k]) begin
      open_requests.delete(keys[k]);
      open_targets.delete(keys[k]);
      open_sessions.delete(keys[k]);
    end
  endfunction

  function automatic void forget_initiator(int unsigned engine);
    bit [31:0] keys[$];
    foreach (next_segment[key]) begin
      if (key[31:16] == engine) keys.push_back(key);
    end
    foreach (keys[k]) next_segment.delete(keys[k]);
  endfunction

  // First request sent, or last response delivered, between two nodes within a remote range
  function automatic longint first_request(int unsigned initiator, int unsigned target,
                                           addr_t addr, addr_t count);
    longint first = -1;
    foreach (requests_sent_at[k]) begin
      if (requests_sent_at[k].initiator == initiator && requests_sent_at[k].target == target &&
          requests_sent_at[k].remote >= addr && requests_sent_at[k].remote < addr + count &&
          (first < 0 || requests_sent_at[k].cycle < first)) begin
        first = requests_sent_at[k].cycle;
      end
    end
    return first;
  endfunction

  // First delivery of a request between two nodes within a remote range
  function automatic longint first_delivery(int unsigned initiator, int unsigned target,
                                            addr_t addr, addr_t count);
    longint first = -1;
    foreach (requests_delivered_at[k]) begin
      if (requests_delivered_at[k].initiator == initiator &&
          requests_delivered_at[k].target == target && requests_delivered_at[k].remote >= addr &&
          requests_delivered_at[k].remote < addr + count &&
          (first < 0 || requests_delivered_at[k].cycle < first)) begin
        first = requests_delivered_at[k].cycle;
      end
    end
    return first;
  endfunction

  function automatic longint last_response(int unsigned initiator, int unsigned target,
                                           addr_t addr, addr_t count);
    longint last = -1;
    foreach (responses_delivered_at[k]) begin
      if (responses_delivered_at[k].initiator == initiator &&
          responses_delivered_at[k].target == target && responses_delivered_at[k].remote >= addr &&
          responses_delivered_at[k].remote < addr + count &&
          longint'(responses_delivered_at[k].cycle) > last) begin
        last = responses_delivered_at[k].cycle;
      end
    end
    return last;
  endfunction

  // Count the requests between two nodes that start within a remote range
  function automatic int unsigned requests_within(int unsigned initiator, int unsigned target,
                                                  addr_t addr, addr_t count);
    int unsigned found = 0;
    foreach (requests_sent_at[k]) begin
      if (requests_sent_at[k].initiator == initiator && requests_sent_at[k].target == target &&
          requests_sent_at[k].remote >= addr && requests_sent_at[k].remote < addr + count) begin
        found++;
      end
    end
    return found;
  endfunction

  function automatic int unsigned requests_sent(int unsigned source, int unsigned destination);
    bit [31:0] key = {16'(source), 16'(destination)};
    return requests_between.exists(key) ? requests_between[key] : 0;
  endfunction

  function automatic void report_open(int unsigned limit);
    int unsigned shown = 0;
    foreach (open_requests[key]) begin
      if (shown < limit) begin
        trm_pkt_hdr_t hdr = open_requests[key];
        $display("  unanswered: %s from node%0d to node%0d tag %0d.%0d remote 0x%0h length %0d",
                 hdr.pkt_type.name(), hdr.src_node, hdr.dst_node, hdr.tag.tag, hdr.tag.gen,
                 hdr.remote_addr, hdr.length);
      end
      shown++;
    end
  endfunction
endclass

// Writes at phantom nodes, which land when the fabric has the whole request
tb_packet_time_t phantom_landings[$];
