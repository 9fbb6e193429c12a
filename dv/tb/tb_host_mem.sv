// Host memory behind AXI4

module tb_host_mem
  import trm_pkg::*;
  import tb_trm_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [AxiIdW-1:0] awid_i,
    input  logic [ AddrW-1:0] awaddr_i,
    input  logic [       7:0] awlen_i,
    input  logic [       2:0] awsize_i,
    input  logic [       1:0] awburst_i,
    input  logic              awvalid_i,
    output logic              awready_o,
    input  logic [ DataW-1:0] wdata_i,
    input  logic [ KeepW-1:0] wstrb_i,
    input  logic              wlast_i,
    input  logic              wvalid_i,
    output logic              wready_o,
    output logic [AxiIdW-1:0] bid_o,
    output logic [       1:0] bresp_o,
    output logic              bvalid_o,
    input  logic              bready_i,
    input  logic [AxiIdW-1:0] arid_i,
    input  logic [ AddrW-1:0] araddr_i,
    input  logic [       7:0] arlen_i,
    input  logic [       2:0] arsize_i,
    input  logic [       1:0] arburst_i,
    input  logic              arvalid_i,
    output logic              arready_o,
    output logic [AxiIdW-1:0] rid_o,
    output logic [ DataW-1:0] rdata_o,
    output logic [       1:0] rresp_o,
    output logic              rlast_o,
    output logic              rvalid_o,
    input  logic              rready_i
);

  localparam int unsigned BeatSize = 6;
  localparam int unsigned BurstIncr = 1;

  typedef struct {
    bit [AxiIdW-1:0] id;
    addr_t           addr;
    int unsigned     beats;
    longint unsigned issued;
  } burst_t;

  typedef struct {
    bit [AxiIdW-1:0] id;
    addr_t           addr;
    int unsigned     beats;
    longint unsigned due;
    longint unsigned issued;
    axi_resp_t       resp;
    line_t           data[MaxBurstBeats];
    strobe_t         strobe[MaxBurstBeats];
  } write_t;

  typedef struct {
    int unsigned     serial;
    bit [AxiIdW-1:0] id;
    addr_t           addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    int              record;
  } read_t;

  burst_t address_queue[$];
  line_t data_queue[$];
  strobe_t strobe_queue[$];
  int unsigned group_beats[$];
  int unsigned current_beats;
  write_t writes[$];
  read_t reads[$];
  longint unsigned last_write_due[bit [AxiIdW-1:0]];
  longint unsigned last_read_due[bit [AxiIdW-1:0]];
  int unsigned read_serial;
  int active_read;
  int answer_records[$];
  bit response_busy;
  bit read_beat_busy;
  longint unsigned hold_end;
  bit hold_reported;

  // Burst rules of the master
  function automatic void check_burst(string channel, bit [AxiIdW-1:0] id, addr_t addr,
                                      int unsigned len, int unsigned size, int unsigned burst);
    if (size != BeatSize || burst != BurstIncr || len >= MaxBurstBeats || addr[5:0] != 0) begin
      tb_error($sformatf(
               "node%0d %s: id %0d addr 0x%0h len %0d size %0d burst %0d breaks the burst rules",
               node_of(
                   Engine
               ),
               channel,
               id,
               addr,
               len,
               size,
               burst
               ));
    end else if (int'(addr[7:6]) + int'(len) >= MaxBurstBeats) begin
      tb_error($sformatf(
               "node%0d %s: id %0d addr 0x%0h len %0d crosses a %s boundary",
               node_of(
                   Engine
               ),
               channel,
               id,
               addr,
               len,
               (addr % PageBytes) + (len + 1) * LineBytes > PageBytes ? "4 KB" : "256-byte"
               ));
    end
  endfunction

  function automatic bit holds_responses();
    return knobs.b_hold_period != 0 && (knobs.b_hold_engine < 0 || knobs.b_hold_engine == Engine);
  endfunction

  // A test may hold write responses for as long as it likes
  function automatic bit held_by_test();
    return knobs.b_held && (knobs.b_hold_engine < 0 || knobs.b_hold_engine == Engine);
  endfunction

  // Oldest write of a random ID whose latency has passed, or the oldest write of all in order
  function automatic int eligible_write();
    int choices[$];
    bit seen[bit [AxiIdW-1:0]];
    if (knobs.b_in_order) return (writes.size() != 0 && writes[0].due <= cycle) ? 0 : -1;
    foreach (writes[k]) begin
      if (!seen.exists(writes[k].id)) begin
        seen[writes[k].id] = 1'b1;
        if (writes[k].due <= cycle) choices.push_back(k);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  function automatic int eligible_read();
    int choices[$];
    bit seen[bit [AxiIdW-1:0]];
    foreach (reads[k]) begin
      if (!seen.exists(reads[k].id)) begin
        seen[reads[k].id] = 1'b1;
        if (reads[k].due <= cycle) choices.push_back(k);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1, 0)];
  endfunction

  function automatic int find_read(int unsigned serial);
    foreach (reads[k]) begin
      if (reads[k].serial == serial) return k;
    end
    return -1;
  endfunction

  // Write data follows the write addresses in order
  function automatic void pair_writes();
    while (address_queue.size() > 0 && group_beats.size() > 0) begin
      burst_t burst = address_queue.pop_front();
      int unsigned beats = group_beats.pop_front();
      write_t write;
      longint unsigned due = cycle + random_range(knobs.write_latency_min, knobs.write_latency_max);
      if (beats != burst.beats) begin
        tb_error($sformatf(
                 "node%0d W: burst id %0d addr 0x%0h has %0d beats, awlen gives %0d",
                 node_of(
                     Engine
                 ),
                 burst.id,
                 burst.addr,
                 beats,
                 burst.beats
                 ));
      end
      due += host_memory[Engine].extra_latency(burst.addr, burst.beats * LineBytes, 1'b1);
      write.id = burst.id;
      write.addr = burst.addr;
      write.beats = burst.beats;
      write.issued = burst.issued;
      write.resp = AxiOkay;
      for (int unsigned k = 0; k < beats; k++) begin
        line_t data = data_queue.pop_front();
        strobe_t strobe = strobe_queue.pop_front();
        axi_resp_t resp = host_memory[Engine].access_error(
            burst.addr + k * LineBytes, LineBytes, 1'b1
        );
        if (k < MaxBurstBeats) begin
          write.data[k]   = data;
          write.strobe[k] = strobe;
        end
        if (resp != AxiOkay) write.resp = resp;
      end
      if (last_write_due.exists(burst.id) && last_write_due[burst.id] > due) begin
        due = last_write_due[burst.id];
      end
      last_write_due[burst.id] = due;
      write.due = due;
      writes.push_back(write);
    end
  endfunction

  // A write lands when its response is offered, and a faulting burst writes nothing
  function automatic void land(const ref write_t write);
    answer_records.delete();
    if (write.resp != AxiOkay) return;
    for (int unsigned k = 0; k < write.beats; k++) begin
      host_memory[Engine].write_line(write.addr + k * LineBytes, write.data[k], write.strobe[k]);
      answer_records.push_back(host_memory[Engine].record_landing(
                               write.addr + k * LineBytes, write.strobe[k], cycle, write.issued));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_read_error_beats[Engine]   = 0;
      host_write_error_bursts[Engine] = 0;
      address_queue.delete();
      data_queue.delete();
      strobe_queue.delete();
      group_beats.delete();
      current_beats = 0;
      writes.delete();
      reads.delete();
      last_write_due.delete();
      last_read_due.delete();
      active_read = -1;
      answer_records.delete();
      response_busy  = 1'b0;
      read_beat_busy = 1'b0;
      hold_end = 0;
      host_responses_taken[Engine] = 0;
      host_response_refused_since[Engine] = 0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
    end else begin
      // Write address
      if (awvalid_i && awready_o) begin
        automatic burst_t burst;
        check_burst("AW", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i);
        burst.id = awid_i;
        burst.addr = awaddr_i;
        burst.beats = int'(awlen_i) + 1;
        burst.issued = cycle;
        address_queue.push_back(burst);
        host_write_bursts[Engine]++;
        note_progress();
      end

      // Write data, checked against its burst once the address is known
      if (wvalid_i && wready_o) begin
        automatic int unsigned pending = group_beats.size();
        data_queue.push_back(wdata_i);
        strobe_queue.push_back(wstrb_i);
        current_beats++;
        if (pending < address_queue.size()) begin
          automatic int unsigned beats = address_queue[pending].beats;
          if (current_beats > beats || (current_beats == beats && !wlast_i) ||
              (current_beats < beats && wlast_i)) begin
            tb_error($sformatf(
                     "node%0d W: beat %0d of burst id %0d addr 0x%0h with awlen %0d has wlast %0d",
                     node_of(
                         Engine
                     ),
                     current_beats,
                     address_queue[pending].id,
                     address_queue[pending].addr,
                     beats - 1,
                     wlast_i
                     ));
          end
        end else if (current_beats > MaxBurstBeats) begin
          tb_error($sformatf("node%0d W: %0d beats without wlast", node_of(Engine), current_beats));
        end
        if (wlast_i) begin
          group_beats.push_back(current_beats);
          current_beats = 0;
        end
      end
      pair_writes();

      // Hold write responses at the start of every period. A response already offered stays
      // until it is taken, because BVALID must not fall before BREADY.
      if (holds_responses() && cycle % knobs.b_hold_period == 0) begin
        hold_end = cycle + random_range(knobs.b_hold_min, knobs.b_hold_max);
        if (!hold_reported) begin
          tb_info($sformatf(
                  "node%0d host memory: write responses held %0d to %0d cycles in every %0d",
                  node_of(
                      Engine
                  ),
                  knobs.b_hold_min,
                  knobs.b_hold_max,
                  knobs.b_hold_period
                  ));
          hold_reported = 1'b1;
        end
      end

      // Write response, one ID's responses in issue order
      if (bvalid_o && !bready_i) begin
        if (host_response_refused_since[Engine] == 0) host_response_refused_since[Engine] = cycle;
      end else begin
        host_response_refused_since[Engine] = 0;
      end
      if (bvalid_o && bready_i) begin
        if (bresp_o != AxiOkay) host_write_error_bursts[Engine]++;
        host_responses_taken[Engine]++;
        foreach (answer_records[k]) host_memory[Engine].record_answer(answer_records[k], cycle);
        answer_records.delete();
        response_busy = 1'b0;
      end
      if (!response_busy && cycle >= hold_end && !held_by_test() &&
          chance(knobs.b_valid_percent)) begin
        automatic int choice = eligible_write();
        if (choice >= 0) begin
          automatic write_t write = writes[choice];
          writes.delete(choice);
          land(write);
          response_busy = 1'b1;
          bid_o   <= write.id;
          bresp_o <= write.resp;
          note_progress();
        end
      end
      bvalid_o <= response_busy;

      // Read address
      if (arvalid_i && arready_o) begin
        automatic read_t read;
        automatic
        longint unsigned
        due = cycle + random_range(
            knobs.read_latency_min, knobs.read_latency_max
        );
        check_burst("AR", arid_i, araddr_i, arlen_i, arsize_i, arburst_i);
        due += host_memory[Engine].extra_latency(araddr_i, (int'(arlen_i) + 1) * LineBytes, 1'b0);
        if (last_read_due.exists(arid_i) && last_read_due[arid_i] > due) begin
          due = last_read_due[arid_i];
        end
        last_read_due[arid_i] = due;
        read.serial = read_serial++;
        read.id = arid_i;
        read.addr = araddr_i;
        read.beats = int'(arlen_i) + 1;
        read.sent = 0;
        read.due = due;
        read.record = host_memory[Engine].record_read(araddr_i, read.beats, cycle);
        reads.push_back(read);
        host_read_bursts[Engine]++;
        note_progress();
      end

      // Read data, bursts of different IDs interleaved when allowed
      if (rvalid_o && rready_i) begin
        automatic int index = find_read(active_read);
        if (rresp_o != AxiOkay) host_read_error_beats[Engine]++;
        read_beat_busy = 1'b0;
        reads[index].sent++;
        if (reads[index].sent == reads[index].beats) begin
          host_memory[Engine].record_read_return(reads[index].record, cycle);
          reads.delete(index);
          active_read = -1;
        end else if (chance(knobs.read_interleave_percent)) begin
          active_read = -1;
        end
      end
      if (!read_beat_busy && chance(knobs.r_valid_percent)) begin
        automatic int index = -1;
        if (active_read >= 0) begin
          index = find_read(active_read);
        end else begin
          index = eligible_read();
          if (index >= 0) active_read = reads[index].serial;
        end
        if (index >= 0) begin
          automatic addr_t addr = reads[index].addr + reads[index].sent * LineBytes;
          automatic axi_resp_t resp = host_memory[Engine].access_error(addr, LineBytes, 1'b0);
          read_beat_busy = 1'b1;
          rid_o   <= reads[index].id;
          rdata_o <= host_memory[Engine].read_line(addr);
          rresp_o <= resp;
          rlast_o <= (reads[index].sent + 1 == reads[index].beats);
          note_progress();
        end
      end
      rvalid_o  <= read_beat_busy;

      // Backpressure
      awready_o <= chance(knobs.aw_ready_percent);
      wready_o  <= chance(knobs.w_ready_percent);
      arready_o <= chance(knobs.ar_ready_percent);
    end
  end

  // Outstanding work, for the watchdog report
  always @(posedge clk_i) begin
    host_open_writes[Engine] = writes.size() + address_queue.size();
    host_open_reads[Engine]  = reads.size();
  end

  // Master rules: valid and payload hold until ready, nothing unknown out of reset
  property hold_until_ready(logic valid, logic ready, logic [DataW+KeepW+AddrW+15:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (hold_until_ready(
      awvalid_i, awready_o, {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}
  ))
  else tb_error($sformatf("node%0d AW changed before awready", node_of(Engine)));

  assert property (hold_until_ready(wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i}))
  else tb_error($sformatf("node%0d W changed before wready", node_of(Engine)));

  assert property (hold_until_ready(
      arvalid_i, arready_o, {arid_i, araddr_i, arlen_i, arsize_i, arburst_i}
  ))
  else tb_error($sformatf("node%0d AR changed before arready", node_of(Engine)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {awvalid_i, wvalid_i, arvalid_i, bready_i, rready_i}
  ))
  else tb_error($sformatf("node%0d AXI valid or ready is unknown", node_of(Engine)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i |-> !$isunknown(
      {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}
  ))
  else tb_error($sformatf("node%0d AW payload is unknown", node_of(Engine)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i |-> !$isunknown(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i}
  ))
  else tb_error($sformatf("node%0d AR payload is unknown", node_of(Engine)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |-> !$isunknown(
      {wstrb_i, wlast_i}
  ))
  else tb_error($sformatf("node%0d W strobe or last is unknown", node_of(Engine)));
endmodule
