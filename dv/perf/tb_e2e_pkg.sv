// Engine-to-engine measurements

package tb_e2e_pkg;
  import trm_pkg::*;
  import tb_trm_pkg::*;

  // Targets of the requirements
  localparam real BeatFillTarget = 0.95;
  localparam real InlinePutRateTarget = 0.48;

  // Host memory and fabric timing of every measurement
  localparam int unsigned HostLatency = 400;
  localparam int unsigned FabricDelay = 50;

  // Round trip of the inline-put rate, from the last request beat leaving the
  // initiator to its acknowledgement arriving
  localparam int unsigned RoundTrip = 2000;

  // Counts at the engines' ports, kept by the bench
  longint unsigned host_write_beats[NumEngines];
  longint unsigned request_beats[NumEngines];
  longint unsigned request_sent_cycle[NumEngines][bit [15:0]];
  longint unsigned round_trip_count[NumEngines];
  longint unsigned round_trip_sum[NumEngines];
  longint unsigned round_trip_min[NumEngines];
  longint unsigned round_trip_max[NumEngines];
  int unsigned sw_ready;

  function automatic void note_request_sent(int unsigned engine, trm_pkt_hdr_t header,
                                            longint unsigned when);
    request_sent_cycle[engine][16'(header.tag)] = when;
  endfunction

  function automatic void note_response_arrived(int unsigned engine, trm_pkt_hdr_t header,
                                                longint unsigned when);
    longint unsigned trip;
    if (header.pkt_type != PKT_ACK || !request_sent_cycle[engine].exists(16'(header.tag))) return;
    trip = when - request_sent_cycle[engine][16'(header.tag)];
    request_sent_cycle[engine].delete(16'(header.tag));
    if (round_trip_count[engine] == 0 || trip < round_trip_min[engine]) begin
      round_trip_min[engine] = trip;
    end
    if (trip > round_trip_max[engine]) round_trip_max[engine] = trip;
    round_trip_sum[engine] += trip;
    round_trip_count[engine]++;
  endfunction

  // Fixed host latency, no backpressure, and a fabric of fixed delay
  function automatic void set_measurement_knobs();
    int unsigned fabric_delay = FabricDelay;
    void'($value$plusargs("fabric_delay=%d", fabric_delay));
    knobs.aw_ready_percent = 100;
    knobs.w_ready_percent = 100;
    knobs.ar_ready_percent = 100;
    knobs.b_valid_percent = 100;
    knobs.r_valid_percent = 100;
    knobs.read_latency_min = HostLatency;
    knobs.read_latency_max = HostLatency;
    knobs.write_latency_min = HostLatency;
    knobs.write_latency_max = HostLatency;
    knobs.read_interleave_percent = 0;
    knobs.fabric_ready_percent = 100;
    knobs.fabric_valid_percent = 100;
    knobs.fabric_delay_min = fabric_delay;
    knobs.fabric_delay_max = fabric_delay;
    knobs.axil_gap_max = 0;
  endfunction

  class tb_e2e_test extends tb_test;
    // Queues of each initiator, with rings that hold every command of a run
    localparam int unsigned E2eQueues = 16;
    localparam int unsigned E2eRingLog2 = 11;
    localparam addr_t E2eRingArea = 64'h0000_0004_0000_0000;
    localparam int unsigned E2eCounter = TestCounters - 1;
    localparam int unsigned Warmup = 4000;
    localparam int unsigned Window = 10000;
    localparam int unsigned Step = 2000;

    tb_op posted[$];
    addr_t next_source[NumEngines];
    addr_t next_remote[NumEngines];
    addr_t next_local[NumEngines];

    function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
      super.new(ctrl, model);
      for (int engine = 0; engine < NumEngines; engine++) begin
        next_source[engine] = SourceArea;
        next_remote[engine] = TargetArea;
        next_local[engine]  = LocalArea;
      end
    endfunction

    virtual task automatic run_corner(string scenario, output bit found);
      found = 1'b1;
      case (scenario)
        "e2e_put_fill": put_fill();
        "e2e_get_fill": get_fill();
        "e2e_inline_put_rate": inline_put_rate();
        default: found = 1'b0;
      endcase
    endtask

    // Rings for the measurement queues, after the standard set-up's queues
    function automatic int unsigned queue_of(int unsigned index);
      return TestQueues + index;
    endfunction

    task automatic setup_queues(int unsigned engine);
      for (int unsigned index = 0; index < E2eQueues; index++) begin
        sw[engine].setup_queue(queue_of(index), E2eRingArea + index * AreaStride, E2eRingLog2, 0);
      end
    endtask

    // Aligned 4 KB puts and gets, each in a buffer of its own
    task automatic post_put(int unsigned engine, int unsigned queue, int unsigned target,
                            int unsigned length);
      trm_cmd_t cmd = command(OP_PUT, node_of(target), queue % TestEventQueues, -1, 1'b1);
      tb_op op;
      cmd.length = length;
      cmd.local_addr = next_source[engine];
      cmd.remote_addr = next_remote[target];
      cmd.rkey = sw[target].rkey(RegionMain);
      next_source[engine] += PageBytes;
      next_remote[target] += PageBytes;
      model.fill_random(engine, cmd.local_addr, length);
      model.fill_random(target, cmd.remote_addr, length);
      sw[engine].post(queue, cmd, op);
      posted.push_back(op);
    endtask

    task automatic post_get(int unsigned engine, int unsigned queue, int unsigned target,
                            int unsigned length);
      trm_cmd_t cmd = command(OP_GET, node_of(target), queue % TestEventQueues, -1, 1'b1);
      tb_op op;
      cmd.length = length;
      cmd.local_addr = next_local[engine];
      cmd.remote_addr = next_remote[target];
      cmd.rkey = sw[target].rkey(RegionMain);
      next_local[engine] += PageBytes;
      next_remote[target] += PageBytes;
      model.fill_random(target, cmd.remote_addr, length);
      model.fill_random(engine, cmd.local_addr, length);
      sw[engine].post(queue, cmd, op);
      posted.push_back(op);
    endtask

    task automatic ring_all(int unsigned engine);
      for (int unsigned index = 0; index < E2eQueues; index++) sw[engine].ring(queue_of(index));
    endtask

    // Start every initiator's doorbells together
    task automatic ring_engines(bit [NumEngines-1:0] which);
      running = 0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (which[engine]) begin
          automatic int index = engine;
          running++;
          fork
            begin
              ring_all(index);
              running--;
            end
          join_none
        end
      end
      wait_all();
    endtask

    function automatic int unsigned open_posted();
      int unsigned open = 0;
      foreach (posted[k]) begin
        if (!posted[k].completed) open++;
      end
      return open;
    endfunction

    // Fraction of cycles in which an engine's host write channel moved a beat,
    // over a window that starts after the warm-up and ends with work still queued
    task automatic measure_write_fill(int unsigned engine, string what, output real fill);
      longint unsigned first_beats;
      longint unsigned first_cycle;
      longint unsigned last_beats;
      longint unsigned last_cycle;
      wait_cycles(Warmup);
      first_beats = host_write_beats[engine];
      first_cycle = cycle;
      last_beats  = first_beats;
      last_cycle  = first_cycle;
      while (last_cycle < first_cycle + Window) begin
        wait_cycles(Step);
        tb_info($sformatf(
                "%s: %0.3f host write beats per cycle at node%0d, %0d operations open",
                what,
                real'(host_write_beats[engine] - last_beats) / real'(cycle - last_cycle),
                node_of(
                    engine
                ),
                open_posted()
                ));
        last_beats = host_write_beats[engine];
        last_cycle = cycle;
      end
      fill = real'(last_beats - first_beats) / real'(last_cycle - first_cycle);
      if (open_posted() * 4 < posted.size()) begin
        tb_error($sformatf("%s: the load ran low inside the window, so it is not steady state", what
                 ));
      end
    endtask

    // Print a figure with its target, and end the run at once below the target,
    // because the rest of the load would take long to drain
    task automatic judge(string what, real figure, real target, string unit);
      tb_info($sformatf("%s: %0.4f %s, target at least %0.2f", what, figure, unit, target));
      if (figure < target) begin
        tb_error($sformatf("%s %0.4f is below the target of %0.2f", what, figure, target));
        $display("FAIL %s %s below the target", name, what);
        $fatal(1, "measurement below the target");
      end
    endtask

    // 4 KB puts from 16 queues on each of three engines into the fourth
    task automatic put_fill();
      localparam int unsigned Target = 3;
      int unsigned per_queue = 8;
      real fill;
      void'($value$plusargs("per_queue=%d", per_queue));
      for (int engine = 0; engine < NumEngines; engine++) setup_queues(engine);
      for (int unsigned index = 0; index < per_queue; index++) begin
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (engine == Target) continue;
          for (int unsigned index = 0; index < E2eQueues; index++) begin
            post_put(engine, queue_of(index), Target, PageBytes);
          end
        end
      end
      tb_info($sformatf("posted %0d puts of 4 KB into node%0d", posted.size(), node_of(Target)));
      ring_engines('1 & ~(1 << Target));
      measure_write_fill(Target, "put fill", fill);
      judge($sformatf("target host write fill at node%0d", node_of(Target)), fill, BeatFillTarget,
            "of cycles");
      wait_done("puts into one engine");
    endtask

    // 4 KB gets from 16 queues on one engine to the other three
    task automatic get_fill();
      localparam int unsigned Initiator = 0;
      int unsigned per_queue = 20;
      real fill;
      void'($value$plusargs("per_queue=%d", per_queue));
      setup_queues(Initiator);
      for (int unsigned index = 0; index < per_queue; index++) begin
        for (int unsigned queue = 0; queue < E2eQueues; queue++) begin
          post_get(Initiator, queue_of(queue), 1 + (index + queue) % (NumEngines - 1), PageBytes);
        end
      end
      tb_info($sformatf("posted %0d gets of 4 KB at node%0d", posted.size(), node_of(Initiator)));
      ring_engines(1 << Initiator);
      measure_write_fill(Initiator, "get fill", fill);
      judge($sformatf("initiator local write fill at node%0d", node_of(Initiator)), fill,
            BeatFillTarget, "of cycles");
      wait_done("gets from one engine");
    endtask

    // Eight-byte inline puts from 16 queues to every other engine, with the
    // fabric delay set for a 2,000-cycle round trip
    task automatic inline_put_rate();
      localparam int unsigned Initiator = 0;
      int unsigned per_queue = 750;
      int unsigned destinations = NumEngines - 1;
      longint unsigned first_count;
      longint unsigned first_cycle;
      longint unsigned last_count;
      longint unsigned last_cycle;
      longint unsigned failures;
      real rate;
      real mean_trip;
      void'($value$plusargs("per_queue=%d", per_queue));
      setup_queues(Initiator);
      sw[Initiator].set_counter(E2eCounter, 0, 0);
      for (int unsigned index = 0; index < per_queue; index++) begin
        for (int unsigned queue = 0; queue < E2eQueues; queue++) begin
          int unsigned target = 1 + (index + queue) % destinations;
          trm_cmd_t cmd = command(
              OP_PUT_INLINE, node_of(target), queue % TestEventQueues, E2eCounter, 1'b0
          );
          tb_op op;
          cmd.length = 8;
          cmd.remote_addr = next_remote[target];
          next_remote[target] += LineBytes;
          cmd.rkey = sw[target].rkey(RegionMain);
          model.fill_random(target, cmd.remote_addr, 8);
          for (int unsigned k = 0; k < 8; k++) cmd.payload[8*k+:8] = 8'($urandom);
          sw[Initiator].post(queue_of(queue), cmd, op);
          posted.push_back(op);
        end
      end
      tb_info($sformatf(
              "posted %0d inline puts on %0d queues to %0d destinations",
              posted.size(),
              E2eQueues,
              destinations
              ));
      ring_engines(1 << Initiator);
      wait_cycles(Warmup + 2 * RoundTrip);
      sw[Initiator].read_counter(E2eCounter, first_count, failures);
      first_cycle = cycle;
      last_count  = first_count;
      last_cycle  = first_cycle;
      while (last_cycle < first_cycle + Window) begin
        longint unsigned count;
        wait_cycles(Step);
        sw[Initiator].read_counter(E2eCounter, count, failures);
        tb_info($sformatf(
                "inline-put rate: %0.3f completions per cycle, %0d failed",
                real'(count - last_count) / real'(cycle - last_cycle),
                failures
                ));
        last_count = count;
        last_cycle = cycle;
      end
      if (last_count >= longint'(posted.size()) * 9 / 10) begin
        tb_error("inline-put rate: the load ran low inside the window, so it is not steady state");
      end
      rate = real'(last_count - first_count) / real'(last_cycle - first_cycle);
      mean_trip = real'(round_trip_sum[Initiator]) / real'(round_trip_count[Initiator]);
      tb_info($sformatf(
              "inline-put round trip %0d to %0d cycles, mean %0.1f, target %0d",
              round_trip_min[Initiator],
              round_trip_max[Initiator],
              mean_trip,
              RoundTrip
              ));
      if (mean_trip < real'(RoundTrip) * 0.95 || mean_trip > real'(RoundTrip) * 1.05) begin
        tb_error($sformatf(
                 "inline-put round trip of %0.1f cycles is not the %0d of the definition",
                 mean_trip,
                 RoundTrip
                 ));
      end
      judge("inline-put rate", rate, InlinePutRateTarget, "operations per cycle");

      // The puts ask for no event, so their completions are counted
      while (last_count + failures < longint'(posted.size())) begin
        wait_cycles(Step);
        sw[Initiator].read_counter(E2eCounter, last_count, failures);
      end
      if (failures != 0) tb_error($sformatf("%0d inline puts failed", failures));
    endtask
  endclass

  tb_e2e_test test;
endpackage
