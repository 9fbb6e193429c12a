// Emulated initiators of the power testbench

module tb_power_target
  import trm_pkg::*;
  import tb_trm_pkg::*;
  import tb_perf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requests into the engine
    output logic             req_valid_o,
    input  logic             req_ready_i,
    output logic [DataW-1:0] req_data_o,
    output logic [KeepW-1:0] req_keep_o,
    output logic             req_last_o,
    output logic [NodeW-1:0] req_dest_o,
    output logic             req_poison_o,

    // responses of the engine
    input  logic             rsp_valid_i,
    output logic             rsp_ready_o,
    input  logic [DataW-1:0] rsp_data_i,
    input  logic [KeepW-1:0] rsp_keep_i,
    input  logic             rsp_last_i,
    input  logic [NodeW-1:0] rsp_dest_i,
    input  logic             rsp_poison_i
);

  localparam int unsigned PageLines = PageBytes / LineBytes;

  // A request waiting for its response, with the data that the response or
  // the host memory must then hold
  typedef struct {
    trm_pkt_hdr_t header;
    line_t        lines[];
  } open_t;

  // Beats to send, in order
  line_t send_data[$];
  bit send_last[$];

  // Requests by source node and tag, and the puts acknowledged so far
  open_t open_requests[bit [31:0]];
  open_t acked_puts[$];
  int unsigned next_tag[bit [15:0]];

  // Fetched values seen for each atomic word
  bit seen_value[addr_t][longint unsigned];
  int unsigned word_uses[addr_t];
  longint unsigned word_start[addr_t];

  // Response being received
  line_t response_data[$];
  trm_pkt_hdr_t response_header;
  bit response_bad_beat;

  // Totals, for the window report
  longint unsigned beats_sent;
  longint unsigned requests_sent;
  longint unsigned response_beats;
  longint unsigned puts_acked;
  longint unsigned gets_answered;
  longint unsigned atomics_answered;
  int unsigned requests_queued;
  bit beat_showing;

  function automatic bit [31:0] request_key(bit [15:0] node, trm_pkt_tag_t tag);
    return {node, 16'(tag)};
  endfunction

  function automatic trm_pkt_tag_t take_tag(bit [15:0] node);
    trm_pkt_tag_t tag;
    if (!next_tag.exists(node)) next_tag[node] = 0;
    if (next_tag[node] >= (1 << PktTagW)) begin
      tb_error($sformatf("power target: node %0d ran out of tags", node));
    end
    tag.gen = '0;
    tag.tag = PktTagW'(next_tag[node]);
    next_tag[node]++;
    return tag;
  endfunction

  function automatic trm_pkt_hdr_t request_header(
      trm_pkt_type_e kind, bit [15:0] node, trm_rkey_t rkey, addr_t remote, int unsigned length);
    return
    '{
        pkt_type: kind,
        flags: '{last_segment: 1'b1, default: '0},
        src_node: node,
        dst_node: 16'(EngineNode),
        tag: take_tag(node),
        remote_addr: remote,
        rkey: rkey,
        length: 16'(length),
        atomic_op: '0,
        status: ST_OK,
        local_addr: '0
    }
    ;
  endfunction

  function automatic void enqueue(open_t request, bit [255:0] upper);
    open_requests[request_key(request.header.src_node, request.header.tag)] = request;
    send_data.push_back({upper, request.header});
    send_last.push_back(request.header.pkt_type != PKT_PUT);
    if (request.header.pkt_type == PKT_PUT) begin
      foreach (request.lines[k]) begin
        send_data.push_back(request.lines[k]);
        send_last.push_back(k == request.lines.size() - 1);
      end
    end
    requests_queued++;
  endfunction

  // Put of one page of random data
  function automatic void queue_put(bit [15:0] node, trm_rkey_t rkey, addr_t remote);
    open_t request;
    request.header = request_header(PKT_PUT, node, rkey, remote, PageBytes);
    request.lines  = new[PageLines];
    foreach (request.lines[k]) begin
      for (int unsigned word = 0; word < DataW / 32; word++)
      request.lines[k][32*word+:32] = $urandom;
    end
    enqueue(request, '0);
  endfunction

  // Get of one page whose contents are known and never written
  function automatic void queue_get(bit [15:0] node, trm_rkey_t rkey, addr_t remote,
                                    addr_t local_addr);
    open_t request;
    request.header = request_header(PKT_GET, node, rkey, remote, PageBytes);
    request.header.local_addr = local_addr;
    request.lines = new[PageLines];
    foreach (request.lines[k]) begin
      request.lines[k] = host_memory[0].read_line(remote + k * LineBytes);
    end
    enqueue(request, '0);
  endfunction

  // Fetching 64-bit add of one to a word, whose value is known before the first
  function automatic void queue_atomic(bit [15:0] node, trm_rkey_t rkey, addr_t word);
    open_t request;
    trm_atomic_op_t operation = '0;
    operation.op = AOP_ADD;
    operation.wide = 1'b1;
    operation.fetch = 1'b1;
    request.header = request_header(PKT_ATOMIC, node, rkey, word, 8);
    request.header.atomic_op = operation;
    if (!word_uses.exists(word)) begin
      word_uses[word]  = 0;
      word_start[word] = host_memory[0].read_word(word, 8);
    end
    word_uses[word]++;
    enqueue(request, {192'd0, 64'd1});
  endfunction

  function automatic void response_error(trm_pkt_hdr_t hdr, string message);
    tb_error($sformatf(
             "power target: %s to node %0d tag %0d: %s",
             hdr.pkt_type.name(),
             hdr.dst_node,
             hdr.tag.tag,
             message
             ));
  endfunction

  // Match a whole response to its request
  function automatic void finish_response();
    trm_pkt_hdr_t hdr = trm_pkt_hdr_t'(response_data[0][HdrW-1:0]);
    bit [255:0] upper = response_data[0][DataW-1:HdrW];
    bit [31:0] key = request_key(hdr.dst_node, hdr.tag);
    trm_pkt_hdr_t want;
    trm_pkt_type_e answer;
    open_t request;
    int unsigned data_beats;

    if (!open_requests.exists(key)) begin
      response_error(hdr, "matches no open request");
      return;
    end
    request = open_requests[key];
    open_requests.delete(key);
    case (request.header.pkt_type)
      PKT_PUT: answer = PKT_ACK;
      PKT_GET: answer = PKT_GET_RSP;
      default: answer = PKT_ATOMIC_RSP;
    endcase
    want = '{
        pkt_type: answer,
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
    if (hdr != want) response_error(hdr, $sformatf("header %h, expected %h", hdr, want));
    if (response_bad_beat)
      response_error(hdr, "a beat has partial tkeep, tuser set or a wrong tdest");
    data_beats = (answer == PKT_GET_RSP) ? PageLines : 0;
    if (response_data.size() != data_beats + 1) begin
      response_error(hdr, $sformatf("%0d beats, expected %0d", response_data.size(), data_beats + 1
                     ));
      return;
    end

    case (answer)
      PKT_ACK: begin
        puts_acked++;
        acked_puts.push_back(request);
      end
      PKT_GET_RSP: begin
        for (int unsigned k = 0; k < PageLines; k++) begin
          if (response_data[k+1] != request.lines[k]) begin
            response_error(hdr, $sformatf("data beat %0d differs from the host memory", k));
            break;
          end
        end
        gets_answered++;
      end
      default: begin
        // Every fetched value of a word is new and within the adds sent to it
        addr_t word = request.header.remote_addr;
        longint unsigned value = upper[63:0];
        if (upper[255:64] != '0) response_error(hdr, "upper bytes of the response are not zero");
        if (value < word_start[word] || value >= word_start[word] + word_uses[word]) begin
          response_error(hdr, $sformatf(
                         "fetched 0x%0h, expected 0x%0h to 0x%0h",
                         value,
                         word_start[word],
                         word_start[word] + word_uses[word] - 1
                         ));
        end else if (seen_value.exists(word) && seen_value[word].exists(value)) begin
          response_error(hdr, $sformatf("fetched 0x%0h a second time", value));
        end
        seen_value[word][value] = 1'b1;
        atomics_answered++;
      end
    endcase
  endfunction

  // Check that every acknowledged put is in the host memory
  function automatic void check_puts();
    int unsigned wrong = 0;
    foreach (acked_puts[p]) begin
      for (int unsigned k = 0; k < PageLines; k++) begin
        addr_t line = acked_puts[p].header.remote_addr + k * LineBytes;
        if (host_memory[0].read_line(line) != acked_puts[p].lines[k]) begin
          if (wrong < 4) begin
            tb_error($sformatf("power target: acknowledged put line 0x%0h differs", line));
          end
          wrong++;
        end
      end
    end
    tb_info($sformatf(
            "%0d acknowledged puts checked in the host memory, %0d lines differ",
            acked_puts.size(),
            wrong
            ));
  endfunction

  function automatic int unsigned unsent_requests();
    return requests_queued - int'(requests_sent);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_showing = 1'b0;
      response_data.delete();
      response_bad_beat = 1'b0;
      req_valid_o <= 1'b0;
      rsp_ready_o <= 1'b0;
    end else begin
      if ($isunknown({req_ready_i, rsp_valid_i})) begin
        tb_error("power target: a stream valid or ready of the engine is unknown");
      end

      // Send beats back to back, each held until taken
      if (beat_showing && req_ready_i) begin
        beat_showing = 1'b0;
        beats_sent++;
        if (req_last_o) requests_sent++;
        note_progress();
      end
      if (!beat_showing && send_data.size() > 0) begin
        beat_showing = 1'b1;
        req_data_o   <= send_data.pop_front();
        req_last_o   <= send_last.pop_front();
        req_keep_o   <= '1;
        req_dest_o   <= 16'(EngineNode);
        req_poison_o <= 1'b0;
      end
      req_valid_o <= beat_showing;

      // Collect responses into packets
      if (rsp_valid_i && rsp_ready_o) begin
        if (response_data.size() == 0) response_bad_beat = 1'b0;
        response_data.push_back(rsp_data_i);
        if (rsp_keep_i != '1 || rsp_poison_i) response_bad_beat = 1'b1;
        response_header = trm_pkt_hdr_t'(response_data[0][HdrW-1:0]);
        if (rsp_dest_i != response_header.dst_node) response_bad_beat = 1'b1;
        response_beats++;
        note_progress();
        if (rsp_last_i) begin
          finish_response();
          response_data.delete();
        end
      end
      rsp_ready_o <= 1'b1;
    end
  end

endmodule
