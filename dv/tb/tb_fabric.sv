// Fabric transport joining the engines

module tb_fabric
  import trm_pkg::*;
  import tb_trm_pkg::*;
(
    input logic                  clk_i,
    input logic [NumEngines-1:0] rst_ni,

    // Request class, engine transmit and receive
    input  logic             req_tx_valid_i [NumEngines],
    output logic             req_tx_ready_o [NumEngines],
    input  logic [DataW-1:0] req_tx_data_i  [NumEngines],
    input  logic [KeepW-1:0] req_tx_keep_i  [NumEngines],
    input  logic             req_tx_last_i  [NumEngines],
    input  logic [NodeW-1:0] req_tx_dest_i  [NumEngines],
    input  logic             req_tx_poison_i[NumEngines],
    output logic             req_rx_valid_o [NumEngines],
    input  logic             req_rx_ready_i [NumEngines],
    output logic [DataW-1:0] req_rx_data_o  [NumEngines],
    output logic [KeepW-1:0] req_rx_keep_o  [NumEngines],
    output logic             req_rx_last_o  [NumEngines],
    output logic [NodeW-1:0] req_rx_dest_o  [NumEngines],
    output logic             req_rx_poison_o[NumEngines],

    // Response class, engine transmit and receive
    input  logic             rsp_tx_valid_i [NumEngines],
    output logic             rsp_tx_ready_o [NumEngines],
    input  logic [DataW-1:0] rsp_tx_data_i  [NumEngines],
    input  logic [KeepW-1:0] rsp_tx_keep_i  [NumEngines],
    input  logic             rsp_tx_last_i  [NumEngines],
    input  logic [NodeW-1:0] rsp_tx_dest_i  [NumEngines],
    input  logic             rsp_tx_poison_i[NumEngines],
    output logic             rsp_rx_valid_o [NumEngines],
    input  logic             rsp_rx_ready_i [NumEngines],
    output logic [DataW-1:0] rsp_rx_data_o  [NumEngines],
    output logic [KeepW-1:0] rsp_rx_keep_o  [NumEngines],
    output logic             rsp_rx_last_o  [NumEngines],
    output logic [NodeW-1:0] rsp_rx_dest_o  [NumEngines],
    output logic             rsp_rx_poison_o[NumEngines],

    // Failure notices
    output logic             fail_valid_o[NumEngines],
    input  logic             fail_ready_i[NumEngines],
    output logic [NodeW-1:0] fail_node_o [NumEngines]
);

  // Both classes side by side
  logic tx_valid[NumClasses][NumEngines];
  logic tx_ready[NumClasses][NumEngines];
  logic [DataW-1:0] tx_data[NumClasses][NumEngines];
  logic [KeepW-1:0] tx_keep[NumClasses][NumEngines];
  logic tx_last[NumClasses][NumEngines];
  logic [NodeW-1:0] tx_dest[NumClasses][NumEngines];
  logic tx_poison[NumClasses][NumEngines];
  logic rx_valid[NumClasses][NumEngines];
  logic rx_ready[NumClasses][NumEngines];
  logic [DataW-1:0] rx_data[NumClasses][NumEngines];
  logic [KeepW-1:0] rx_keep[NumClasses][NumEngines];
  logic rx_last[NumClasses][NumEngines];
  logic [NodeW-1:0] rx_dest[NumClasses][NumEngines];
  logic rx_poison[NumClasses][NumEngines];

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_ports
    assign tx_valid[ClassRequest][engine] = req_tx_valid_i[engine];
    assign tx_data[ClassRequest][engine] = req_tx_data_i[engine];
    assign tx_keep[ClassRequest][engine] = req_tx_keep_i[engine];
    assign tx_last[ClassRequest][engine] = req_tx_last_i[engine];
    assign tx_dest[ClassRequest][engine] = req_tx_dest_i[engine];
    assign tx_poison[ClassRequest][engine] = req_tx_poison_i[engine];
    assign req_tx_ready_o[engine] = tx_ready[ClassRequest][engine];
    assign tx_valid[ClassResponse][engine] = rsp_tx_valid_i[engine];
    assign tx_data[ClassResponse][engine] = rsp_tx_data_i[engine];
    assign tx_keep[ClassResponse][engine] = rsp_tx_keep_i[engine];
    assign tx_last[ClassResponse][engine] = rsp_tx_last_i[engine];
    assign tx_dest[ClassResponse][engine] = rsp_tx_dest_i[engine];
    assign tx_poison[ClassResponse][engine] = rsp_tx_poison_i[engine];
    assign rsp_tx_ready_o[engine] = tx_ready[ClassResponse][engine];

    assign req_rx_valid_o[engine] = rx_valid[ClassRequest][engine];
    assign req_rx_data_o[engine] = rx_data[ClassRequest][engine];
    assign req_rx_keep_o[engine] = rx_keep[ClassRequest][engine];
    assign req_rx_last_o[engine] = rx_last[ClassRequest][engine];
    assign req_rx_dest_o[engine] = rx_dest[ClassRequest][engine];
    assign req_rx_poison_o[engine] = rx_poison[ClassRequest][engine];
    assign rx_ready[ClassRequest][engine] = req_rx_ready_i[engine];
    assign rsp_rx_valid_o[engine] = rx_valid[ClassResponse][engine];
    assign rsp_rx_data_o[engine] = rx_data[ClassResponse][engine];
    assign rsp_rx_keep_o[engine] = rx_keep[ClassResponse][engine];
    assign rsp_rx_last_o[engine] = rx_last[ClassResponse][engine];
    assign rsp_rx_dest_o[engine] = rx_dest[ClassResponse][engine];
    assign rsp_rx_poison_o[engine] = rx_poison[ClassResponse][engine];
    assign rx_ready[ClassResponse][engine] = rsp_rx_ready_i[engine];
  end

  tb_packet incoming[NumClasses][NumEngines];
  tb_packet outgoing[NumClasses][NumEngines];
  int unsigned outgoing_beat[NumClasses][NumEngines];
  tb_packet pending[NumClasses][NumEngines][$];
  int unsigned session[NumEngines];
  bit in_reset[NumEngines];
  int unsigned fail_notices[NumEngines][$];
  int unsigned next_serial;
  bit trace;

  initial begin
    trace   = $test$plusargs("fabric_trace");
    monitor = new();
    for (int engine = 0; engine < NumEngines; engine++) begin
      in_reset[engine] = 1'b1;
      session[engine]  = 0;
    end
  end

  // Tell every live engine that a node failed
  function automatic void notify_failed(int unsigned failed_engine);
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine != int'(failed_engine) && !in_reset[engine] && !engine_failed[engine]) begin
        fail_notices[engine].push_back(node_of(failed_engine));
      end
    end
  endfunction

  // Drop what is queued to or from an engine
  function automatic void purge(int unsigned engine);
    for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
      for (int target = 0; target < NumEngines; target++) begin
        tb_packet kept[$];
        for (int k = 0; k < pending[traffic_class][target].size(); k++) begin
          tb_packet packet = pending[traffic_class][target][k];
          if (packet.source == engine || packet.destination == int'(engine)) fabric_dropped++;
          else kept.push_back(packet);
        end
        pending[traffic_class][target] = kept;
      end
    end
    monitor.forget_target(engine);
    monitor.forget_initiator(engine);
  endfunction

  function automatic bit stale(tb_packet packet);
    return packet.source_session != session[packet.source] ||
           packet.destination_session != session[packet.destination] ||
           engine_failed[packet.source] || engine_failed[packet.destination] ||
           in_reset[packet.source] || in_reset[packet.destination];
  endfunction

  // Route a whole packet, or drop it when either end has failed
  function automatic void route(tb_packet packet);
    int destination = engine_of(packet.dest[0]);
    if (destination < 0 && packet.traffic_class == ClassRequest && phantom_delay_min.exists(
            packet.dest[0]
        )) begin
      answer_phantom(packet);
      return;
    end
    if (destination < 0) begin
      tb_error($sformatf(
               "fabric: node%0d sent a packet to node %0d, which does not exist",
               node_of(
                   packet.source
               ),
               packet.dest[0]
               ));
      return;
    end
    packet.destination = destination;
    if (engine_failed[packet.source]) begin
      fabric_dropped++;
      return;
    end
    packet.request_session = -1;
    if (trace)
      tb_info($sformatf("fabric: sent %s, %0d beats", packet.describe(), packet.data.size()));
    monitor.on_sent(packet);
    if (fabric_hook != null) fabric_hook.edit(packet);
    packet.source_session = session[packet.source];
    packet.destination_session = session[destination];

    // A response belongs to the session of the request it answers
    if (packet.request_session >= 0) begin
      packet.destination_session = packet.request_session;
    end
    packet.due = cycle + random_range(knobs.fabric_delay_min, knobs.fabric_delay_max);
    if (stale(packet)) begin
      fabric_dropped++;
      return;
    end
    pending[packet.traffic_class][destination].push_back(packet);
  endfunction

  // Acknowledge a put to a phantom node, after that node's own delay
  function automatic void answer_phantom(tb_packet packet);
    trm_pkt_hdr_t hdr = packet.header();
    trm_pkt_hdr_t answer = '0;
    tb_packet response = new();
    int unsigned node = packet.dest[0];
    if (engine_failed[packet.source]) begin
      fabric_dropped++;
      return;
    end
    monitor.on_sent(packet);
    if (hdr.pkt_type != PKT_PUT) begin
      tb_error($sformatf(
               "fabric: phantom node %0d got %s, it answers puts only", node, packet.describe()));
      return;
    end
    phantom_landings.push_back('{hdr.src_node, hdr.dst_node, hdr.remote_addr, cycle});

    // Build the acknowledgement as a target would
    answer.pkt_type = PKT_ACK;
    answer.src_node = hdr.dst_node;
    answer.dst_node = hdr.src_node;
    answer.tag = hdr.tag;
    answer.remote_addr = hdr.remote_addr;
    answer.length = hdr.length;
    answer.atomic_op = hdr.atomic_op;
    answer.local_addr = hdr.local_addr;
    answer.status = ST_OK;
    response.data.push_back('0);
    response.data[0][HdrW-1:0] = answer;
    response.keep.push_back('1);
    response.poison.push_back(1'b0);
    response.dest.push_back(hdr.src_node);
    response.serial = next_serial++;
    response.source = packet.source;
    response.destination = packet.source;
    response.traffic_class = ClassResponse;
    response.source_session = session[packet.source];
    response.destination_session = session[packet.source];
    response.request_session = -1;
    response.due = cycle + random_range(phantom_delay_min[node], phantom_delay_max[node]);
    pending[ClassResponse][packet.source].push_back(response);
  endfunction

  // Pick any due packet for an engine, so packets overtake each other
  function automatic tb_packet pick(int unsigned traffic_class, int unsigned engine);
    int choices[$];
    tb_packet kept[$];
    tb_packet packet;
    for (int k = 0; k < pending[traffic_class][engine].size(); k++) begin
      if (!stale(pending[traffic_class][engine][k]))
        kept.push_back(pending[traffic_class][engine][k]);
      else fabric_dropped++;
    end
    pending[traffic_class][engine] = kept;

    // A test may hold every response to one engine, so that they arrive together
    if (traffic_class == ClassResponse && knobs.responses_held &&
        knobs.response_hold_engine == int'(engine)) begin
      return null;
    end
    foreach (kept[k]) begin
      if (kept[k].due <= cycle) choices.push_back(k);
    end
    if (choices.size() == 0) return null;
    begin
      int choice = choices[$urandom_range(choices.size()-1, 0)];
      packet = pending[traffic_class][engine][choice];
      pending[traffic_class][engine].delete(choice);
    end
    return packet;
  endfunction

  // Engine transmit rules: valid and beat hold until ready, control bits known
  logic held_waiting[NumClasses][NumEngines];
  logic [DataW+KeepW+NodeW+1:0] held_beat[NumClasses][NumEngines];

  function automatic void check_transmit(int unsigned traffic_class, int unsigned engine);
    logic [DataW+KeepW+NodeW+1:0] beat = {
      tx_data[traffic_class][engine],
      tx_keep[traffic_class][engine],
      tx_last[traffic_class][engine],
      tx_dest[traffic_class][engine],
      tx_poison[traffic_class][engine]
    };
    string stream = (traffic_class == ClassRequest) ? "request" : "response";
    if (!rst_ni[engine]) begin
      held_waiting[traffic_class][engine] = 1'b0;
      return;
    end
    if (held_waiting[traffic_class][engine] &&
        !(tx_valid[traffic_class][engine] === 1'b1 && beat === held_beat[traffic_class][engine])) begin
      tb_error($sformatf("node%0d %s stream changed before tready", node_of(engine), stream));
    end
    if ($isunknown(
            tx_valid[traffic_class][engine]
        ) || $isunknown(
            rx_ready[traffic_class][engine]
        )) begin
      tb_error($sformatf("node%0d %s stream valid or ready is unknown", node_of(engine), stream));
    end else if (tx_valid[traffic_class][engine] && $isunknown(
            {tx_keep[traffic_class][engine], tx_last[traffic_class][engine],
                             tx_dest[traffic_class][engine], tx_poison[traffic_class][engine]}
        )) begin
      tb_error($sformatf("node%0d %s stream beat has unknown control bits", node_of(engine), stream
               ));
    end
    held_waiting[traffic_class][engine] = tx_valid[traffic_class][engine] === 1'b1 &&
                                          tx_ready[traffic_class][engine] !== 1'b1;
    held_beat[traffic_class][engine] = beat;
  endfunction

  always @(posedge clk_i) begin
    // Engine resets: drop the engine's streams and its previous session
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (!rst_ni[engine] && !in_reset[engine]) begin
        in_reset[engine] = 1'b1;
        session[engine]++;
        tb_info($sformatf(
                "fabric: node%0d is in reset, reporting it failed to the others", node_of(engine)));
        notify_failed(engine);
        if (model != null) model.engine_reset(engine);
        purge(engine);
      end
      if (!rst_ni[engine]) begin
        fail_notices[engine].delete();
        for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
          incoming[traffic_class][engine] = null;
          outgoing[traffic_class][engine] = null;
        end
      end else if (in_reset[engine]) begin
        in_reset[engine] = 1'b0;
      end
    end

    // Node failures asked for by the test
    while (fabric_fail_requests.size() > 0) begin
      automatic int engine = fabric_fail_requests.pop_front();
      if (!engine_failed[engine]) begin
        engine_failed[engine] = 1'b1;
        tb_info($sformatf("fabric: node%0d failed", node_of(engine)));
        notify_failed(engine);
        purge(engine);
        for (int other = 0; other < NumEngines; other++) begin
          if (other != engine && model != null) model.declare_failed(other, engine, 1'b0);
        end
      end
    end

    // Failures of nodes that no engine of the fabric holds
    while (fabric_outside_failures.size() > 0) begin
      automatic int unsigned node = fabric_outside_failures.pop_front();
      tb_info($sformatf("fabric: node %0d outside the fabric failed", node));
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (!in_reset[engine] && !engine_failed[engine]) fail_notices[engine].push_back(node);
      end
    end

    for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        check_transmit(traffic_class, engine);

        // Collect beats from the engine into whole packets
        if (rst_ni[engine] && tx_valid[traffic_class][engine] && tx_ready[traffic_class][engine]) begin
          if (incoming[traffic_class][engine] == null) begin
            incoming[traffic_class][engine] = new();
            incoming[traffic_class][engine].serial = next_serial++;
            incoming[traffic_class][engine].source = engine;
            incoming[traffic_class][engine].traffic_class = traffic_class;
          end
          incoming[traffic_class][engine].data.push_back(tx_data[traffic_class][engine]);
          incoming[traffic_class][engine].keep.push_back(tx_keep[traffic_class][engine]);
          incoming[traffic_class][engine].poison.push_back(tx_poison[traffic_class][engine]);
          incoming[traffic_class][engine].dest.push_back(tx_dest[traffic_class][engine]);
          if (tx_last[traffic_class][engine]) begin
            route(incoming[traffic_class][engine]);
            incoming[traffic_class][engine] = null;
          end
        end

        // Deliver beats to the engine, whole packets one at a time
        if (rx_valid[traffic_class][engine] && rx_ready[traffic_class][engine] &&
            outgoing[traffic_class][engine] != null) begin
          outgoing_beat[traffic_class][engine]++;

          // A target may answer once it has the header, before the payload is in. A failed node
          // still takes the packet that was on its port, but its answer is dropped.
          if (outgoing_beat[traffic_class][engine] == 1 && !engine_failed[engine]) begin
            monitor.on_delivered(outgoing[traffic_class][engine]);
          end
          if (outgoing_beat[traffic_class][engine] == outgoing[traffic_class][engine].data.size()) begin
            outgoing[traffic_class][engine] = null;
            fabric_delivered++;
            note_progress();
          end
        end
        if (outgoing[traffic_class][engine] == null && rst_ni[engine]) begin
          outgoing[traffic_class][engine] = pick(traffic_class, engine);
          outgoing_beat[traffic_class][engine] = 0;
        end
        if (outgoing[traffic_class][engine] != null &&
            (rx_valid[traffic_class][engine] && !rx_ready[traffic_class][engine] ||
             chance(
                knobs.fabric_valid_percent
            ))) begin
          automatic tb_packet packet = outgoing[traffic_class][engine];
          automatic int unsigned beat = outgoing_beat[traffic_class][engine];
          rx_valid[traffic_class][engine]  <= 1'b1;
          rx_data[traffic_class][engine]   <= packet.data[beat];
          rx_keep[traffic_class][engine]   <= packet.keep[beat];
          rx_last[traffic_class][engine]   <= (beat + 1 == packet.data.size());
          rx_dest[traffic_class][engine]   <= packet.dest[beat];
          rx_poison[traffic_class][engine] <= packet.poison[beat];
        end else begin
          rx_valid[traffic_class][engine] <= 1'b0;
        end

        tx_ready[traffic_class][engine] <= rst_ni[engine] && chance(knobs.fabric_ready_percent);
      end
    end

    // Failure notices, each held until accepted
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (fail_valid_o[engine] && fail_ready_i[engine] && fail_notices[engine].size() > 0) begin
        automatic int unsigned node = fail_notices[engine].pop_front();
        fail_notices_accepted[engine]++;
        tb_info($sformatf(
                "fabric: node%0d accepted the failure notice of node %0d", node_of(engine), node));
        if (model != null && engine_of(node) >= 0) begin
          model.declare_failed(engine, engine_of(node), 1'b1);
        end else if (model != null) begin
          model.declare_outside_failed(engine, node);
        end
        note_progress();
      end
      fail_valid_o[engine] <= rst_ni[engine] && fail_notices[engine].size() > 0;
      fail_node_o[engine]  <= (fail_notices[engine].size() > 0) ? 16'(fail_notices[engine][0]) : '0;
    end

    fabric_queued = 0;
    for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        fabric_queued += pending[traffic_class][engine].size();
        delivering_beat[traffic_class][engine] = outgoing_beat[traffic_class][engine];
        delivering_length[traffic_class][engine] = (outgoing[traffic_class][engine] == null) ?
            0 : outgoing[traffic_class][engine].data.size();
      end
    end
  end

endmodule
