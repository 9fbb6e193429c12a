// Target-side scenarios: write tickets and malformed requests

class tb_target_test extends tb_replay_test;
  function new(virtual tb_ctrl_if #(.Engines(NumEngines)) ctrl, tb_model model);
    super.new(ctrl, model);
  endfunction

  virtual task automatic run_corner(string scenario, output bit found);
    super.run_corner(scenario, found);
    if (found) return;
    found = 1'b1;
    case (scenario)
      default: found = 1'b0;
    endcase
  endtask
endclass
