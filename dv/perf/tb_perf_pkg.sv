// Measurement testbench package

package tb_perf_pkg;
  import trm_pkg::*;
  import tb_trm_pkg::*;

  // Nodes: the engine under test and the emulated remote nodes
  localparam int unsigned EngineNode = 1;
  localparam int unsigned FirstRemoteNode = 2;
  localparam int unsigned RemoteNodes = 8;

  // A request that the engine must send, found by its remote address
  typedef struct {
    int unsigned queue;
    int unsigned dest;
    trm_rkey_t   rkey;
    int unsigned length;
    bit          inline_data;
    addr_t       local_addr;
    bit [255:0]  payload;
  } perf_request_t;

  perf_request_t expected_requests[addr_t];
  int unsigned unsent[NumQueues];

  // Time at the ports, counted by the emulator at every clock edge
  longint unsigned perf_cycle;

  // Request and acknowledgement timing by remote address. An acknowledgement is offered at
  // the edge in ack_offer_cycle and accepted at the edge in ack_cycle.
  longint unsigned header_cycle[addr_t];
  longint unsigned ack_offer_cycle[addr_t];
  longint unsigned ack_cycle[addr_t];

  // Round trip, from the last request beat accepted to the acknowledgement offered
  int unsigned round_trip = 2000;
  bit acks_held;

  // Running totals of the emulator
  longint unsigned request_beats;
  longint unsigned requests_seen;
  longint unsigned acks_accepted;
  longint unsigned request_idle_cycles;
  longint unsigned ack_stall_cycles;
  longint unsigned in_flight_sum;
  longint unsigned round_trip_min = '1;
  longint unsigned round_trip_max;

  // Atomic requests to inject at the engine, and what came back
  typedef struct {
    trm_pkt_hdr_t header;
    bit [255:0]   upper;
  } perf_atomic_t;

  perf_atomic_t atomic_to_send[$];
  perf_atomic_t atomic_open[bit [31:0]];
  longint unsigned atomic_fetched[$];
  longint unsigned atomic_responses;
  longint unsigned atomic_errors;

  function automatic bit [31:0] atomic_key(bit [15:0] node, trm_pkt_tag_t tag);
    return {node, 16'(tag)};
  endfunction

  // Register a request that a posted command must produce
  function automatic void expect_request(addr_t remote, perf_request_t request);
    if (expected_requests.exists(remote)) begin
      tb_error($sformatf("perf: two commands use remote address 0x%0h", remote));
    end
    expected_requests[remote] = request;
    unsent[request.queue]++;
  endfunction

  function automatic int unsigned requests_in_flight();
    return int'(requests_seen - acks_accepted);
  endfunction
endpackage
