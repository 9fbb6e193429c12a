// Payload hold tests

class tb_hold_test extends tb_fault_test;
  // Roles of the engines
  localparam int unsigned HomeEngine = 0;
  localparam int unsigned RemoteEngine = 1;

  // Traffic of each engine, on queues 0 to 2
  localparam int unsigned HomeRounds = 12;
  localparam int unsigned RemoteRounds = 6;
  localparam int unsigned HoldWords = 4;
  localparam int unsigned MaxLength = 12000;
  localparam int unsigned MaxGap = 300;

  addr_t hold_words[NumEngines][$];

  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    found = 1'b1;
    case (scenario)
      "invalid_beats_hold": invalid_beats_hold();
      default: super.run_corner(scenario, found);
    endcase
  endtask

  // Put, get or atomic on one queue, counted in the queue's own counter
  task automatic hold_operation(int unsigned engine, int unsigned queue, int unsigned target);
    tb_op op;
    int unsigned pick = random_range(0, 99);
    if (pick < 40) begin
      put(engine, queue, target, random_length(MaxLength), op, int'(queue), chance(80));
    end else if (pick < 75) begin
      get(engine, queue, target, random_length(MaxLength), op, int'(queue), chance(80));
    end else begin
      int unsigned index = random_range(0, HoldWords - 1);

      // Keep one width per word, so that no narrow atomic overlaps a wide one
      atomic(engine, queue, target, hold_words[target][index], trm_aop_e'(random_range(0, 9)),
             index % 2 == 0, chance(75), {$urandom, $urandom}, {$urandom, $urandom}, op,
             int'(queue));
    end
  endtask

  // Rounds of three operations with idle gaps between them, so that every stream stops often
  task automatic hold_traffic(int unsigned engine, int unsigned rounds, bit mixed_targets);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned queue = 0; queue < 3; queue++) begin
        int unsigned target = HomeEngine;
        if (mixed_targets && chance(50)) target = RemoteEngine;
        hold_operation(engine, queue, target);
        if (chance(50)) sw[engine].ring(queue);
      end
      wait_cycles(random_range(0, MaxGap));
    end
    for (int unsigned queue = 0; queue < 3; queue++) sw[engine].ring(queue);
    tb_info($sformatf("node%0d: %0d rounds posted", node_of(engine), rounds));
  endtask

  // Puts, gets and atomics of one node to itself and a remote node, while the other nodes send
  // it requests, with every output payload checked to hold while its valid is low
  task automatic invalid_beats_hold();
    if (!hold_check_enabled) begin
      tb_error("the hold monitor is off, so this test needs +hold_check");
      return;
    end

    // Set up atomic words on both targets and drop stale cache lines
    foreach (hold_words[engine]) hold_words[engine].delete();
    for (int unsigned index = 0; index < HoldWords; index++) begin
      hold_words[HomeEngine].push_back(atomic_word(HomeEngine, {$urandom, $urandom}));
      hold_words[RemoteEngine].push_back(atomic_word(RemoteEngine, {$urandom, $urandom}));
    end
    invalidate_atomic_cache(HomeEngine);
    invalidate_atomic_cache(RemoteEngine);

    // Run the home node and the remote initiators together
    running = 0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      automatic int index = engine;
      running++;
      fork
        begin
          if (index == HomeEngine) hold_traffic(index, HomeRounds, 1'b1);
          else hold_traffic(index, RemoteRounds, 1'b0);
          running--;
        end
      join_none
    end
    wait_all();
    wait_done("puts, gets and atomics of the home node and requests towards it");

    // Fail where a stream of the home node never stopped, so its hold went unchecked
    for (int stream = 0; stream < NumHoldStreams; stream++) begin
      if (hold_falls[HomeEngine][stream] == 0) begin
        tb_error($sformatf(
                 "node%0d %s: valid never fell, so its hold was not checked",
                 node_of(
                     HomeEngine
                 ),
                 HoldStreamNames[stream]
                 ));
      end
    end
  endtask
endclass
