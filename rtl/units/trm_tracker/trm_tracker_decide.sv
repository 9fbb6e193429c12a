// Tracker response decisions

`include "trm_assert.svh"

module trm_tracker_decide
  import trm_pkg::*;
  import trm_tracker_pkg::*;
(
    // clock and valid for the checks only
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,

    // the event and the entry as read, with the update of the cycle before,
    // where the event's tag and local write fields serve the pipeline around
    // verilator lint_off UNUSEDSIGNAL
    input trm_trk_event_t    event_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic              live_i,
    input trm_trk_entry_t    entry_i,
    input trm_trk_progress_t progress_i,

    // the sweep in progress
    input logic                 sweep_active_i,
    input logic [MapIndexW-1:0] sweep_node_i,

    output trm_trk_decision_t decision_o,
    output trm_trk_progress_t progress_o,
    output trm_cpl_t          cpl_o
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned BlockW = 8;

  logic [LengthW-1:0] rem_eff;
  logic [LengthW-1:0] seg_length;
  logic [LengthW-1:0] rem_new;
  logic [PendingW-1:0] pending_eff;
  trm_status_e status_eff;
  trm_status_e status_new;
  logic status_bad;
  logic doomed;
  logic handed_eff;
  logic queued_eff;
  logic swept_eff;
  logic held_now;
  logic event_match;
  logic sweep_hit;
  logic handback;
  logic done;
  logic written;
  logic push;
  logic complete;

  // Match tag, generation, nodes and kind of responses, and the failed node of
  // a sweep
  assign event_match = event_i.check && live_i && (entry_i.gen == event_i.gen)
                       && (!event_i.node_check || ((entry_i.dest == event_i.src)
                                                   && (entry_i.reply == event_i.reply)))
                       && (!event_i.fetch_check || (entry_i.fetch == event_i.fetch));
  assign sweep_hit = (event_i.kind == KindSweep) && live_i
                     && (entry_i.dest[MapIndexW-1:0] == sweep_node_i);
  assign handback = (event_i.kind == KindHandback);

  // State of the entry, with the update of the cycle before
  assign rem_eff = progress_i.remaining;
  assign pending_eff = progress_i.pending;
  assign status_eff = progress_i.status;
  assign handed_eff = progress_i.handed;
  assign queued_eff = progress_i.queued;
  assign swept_eff = progress_i.swept;
  assign held_now = entry_i.held && !handed_eff;
  assign status_bad = (status_eff != ST_OK) || event_i.status_bad;

  // A local write that lands while its node is being swept fails the entry,
  // because the sweep may not have reached it yet
  assign doomed = (event_i.kind == KindRetire) && sweep_active_i
                  && (entry_i.dest[MapIndexW-1:0] == sweep_node_i);

  always_comb begin
    if (status_eff != ST_OK) begin
      status_new = status_eff;
    end else if (event_i.status_bad) begin
      status_new = event_i.status;
    end else begin
      status_new = doomed ? ST_DEST_FAILED : ST_OK;
    end
  end

  // The fabric owes nothing more, and every byte received has been written
  assign done = (rem_eff[LengthW-1:HalfW] == '0) && (rem_eff[HalfW-1:0] <= event_i.length);
  assign written = (pending_eff == event_i.neg) && !event_i.grow;

  // Hand the held segment back once the others are acknowledged, or write it
  // off with the operation when one of them failed
  assign push = event_match && (event_i.kind == KindResponse) && done && held_now && !status_bad;

  // An entry with local writes in flight or a handback queued completes later,
  // when the last of them passes
  always_comb begin
    complete = 1'b0;
    if (event_match) begin
      if (handback) begin
        complete = status_bad;
      end else begin
        complete = written && (done || swept_eff) && !queued_eff && (!held_now || status_bad);
      end
    end
    if (sweep_hit && written && !queued_eff) begin
      complete = 1'b1;
    end
  end

  assign decision_o.event_match = event_match;
  assign decision_o.sweep_hit = sweep_hit;
  assign decision_o.match = event_match || sweep_hit;
  assign decision_o.complete = complete;
  assign decision_o.push = push;
  assign decision_o.send = event_match && handback && !status_bad;
  assign decision_o.error = (event_i.kind == KindResponse) && !event_match;
  assign decision_o.write_error = (event_i.kind == KindRetire) && (event_i.status == ST_LOCAL_WRITE);

  // Subtract in carry-select blocks, because a ripple chain from the entry
  // RAM misses the clock
  always_comb begin
    logic borrow;
    logic [BlockW:0] plain;
    logic [BlockW:0] less;
    borrow = 1'b0;
    for (int unsigned block = 0; block < LengthW / BlockW; block++) begin
      plain = {1'b0, rem_eff[block*BlockW+:BlockW]} - {1'b0, seg_length[block*BlockW+:BlockW]};
      less = plain - 1'b1;
      rem_new[block*BlockW+:BlockW] = borrow ? less[BlockW-1:0] : plain[BlockW-1:0];
      borrow = borrow ? less[BlockW] : plain[BlockW];
    end
  end

  assign seg_length = LengthW'(event_i.length);
  assign progress_o.remaining = rem_new;
  assign progress_o.pending = pending_eff + event_i.delta;
  assign progress_o.status = status_new;
  assign progress_o.handed = handed_eff || push;
  assign progress_o.queued = (queued_eff || push) && !handback;
  assign progress_o.swept = swept_eff || sweep_hit;

  always_comb begin
    cpl_o.event_type = EV_COMPLETION;
    cpl_o.opcode = entry_i.opcode;
    cpl_o.status = status_new;
    cpl_o.queue = entry_i.queue;
    cpl_o.ring_index = entry_i.ring_index;
    cpl_o.dest_slot = entry_i.dest_slot;
    cpl_o.tracked = entry_i.tracked;
    cpl_o.count_select = entry_i.count_select;
    cpl_o.event_on_success = entry_i.event_on_success;
    cpl_o.counter = entry_i.counter;
    cpl_o.event_queue = entry_i.event_queue;
    cpl_o.dest = entry_i.dest;
    cpl_o.length = entry_i.length;
    cpl_o.local_addr = entry_i.local_addr;
    cpl_o.remote_addr = entry_i.remote_addr;
  end

  // Checks
  `TRM_ASSERT(InternalEventsMatch_A,
              (valid_i && (event_i.kind inside {KindRetire, KindHandback})) |-> event_match)
  `TRM_ASSERT(HandbackOfQueued_A, (valid_i && handback) |-> queued_eff)
  `TRM_ASSERT(PushOnce_A, (valid_i && push) |-> (!queued_eff && !handed_eff))
  `TRM_ASSERT(PendingCovered_A,
              (valid_i && (event_i.kind == KindRetire)) |-> (pending_eff >= event_i.neg))
  `TRM_ASSERT(CompleteWithNothingToWrite_A,
              (valid_i && complete) |-> ((pending_eff + event_i.delta) == '0))
  `TRM_ASSERT(
      HeldOnlyPutWithSignal_A,
      (valid_i && (event_match || sweep_hit) && entry_i.held) |-> (entry_i.opcode == OP_PUT_SIGNAL))

endmodule
