// Top-level testbench package

package tb_trm_pkg;
  import trm_pkg::*;

  // Engines and nodes; one test needs a fifth node to overflow a destination table
`ifdef TB_NINE_ENGINES
  localparam int unsigned NumEngines = 9;
`elsif TB_FIVE_ENGINES
  localparam int unsigned NumEngines = 5;
`else
  localparam int unsigned NumEngines = 4;
`endif
  localparam int unsigned FirstNode = 1;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineShift = 6;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned ClassRequest = 0;
  localparam int unsigned ClassResponse = 1;

  typedef longint unsigned addr_t;
  typedef bit [DataW-1:0] line_t;
  typedef bit [KeepW-1:0] strobe_t;
  typedef bit [1:0] axi_resp_t;
  typedef byte unsigned byte_array_t[];

  typedef struct {
    addr_t     base;
    addr_t     limit;
    axi_resp_t resp;
    bit        on_read;
    bit        on_write;
  } tb_error_range_t;

  // A write lands when its response is offered. It was issued when its address was accepted
  // and answered when the response was accepted.
  typedef struct {
    addr_t           line;
    strobe_t         strobe;
    longint unsigned cycle;
    longint unsigned issued;
    longint unsigned answered;
  } tb_landing_t;

  // Host reads, from the address handshake to the last beat's handshake
  typedef struct {
    addr_t           addr;
    int unsigned     beats;
    longint unsigned accepted;
    longint unsigned returned;
  } tb_read_record_t;

  // Address range whose reads or writes take longer than the knobs say
  typedef struct {
    addr_t       base;
    addr_t       limit;
    int unsigned read_extra_min;
    int unsigned read_extra_max;
    int unsigned write_extra_min;
    int unsigned write_extra_max;
  } tb_slow_range_t;

  // Random delays and backpressure, set by each test before reset ends
  typedef struct {
    int unsigned     aw_ready_percent;
    int unsigned     w_ready_percent;
    int unsigned     ar_ready_percent;
    int unsigned     b_valid_percent;
    int unsigned     r_valid_percent;
    int unsigned     read_latency_min;
    int unsigned     read_latency_max;
    int unsigned     write_latency_min;
    int unsigned     write_latency_max;
    int unsigned     read_interleave_percent;
    int unsigned     fabric_ready_percent;
    int unsigned     fabric_valid_percent;
    int unsigned     fabric_delay_min;
    int unsigned     fabric_delay_max;
    int unsigned     axil_gap_max;
    int unsigned     poll_interval;
    int unsigned     b_hold_period;
    int unsigned     b_hold_min;
    int unsigned     b_hold_max;
    int              b_hold_engine;
    bit              b_held;
    bit              b_in_order;
    int              response_hold_engine;
    bit              responses_held;
    longint unsigned watchdog_cycles;
    longint unsigned max_cycles;
  } tb_knobs_t;

  tb_knobs_t knobs;

  // Time and progress, kept by the testbench top
  longint unsigned cycle;
  longint unsigned progress_cycle;
  string test_name;
  int unsigned error_count;
  localparam int unsigned MaxErrors = 20;

  // Fabric requests from the test: nodes to fail, by engine index
  int fabric_fail_requests[$];

  // Node numbers outside the fabric that the transport declares failed to every live engine
  int unsigned fabric_outside_failures[$];
  bit engine_failed[NumEngines];
  int unsigned fail_notices_accepted[NumEngines];

  // MSI-X model: interrupt pulses by engine and event queue, and the cycle of the last one
  int unsigned irq_count[NumEngines][NumEventQueues];
  longint unsigned irq_last_cycle[NumEngines][NumEventQueues];

  // Clock enables of every engine as seen on its port in the last cycle
  logic [NumGatedUnits-1:0] clock_enables[NumEngines];

  // Packet that the fabric is delivering to each engine: beats accepted and beats in all
  int unsigned delivering_beat[NumClasses][NumEngines];
  int unsigned delivering_length[NumClasses][NumEngines];

  // Open work in the outside models, for the watchdog report
  int unsigned host_open_writes[NumEngines];
  int unsigned host_open_reads[NumEngines];

  // Write responses each engine took, and the cycle since which it has refused one (0 if none)
  int unsigned host_responses_taken[NumEngines];
  longint unsigned host_response_refused_since[NumEngines];

  // Error responses each host memory gave since its engine's reset
  int unsigned host_read_error_beats[NumEngines];
  int unsigned host_write_error_bursts[NumEngines];
  int unsigned fabric_queued;
  int unsigned fabric_delivered;
  int unsigned fabric_dropped;
  int unsigned host_read_bursts[NumEngines];
  int unsigned host_write_bursts[NumEngines];

  // Output streams whose payload must hold while their valid is low
  typedef enum int unsigned {
    HOLD_REQ,
    HOLD_RSP,
    HOLD_AW,
    HOLD_W,
    HOLD_AR,
    HOLD_AXIL_B,
    HOLD_AXIL_R
  } hold_stream_e;

  localparam int unsigned NumHoldStreams = 7;
  localparam int unsigned MaxHoldFields = 5;
  localparam int unsigned HoldNotesPerStream = 5;

  localparam string HoldStreamNames[NumHoldStreams] = '{
      "m_axis_req",
      "m_axis_rsp",
      "m_axi_aw",
      "m_axi_w",
      "m_axi_ar",
      "s_axil_b",
      "s_axil_r"
  };
  localparam string HoldFieldNames[NumHoldStreams][MaxHoldFields] = '{
      '{"tdata", "tkeep", "tlast", "tdest", "tuser"},
      '{"tdata", "tkeep", "tlast", "tdest", "tuser"},
      '{"awid", "awaddr", "awlen", "awsize", "awburst"},
      '{"wdata", "wstrb", "wlast", "", ""},
      '{"arid", "araddr", "arlen", "arsize", "arburst"},
      '{"bresp", "", "", "", ""},
      '{"rdata", "rresp", "", "", ""}
  };

  // Hold monitor, on with +hold_check. Counts by engine and stream: falls of valid, cycles with
  // valid low after a low cycle, and how many of each changed the payload, field by field.
  bit hold_check_enabled;
  int unsigned hold_falls[NumEngines][NumHoldStreams];
  int unsigned hold_fall_changes[NumEngines][NumHoldStreams];
  longint unsigned hold_idle_cycles[NumEngines][NumHoldStreams];
  longint unsigned hold_idle_changes[NumEngines][NumHoldStreams];
  longint unsigned hold_field_changes[NumEngines][NumHoldStreams][MaxHoldFields];

  function automatic void set_default_knobs();
    knobs.aw_ready_percent = 70;
    knobs.w_ready_percent = 80;
    knobs.ar_ready_percent = 70;
    knobs.b_valid_percent = 70;
    knobs.r_valid_percent = 80;
    knobs.read_latency_min = 10;
    knobs.read_latency_max = 60;
    knobs.write_latency_min = 10;
    knobs.write_latency_max = 60;
    knobs.read_interleave_percent = 0;
    knobs.fabric_ready_percent = 80;
    knobs.fabric_valid_percent = 85;
    knobs.fabric_delay_min = 5;
    knobs.fabric_delay_max = 80;
    knobs.axil_gap_max = 4;
    knobs.poll_interval = 64;
    knobs.b_hold_period = 0;
    knobs.b_hold_min = 500;
    knobs.b_hold_max = 2500;
    knobs.b_hold_engine = -1;
    knobs.b_held = 1'b0;
    knobs.b_in_order = 1'b0;
    knobs.response_hold_engine = -1;
    knobs.responses_held = 1'b0;
    knobs.watchdog_cycles = 20000;
    knobs.max_cycles = 2000000;
    void'($value$plusargs("read_latency_max=%d", knobs.read_latency_max));
    void'($value$plusargs("write_latency_max=%d", knobs.write_latency_max));
    void'($value$plusargs("fabric_delay_max=%d", knobs.fabric_delay_max));
    void'($value$plusargs("read_interleave_percent=%d", knobs.read_interleave_percent));
    void'($value$plusargs("b_hold_period=%d", knobs.b_hold_period));
    void'($value$plusargs("b_hold_min=%d", knobs.b_hold_min));
    void'($value$plusargs("b_hold_max=%d", knobs.b_hold_max));
    void'($value$plusargs("b_hold_engine=%d", knobs.b_hold_engine));
    if ($test$plusargs("b_in_order")) knobs.b_in_order = 1'b1;
    void'($value$plusargs("watchdog_cycles=%d", knobs.watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", knobs.max_cycles));
    hold_check_enabled = $test$plusargs("hold_check");
  endfunction

  function automatic void note_progress();
    progress_cycle = cycle;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int unsigned node_of(int unsigned engine);
    return engine + FirstNode;
  endfunction

  function automatic int engine_of(int unsigned node);
    if (node < FirstNode || node >= FirstNode + NumEngines) begin
      return -1;
    end
    return node - FirstNode;
  endfunction

  // Strobe of the bytes of a line that fall in a byte range
  function automatic strobe_t range_strobe(addr_t line, addr_t addr, addr_t count);
    strobe_t strobe = '0;
    addr_t   line_base = line << LineShift;
    for (int k = 0; k < LineBytes; k++) begin
      if (line_base + k >= addr && line_base + k < addr + count) begin
        strobe[k] = 1'b1;
      end
    end
    return strobe;
  endfunction

  function automatic addr_t lines_spanned(addr_t addr, addr_t count);
    return ((addr + count - 1) >> LineShift) - (addr >> LineShift) + 1;
  endfunction

  // Report an error and stop after too many
  function automatic void tb_error(string message);
    error_count++;
    $display("ERROR [%0d] %s", cycle, message);
    if (error_count >= MaxErrors) begin
      $display("FAIL %s %0d errors, the first ones above", test_name, error_count);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void tb_info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // Print the hold counts of every stream, then fail each stream whose payload changed
  function automatic void report_hold_checks();
    if (!hold_check_enabled) return;
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int stream = 0; stream < NumHoldStreams; stream++) begin
        string fields = "";
        for (int field = 0; field < MaxHoldFields; field++) begin
          if (hold_field_changes[engine][stream][field] != 0) begin
            fields = {
              fields,
              $sformatf(" %s %0d", HoldFieldNames[stream][field], hold_field_changes[engine][stream][field])
            };
          end
        end
        tb_info($sformatf(
                "hold: node%0d %s: %0d of %0d falls and %0d of %0d idle cycles changed the payload%s",
                node_of(
                    engine
                ),
                HoldStreamNames[stream],
                hold_fall_changes[engine][stream],
                hold_falls[engine][stream],
                hold_idle_changes[engine][stream],
                hold_idle_cycles[engine][stream],
                (fields == "") ? "" : {",", fields}
                ));
      end
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int stream = 0; stream < NumHoldStreams; stream++) begin
        if (hold_fall_changes[engine][stream] != 0 || hold_idle_changes[engine][stream] != 0) begin
          tb_error($sformatf(
                   "node%0d %s: payload changed while valid was low, at %0d falls and in %0d idle cycles",
                   node_of(
                       engine
                   ),
                   HoldStreamNames[stream],
                   hold_fall_changes[engine][stream],
                   hold_idle_changes[engine][stream]
                   ));
        end
      end
    end
  endfunction

  // Nodes outside the engines that acknowledge puts on their own, with their delay range
  int unsigned phantom_delay_min[int unsigned];
  int unsigned phantom_delay_max[int unsigned];

  `include "tb_memory.svh"

  // Host memories by engine, shared by the AXI models, software and reference model
  tb_memory host_memory[NumEngines];

  `include "tb_model.svh"
  `include "tb_packet.svh"

tb_model model;
  tb_packet_monitor monitor;

  `include "tb_software.svh"
  `include "tb_test.svh"
  `include "tb_corner_test.svh"

  function automatic void create_memories();
    foreach (host_memory[engine]) begin
      host_memory[engine] = new($sformatf("node%0d", node_of(engine)));
    end
  endfunction
endpackage
