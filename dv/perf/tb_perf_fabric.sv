// Remote nodes emulated at the engine's fabric ports

module tb_perf_fabric
  import trm_pkg::*;
  import tb_trm_pkg::*;
  import tb_perf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests sent by the engine
    input  logic             req_tx_valid_i,
    output logic             req_tx_ready_o,
    input  logic [DataW-1:0] req_tx_data_i,
    input  logic [KeepW-1:0] req_tx_keep_i,
    input  logic             req_tx_last_i,
    input  logic [NodeW-1:0] req_tx_dest_i,
    input  logic             req_tx_poison_i,

    // Acknowledgements returned to the engine
    output logic             rsp_rx_valid_o,
    input  logic             rsp_rx_ready_i,
    output logic [DataW-1:0] rsp_rx_data_o,
    output logic [KeepW-1:0] rsp_rx_keep_o,
    output logic             rsp_rx_last_o,
    output logic [NodeW-1:0] rsp_rx_dest_o,
    output logic             rsp_rx_poison_o,

    // Requests delivered to the engine
    output logic             req_rx_valid_o,
    input  logic             req_rx_ready_i,
    output logic [DataW-1:0] req_rx_data_o,
    output logic [KeepW-1:0] req_rx_keep_o,
    output logic             req_rx_last_o,
    output logic [NodeW-1:0] req_rx_dest_o,
    output logic             req_rx_poison_o,

    // Responses sent by the engine
    input  logic             rsp_tx_valid_i,
    output logic             rsp_tx_ready_o,
    input  logic [DataW-1:0] rsp_tx_data_i,
    input  logic [KeepW-1:0] rsp_tx_keep_i,
    input  logic             rsp_tx_last_i,
    input  logic [NodeW-1:0] rsp_tx_dest_i,
    input  logic             rsp_tx_poison_i
);

  typedef struct {
    longint unsigned due;
    addr_t           remote;
    line_t           data;
  } ack_t;

  // Packet being received from the engine on each channel
  line_t request_data[$];
  strobe_t request_keep[$];
  bit request_poison[$];
  bit [NodeW-1:0] request_dest[$];
  line_t response_data[$];
  strobe_t response_keep[$];
  bit response_poison[$];
  bit [NodeW-1:0] response_dest[$];

  // Acknowledgements waiting for their time, in due order
  ack_t acks[$];
  addr_t ack_showing_remote;
  bit [PktTagW-1:0] ack_showing_tag;
  bit ack_showing;

  // Request sent at the emulator's transmit side
  bit atomic_showing;

  // Tags of requests that have not been acknowledged, with their remote address
  addr_t open_tags[bit [PktTagW-1:0]];
  longint unsigned last_beat_cycle[addr_t];

  function automatic void request_error(trm_pkt_hdr_t hdr, string message);
    tb_error($sformatf(
             "request to node %0d tag %0d.%0d remote 0x%0h length %0d: %s",
             hdr.dst_node,
             hdr.tag.tag,
             hdr.tag.gen,
             hdr.remote_addr,
             hdr.length,
             message
             ));
  endfunction

  // Payload of an ordinary put: each byte in the lane of its remote address
  function automatic void check_payload(trm_pkt_hdr_t hdr, perf_request_t request);
    int unsigned beats = lines_spanned(hdr.remote_addr, hdr.length);
    bit same_lanes = ((request.local_addr ^ hdr.remote_addr) & addr_t'(LineBytes - 1)) == 0;
    if (request_data.size() != beats + 1) begin
      request_error(hdr, $sformatf(
                    "%0d beats, the segment needs %0d payload beats", request_data.size(), beats));
      return;
    end
    for (int unsigned k = 0; k < beats; k++) begin
      addr_t   line = (hdr.remote_addr >> LineShift) + k;
      strobe_t keep = range_strobe(line, hdr.remote_addr, hdr.length);
      line_t   want = '0;
      if (same_lanes) begin
        line_t source = host_memory[0].read_line(
            (line << LineShift) - hdr.remote_addr + request.local_addr
        );
        for (int lane = 0; lane < LineBytes; lane++) begin
          if (keep[lane]) want[8*lane+:8] = source[8*lane+:8];
        end
      end else begin
        for (int lane = 0; lane < LineBytes; lane++) begin
          if (keep[lane]) begin
            want[8*lane+:8] = host_memory[
                0].read_byte((line << LineShift) + lane - hdr.remote_addr + request.local_addr);
          end
        end
      end
      if (request_keep[k+1] != keep) begin
        request_error(hdr, $sformatf(
                      "payload beat %0d has tkeep %h, expected %h", k, request_keep[k+1], keep));
      end else if (request_data[k+1] != want) begin
        request_error(hdr, $sformatf("payload beat %0d differs from the source data", k));
      end
    end
  endfunction

  // Inline data in the upper half of the header beat
  function automatic void check_inline(trm_pkt_hdr_t hdr, bit [255:0] upper,
                                       perf_request_t request);
    bit [255:0] want = '0;
    if (request_data.size() != 1) request_error(hdr, "inline put with payload beats");
    for (int unsigned k = 0; k < request.length; k++) begin
      want[8*((hdr.remote_addr+k)%InlineBytes)+:8] = request.payload[8*k+:8];
    end
    if (upper != want) begin
      request_error(hdr, $sformatf("inline data %h, expected %h", upper, want));
    end
  endfunction

  // Check a whole request against its command, then schedule its acknowledgement
  function automatic void finish_request();
    trm_pkt_hdr_t hdr = trm_pkt_hdr_t'(request_data[0][HdrW-1:0]);
    bit [255:0] upper = request_data[0][DataW-1:HdrW];
    trm_pkt_hdr_t want;
    trm_pkt_hdr_t answer;
    perf_request_t request;
    ack_t ack;

    requests_seen++;
    if (!expected_requests.exists(hdr.remote_addr)) begin
      request_error(hdr, "matches no posted command, or was sent twice");
      return;
    end
    request = expected_requests[hdr.remote_addr];
    expected_requests.delete(hdr.remote_addr);
    unsent[request.queue]--;

    // Header fields, with the tag taken as sent
    want = '{
        pkt_type: PKT_PUT,
        flags: '{last_segment: 1'b1, inline_data: request.inline_data, default: '0},
        src_node: 16'(EngineNode),
        dst_node: 16'(request.dest),
        tag: hdr.tag,
        remote_addr: hdr.remote_addr,
        rkey: request.rkey,
        length: 16'(request.length),
        atomic_op: '0,
        status: ST_OK,
        local_addr: '0
    };
    if (hdr != want) begin
      request_error(hdr, $sformatf("header %h, expected %h", hdr, want));
    end
    if (request_keep[0] != '1 || request_poison[0]) begin
      request_error(hdr, "header beat needs tkeep all ones and tuser zero");
    end
    foreach (request_dest[k]) begin
      if (request_dest[k] != request.dest) request_error(hdr, "tdest is not the destination");
      if (request_poison[k]) request_error(hdr, "poisoned beat from clean source data");
    end
    if (request.inline_data) check_inline(hdr, upper, request);
    else begin
      if (upper != '0) request_error(hdr, "upper half of an ordinary put header is not zero");
      check_payload(hdr, request);
    end

    // A tag is never reused before its acknowledgement
    if (open_tags.exists(hdr.tag.tag)) begin
      request_error(hdr, $sformatf(
                    "tag in use by the request to remote 0x%0h", open_tags[hdr.tag.tag]));
    end
    open_tags[hdr.tag.tag] = hdr.remote_addr;

    // Acknowledgement: fields copied, nodes swapped, status OK. Headers are built whole from
    // assignment patterns because Verilator 5.052 lost a field written member by member here.
    answer = '{
        pkt_type: PKT_ACK,
        flags: '0,
        src_node: hdr.dst_node,
        dst_node: hdr.src_node,
        tag: hdr.tag,
        remote_addr: hdr.remote_addr,
        rkey: '0,
        length: hdr.length,
        atomic_op: hdr.atomic_op,
        status: ST_OK,
        local_addr: hdr.local_addr
    };
    ack.due = perf_cycle + round_trip;
    ack.remote = hdr.remote_addr;
    ack.data = line_t'(answer);
    acks.push_back(ack);
    last_beat_cycle[hdr.remote_addr] = perf_cycle;
  endfunction

  // Atomic response: fields copied from the injected request, fetched value kept
  function automatic void finish_response();
    trm_pkt_hdr_t hdr = trm_pkt_hdr_t'(response_data[0][HdrW-1:0]);
    bit [255:0] upper = response_data[0][DataW-1:HdrW];
    bit [31:0] key = atomic_key(hdr.dst_node, hdr.tag);
    trm_pkt_hdr_t want;
    perf_atomic_t request;
    if (hdr.pkt_type != PKT_ATOMIC_RSP || !atomic_open.exists(key)) begin
      tb_error($sformatf(
               "response %s to node %0d tag %0d.%0d matches no injected atomic",
               hdr.pkt_type.name(),
               hdr.dst_node,
               hdr.tag.tag,
               hdr.tag.gen
               ));
      atomic_errors++;
      return;
    end
    request = atomic_open[key];
    atomic_open.delete(key);
    want = '{
        pkt_type: PKT_ATOMIC_RSP,
        flags: '0,
        src_node: request.header.dst_node,
        dst_node: request.header.src_node,
        tag: request.header.tag,
        remote_addr: request.header.remote_addr,
        rkey: '0,
        length: request.header.length,
        atomic_op: request.header.atomic_op,
        status: ST_OK,
        local_addr: request.header.local_addr
    };
    if (hdr != want || upper[255:64] != '0 || response_data.size() != 1 ||
        response_keep[0] != '1 || response_poison[0] || response_dest[0] != hdr.dst_node) begin
      tb_error($sformatf(
               "atomic response header %h, expected %h, %0d beats", hdr, want, response_data.size()
               ));
      atomic_errors++;
    end
    atomic_fetched.push_back(upper[63:0]);
    atomic_responses++;
  endfunction

  always @(posedge clk_i) begin
    perf_cycle++;
    if (!rst_ni) begin
      request_data.delete();
      request_keep.delete();
      request_poison.delete();
      request_dest.delete();
      response_data.delete();
      response_keep.delete();
      response_poison.delete();
      response_dest.delete();
      acks.delete();
      open_tags.delete();
      ack_showing = 1'b0;
      atomic_showing = 1'b0;
      req_tx_ready_o <= 1'b0;
      rsp_tx_ready_o <= 1'b0;
      rsp_rx_valid_o <= 1'b0;
      req_rx_valid_o <= 1'b0;
    end else begin
      if ($isunknown({req_tx_valid_i, rsp_rx_ready_i, req_rx_ready_i, rsp_tx_valid_i})) begin
        tb_error("a stream valid or ready of the engine is unknown");
      end

      // Collect request beats into packets
      if (req_tx_valid_i && req_tx_ready_o) begin
        if (request_data.size() == 0) begin
          automatic trm_pkt_hdr_t hdr = trm_pkt_hdr_t'(req_tx_data_i[HdrW-1:0]);
          header_cycle[hdr.remote_addr] = perf_cycle;
        end
        request_data.push_back(req_tx_data_i);
        request_keep.push_back(req_tx_keep_i);
        request_poison.push_back(req_tx_poison_i);
        request_dest.push_back(req_tx_dest_i);
        request_beats++;
        note_progress();
        if (req_tx_last_i) begin
          finish_request();
          request_data.delete();
          request_keep.delete();
          request_poison.delete();
          request_dest.delete();
        end
      end else begin
        request_idle_cycles++;
      end
      in_flight_sum += requests_in_flight();

      // Acknowledgements, each offered at its due cycle and held until accepted
      if (ack_showing && rsp_rx_ready_i) begin
        automatic longint unsigned trip = perf_cycle - last_beat_cycle[ack_showing_remote];
        ack_cycle[ack_showing_remote] = perf_cycle;
        last_beat_cycle.delete(ack_showing_remote);
        open_tags.delete(ack_showing_tag);
        if (trip < round_trip_min) round_trip_min = trip;
        if (trip > round_trip_max) round_trip_max = trip;
        acks_accepted++;
        ack_showing = 1'b0;
        note_progress();
      end else if (ack_showing) begin
        ack_stall_cycles++;
      end
      if (!ack_showing && acks.size() > 0 && acks[0].due <= perf_cycle + 1 && !acks_held) begin
        automatic ack_t ack = acks.pop_front();
        automatic trm_pkt_hdr_t hdr = trm_pkt_hdr_t'(ack.data[HdrW-1:0]);
        ack_showing = 1'b1;
        ack_showing_remote = ack.remote;
        ack_offer_cycle[ack.remote] = perf_cycle + 1;
        ack_showing_tag = hdr.tag.tag;
        rsp_rx_data_o   <= ack.data;
        rsp_rx_keep_o   <= '1;
        rsp_rx_last_o   <= 1'b1;
        rsp_rx_dest_o   <= 16'(EngineNode);
        rsp_rx_poison_o <= 1'b0;
      end
      rsp_rx_valid_o <= ack_showing;

      // Collect responses of the engine into packets
      if (rsp_tx_valid_i && rsp_tx_ready_o) begin
        response_data.push_back(rsp_tx_data_i);
        response_keep.push_back(rsp_tx_keep_i);
        response_poison.push_back(rsp_tx_poison_i);
        response_dest.push_back(rsp_tx_dest_i);
        note_progress();
        if (rsp_tx_last_i) begin
          finish_response();
          response_data.delete();
          response_keep.delete();
          response_poison.delete();
          response_dest.delete();
        end
      end

      // Inject atomic requests, one beat each, held until accepted
      if (atomic_showing && req_rx_ready_i) begin
        atomic_showing = 1'b0;
        note_progress();
      end
      if (!atomic_showing && atomic_to_send.size() > 0) begin
        automatic perf_atomic_t request = atomic_to_send.pop_front();
        atomic_open[atomic_key(request.header.src_node, request.header.tag)] = request;
        atomic_showing = 1'b1;
        req_rx_data_o   <= {request.upper, request.header};
        req_rx_keep_o   <= '1;
        req_rx_last_o   <= 1'b1;
        req_rx_dest_o   <= 16'(EngineNode);
        req_rx_poison_o <= 1'b0;
      end
      req_rx_valid_o <= atomic_showing;

      req_tx_ready_o <= 1'b1;
      rsp_tx_ready_o <= 1'b1;
    end
  end
endmodule
