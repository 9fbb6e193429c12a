// Ordering unit testbench

`include "trm_assert.svh"

module tb_trm_ordering;

  import trm_pkg::*;

  localparam int unsigned WatchdogCycles = 4000;
  localparam int unsigned WaitBound = 4;
  // quiet cycles after which a sleepy counter or event unit sleeps
  localparam int unsigned SleepAfter = 8;
  // unanswered posts that one queue may hold
  localparam int unsigned QueuePostCap = 4;
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned MaxDests = 32;
  localparam int unsigned TestTags = (NumTags < 256) ? NumTags : 256;
  // retirements that the tracker sends ahead of their records, at most
  localparam int unsigned RetireAhead = 3;

  // An operation as the model follows it
  typedef struct {
    trm_op_t     op;
    int unsigned seq;
    int unsigned order;
    int unsigned epoch;
    int unsigned after;
    bit          takes_tag;
    bit          ordered;
    bit          issued;
    bit          retired;
    bit          completed;
    bit          noticed;
    trm_tag_t    notice_tag;
    bit          want_ctr;
    bit          want_evt;
    bit          seen_ctr;
    bit          seen_evt;
    int unsigned passed;
    bit          parked;
    int unsigned cpl_cycle;
    int unsigned retire_cycle;
    int unsigned record_seq;
    bit          recorded;
    bit          fence_parked;
    bit          freed;
    int unsigned freed_cycle;
    int unsigned cpl_offers;
    trm_cpl_t    cpl;
    bit          is_post;
    bit          is_counter;
    bit          sent;
    bit          failed;
    bit          answered;
    int unsigned answered_cycle;
    int unsigned held_at_report;
    bit          fenced_over;
    bit          once;
    bit          once_open;
  } op_t;

  // An answer of the counter model, due at a cycle
  typedef struct {
    op_t         item;
    bit          at_once;
    int unsigned due;
    trm_op_t     rel_op;
  } answer_t;

  // An issued operation waiting for the tracker model
  typedef struct {
    trm_issue_t  issue;
    int unsigned due;
  } flight_t;

  // A record that the tracker model owes for a retirement it sent
  typedef struct {
    trm_cpl_t    cpl;
    int unsigned index;
    int unsigned lag;
    int unsigned cycle;
  } owed_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic clk_en;
  logic dut_clk;
  logic idle;
  trm_err_t err;
  logic reg_req_valid;
  logic reg_req_ready;
  trm_reg_req_t reg_req;
  logic reg_rsp_valid;
  trm_reg_rsp_t reg_rsp;
  logic op_valid;
  logic op_ready;
  trm_op_t op;
  logic rel_valid;
  logic rel_ready;
  trm_op_t rel;
  logic report_valid;
  trm_ord_report_t report_value;
  logic [ResumeWays-1:0] resume_valid;
  logic [ResumeWays-1:0][QueueW-1:0] resume_queue;
  logic prefetch_valid;
  logic prefetch_ready;
  trm_issue_t prefetch;
  logic tag_valid;
  logic tag_ready;
  trm_tag_t tag;
  logic issue_valid;
  logic issue_ready;
  trm_issue_t issue;
  logic trk_retire_valid;
  logic trk_retire_ready;
  trm_retire_t trk_retire;
  logic trk_cpl_valid;
  logic trk_cpl_ready;
  trm_cpl_t trk_cpl;
  logic ctr_cpl_valid;
  logic ctr_cpl_ready;
  trm_cpl_t ctr_cpl;
  logic evt_cpl_valid;
  logic evt_cpl_ready;
  trm_cpl_t evt_cpl;
  logic ctr_cmd_valid;
  logic ctr_cmd_ready;
  trm_ctr_cmd_t ctr_cmd;
  logic answer_valid;
  trm_post_answer_t answer;
  logic [NumQueues-1:0] rel_open;
  logic slot_return_valid;
  trm_slot_return_t slot_return;
  logic sweep_valid;
  logic sweep_ready;
  logic [QueueW-1:0] sweep_queue;
  logic sweep_done_valid;
  logic [QueueW-1:0] sweep_done_queue;
  logic park_busy;

  trm_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (clk_en),
      .test_en_i(1'b0),
      .clk_o    (dut_clk)
  );

  trm_ordering u_dut (
      .clk_i          (dut_clk),
      .rst_ni         (rst_n),
      .clk_en_i       (clk_en),
      .idle_o         (idle),
      .err_o          (err),
      .reg_req_valid_i(reg_req_valid),
      .reg_req_ready_o(reg_req_ready),
      .reg_req_i      (reg_req),
      .reg_rsp_valid_o(reg_rsp_valid),
      .reg_rsp_o      (reg_rsp),
      .op_valid_i     (op_valid),
      .op_ready_o     (op_ready),
      .op_i           (op),
      .rel_valid_i    (rel_valid),
      .rel_ready_o    (rel_ready),
      .rel_i          (rel),
      .report_valid_o (report_valid),
      .report_o       (report_value),
      .resume_valid_o (resume_valid),
      .resume_queue_o (resume_queue),
      .prefetch_valid_o(prefetch_valid),
      .prefetch_ready_i(prefetch_ready),
      .prefetch_o     (prefetch),
      .tag_valid_i    (tag_valid),
      .tag_ready_o    (tag_ready),
      .tag_i          (tag),
      .issue_valid_o  (issue_valid),
      .issue_ready_i  (issue_ready),
      .issue_o        (issue),
      .trk_retire_valid_i(trk_retire_valid),
      .trk_retire_ready_o(trk_retire_ready),
      .trk_retire_i   (trk_retire),
      .trk_cpl_valid_i(trk_cpl_valid),
      .trk_cpl_ready_o(trk_cpl_ready),
      .trk_cpl_i      (trk_cpl),
      .ctr_cpl_valid_o(ctr_cpl_valid),
      .ctr_cpl_ready_i(ctr_cpl_ready),
      .ctr_cpl_o      (ctr_cpl),
      .evt_cpl_valid_o(evt_cpl_valid),
      .evt_cpl_ready_i(evt_cpl_ready),
      .evt_cpl_o      (evt_cpl),
      .ctr_cmd_valid_o(ctr_cmd_valid),
      .ctr_cmd_ready_i(ctr_cmd_ready),
      .ctr_cmd_o      (ctr_cmd),
      .post_answer_valid_i(answer_valid),
      .post_answer_i  (answer),
      .rel_open_o     (rel_open),
      .slot_return_valid_o(slot_return_valid),
      .slot_return_o  (slot_return),
      .sweep_valid_o  (sweep_valid),
      .sweep_ready_i  (sweep_ready),
      .sweep_queue_o  (sweep_queue),
      .sweep_done_valid_i(sweep_done_valid),
      .sweep_done_queue_i(sweep_done_queue),
      .park_busy_o    (park_busy)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  string name;
  int unsigned num_ops;
  int unsigned num_queues;
  int unsigned num_dests;
  int unsigned reset_at;
  int unsigned fence_percent;
  int unsigned quiet_percent;
  int unsigned released_percent;
  int unsigned ready_percent;
  int unsigned max_delay;
  int unsigned min_delay;
  int unsigned blockers;
  int unsigned slow_delay;
  int unsigned counter_percent;
  int unsigned at_once_percent;
  int unsigned hold_max;
  int unsigned hold_min;
  int unsigned answer_max;
  int unsigned expect_failed;
  int unsigned expect_answer_waits;
  int unsigned expect_quiet_at_once;
  int unsigned expect_handbacks;
  int unsigned expect_room_waits;
  int unsigned expect_sweeps;
  bit blockers_fence;
  bit gating;
  bit throughput;
  bit latency;
  string scenario;
  bit directed;
  int unsigned rounds;
  int unsigned rel_gap;
  int unsigned round_posts;
  int unsigned scenario_start;
  int unsigned scenario_cycles;
  // counter and event units that sleep when quiet and wake a cycle after an
  // offer, as gated units do
  bit sleepy_outputs;
  int unsigned ctr_quiet;
  int unsigned evt_quiet;
  int unsigned output_wakes;
  int unsigned held_offers;
  // counter and event outputs held not ready for stretches of up to this
  // many cycles, and an event unit that takes two completions in four cycles
  int unsigned stall_max;
  bit stall_on;
  bit slow_events;
  int unsigned stall_cycles;
  // records that the tracker model sends up to this many retirements late,
  // or once they have waited this many cycles
  int unsigned record_lag;
  int unsigned record_wait;

  initial begin
    if (!$value$plusargs("testname=%s", name)) name = "ordering";
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 3000;
    if (!$value$plusargs("queues=%d", num_queues)) num_queues = 4;
    if (!$value$plusargs("dests=%d", num_dests)) num_dests = 3;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("fence=%d", fence_percent)) fence_percent = 10;
    if (!$value$plusargs("quiet=%d", quiet_percent)) quiet_percent = 5;
    if (!$value$plusargs("released=%d", released_percent)) released_percent = 3;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 75;
    if (!$value$plusargs("delay=%d", max_delay)) max_delay = 40;
    if (!$value$plusargs("min_delay=%d", min_delay)) min_delay = 1;
    if (!$value$plusargs("blockers=%d", blockers)) blockers = 0;
    if (!$value$plusargs("slow_delay=%d", slow_delay)) slow_delay = 0;
    if (!$value$plusargs("counter=%d", counter_percent)) counter_percent = 3;
    if (!$value$plusargs("at_once=%d", at_once_percent)) at_once_percent = 40;
    if (!$value$plusargs("hold=%d", hold_max)) hold_max = 300;
    hold_min = (hold_max < 20) ? hold_max : 20;
    if (!$value$plusargs("answer_delay=%d", answer_max)) answer_max = 30;
    if (!$value$plusargs("expect_failed=%d", expect_failed)) expect_failed = 0;
    if (!$value$plusargs("expect_answer_waits=%d", expect_answer_waits)) expect_answer_waits = 0;
    if (!$value$plusargs("expect_quiet_at_once=%d", expect_quiet_at_once)) begin
      expect_quiet_at_once = 0;
    end
    if (!$value$plusargs("expect_handbacks=%d", expect_handbacks)) expect_handbacks = 0;
    if (!$value$plusargs("expect_room_waits=%d", expect_room_waits)) expect_room_waits = 0;
    if (!$value$plusargs("expect_sweeps=%d", expect_sweeps)) expect_sweeps = 0;
    gating = $test$plusargs("gating");
    sleepy_outputs = $test$plusargs("sleepy_outputs");
    throughput = $test$plusargs("throughput");
    latency = $test$plusargs("latency");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    if (!$value$plusargs("rel_gap=%d", rel_gap)) rel_gap = 4;
    if (!$value$plusargs("round_posts=%d", round_posts)) round_posts = 0;
    if (!$value$plusargs("stall=%d", stall_max)) stall_max = 0;
    slow_events = $test$plusargs("slow_events");
    if (!$value$plusargs("record_lag=%d", record_lag)) record_lag = 2;
    if (record_lag >= RetireAhead) record_lag = RetireAhead - 1;
    if (!$value$plusargs("record_wait=%d", record_wait)) record_wait = 4;
    directed = (scenario != "");
    if (num_queues > NumQueues) num_queues = NumQueues;
    if (num_dests > MaxDests) num_dests = MaxDests;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  op_t ops[int unsigned];

  // The front end as the test drives it: commands of each queue not yet taken,
  // how many of them were sent since the queue last rewound, its epoch, and
  // whether it waits for the ordering unit to let it go on
  trm_op_t ring_cmds[NumQueues][$];
  int unsigned ring_sent[NumQueues];
  int unsigned fe_epoch[NumQueues];
  bit fe_paused[NumQueues];
  // The counter model: a released list per queue, releases sent and not yet
  // returned by slot, free trigger slots, and the sweep of each queue
  trm_op_t rel_list[NumQueues][$];
  trm_op_t rel_flight[int unsigned];
  trm_op_t list_pending[int unsigned];
  int unsigned pending_disables[int unsigned];
  int unsigned disables_seen[NumQueues];
  int unsigned free_slots[$];
  int unsigned rel_pick;
  int unsigned unanswered_posts;
  int unsigned unanswered_of[NumQueues];
  bit tb_disabling[NumQueues];
  bit sweep_open[NumQueues];
  bit tb_swept[NumQueues];
  int unsigned handbacks;
  int unsigned room_waits;
  int unsigned sweeps;
  int unsigned releases_cancelled;
  int unsigned counters_cancelled;
  int unsigned issued_beside_room;
  int unsigned generated;
  int unsigned taken_count;
  int unsigned rewinds;
  int unsigned resumes;
  int unsigned stale_sent;
  int unsigned notices;
  int unsigned disabled_waits;
  answer_t answer_due[$];
  answer_t list_due[$];
  int unsigned slots_held;
  int unsigned last_ctr_seq[NumQueues];
  int unsigned posts_taken;
  int unsigned posts_sent;
  int unsigned posts_failed;
  int unsigned counters_taken;
  int unsigned counters_sent;
  int unsigned answers_at_once;
  int unsigned answers_stored;
  int unsigned answer_waits;
  int unsigned quiet_after_at_once;
  int unsigned queue_seq[NumQueues];
  int unsigned queue_epoch[NumQueues];
  // A head that blocks is ordered against releases where it first blocks,
  // because a quiet, fence or queue event that blocks switches its queue's
  // count there. One that blocks behind an earlier wait without switching
  // waits for more than this, so the quiet check stays sound for it.
  bit head_blocked[NumQueues];
  int unsigned head_block_seq[NumQueues];
  int unsigned fences_done[NumQueues];
  int unsigned queue_ring[NumQueues];
  int unsigned last_issued_seq[NumQueues];
  bit tag_busy[NumTags];
  int unsigned tag_gen[NumTags];
  trm_tag_t free_tags[$];
  flight_t flight[$];
  // the tracker model's retirement on offer, the records it owes in order,
  // and the record order of each queue on each output
  int unsigned retire_key;
  owed_t owed[$];
  int unsigned retires_sent;
  int unsigned records_taken;
  int unsigned last_record_out[2][NumQueues];
  int unsigned records_behind;
  int unsigned most_behind;
  // parked puts and atomics timed from the retirement that frees them
  bit time_fenced;
  int unsigned fenced_timed;
  int unsigned fenced_worst;
  int unsigned freed_in_stall;
  int unsigned quiets_behind_records;
  int unsigned at_once_behind_records;
  int unsigned errors;
  int unsigned cycle;
  int unsigned accepted;
  int unsigned issued;
  int unsigned issued_stream;
  int unsigned completed;
  int unsigned outputs;
  int unsigned untracked;
  int unsigned fences_waited;
  int unsigned stuck;
  int unsigned resets_done;
  int unsigned same_cycle;
  int unsigned worst_release;
  int unsigned releases_timed;
  // whole-queue waits timed against their bound, and the releases that flow
  // beside them
  int unsigned offers;
  int unsigned waits_timed;
  int unsigned fences_timed;
  int unsigned worst_wait;
  int unsigned worst_wait_n;
  int unsigned watch_queue;
  int unsigned watch_wait;
  int unsigned watch_worst;
  int unsigned watch_taken;
  int unsigned watch_beside;
  int unsigned open_waits[NumQueues];
  int unsigned switch_old_retire;
  int unsigned parked_at_switch;
  int unsigned switch_new_retire;
  bit stream_on;
  // a list release behind a fence on a streamed node, and posts waiting for
  // room beside queues that hold it
  int unsigned pre_fence_epoch;
  int unsigned last_pre_fence_cpl;
  int unsigned stream_release_cycle;
  int unsigned stream_issued;
  int unsigned answer_delay_of[NumQueues];
  bit room_waiting[NumQueues];
  int unsigned room_ahead;
  int unsigned room_free;
  bit room_marked;
  int unsigned room_worst;
  int unsigned room_sends;

  // A release stream draws on posts of a spare queue that the counter model
  // keeps listed, because every list release returns a trigger slot that a
  // post took
  bit finished;
  bit draining;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int unsigned key_of(logic [QueueW-1:0] queue, logic [RingIndexW-1:0] ring);
    return (int'(queue) << RingIndexW) | int'(ring);
  endfunction

  function automatic bit is_post_op(trm_op_t value);
    return (value.status == ST_OK) && (value.event_type == EV_COMPLETION) && !value.released
           && value.cmd.flags.triggered;
  endfunction

  function automatic bit is_counter_op(trm_op_t value);
    return (value.status == ST_OK) && (value.event_type == EV_COMPLETION)
           && ((value.cmd.opcode == OP_CTR_ADD) || (value.cmd.opcode == OP_CTR_SET));
  endfunction

  function automatic bit is_tag_op(trm_op_t value);
    return (value.status == ST_OK) && (value.event_type == EV_COMPLETION) && !is_post_op(value)
           && ((value.cmd.opcode == OP_PUT) || (value.cmd.opcode == OP_PUT_INLINE)
               || (value.cmd.opcode == OP_PUT_SIGNAL) || (value.cmd.opcode == OP_GET)
               || (value.cmd.opcode == OP_ATOMIC));
  endfunction

  function automatic bit is_failed_op(trm_op_t value);
    return (value.status != ST_OK) && (value.event_type == EV_COMPLETION)
           && ((value.cmd.opcode == OP_PUT) || (value.cmd.opcode == OP_PUT_INLINE)
               || (value.cmd.opcode == OP_PUT_SIGNAL) || (value.cmd.opcode == OP_GET)
               || (value.cmd.opcode == OP_ATOMIC));
  endfunction

  function automatic bit is_fenced_kind(trm_op_t value);
    return is_tag_op(value) && (value.cmd.opcode != OP_GET);
  endfunction

  function automatic bit is_kind(trm_op_t value, trm_opcode_e opcode);
    return (value.status == ST_OK) && (value.event_type == EV_COMPLETION)
           && (value.cmd.opcode == opcode);
  endfunction

  task automatic report(string message);
    errors++;
    $error("%s: %s", name, message);
    if (errors > 20) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  // Completion that the unit builds itself
  function automatic trm_cpl_t own_cpl(trm_op_t value);
    trm_cpl_t expected;
    expected.event_type = value.event_type;
    expected.opcode = value.cmd.opcode;
    expected.status = value.status;
    expected.queue = value.queue;
    expected.ring_index = value.ring_index;
    expected.dest_slot = '0;
    expected.tracked = 1'b0;
    expected.count_select = 1'b0;
    expected.event_on_success = value.cmd.flags.event_on_success;
    expected.counter = value.cmd.counter;
    expected.event_queue = value.cmd.event_queue;
    expected.dest = value.cmd.dest;
    expected.length = value.cmd.length;
    expected.local_addr = value.cmd.local_addr;
    expected.remote_addr = value.cmd.remote_addr;
    return expected;
  endfunction

  // Which merged streams carry a completion
  // A counter add or set updates no counter on completion, whatever bit 15
  // of its counter field holds
  function automatic bit wants_ctr(trm_cpl_t value);
    return (value.event_type == EV_COMPLETION) && value.counter.enable
           && (value.opcode != OP_CTR_ADD) && (value.opcode != OP_CTR_SET);
  endfunction

  function automatic bit wants_evt(trm_cpl_t value);
    return (value.status != ST_OK) || value.event_on_success || (value.event_type != EV_COMPLETION);
  endfunction

  // Random operation of one queue
  function automatic trm_op_t random_op(int unsigned queue);
    trm_op_t value;
    int unsigned kind;
    value = '0;
    value.queue = QueueW'(queue);
    value.ring_index = RingIndexW'(queue_ring[queue]);
    value.status = ST_OK;
    value.event_type = EV_COMPLETION;
    value.cmd.dest = NodeW'(16'h0200 + $urandom_range(num_dests - 1));
    value.cmd.length = $urandom_range(1, 5000);
    value.cmd.local_addr = {$urandom, $urandom};
    value.cmd.remote_addr = {$urandom, $urandom};
    value.cmd.counter = trm_ctr_ref_t'($urandom);
    value.cmd.event_queue = 8'($urandom);
    value.cmd.flags.event_on_success = chance(30);
    kind = $urandom_range(99);
    if (throughput) begin
      kind = 0;
    end
    // a blocking queue sends puts and fences to one slow node, and the other
    // queues stream puts to the other nodes
    if (throughput && (blockers != 0)) begin
      value.cmd.dest = NodeW'(16'h0201 + $urandom_range(num_dests - 2));
    end
    if (throughput && (queue < blockers) && blockers_fence) begin
      value.cmd.dest = NodeW'(16'h0200);
    end
    if (throughput && (queue < blockers) && blockers_fence && chance(30)) begin
      value.cmd.opcode = OP_FENCE;
    end else if (kind < 40) begin
      value.cmd.opcode = OP_PUT;
    end else if (kind < 47) begin
      value.cmd.opcode = OP_PUT_INLINE;
    end else if (kind < 57) begin
      value.cmd.opcode = OP_ATOMIC;
    end else if (kind < 67) begin
      value.cmd.opcode = OP_GET;
    end else if (kind < 67 + fence_percent) begin
      value.cmd.opcode = OP_FENCE;
    end else if (kind < 67 + fence_percent + quiet_percent) begin
      value.cmd.opcode = OP_QUIET;
    end else if (kind < 90 - released_percent - counter_percent) begin
      value.cmd.opcode = OP_NOP;
    end else if (kind < 90 - released_percent) begin
      value.cmd.opcode = chance(50) ? OP_CTR_ADD : OP_CTR_SET;
    end else if (kind < 90) begin
      value.cmd.opcode = chance(50) ? OP_PUT : OP_ATOMIC;
      value.cmd.flags.triggered = !latency;
    end else if (kind < 95) begin
      value.cmd.opcode = OP_PUT;
      value.status = ST_MALFORMED;
    end else if (kind < 97) begin
      value.event_type = chance(50) ? EV_QUEUE_ERROR : EV_QUEUE_DISABLED;
      value.status = (value.event_type == EV_QUEUE_ERROR) ? ST_FETCH : ST_OK;
    end else begin
      value.cmd.opcode = chance(50) ? OP_PUT : OP_ATOMIC;
      value.cmd.flags.triggered = !latency;
    end
    // keep most completions visible on an output, and every fence
    if ((!is_tag_op(value) && (latency || chance(85))) || is_kind(value, OP_FENCE)) begin
      value.cmd.counter.enable = 1'b1;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and gating
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  int unsigned idle_run;
  int unsigned gated_cycles;

  // Gate like the control unit, and wake on any input valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_en <= 1'b1;
      idle_run <= 0;
      gated_cycles <= 0;
    end else begin
      idle_run <= idle ? idle_run + 1 : 0;
      gated_cycles <= gated_cycles + int'(!clk_en);
      if (op_valid || rel_valid || tag_valid || trk_retire_valid || trk_cpl_valid || reg_req_valid
          || answer_valid || sweep_done_valid) begin
        clk_en <= 1'b1;
      end else if (gating && idle && (idle_run > 4) && chance(30)) begin
        clk_en <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks at issue and completion
  // ---------------------------------------------------------------------------

  // A put or atomic may leave only once every earlier one of its queue to the
  // same destination before the last fence has retired
  task automatic check_fence(op_t item);
    foreach (ops[key]) begin
      if (!ops[key].retired && is_fenced_kind(
              ops[key].op
          ) && (ops[key].op.queue == item.op.queue) && (ops[key].op.cmd.dest == item.op.cmd.dest) &&
              (ops[key].epoch < item.after)) begin
        report($sformatf(
               "queue %0d ring %0d to node %h issued before ring %0d behind a fence (released %0d, from a post %0d, answered at %0d, entered at %0d, issued %0d)",
               item.op.queue,
               item.op.ring_index,
               item.op.cmd.dest,
               ops[key].op.ring_index,
               ops[key].op.released,
               ops[key].is_post,
               ops[key].answered_cycle,
               accept_cycle[key],
               ops[key].issued
               ));
      end
    end
  endtask

  // An entry holds one destination while it counts operations
  task automatic check_entry(trm_issue_t value);
    foreach (ops[key]) begin
      if (ops[key].issued && !ops[key].retired && is_fenced_kind(
              ops[key].op
          ) && ops[key].cpl.tracked && (ops[key].op.queue == value.op.queue)) begin
        if ((ops[key].cpl.dest_slot == value.dest_slot) != (ops[key].op.cmd.dest == value.op.cmd.dest)
            && value.tracked) begin
          report($sformatf(
                 "queue %0d entry %0d counts nodes %h and %h",
                 value.op.queue,
                 value.dest_slot,
                 ops[key].op.cmd.dest,
                 value.op.cmd.dest
                 ));
        end
      end
    end
  endtask

  // A quiet completes after every earlier operation of its queue, and after
  // their completions on the same stream
  task automatic check_quiet(op_t item, bit on_ctr);
    foreach (ops[key]) begin
      // an earlier put, get or atomic that failed before issue completes at
      // once, and its report must come first too
      if ((ops[key].op.queue == item.op.queue) && (ops[key].seq < item.order) && !ops[key].takes_tag
          && is_failed_op(ops[key].op)
          && (on_ctr ? (ops[key].want_ctr && !ops[key].seen_ctr)
                     : (ops[key].want_evt && !ops[key].seen_evt))) begin
        report($sformatf(
               "quiet ring %0d of queue %0d reported before failed ring %0d",
               item.op.ring_index,
               item.op.queue,
               ops[key].op.ring_index
               ));
      end
      if ((ops[key].op.queue == item.op.queue) && (ops[key].seq < item.order) && ops[key].takes_tag) begin
        if (!ops[key].completed) begin
          report($sformatf(
                 "quiet ring %0d of queue %0d completed before ring %0d",
                 item.op.ring_index,
                 item.op.queue,
                 ops[key].op.ring_index
                 ));
        end else if (on_ctr ? (ops[key].want_ctr && !ops[key].seen_ctr)
                            : (ops[key].want_evt && !ops[key].seen_evt)) begin
          report($sformatf(
                 "quiet ring %0d of queue %0d reported before ring %0d",
                 item.op.ring_index,
                 item.op.queue,
                 ops[key].op.ring_index
                 ));
        end
      end
    end
  endtask

  // Count a quiet whose last earlier operation retired ahead of its record,
  // so that the quiet drained while that record was owed
  task automatic count_behind_records(op_t item);
    int unsigned last_retire;
    int unsigned last_key;
    bit found;
    found = 0;
    last_retire = 0;
    last_key = 0;
    foreach (ops[key]) begin
      if ((ops[key].op.queue == item.op.queue) && (ops[key].seq < item.order) && ops[key].retired
          && (!found || (ops[key].retire_cycle > last_retire))) begin
        found = 1;
        last_retire = ops[key].retire_cycle;
        last_key = key;
      end
    end
    if (found && (ops[last_key].cpl_cycle > last_retire)) begin
      quiets_behind_records++;
      if (!item.parked) at_once_behind_records++;
    end
  endtask

  // A parked quiet or fence reports within 4 cycles of the record of the
  // last operation taken before it parked. Only directed runs without stalls
  // keep both outputs ready, as the bound assumes. The tracker's offers in
  // between are counted for the report only, because a drained wait goes
  // ahead of them.
  task automatic check_wait_bound(op_t item);
    int unsigned last_cycle;
    int unsigned last_offers;
    int unsigned span;
    int unsigned between;
    bit found;
    if (open_waits[item.op.queue] > 0) open_waits[item.op.queue]--;
    if (!directed || (stall_max != 0) || slow_events) return;
    found = 0;
    last_cycle = 0;
    last_offers = 0;
    foreach (ops[key]) begin
      if ((ops[key].op.queue == item.op.queue) && (ops[key].seq < item.seq) && ops[key].takes_tag
          && ops[key].completed && (!found || (ops[key].cpl_cycle > last_cycle))) begin
        found = 1;
        last_cycle = ops[key].cpl_cycle;
        last_offers = ops[key].cpl_offers;
      end
    end
    if (!found) begin
      report($sformatf("parked wait ring %0d of queue %0d has no earlier operation",
                       item.op.ring_index, item.op.queue));
      return;
    end
    span = cycle - last_cycle;
    between = offers - last_offers - 1;
    if (span > WaitBound) begin
      report($sformatf(
             "%s ring %0d of queue %0d reported %0d cycles after its last earlier completion, bound %0d",
             is_kind(item.op, OP_FENCE) ? "fence" : "quiet", item.op.ring_index, item.op.queue,
             span, WaitBound));
    end
    if (span > worst_wait) begin
      worst_wait = span;
      worst_wait_n = between;
    end
    waits_timed++;
    if (is_kind(item.op, OP_FENCE)) fences_timed++;
  endtask

  // Take a merged completion off the expectations
  task automatic check_output(trm_cpl_t value, bit on_ctr);
    int unsigned key;
    key = key_of(value.queue, value.ring_index);
    outputs++;
    // a list release parked for a drain, of a queue disabled since it was
    // taken, is cancelled when it is decided again
    if (ops.exists(key) && list_pending.exists(key) && !ops[key].issued
        && (value.status == ST_CANCELLED)
        && (disables_seen[value.queue] != pending_disables[key])) begin
      ops[key].op.status = ST_CANCELLED;
      ops[key].takes_tag = 0;
      ops[key].cpl = own_cpl(ops[key].op);
      ops[key].want_ctr = wants_ctr(ops[key].cpl);
      ops[key].want_evt = wants_evt(ops[key].cpl);
      ops[key].completed = 1;
      list_pending.delete(key);
      pending_disables.delete(key);
      releases_cancelled++;
    end
    if (!ops.exists(key)) begin
      report($sformatf(
             "%s completion for queue %0d ring %0d that the model does not expect",
             on_ctr ? "counter" : "event",
             value.queue,
             value.ring_index
             ));
      return;
    end
    // a post that found no trigger slot completes at once with its own status
    if (ops[key].is_post && !ops[key].sent && (value.status == ST_NO_TRIGGER_SLOT)) begin
      if (!ops[key].failed) begin
        ops[key].failed = 1;
        posts_failed++;
        ops[key].cpl = own_cpl(ops[key].op);
        ops[key].cpl.status = ST_NO_TRIGGER_SLOT;
        ops[key].want_ctr = wants_ctr(ops[key].cpl);
        ops[key].want_evt = wants_evt(ops[key].cpl);
        if (ops[key].held_at_report + 5 < NumTriggered) begin
          report($sformatf("queue %0d ring %0d found no trigger slot with %0d of %0d in use",
                           value.queue, value.ring_index, ops[key].held_at_report, NumTriggered));
        end
      end
    end
    if (!ops[key].completed) begin
      report($sformatf(
             "queue %0d ring %0d reported before it completed", value.queue, value.ring_index));
      return;
    end
    if (value !== ops[key].cpl) begin
      report($sformatf(
             "queue %0d ring %0d reported with different fields", value.queue, value.ring_index));
    end
    // the records of a queue leave each output in the order they were taken
    if (ops[key].recorded) begin
      if (ops[key].record_seq < last_record_out[on_ctr][value.queue]) begin
        report($sformatf("queue %0d ring %0d left the %s output out of record order",
                         value.queue, value.ring_index, on_ctr ? "counter" : "event"));
      end
      last_record_out[on_ctr][value.queue] = ops[key].record_seq;
    end
    if (on_ctr ? (!ops[key].want_ctr || ops[key].seen_ctr) : (!ops[key].want_evt || ops[key].seen_evt)) begin
      report($sformatf(
             "queue %0d ring %0d reported on the %s stream unexpectedly",
             value.queue,
             value.ring_index,
             on_ctr ? "counter" : "event"
             ));
    end
    if (is_kind(ops[key].op, OP_QUIET) || (ops[key].op.event_type != EV_COMPLETION)) begin
      check_quiet(ops[key], on_ctr);
      if (is_kind(ops[key].op, OP_QUIET) && !ops[key].seen_ctr && !ops[key].seen_evt) begin
        count_behind_records(ops[key]);
      end
    end
    if (ops[key].parked && !ops[key].seen_ctr && !ops[key].seen_evt) begin
      check_wait_bound(ops[key]);
    end
    if (is_kind(ops[key].op, OP_FENCE) && !ops[key].seen_ctr && !ops[key].seen_evt) begin
      fences_done[value.queue]++;
    end
    if (!on_ctr && (value.status == ST_CANCELLED)
        && ((value.opcode == OP_CTR_ADD) || (value.opcode == OP_CTR_SET))) begin
      counters_cancelled++;
    end
    if (on_ctr) ops[key].seen_ctr = 1;
    else ops[key].seen_evt = 1;
  endtask

  // Retire an operation of the model once nothing more is expected of it
  task automatic retire_done();
    int unsigned keys[$];
    foreach (ops[key]) begin
      if (ops[key].completed && (ops[key].seen_ctr == ops[key].want_ctr)
          && (ops[key].seen_evt == ops[key].want_evt)
          && !(ops[key].is_post && !ops[key].answered && !ops[key].failed)
          && !ops[key].once_open
          && !(ops[key].is_counter && !ops[key].sent)) begin
        keys.push_back(key);
      end
    end
    // keep those that a later check may still need
    foreach (keys[i]) begin
      bit needed;
      needed = 0;
      foreach (ops[other]) begin
        if (!ops[other].completed && (ops[other].op.queue == ops[keys[i]].op.queue)
            && (ops[other].seq > ops[keys[i]].seq)
            && (is_kind(ops[other].op, OP_QUIET) || is_kind(ops[other].op, OP_FENCE))) begin
          needed = 1;
        end
      end
      if (!needed) ops.delete(keys[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  bit reg_waiting;
  bit reg_expect_error;
  int unsigned release_wait_start;
  int unsigned release_key;
  bit release_timing;
  int unsigned next_queue;
  int unsigned send_queue;
  int unsigned accept_cycle[int unsigned];
  int unsigned tracker_sleep;

  // Find the parked head that the retirement of done should release
  task automatic predict_release(op_t done);
    int head;
    int unsigned head_seq;
    bit blocked;
    if (!is_fenced_kind(done.op)) return;
    head = -1;
    head_seq = '1;
    foreach (ops[key]) begin
      if (ops[key].ordered && !ops[key].issued && (ops[key].op.queue == done.op.queue)
          && (ops[key].seq < head_seq)) begin
        head = key;
        head_seq = ops[key].seq;
      end
    end
    if (head < 0) return;
    if (!is_fenced_kind(
            ops[head].op
        ) || (ops[head].op.cmd.dest != done.op.cmd.dest) || (ops[head].after <= done.epoch) ||
            (cycle < accept_cycle[head] + 8)) begin
      return;
    end
    // only a head parked on its entry, behind nothing that still has to pass
    foreach (ops[key]) begin
      if ((ops[key].op.queue == done.op.queue) && (ops[key].seq < head_seq)) begin
        if (!(ops[key].takes_tag ? ops[key].issued : ops[key].completed)
            || (cycle < ops[key].passed + 6)) begin
          return;
        end
      end
    end
    blocked = 0;
    foreach (ops[key]) begin
      if (!ops[key].retired && is_fenced_kind(
              ops[key].op
          ) && (ops[key].op.queue == done.op.queue) && (ops[key].op.cmd.dest == done.op.cmd.dest) &&
              (ops[key].epoch < ops[head].after)) begin
        blocked = 1;
      end
    end
    if (!blocked && !release_timing) begin
      release_timing = 1;
      release_key = head;
      release_wait_start = cycle;
    end
  endtask

  // Note when the last retirement that a parked put or atomic waits for is
  // taken, to time its issue from there
  task automatic free_fenced(op_t done);
    if (!is_fenced_kind(done.op)) return;
    foreach (ops[key]) begin
      if (ops[key].fence_parked && !ops[key].issued && !ops[key].freed
          && (ops[key].op.queue == done.op.queue) && (ops[key].op.cmd.dest == done.op.cmd.dest)
          && (done.epoch < ops[key].after)) begin
        bit blocked;
        blocked = 0;
        foreach (ops[other]) begin
          if (!ops[other].retired && (other != key) && is_fenced_kind(ops[other].op)
              && (ops[other].op.queue == done.op.queue)
              && (ops[other].op.cmd.dest == done.op.cmd.dest)
              && (ops[other].epoch < ops[key].after)) begin
            blocked = 1;
          end
        end
        if (!blocked) begin
          ops[key].freed = 1;
          ops[key].freed_cycle = cycle;
          if (!ctr_cpl_ready && !evt_cpl_ready) freed_in_stall++;
        end
      end
    end
  endtask

  // Enter a command into the model when the ordering unit takes it
  task automatic enter_model(trm_op_t value);
    op_t item;
    int unsigned key;
    accepted++;
    item = '{default: 0};
    item.op = value;
    item.seq = queue_seq[value.queue]++;
    item.order = item.seq;
    item.takes_tag = is_tag_op(value);
    item.ordered = is_tag_op(value) && !value.released;
    item.issued = 0;
    item.completed = 0;
    item.noticed = 0;
    item.seen_ctr = 0;
    item.seen_evt = 0;
    item.passed = cycle;
    if (is_kind(value, OP_FENCE)) begin
      queue_epoch[value.queue]++;
    end
    item.epoch = queue_epoch[value.queue];
    // a released operation meets the table as it stands, so it is held
    // only by fences already seen to complete
    item.after = value.released ? fences_done[value.queue] : item.epoch;
    if (!item.takes_tag) begin
      item.cpl = own_cpl(value);
      item.want_ctr = wants_ctr(item.cpl);
      item.want_evt = wants_evt(item.cpl);
      // a completion that neither stream carries cannot be seen
      item.completed = !item.want_ctr && !item.want_evt;
    end
    // a counter command or a post that leaves for the counter unit completes
    // nowhere, and a post that fails says so on its completion
    item.is_post = is_post_op(value);
    item.is_counter = is_counter_op(value);
    if (item.is_post || item.is_counter) begin
      item.want_ctr = 0;
      item.want_evt = 0;
      item.completed = 1;
    end
    if (item.is_post) begin
      posts_taken++;
      item.held_at_report = slots_held;
    end
    if (item.is_counter) counters_taken++;
    key = key_of(value.queue, value.ring_index);
    // a release takes the place of its post
    if (value.released && ops.exists(key) && ops[key].is_post) ops.delete(key);
    if (ops.exists(key)) report("ring index used twice");
    // a fence, quiet or queue event acts only once no earlier post of its
    // queue is open: linked, or its release at once taken by the decision
    // stage. A linked answer takes two cycles to reach the decision.
    if (is_kind(value, OP_FENCE) || is_kind(value, OP_QUIET)
        || (value.event_type != EV_COMPLETION)) begin
      foreach (ops[other]) begin
        if ((ops[other].op.queue == value.queue) && ops[other].is_post && !ops[other].failed) begin
          if (!ops[other].sent) begin
            ops[other].fenced_over = 1;
          end else if (!ops[other].answered || (ops[other].answered_cycle + 3 > cycle)) begin
            report($sformatf("queue %0d ring %0d took effect before post ring %0d was linked",
                             value.queue, value.ring_index, ops[other].op.ring_index));
          end
        end
        if ((ops[other].op.queue == value.queue) && ops[other].once
            && (ops[other].seq < item.seq)) begin
          if (ops[other].once_open) begin
            report($sformatf("queue %0d ring %0d took effect before the release at once of ring %0d",
                             value.queue, value.ring_index, ops[other].op.ring_index));
          end else if (is_kind(value, OP_QUIET)) begin
            quiet_after_at_once++;
          end
        end
      end
    end
    ops[key] = item;
    accept_cycle[key] = cycle;
  endtask

  // A release that the decision stage took: a list release takes its place
  // now, whether it issues or parks, and a release of a disabling queue or
  // moved by a sweep completes as cancelled
  task automatic take_release(trm_op_t value);
    int unsigned key;
    bit cancel;
    key = key_of(value.queue, value.ring_index);
    cancel = tb_disabling[value.queue] || value.rel_info.cancelled;
    if (cancel) releases_cancelled++;
    if (value.rel_info.at_once) begin
      if (!ops.exists(key) || !ops[key].once) begin
        report($sformatf("release at once of queue %0d ring %0d that the model does not expect",
                         value.queue, value.ring_index));
        return;
      end
      ops[key].once_open = 0;
      if (cancel) begin
        ops[key].op.status = ST_CANCELLED;
        ops[key].takes_tag = 0;
        ops[key].cpl = own_cpl(ops[key].op);
        ops[key].want_ctr = wants_ctr(ops[key].cpl);
        ops[key].want_evt = wants_evt(ops[key].cpl);
        ops[key].completed = !ops[key].want_ctr && !ops[key].want_evt;
      end
    end else if (cancel) begin
      value.status = ST_CANCELLED;
      enter_model(value);
    end else begin
      enter_model(value);
      list_pending[key] = value;
      pending_disables[key] = disables_seen[value.queue];
    end
  endtask

  // Whether a command of the queue may be sent now
  function automatic bit can_send(int unsigned queue);
    if (fe_paused[queue] || (ring_sent[queue] >= ring_cmds[queue].size())) return 0;
    // nothing follows a queue event until it is taken, as nothing of a
    // disabled or failed queue is left
    if ((ring_sent[queue] != 0) && (ring_cmds[queue][0].event_type != EV_COMPLETION)) return 0;
    // a queue event leaves only when nothing of its queue is open
    if (ring_cmds[queue][ring_sent[queue]].event_type != EV_COMPLETION) begin
      return (ring_sent[queue] == 0);
    end
    return 1;
  endfunction

  function automatic bit is_ring(trm_op_t value);
    return !value.released && (value.event_type == EV_COMPLETION);
  endfunction

  // A queue's error and disabled events are reported as a ring command is,
  // but carry no epoch
  function automatic bit is_reported(trm_op_t value);
    return is_ring(value) || (value.event_type != EV_COMPLETION);
  endfunction

  task automatic reset_model();
    ops.delete();
    for (int unsigned q = 0; q < NumQueues; q++) begin
      rel_list[q].delete();
      unanswered_of[q] = 0;
      tb_disabling[q] = 0;
      sweep_open[q] = 0;
      tb_swept[q] = 0;
      disables_seen[q] = 0;
    end
    rel_flight.delete();
    list_pending.delete();
    pending_disables.delete();
    free_slots.delete();
    for (int unsigned t = 0; t < NumTriggered; t++) free_slots.push_back(t);
    rel_pick = 0;
    unanswered_posts = 0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      ring_cmds[q].delete();
      ring_sent[q] = 0;
      fe_epoch[q] = 0;
      fe_paused[q] = 0;
    end
    accept_cycle.delete();
    flight.delete();
    answer_due.delete();
    list_due.delete();
    slots_held = 0;
    posts_taken = 0;
    posts_sent = 0;
    posts_failed = 0;
    counters_taken = 0;
    counters_sent = 0;
    for (int unsigned q = 0; q < NumQueues; q++) last_ctr_seq[q] = 0;
    free_tags.delete();
    owed.delete();
    retires_sent = 0;
    records_behind = 0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      last_record_out[0][q] = 0;
      last_record_out[1][q] = 0;
    end
    for (int unsigned q = 0; q < NumQueues; q++) begin
      queue_seq[q] = 0;
      queue_epoch[q] = 0;
      head_blocked[q] = 0;
      head_block_seq[q] = 0;
      fences_done[q] = 0;
      queue_ring[q] = 0;
      last_issued_seq[q] = 0;
    end
    for (int unsigned t = 0; t < TestTags; t++) begin
      tag_busy[t] = 0;
      tag_gen[t]  = $urandom_range(63);
      free_tags.push_back('{gen: GenW'(tag_gen[t]), tag: TagW'(t)});
    end
    reg_waiting = 0;
    release_timing = 0;
    tracker_sleep = 0;
  endtask

  task automatic drive_idle();
    op_valid <= 1'b0;
    rel_valid <= 1'b0;
    rel <= '0;
    prefetch_ready <= 1'b0;
    tag_valid <= 1'b0;
    trk_retire_valid <= 1'b0;
    trk_cpl_valid <= 1'b0;
    reg_req_valid <= 1'b0;
    issue_ready <= 1'b0;
    ctr_cpl_ready <= 1'b0;
    evt_cpl_ready <= 1'b0;
    ctr_cmd_ready <= 1'b0;
    answer_valid <= 1'b0;
    answer <= '0;
    sweep_ready <= 1'b0;
    sweep_done_valid <= 1'b0;
    sweep_done_queue <= '0;
    op <= '0;
    tag <= '0;
    trk_retire <= '0;
    trk_cpl <= '0;
    reg_req <= '0;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      drive_idle();
      if (op_ready || tag_ready || issue_valid || trk_cpl_ready || ctr_cpl_valid || evt_cpl_valid
          || reg_req_ready || reg_rsp_valid || park_busy) begin
        report("an output is high during reset");
      end
    end else if (!finished) begin
      bit progress;
      progress = 0;

      if (!clk_en && (op_ready || tag_ready || issue_valid || trk_retire_ready || trk_cpl_ready
                      || ctr_cpl_valid || evt_cpl_valid || reg_req_ready || reg_rsp_valid)) begin
        report("an output is high while the clock enable is low");
      end
      if (err.valid) begin
        report("the ordering unit reported an error");
      end

      // register window
      if (reg_rsp_valid) begin
        if (!reg_waiting) report("register response without a request");
        if (reg_rsp.error != reg_expect_error) report("register response error bit is wrong");
        if (!reg_expect_error && (reg_rsp.rdata > NumParking)) begin
          report($sformatf("%0d parked operations read back", reg_rsp.rdata));
        end
        reg_waiting = 0;
      end
      if (reg_req_valid && reg_req_ready) begin
        reg_waiting = 1;
      end

      // operations in: a queue event is not reported and enters the model
      // when it is sent, and a ring command enters when it is taken
      if (op_valid && op_ready) begin
        progress = 1;
        if (!is_reported(op)) begin
          void'(ring_cmds[op.queue].pop_front());
          if (ring_sent[op.queue] != 1) report("a queue event was sent behind open commands");
          ring_sent[op.queue]--;
          enter_model(op);
        end
      end
      // a release is taken whenever the decision stage moves, and its slot
      // must come back exactly once
      if (rel_valid && rel_ready) begin
        progress = 1;
        if (rel_flight.exists(rel.rel_info.slot)) begin
          report($sformatf("trigger slot %0d released twice", rel.rel_info.slot));
        end
        rel_flight[rel.rel_info.slot] = rel;
        if ($test$plusargs("trace")) $display("%0d rel q%0d r%0d slot %0d once %0d", cycle, rel.queue, rel.ring_index, rel.rel_info.slot, rel.rel_info.at_once);
      end

      // reports from the decision stage, then queues that may go on
      if (report_valid) begin
        int unsigned queue;
        bit for_event;
        queue = report_value.queue;
        progress = 1;
        for_event = (ring_cmds[queue].size() != 0)
                    && (ring_cmds[queue][0].event_type != EV_COMPLETION);
        if (ring_cmds[queue].size() != 0) begin
          trm_op_t head_op;
          head_op = ring_cmds[queue][0];
          if ((head_op.event_type == EV_QUEUE_DISABLED)
              || ((head_op.event_type == EV_COMPLETION) && (head_op.status == ST_CANCELLED))) begin
            if (!tb_disabling[queue]) disables_seen[queue]++;
            tb_disabling[queue] = 1;
          end
          if (!report_value.taken && is_post_op(head_op)) begin
            room_waits++;
            room_waiting[queue] = 1;
            if ((scenario == "post_fair") && (queue == 2) && !room_marked) begin
              room_marked = 1;
              room_ahead = 0;
              room_free = PostRoom - unanswered_posts;
            end
          end
          if (report_value.taken && (head_op.event_type == EV_QUEUE_DISABLED)) begin
            if (!tb_swept[queue]) begin
              report($sformatf("disabled event of queue %0d taken before its sweep ended", queue));
            end
            tb_disabling[queue] = 0;
            tb_swept[queue] = 0;
          end
        end
        if (report_value.taken) begin
          if ((ring_sent[queue] == 0) || (ring_cmds[queue].size() == 0)) begin
            report($sformatf("queue %0d reported a command taken that was not sent", queue));
          end else begin
            trm_op_t value;
            value = ring_cmds[queue].pop_front();
            value.epoch = EpochW'(fe_epoch[queue]);
            ring_sent[queue]--;
            taken_count++;
            enter_model(value);
            if ((scenario == "release_stream") && is_kind(value, OP_FENCE)) begin
              pre_fence_epoch = queue_epoch[queue];
            end
            if (report_value.rewind
                && (is_kind(value, OP_QUIET) || is_kind(value, OP_FENCE))) begin
              ops[key_of(value.queue, value.ring_index)].parked = 1;
              open_waits[queue]++;
            end
            if (report_value.rewind && is_fenced_kind(value)) begin
              ops[key_of(value.queue, value.ring_index)].fence_parked = 1;
            end
            if (head_blocked[queue]) begin
              ops[key_of(value.queue, value.ring_index)].order = head_block_seq[queue];
              head_blocked[queue] = 0;
            end
          end
        end else if (report_value.rewind && !head_blocked[queue]) begin
          head_blocked[queue] = 1;
          head_block_seq[queue] = queue_seq[queue];
        end
        if (report_value.rewind) begin
          if (fe_paused[queue]) report($sformatf("queue %0d rewound while it waits", queue));
          // a fence or quiet held for the answers to earlier posts
          if (!report_value.taken && !for_event && (ring_cmds[queue].size() != 0)
              && (is_kind(ring_cmds[queue][0], OP_FENCE) || is_kind(ring_cmds[queue][0], OP_QUIET)))
          begin
            foreach (ops[other]) begin
              if ((ops[other].op.queue == queue) && ops[other].is_post && !ops[other].failed
                  && !(ops[other].answered && (ops[other].answered_cycle + 3 <= cycle))) begin
                answer_waits++;
                break;
              end
            end
          end
          stale_sent += ring_sent[queue];
          // a disabled event that waits for its queue bumps no epoch
          if (!for_event) begin
            fe_epoch[queue] = (fe_epoch[queue] + 1) % (1 << EpochW);
          end else begin
            disabled_waits++;
          end
          ring_sent[queue] = 0;
          fe_paused[queue] = 1;
          rewinds++;
        end
      end
      for (int way = 0; way < ResumeWays; way++) begin
        if (resume_valid[way]) begin
          progress = 1;
          if (!fe_paused[resume_queue[way]]) begin
            report($sformatf("queue %0d told to go on while it does not wait", resume_queue[way]));
          end
          fe_paused[resume_queue[way]] = 0;
          resumes++;
          // a queue resumed from a room wait was given a credit. Queue 2
          // must get one of the credits free when it starts to wait or one of
          // the next two that answers return.
          if (room_waiting[resume_queue[way]]) begin
            room_waiting[resume_queue[way]] = 0;
            if (room_marked && (resume_queue[way] == 2)) begin
              room_marked = 0;
              room_sends++;
              if (room_ahead + 1 > room_free + room_worst) begin
                room_worst = room_ahead + 1 - room_free;
              end
            end else if (room_marked) begin
              room_ahead++;
            end
          end
        end
      end

      // every release comes back once on the slot return lane
      if (slot_return_valid) begin
        progress = 1;
        if ($test$plusargs("trace")) $display("%0d ret q%0d slot %0d hb %0d", cycle, slot_return.queue, slot_return.slot, slot_return.handback);
        if (!rel_flight.exists(slot_return.slot)) begin
          report($sformatf("trigger slot %0d returned but not in flight", slot_return.slot));
        end else begin
          trm_op_t value;
          value = rel_flight[slot_return.slot];
          rel_flight.delete(slot_return.slot);
          if (slot_return.queue != value.queue) report("slot returned with another queue");
          if (slot_return.handback) begin
            handbacks++;
            if (tb_disabling[value.queue] || value.rel_info.cancelled) begin
              report($sformatf("release of disabling queue %0d handed back", value.queue));
            end
            rel_list[value.queue].push_front(value);
          end else begin
            free_slots.push_back(slot_return.slot);
            if (slots_held == 0) report("a trigger slot freed with none held");
            else slots_held--;
            take_release(value);
          end
        end
      end

      // sweep requests only for a disabling queue whose posts are answered
      if (sweep_valid && sweep_ready) begin
        progress = 1;
        if (!tb_disabling[sweep_queue] || (unanswered_of[sweep_queue] != 0)
            || sweep_open[sweep_queue] || tb_swept[sweep_queue]) begin
          report($sformatf("sweep of queue %0d not expected", sweep_queue));
        end else begin
          answer_t keep[$];
          keep.delete();
          sweeps++;
          if ($test$plusargs("trace")) $display("%0d sweep q%0d", cycle, sweep_queue);
          sweep_open[sweep_queue] = 1;
          // move the queue's listed slots to its released list as cancelled
          foreach (list_due[i]) begin
            if (list_due[i].rel_op.queue == sweep_queue) begin
              trm_op_t value;
              value = list_due[i].rel_op;
              value.rel_info.cancelled = 1'b1;
              rel_list[sweep_queue].push_back(value);
            end else begin
              keep.push_back(list_due[i]);
            end
          end
          list_due = keep;
        end
      end

      // read-ahead notices name a parked put that has not left
      if (prefetch_valid && prefetch_ready) begin
        int unsigned key;
        key = key_of(prefetch.op.queue, prefetch.op.ring_index);
        notices++;
        if (!ops.exists(key) || ops[key].issued || !ops[key].takes_tag
            || !((prefetch.op.cmd.opcode == OP_PUT) || (prefetch.op.cmd.opcode == OP_PUT_SIGNAL))) begin
          report($sformatf("notice for queue %0d ring %0d, which is no parked put",
                           prefetch.op.queue, prefetch.op.ring_index));
        end else begin
          ops[key].noticed = 1;
          ops[key].notice_tag = prefetch.tag;
        end
      end

      // tags handed over
      if (tag_valid && tag_ready) begin
        void'(free_tags.pop_front());
      end

      // counter commands and posts reach the counter model in queue order,
      // each once, and a post only with a trigger slot free
      if (ctr_cmd_valid && ctr_cmd_ready) begin
        int unsigned key;
        progress = 1;
        key = key_of(ctr_cmd.queue, ctr_cmd.ring_index);
        if (!ops.exists(key) || !(ops[key].is_post || ops[key].is_counter) || ops[key].sent
            || ops[key].failed) begin
          report($sformatf("counter command of queue %0d ring %0d that the model does not expect",
                           ctr_cmd.queue, ctr_cmd.ring_index));
        end else begin
          if ((ctr_cmd.cmd !== ops[key].op.cmd)
              || ((ctr_cmd.kind == CTR_CMD_POST) != ops[key].is_post)
              || (ops[key].is_counter
                  && ((ctr_cmd.kind == CTR_CMD_SET) != (ops[key].op.cmd.opcode == OP_CTR_SET)))) begin
            report($sformatf("counter command of queue %0d ring %0d differs from the one sent",
                             ctr_cmd.queue, ctr_cmd.ring_index));
          end
          if ((ops[key].seq < last_ctr_seq[ctr_cmd.queue])) begin
            report($sformatf("counter command of queue %0d ring %0d out of queue order",
                             ctr_cmd.queue, ctr_cmd.ring_index));
          end
          last_ctr_seq[ctr_cmd.queue] = ops[key].seq;
          ops[key].sent = 1;
          if (ops[key].is_counter) counters_sent++;
          if (ops[key].is_post) begin
            answer_t due;
            posts_sent++;
            if (ops[key].fenced_over) begin
              report($sformatf("a fence or quiet of queue %0d acted before post ring %0d was sent",
                               ctr_cmd.queue, ctr_cmd.ring_index));
            end
            if (slots_held >= NumTriggered) report("a post was sent with every trigger slot held");
            if (unanswered_posts >= PostRoom) report("a post was sent with no post room left");
            if (unanswered_of[ctr_cmd.queue] >= QueuePostCap) begin
              report($sformatf("queue %0d sent a post with %0d unanswered", ctr_cmd.queue,
                               unanswered_of[ctr_cmd.queue]));
            end
            slots_held++;
            unanswered_posts++;
            unanswered_of[ctr_cmd.queue]++;
            due.item = ops[key];
            due.at_once = chance(at_once_percent);
            due.due = cycle + ((answer_delay_of[ctr_cmd.queue] != 0)
                               ? answer_delay_of[ctr_cmd.queue] : $urandom_range(1, answer_max));
            due.rel_op = ops[key].op;
            due.rel_op.released = 1'b1;
            due.rel_op.epoch = '0;
            due.rel_op.rel_info.slot = TrigSlotW'(free_slots.pop_front());
            due.rel_op.rel_info.at_once = due.at_once;
            due.rel_op.rel_info.count_select = ctr_cmd.count_select;
            answer_due.push_back(due);
          end
        end
      end

      // a linked post is released later to the tail of its queue's list
      while ((list_due.size() > 0) && (list_due[0].due <= cycle)) begin
        rel_list[list_due[0].rel_op.queue].push_back(list_due[0].rel_op);
        if ($test$plusargs("trace")) $display("%0d listrel q%0d r%0d slot %0d size %0d", cycle, list_due[0].rel_op.queue, list_due[0].rel_op.ring_index, list_due[0].rel_op.rel_info.slot, list_due.size());
        void'(list_due.pop_front());
      end

      // issue
      if (issue_valid && issue_ready) begin
        int unsigned key;
        progress = 1;
        issued++;
        if (issue.op.queue >= blockers) issued_stream++;
        if ((issue.op.queue == 0) && !issue.op.released) stream_issued++;
        if ((scenario == "release_stream") && issue.op.released && !issue.op.rel_info.at_once
            && (stream_release_cycle == 0)) begin
          stream_release_cycle = cycle;
        end
        if ((issue.op.queue != 0)
            && ((unanswered_posts >= PostRoom) || (unanswered_of[0] >= QueuePostCap))) begin
          issued_beside_room++;
        end
        key = key_of(issue.op.queue, issue.op.ring_index);
        if (issue.op.released && !issue.op.rel_info.at_once) begin
          if (!list_pending.exists(key)) begin
            report($sformatf("list release of queue %0d ring %0d issued but not taken",
                             issue.op.queue, issue.op.ring_index));
          end else begin
            list_pending.delete(key);
            pending_disables.delete(key);
          end
        end
        if (!ops.exists(key) || !ops[key].takes_tag || ops[key].issued) begin
          report($sformatf(
                 "issue of queue %0d ring %0d that the model does not expect",
                 issue.op.queue,
                 issue.op.ring_index
                 ));
        end else begin
          if (issue.op !== ops[key].op) report("issued operation differs from the one sent");
          if (ops[key].noticed && (issue.tag !== ops[key].notice_tag)) begin
            report("a parked put leaves with another tag than its notice");
          end
          if ((issue.tag.tag >= TestTags) || tag_busy[issue.tag.tag]) begin
            report($sformatf("tag %0d issued while in use", issue.tag.tag));
          end else begin
            tag_busy[issue.tag.tag] = 1;
          end
          if (issue.tracked && (issue.op.cmd.opcode == OP_GET)) report("a get was counted");
          if (!issue.tracked && is_fenced_kind(issue.op)) untracked++;
          if (ops[key].ordered) begin
            if ((ops[key].seq < last_issued_seq[issue.op.queue])) begin
              report($sformatf(
                     "queue %0d ring %0d issued out of order", issue.op.queue, issue.op.ring_index
                     ));
            end
            last_issued_seq[issue.op.queue] = ops[key].seq;
          end
          if (is_fenced_kind(issue.op)) begin
            check_fence(ops[key]);
            check_entry(issue);
          end
          // a parked put or atomic leaves in the cycle after the retirement
          // that frees it, whatever the outputs hold
          if (time_fenced && ops[key].fence_parked) begin
            if (!ops[key].freed) begin
              report($sformatf("queue %0d ring %0d left its slot before it was freed",
                               issue.op.queue, issue.op.ring_index));
            end else begin
              fenced_timed++;
              if (cycle - ops[key].freed_cycle > fenced_worst) begin
                fenced_worst = cycle - ops[key].freed_cycle;
              end
              if (cycle - ops[key].freed_cycle > 1) begin
                report($sformatf("queue %0d ring %0d issued %0d cycles after its last retirement",
                                 issue.op.queue, issue.op.ring_index,
                                 cycle - ops[key].freed_cycle));
              end
            end
          end
          ops[key].issued = 1;
          ops[key].passed = cycle;
          ops[key].cpl.tracked = issue.tracked;
          ops[key].cpl.dest_slot = issue.dest_slot;
          flight.push_back('{issue: issue,
                             due: cycle + $urandom_range(min_delay, max_delay)
                                  + ((issue.op.cmd.dest == 16'h0200) ? slow_delay : 0)});
        end
        if (release_timing && (key == release_key)) begin
          if (cycle - release_wait_start > worst_release)
            worst_release = cycle - release_wait_start;
          releases_timed++;
          release_timing = 0;
        end
      end

      // retirements from the tracker model, which lower the counts
      if (trk_retire_valid && trk_retire_ready) begin
        int unsigned key;
        progress = 1;
        key = retire_key;
        records_behind++;
        if (!ops.exists(key) || !ops[key].issued || ops[key].retired) begin
          report($sformatf("retirement of key %0h that the model does not expect", key));
        end else begin
          ops[key].retired = 1;
          ops[key].retire_cycle = cycle;
          if ((pre_fence_epoch != 0) && (trk_retire.queue == 0)
              && (ops[key].epoch < pre_fence_epoch) && is_fenced_kind(ops[key].op)) begin
            last_pre_fence_cpl = cycle;
          end
          if (issue_valid && (issue.op.queue == trk_retire.queue) && issue.tracked
              && trk_retire.tracked && (issue.dest_slot == trk_retire.dest_slot)) begin
            same_cycle++;
          end
          free_fenced(ops[key]);
          if (latency) begin
            predict_release(ops[key]);
          end
        end
      end

      // records from the tracker model, which only the reports use
      if (trk_cpl_valid && trk_cpl_ready) begin
        int unsigned key;
        progress = 1;
        completed++;
        key = key_of(trk_cpl.queue, trk_cpl.ring_index);
        if ((records_behind == 0) || !ops[key].retired) begin
          report($sformatf("record of queue %0d ring %0d taken ahead of its retirement",
                           trk_cpl.queue, trk_cpl.ring_index));
        end else begin
          records_behind--;
        end
        ops[key].completed = 1;
        ops[key].cpl_cycle = cycle;
        ops[key].recorded = 1;
        ops[key].record_seq = ++records_taken;
        ops[key].cpl_offers = offers;
        ops[key].cpl = trk_cpl;
        ops[key].want_ctr = wants_ctr(trk_cpl);
        ops[key].want_evt = wants_evt(trk_cpl);
      end
      if (records_behind > most_behind) most_behind = records_behind;

      if (ctr_cpl_valid && ctr_cpl_ready) begin
        int unsigned key;
        progress = 1;
        key = key_of(ctr_cpl.queue, ctr_cpl.ring_index);
        if (ops.exists(key) && !ops[key].takes_tag) begin
          ops[key].completed = 1;
          ops[key].passed = cycle;
        end
        check_output(ctr_cpl, 1'b1);
      end
      if (evt_cpl_valid && evt_cpl_ready) begin
        int unsigned key;
        progress = 1;
        key = key_of(evt_cpl.queue, evt_cpl.ring_index);
        if (ops.exists(key) && !ops[key].takes_tag) begin
          ops[key].completed = 1;
          ops[key].passed = cycle;
        end
        check_output(evt_cpl, 1'b0);
      end

      if ((cycle % 64) == 0) begin
        retire_done();
      end

      if (release_timing && (cycle > release_wait_start + 4)) begin
        report($sformatf(
               "queue %0d ring %0d not released within 4 cycles of its last retirement",
               ops[release_key].op.queue,
               ops[release_key].op.ring_index
               ));
        release_timing = 0;
      end

      // tracker offers, the watched queue's releases, and retirements in the
      // cycle of a count switch
      if (trk_cpl_valid) offers++;
      if (trk_cpl_valid && !trk_cpl_ready) held_offers++;
      if ((ctr_cpl_valid && !ctr_cpl_ready) || (evt_cpl_valid && !evt_cpl_ready)) output_wakes++;
      if (!ctr_cpl_ready && !evt_cpl_ready) stall_cycles++;
      if (directed && rel_valid && (rel.queue == QueueW'(watch_queue))) begin
        if (rel_ready) begin
          watch_taken++;
          if (open_waits[0] > 0) watch_beside++;
          watch_wait = 0;
        end else begin
          watch_wait++;
          if (watch_wait > watch_worst) watch_worst = watch_wait;
        end
      end
      if (u_dut.count_switch && (u_dut.park_used != 0)) parked_at_switch++;
      if (u_dut.count_switch && u_dut.retire_accept) begin
        if (u_dut.trk_retire_i.queue != u_dut.b_op.queue) begin
          // another queue's retirement proves nothing here
        end else if (u_dut.trk_retire_i.count_select == u_dut.cur_select) begin
          switch_old_retire++;
        end else begin
          switch_new_retire++;
        end
      end

      stuck = progress ? 0 : stuck + 1;
      if (stuck > WatchdogCycles) begin
        for (int unsigned q = 0; q < NumQueues; q++) begin
          if (ring_cmds[q].size() != 0) begin
            $display("%s: queue %0d holds %0d commands, %0d sent, waiting %0d, head %p", name, q,
                     ring_cmds[q].size(), ring_sent[q], fe_paused[q], ring_cmds[q][0].event_type);
          end
        end
        $fatal(1, "FAIL %s no progress for %0d cycles (%0d operations open, %0d in flight)", name,
               WatchdogCycles, ops.size(), flight.size());
      end

      // ---- drive the next cycle

      // software writes commands, a few per queue at a time, and with gating
      // it pauses now and then so that the unit goes idle
      if (!directed && !draining && (generated < num_ops) && chance(throughput ? 100 : 60)
          && !(gating && ((cycle % 400) >= 250))) begin
        trm_op_t next_op;
        int unsigned queue;
        if (throughput) begin
          queue = next_queue % num_queues;
          next_queue++;
        end else begin
          queue = $urandom_range(num_queues - 1);
        end
        next_op = random_op(queue);
        if (ring_cmds[queue].size() < 8) begin
          // a disable cancels the commands ahead of its event, here one
          if ((next_op.event_type == EV_QUEUE_DISABLED) && chance(50)) begin
            trm_op_t cancelled;
            cancelled = random_op(queue);
            cancelled.event_type = EV_COMPLETION;
            cancelled.status = ST_CANCELLED;
            cancelled.cmd.opcode = OP_PUT;
            cancelled.cmd.flags.triggered = 1'b0;
            cancelled.cmd.counter.enable = 1'b1;
            queue_ring[queue]++;
            generated++;
            ring_cmds[queue].push_back(cancelled);
            next_op.ring_index = RingIndexW'(queue_ring[queue]);
          end
          queue_ring[queue]++;
          generated++;
          ring_cmds[queue].push_back(next_op);
        end
      end

      // the front end sends the next command of a queue that may go on
      if (!(op_valid && !op_ready)) begin
        op_valid <= 1'b0;
        if (chance((throughput || directed) ? 100 : 70)) begin
          int unsigned start;
          start = throughput ? send_queue : $urandom_range(num_queues - 1);
          for (int unsigned i = 0; i < num_queues; i++) begin
            int unsigned queue;
            queue = (start + i) % num_queues;
            if (can_send(queue)) begin
              trm_op_t next_op;
              next_op = ring_cmds[queue][ring_sent[queue]];
              next_op.epoch = EpochW'(fe_epoch[queue]);
              ring_sent[queue]++;
              op <= next_op;
              op_valid <= 1'b1;
              send_queue = queue + 1;
              break;
            end
          end
        end
      end

      if (!(rel_valid && !rel_ready)) begin
        rel_valid <= 1'b0;
        if (directed || chance(50)) begin
          for (int unsigned i = 0; i < NumQueues; i++) begin
            int unsigned queue;
            queue = (rel_pick + i) % NumQueues;
            if ((rel_list[queue].size() != 0) && rel_open[queue]) begin
              trm_op_t next_rel;
              next_rel = rel_list[queue].pop_front();
              rel <= next_rel;
              rel_valid <= 1'b1;
              rel_pick = queue + 1;
              break;
            end
          end
        end
      end
      prefetch_ready <= chance(60);

      // the counter model takes commands and answers each post once, linked
      // or released at once, one answer a cycle on a lane without a ready
      ctr_cmd_ready <= throughput || directed || chance(70);
      answer_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (answer_due[i]) begin
          if ((pick < 0) && (answer_due[i].due <= cycle)) pick = i;
        end
        if (pick >= 0) begin
          answer_t due;
          int unsigned key;
          due = answer_due[pick];
          answer_due.delete(pick);
          key = key_of(due.item.op.queue, due.item.op.ring_index);
          answer_valid <= 1'b1;
          if ($test$plusargs("trace")) $display("%0d answer q%0d r%0d once %0d", cycle, due.item.op.queue, due.item.op.ring_index, due.at_once);
          answer.queue <= due.item.op.queue;
          answer.at_once <= due.at_once;
          unanswered_posts--;
          unanswered_of[due.item.op.queue]--;
          if (!ops.exists(key) || !ops[key].is_post) begin
            report("a post left the model before its answer");
          end else if (due.at_once) begin
            op_t item;
            // the release takes the post's place in its queue and keeps it
            // open until the decision stage takes it
            item = ops[key];
            item.op = due.rel_op;
            item.is_post = 0;
            item.takes_tag = 1;
            item.ordered = 0;
            item.completed = 0;
            item.answered = 1;
            item.answered_cycle = cycle;
            item.once = 1;
            item.once_open = 1;
            ops[key] = item;
            accept_cycle[key] = cycle;
            answers_at_once++;
            rel_list[due.item.op.queue].push_back(due.rel_op);
          end else begin
            ops[key].answered = 1;
            ops[key].answered_cycle = cycle;
            answers_stored++;
            due.due = cycle + $urandom_range(hold_min, hold_max);
            begin
              int place;
              place = list_due.size();
              for (int i = 0; i < list_due.size(); i++) begin
                if (list_due[i].due > due.due) begin
                  place = i;
                  break;
                end
              end
              list_due.insert(place, due);
            end
          end
        end
      end

      // the sweep of a queue ends once its released list is empty and every
      // release of it has come back
      sweep_ready <= directed || chance(70);
      sweep_done_valid <= 1'b0;
      if (chance(directed ? 100 : 30)) begin
        for (int unsigned q = 0; q < NumQueues; q++) begin
          bit busy;
          busy = (rel_list[q].size() != 0) || (rel_valid && (rel.queue == QueueW'(q)));
          foreach (rel_flight[slot]) begin
            if (rel_flight[slot].queue == QueueW'(q)) busy = 1;
          end
          if (sweep_open[q] && !busy) begin
            sweep_done_valid <= 1'b1;
            sweep_done_queue <= QueueW'(q);
            sweep_open[q] = 0;
            tb_swept[q] = 1;
            break;
          end
        end
      end

      // the tracker model sleeps now and then, as a gated tracker does, and
      // wakes on an issue
      if (gating) begin
        if (issue_valid) begin
          tracker_sleep = 0;
        end else if ((tracker_sleep == 0) && (flight.size() == 0) && (owed.size() == 0)
                     && !trk_retire_valid && !trk_cpl_valid && chance(5)) begin
          tracker_sleep = $urandom_range(20, 60);
        end else if (tracker_sleep > 0) begin
          tracker_sleep--;
        end
      end

      if (tracker_sleep > 0) begin
        tag_valid <= 1'b0;
      end else if (!(tag_valid && !tag_ready)) begin
        tag_valid <= 1'b0;
        if ((free_tags.size() > 0) && (throughput || directed || chance(80))) begin
          tag <= free_tags[0];
          tag_valid <= 1'b1;
        end
      end

      issue_ready   <= (tracker_sleep == 0)
                       && (throughput || latency || directed || chance(ready_percent));
      if (sleepy_outputs) begin
        ctr_quiet = ctr_cpl_valid ? 0 : ctr_quiet + int'(ctr_quiet < SleepAfter);
        evt_quiet = evt_cpl_valid ? 0 : evt_quiet + int'(evt_quiet < SleepAfter);
        ctr_cpl_ready <= (ctr_quiet < SleepAfter);
        evt_cpl_ready <= (evt_quiet < SleepAfter);
      end else if (stall_on) begin
        ctr_cpl_ready <= 1'b0;
        evt_cpl_ready <= 1'b0;
      end else if (slow_events) begin
        ctr_cpl_ready <= 1'b1;
        evt_cpl_ready <= ((cycle % 4) < 2);
      end else begin
        ctr_cpl_ready <= throughput || latency || directed || chance(ready_percent);
        evt_cpl_ready <= throughput || latency || directed || chance(ready_percent);
      end

      // the tracker model completes issued operations after a random delay.
      // Its retirement register holds while the unit's clock is off, and it
      // retires nothing more once three records are owed.
      if (!(trk_retire_valid && !trk_retire_ready)) begin
        trk_retire_valid <= 1'b0;
        if ((flight.size() > 0)
            && (owed.size() + int'(trk_cpl_valid && !trk_cpl_ready) < RetireAhead)) begin
          int unsigned pick;
          int unsigned due[$];
          // complete a random one of the operations that are due
          due.delete();
          foreach (flight[i]) begin
            if (flight[i].due <= cycle) due.push_back(i);
          end
          pick = (due.size() > 0) ? due[$urandom_range(due.size() - 1)] : 0;
          if (chance(50) && (due.size() > 0)) pick = due[0];
          if ((flight[pick].due <= cycle) && (throughput || directed || chance(70))) begin
            trm_cpl_t    value;
            trm_issue_t  done;
            trm_retire_t retire;
            done = flight[pick].issue;
            flight.delete(pick);
            value = own_cpl(done.op);
            value.dest_slot = done.dest_slot;
            value.tracked = done.tracked;
            value.count_select = done.count_select;
            value.status = chance(10) ? ST_TARGET_WRITE : ST_OK;
            retire.queue = done.op.queue;
            retire.dest_slot = done.dest_slot;
            retire.tracked = done.tracked;
            retire.count_select = done.count_select;
            trk_retire <= retire;
            trk_retire_valid <= 1'b1;
            retire_key = key_of(done.op.queue, done.op.ring_index);
            retires_sent++;
            owed.push_back('{cpl: value, index: retires_sent,
                             lag: $urandom_range(record_lag), cycle: cycle});
            tag_busy[done.tag.tag] = 0;
            free_tags.push_back('{gen: GenW'(done.tag.gen + 1'b1), tag: done.tag.tag});
          end
        end
      end

      // the record follows its retirement, in the same cycle or up to
      // record_lag retirements later, and is sent anyway after a few cycles
      if (!(trk_cpl_valid && !trk_cpl_ready)) begin
        trk_cpl_valid <= 1'b0;
        if ((owed.size() > 0)
            && ((retires_sent >= owed[0].index + owed[0].lag)
                || (cycle >= owed[0].cycle + record_wait))) begin
          trk_cpl <= owed[0].cpl;
          trk_cpl_valid <= 1'b1;
          void'(owed.pop_front());
        end
      end

      // status reads and an unmapped offset
      if (!reg_waiting && !(reg_req_valid && !reg_req_ready)) begin
        reg_req_valid <= 1'b0;
        if (!(reg_req_valid && reg_req_ready) && chance(2)) begin
          trm_reg_req_t request;
          request = '0;
          request.window = WIN_ORDERING;
          request.wstrb = 4'hF;
          request.addr = chance(70) ? 20'h00000 : 20'h00010;
          reg_expect_error = (request.addr != 20'h00000);
          reg_req <= request;
          reg_req_valid <= 1'b1;
        end
      end else if (reg_waiting) begin
        reg_req_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed scenarios
  // ---------------------------------------------------------------------------

  // Command of a directed scenario, with its completion on the counter output
  // when it has no tag. A post is a put that the counter model stores and
  // releases later.
  function automatic trm_op_t directed_op(int unsigned queue, trm_opcode_e opcode,
                                          int unsigned dest, bit post);
    trm_op_t value;
    value = '0;
    value.queue = QueueW'(queue);
    value.ring_index = RingIndexW'(queue_ring[queue]);
    value.status = ST_OK;
    value.event_type = EV_COMPLETION;
    value.cmd.opcode = opcode;
    value.cmd.flags.triggered = post;
    value.cmd.dest = NodeW'(16'h0200 + dest);
    value.cmd.length = 64;
    value.cmd.local_addr = {$urandom, $urandom};
    value.cmd.remote_addr = {$urandom, $urandom};
    value.cmd.counter = trm_ctr_ref_t'($urandom);
    value.cmd.counter.enable = !is_tag_op(value);
    value.cmd.event_queue = 8'($urandom);
    return value;
  endfunction

  task automatic push_op(trm_op_t value);
    queue_ring[value.queue]++;
    generated++;
    ring_cmds[value.queue].push_back(value);
  endtask

  // Wait until every ring command sent so far has reported
  task automatic wait_ring_done(int unsigned queue);
    int unsigned waited;
    waited = 0;
    while (((ring_cmds[queue].size() != 0) || (open_waits[queue] != 0)) && (waited < 20000)) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 20000) report($sformatf("queue %0d did not finish its round", queue));
  endtask

  // A steady stream of posts to a queue that waits for nothing, one every
  // rel_gap cycles, whose puts the counter model releases later
  task automatic post_stream(int unsigned queue, int unsigned first_dest, int unsigned dests);
    int unsigned count;
    count = 0;
    while (stream_on) begin
      repeat (rel_gap) @(negedge clk);
      if (stream_on && (ring_cmds[queue].size() < 8)) begin
        push_op(directed_op(queue, OP_PUT, first_dest + (count % dests), 1'b1));
        count++;
      end
    end
  endtask

  // Posts ahead of a round of a waiting queue, released while it waits
  task automatic push_posts(int unsigned queue, int unsigned count, int unsigned first_dest,
                            int unsigned dests);
    for (int unsigned i = 0; i < count; i++) begin
      push_op(directed_op(queue, OP_PUT, first_dest + (i % dests), 1'b1));
    end
  endtask

  // Wait until every release of the queue has been taken and has left
  task automatic wait_releases_done(int unsigned queue);
    int unsigned waited;
    bit busy;
    waited = 0;
    busy = 1;
    while (busy && (waited < 20000)) begin
      @(negedge clk);
      waited++;
      busy = (rel_list[queue].size() != 0) || (rel_valid && (rel.queue == QueueW'(queue)));
      foreach (list_due[i]) if (list_due[i].rel_op.queue == QueueW'(queue)) busy = 1;
      foreach (answer_due[i]) if (answer_due[i].item.op.queue == QueueW'(queue)) busy = 1;
      foreach (rel_flight[slot]) if (rel_flight[slot].queue == QueueW'(queue)) busy = 1;
      foreach (list_pending[key]) if (list_pending[key].queue == QueueW'(queue)) busy = 1;
    end
    if (waited >= 20000) report($sformatf("releases of queue %0d did not finish", queue));
  endtask

  // A quiet that may ask for an event, and a put behind it
  task automatic push_quiet(int unsigned queue);
    trm_op_t value;
    value = directed_op(queue, OP_QUIET, 0, 1'b0);
    value.cmd.flags.event_on_success = chance(50);
    push_op(value);
    push_op(directed_op(queue, OP_PUT, queue % num_dests, 1'b0));
  endtask

  // Wait until the operations of a queue with ring indices from first up to
  // last have retired
  task automatic wait_retired(int unsigned queue, int unsigned first, int unsigned last);
    int unsigned waited;
    bit open;
    waited = 0;
    open = 1;
    while (open && (waited < 20000)) begin
      @(negedge clk);
      waited++;
      // each is taken before it can retire, and leaves the model only after
      open = (ring_cmds[queue].size() != 0);
      for (int unsigned ring = first; ring < last; ring++) begin
        int unsigned key;
        key = key_of(QueueW'(queue), RingIndexW'(ring));
        if (ops.exists(key) && !ops[key].retired) open = 1;
      end
    end
    if (open) report($sformatf("operations of queue %0d did not retire", queue));
  endtask

  task automatic run_scenario();
    $display("%s: scenario %s, %0d rounds, %0d posts a round or one every %0d cycles", name,
             scenario, rounds, round_posts, rel_gap);
    stream_on = 1;
    scenario_start = cycle;
    case (scenario)
      // quiets on a queue that a stream of releases keeps busy, one at a time
      // or two back to back
      "quiet_stream", "quiet_pairs": begin
        watch_queue = 0;
        for (int unsigned r = 0; r < rounds; r++) begin
          push_posts(0, round_posts, 0, 6);
          for (int unsigned i = 0; i < 6; i++) begin
            push_op(directed_op(0, OP_PUT, (r + i) % 6, 1'b0));
          end
          push_op(directed_op(0, OP_QUIET, 0, 1'b0));
          if (scenario == "quiet_pairs") push_op(directed_op(0, OP_QUIET, 0, 1'b0));
          wait_ring_done(0);
        end
      end
      // fences on an overflowed table of queue 0, behind a slow node, while
      // queue 1 receives a stream of releases
      "fence_stream": begin
        watch_queue = 1;
        fork
          post_stream(1, 1, 4);
        join_none
        for (int unsigned r = 0; r < rounds; r++) begin
          for (int unsigned i = 0; i < DestEntries + 2; i++) begin
            push_op(directed_op(0, OP_PUT, i, 1'b0));
          end
          push_op(directed_op(0, OP_FENCE, 0, 1'b0));
          push_op(directed_op(0, OP_PUT, r % (DestEntries + 2), 1'b0));
          wait_ring_done(0);
        end
      end
      // one put and a quiet sent a growing number of cycles later, so that
      // the put's completion meets the quiet's switch, beside releases
      "switch_retire": begin
        watch_queue = 0;
        for (int unsigned r = 0; r < rounds; r++) begin
          push_posts(0, round_posts, 1, 3);
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          repeat (r % (max_delay + 8)) @(negedge clk);
          push_op(directed_op(0, OP_QUIET, 0, 1'b0));
          wait_ring_done(0);
        end
      end
      // a post's release parks behind a fence on a slow node before a
      // quiet switches, and must retire from the count that the quiet waits
      // for, or the quiet never completes
      "park_switch": begin
        watch_queue = 0;
        for (int unsigned r = 0; r < rounds; r++) begin
          push_posts(0, 1, 0, 1);
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          push_op(directed_op(0, OP_FENCE, 0, 1'b0));
          repeat (60) @(negedge clk);
          push_op(directed_op(0, OP_QUIET, 0, 1'b0));
          wait_ring_done(0);
        end
      end
      // releases of queue 0 to a fenced node and to a free one, released
      // together, beside a stream of another queue's releases
      "release_handback": begin
        watch_queue = 1;
        hold_min = 40;
        hold_max = 40;
        fork
          post_stream(1, 1, 3);
        join_none
        for (int unsigned r = 0; r < rounds; r++) begin
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          push_op(directed_op(0, OP_FENCE, 0, 1'b0));
          for (int unsigned i = 0; i < 8; i++) begin
            push_op(directed_op(0, OP_PUT, 0, 1'b1));
            push_op(directed_op(0, OP_PUT, 2, 1'b1));
          end
          wait_ring_done(0);
          wait_releases_done(0);
        end
      end
      // more posts than the post room, with slow answers, beside puts of
      // other queues
      "post_room": begin
        watch_queue = 1;
        fork
          begin
            while (stream_on) begin
              @(negedge clk);
              for (int unsigned q = 1; q < 4; q++) begin
                if (ring_cmds[q].size() < 8) push_op(directed_op(q, OP_PUT, q, 1'b0));
              end
            end
          end
        join_none
        for (int unsigned r = 0; r < rounds; r++) begin
          push_posts(0, 3 * PostRoom, 0, 4);
          wait_ring_done(0);
        end
      end
      // counted puts, or puts that ask for an event, complete back to back
      // into sleeping counter and event units, and a fence waits for them
      "wake_fence": begin
        watch_queue = 0;
        for (int unsigned r = 0; r < rounds; r++) begin
          for (int unsigned i = 0; i < round_posts; i++) begin
            trm_op_t value;
            value = directed_op(0, OP_PUT, 0, 1'b0);
            value.cmd.counter.enable = (r % 2 == 0);
            value.cmd.flags.event_on_success = (r % 2 != 0);
            push_op(value);
          end
          push_op(directed_op(0, OP_FENCE, 0, 1'b0));
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          wait_ring_done(0);
          repeat (2 * SleepAfter) @(negedge clk);
        end
      end
      // a queue waits behind a fence on a slow node, and the counter adds and
      // sets after the fence, with bit 15 of their counter fields set, are
      // cancelled by a disable
      "cancel_counter": begin
        watch_queue = 0;
        for (int unsigned r = 0; r < rounds; r++) begin
          trm_op_t value;
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          push_op(directed_op(0, OP_FENCE, 0, 1'b0));
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          repeat (min_delay) @(negedge clk);
          for (int unsigned i = 0; i < round_posts; i++) begin
            value = directed_op(0, (i % 2 == 0) ? OP_CTR_ADD : OP_CTR_SET, 0, 1'b0);
            value.status = ST_CANCELLED;
            value.cmd.counter.enable = 1'b1;
            push_op(value);
          end
          value = directed_op(0, OP_NOP, 0, 1'b0);
          value.event_type = EV_QUEUE_DISABLED;
          push_op(value);
          wait_ring_done(0);
        end
      end
      // a queue with listed posts and releases at once is disabled
      "disable_sweep": begin
        watch_queue = 1;
        hold_min = 4000;
        hold_max = 4000;
        for (int unsigned r = 0; r < rounds; r++) begin
          trm_op_t value;
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          push_op(directed_op(0, OP_FENCE, 0, 1'b0));
          push_posts(0, round_posts, 0, 2);
          repeat (answer_max + 20) @(negedge clk);
          value = directed_op(0, OP_PUT, 1, 1'b0);
          value.status = ST_CANCELLED;
          value.cmd.counter.enable = 1'b1;
          push_op(value);
          value = directed_op(0, OP_NOP, 0, 1'b0);
          value.event_type = EV_QUEUE_DISABLED;
          push_op(value);
          wait_ring_done(0);
        end
      end
      // queue 0 streams puts to one node and fences once, and a list release
      // to that node arrives while the entry is fenced
      "release_stream": begin
        int unsigned window;
        int unsigned start_issued;
        real rate_before;
        real rate_after;
        watch_queue = 0;
        hold_min = 60;
        hold_max = 60;
        window = 1000;
        fork
          begin
            while (stream_on) begin
              @(negedge clk);
              if (stream_on && (ring_cmds[0].size() < 8)) push_op(directed_op(0, OP_PUT, 0, 1'b0));
            end
          end
        join_none
        repeat (2 * max_delay) @(negedge clk);
        start_issued = stream_issued;
        repeat (window) @(negedge clk);
        rate_before = real'(stream_issued - start_issued) / real'(window);
        push_op(directed_op(0, OP_PUT, 0, 1'b1));
        push_op(directed_op(0, OP_FENCE, 0, 1'b0));
        while ((stream_release_cycle == 0) && (cycle < scenario_start + 40000)) @(negedge clk);
        repeat (4 * max_delay) @(negedge clk);
        start_issued = stream_issued;
        repeat (window) @(negedge clk);
        rate_after = real'(stream_issued - start_issued) / real'(window);
        $display("%s: queue 0 issues %0.3f a cycle before the fence and %0.3f after its release",
                 name, rate_before, rate_after);
        $display("%s: last pre-fence acknowledgement at %0d, list release issued at %0d", name,
                 last_pre_fence_cpl, stream_release_cycle);
        if (stream_release_cycle == 0) begin
          report("the list release behind the fence never issued");
        end else if ((last_pre_fence_cpl == 0)
                     || (stream_release_cycle > last_pre_fence_cpl + max_delay + 16)) begin
          report("the list release did not issue within one round trip of the last pre-fence acknowledgement");
        end
        if (rate_after < 0.9 * rate_before) begin
          report($sformatf("queue 0 rate %0.3f after the release is below 0.9 of %0.3f", rate_after,
                           rate_before));
        end
      end
      // queues 1 and 3 post for long walks and hold every post-room credit,
      // and queue 2 posts appends beside them
      "post_fair": begin
        watch_queue = 2;
        answer_delay_of[1] = answer_max;
        answer_delay_of[3] = answer_max;
        answer_delay_of[2] = 4;
        fork
          post_stream(1, 1, 2);
          post_stream(3, 3, 2);
        join_none
        repeat (50) @(negedge clk);
        for (int unsigned r = 0; r < rounds; r++) begin
          push_op(directed_op(2, OP_PUT, 2, 1'b1));
          wait_ring_done(2);
          repeat ($urandom_range(1, 40)) @(negedge clk);
        end
      end
      // puts that ask for events pile up behind stalled outputs ahead of a
      // fence, and the put after the fence waits on its entry
      "stall_fence": begin
        watch_queue = 0;
        time_fenced = 1;
        for (int unsigned r = 0; r < rounds; r++) begin
          int unsigned count;
          count = $urandom_range(1, round_posts);
          stall_on = 1;
          for (int unsigned i = 0; i < count; i++) begin
            trm_op_t value;
            value = directed_op(0, OP_PUT, 0, 1'b0);
            value.cmd.flags.event_on_success = 1'b1;
            value.cmd.counter.enable = chance(50);
            push_op(value);
          end
          push_op(directed_op(0, OP_FENCE, 0, 1'b0));
          push_op(directed_op(0, OP_PUT, 0, 1'b0));
          repeat ($urandom_range(stall_max / 2, stall_max)) @(negedge clk);
          stall_on = 0;
          wait_ring_done(0);
          repeat (max_delay) @(negedge clk);
        end
      end
      // puts that ask for events and quiets on several queues, while the
      // outputs stall now and then. In some rounds each quiet is sent only
      // once its queue's puts have retired, so that it finds its count zero
      // while their records are still owed.
      "stall_quiet": begin
        watch_queue = 0;
        for (int unsigned r = 0; r < rounds; r++) begin
          bit late;
          int unsigned first_ring[NumQueues];
          int unsigned last_ring[NumQueues];
          late = chance(50);
          if (chance(60)) begin
            stall_on = 1;
            fork
              begin
                repeat ($urandom_range(stall_max / 2, stall_max)) @(negedge clk);
                stall_on = 0;
              end
            join_none
          end
          for (int unsigned q = 0; q < num_queues; q++) begin
            int unsigned count;
            trm_op_t value;
            count = $urandom_range(1, round_posts);
            first_ring[q] = queue_ring[q];
            for (int unsigned i = 0; i < count; i++) begin
              value = directed_op(q, OP_PUT, (q + i) % num_dests, 1'b0);
              value.cmd.flags.event_on_success = chance(70);
              value.cmd.counter.enable = chance(70);
              push_op(value);
            end
            last_ring[q] = queue_ring[q];
            if (!late) push_quiet(q);
          end
          if (late) begin
            for (int unsigned q = 0; q < num_queues; q++) begin
              wait_retired(q, first_ring[q], last_ring[q]);
              push_quiet(q);
            end
          end
          for (int unsigned q = 0; q < num_queues; q++) wait_ring_done(q);
          while (stall_on) @(negedge clk);
        end
      end
      default: begin
        $fatal(1, "FAIL %s unknown scenario %s", name, scenario);
      end
    endcase
    stream_on = 0;
    repeat (rel_gap + 1) @(negedge clk);
    num_ops = generated;
    scenario_cycles = cycle - scenario_start;
  endtask

  // What each scenario must have shown
  task automatic check_scenario();
    $display("%s: %0d parked waits timed (%0d fences), longest %0d cycles with %0d offers between",
             name, waits_timed, fences_timed, worst_wait, worst_wait_n);
    $display("%s: count switches beside a retirement: %0d of the old count, %0d of the new",
             name, switch_old_retire, switch_new_retire);
    $display("%s: queue %0d took %0d releases in %0d cycles, %0d beside a parked wait, longest wait %0d",
             name, watch_queue, watch_taken, scenario_cycles, watch_beside, watch_worst);
    if ((waits_timed < rounds / 2) && (scenario inside {"quiet_stream", "quiet_pairs",
                                                        "fence_stream", "switch_retire",
                                                        "park_switch"})) begin
      report($sformatf("only %0d of %0d rounds parked a wait", waits_timed, rounds));
    end
    if ((watch_beside == 0) && (scenario inside {"quiet_stream", "quiet_pairs", "fence_stream",
                                                 "switch_retire"})) begin
      report("no release arrived beside a parked wait");
    end
    case (scenario)
      "quiet_pairs": begin
        if (waits_timed < rounds) report("the second quiet of a pair never parked");
      end
      "fence_stream": begin
        if (fences_timed < rounds / 2) report("too few fences parked on an overflowed table");
        if (watch_worst > 1) begin
          report($sformatf("a release of queue %0d waited %0d cycles beside a fence", watch_queue,
                           watch_worst));
        end
      end
      "switch_retire": begin
        if (switch_old_retire == 0) report("no retirement of the old count met a switch");
      end
      "park_switch": begin
        $display("%s: %0d count switches with an operation parked", name, parked_at_switch);
        if (parked_at_switch < rounds / 2) report("too few switches found an operation parked");
      end
      "release_handback": begin
        if (handbacks < rounds) report("too few releases were handed back");
        if (watch_worst > 1) begin
          report($sformatf("a release of queue %0d waited %0d cycles beside handbacks",
                           watch_queue, watch_worst));
        end
        if (watch_taken < rounds) report("too few releases of the other queue");
      end
      "post_room": begin
        $display("%s: %0d operations of other queues issued with the post room used up", name,
                 issued_beside_room);
        if (room_waits < rounds) report("too few posts waited for post room");
        if (issued_beside_room < rounds) report("other queues stopped while posts waited for room");
      end
      "post_fair": begin
        $display("%s: queue 2 waited for room %0d times, for at most %0d answers", name,
                 room_sends, room_worst);
        if (room_sends < rounds / 2) report("queue 2 seldom waited for post room");
        if (room_worst > 2) begin
          report($sformatf("queue 2 got post room only after %0d answers", room_worst));
        end
      end
      "wake_fence": begin
        $display("%s: %0d cycles of a completion offered to a sleeping unit, %0d tracker offers held",
                 name, output_wakes, held_offers);
        if (output_wakes < rounds) report("the counter and event units seldom slept");
        if (held_offers != 0) begin
          report($sformatf("%0d tracker completions waited for a unit to wake", held_offers));
        end
      end
      "stall_fence": begin
        $display("%s: %0d parked puts timed from their retirement, longest %0d cycles", name,
                 fenced_timed, fenced_worst);
        $display("%s: %0d of them freed while both outputs stalled", name, freed_in_stall);
        $display("%s: %0d cycles with both outputs stalled, records at most %0d behind", name,
                 stall_cycles, most_behind);
        if (fenced_timed < rounds) begin
          report($sformatf("only %0d of %0d rounds parked the put after the fence", fenced_timed,
                           rounds));
        end
        if (freed_in_stall < rounds / 4) begin
          report($sformatf("only %0d parked puts were freed while the outputs stalled",
                           freed_in_stall));
        end
        if (most_behind < RetireAhead) report("the records never fell three retirements behind");
      end
      "stall_quiet": begin
        $display("%s: %0d quiets drained while the record of their last operation was owed", name,
                 quiets_behind_records);
        $display("%s: %0d of them completed at once, not parked", name, at_once_behind_records);
        $display("%s: %0d cycles with both outputs stalled, records at most %0d behind", name,
                 stall_cycles, most_behind);
        if (quiets_behind_records < rounds) begin
          report($sformatf("only %0d quiets drained while a record was owed",
                           quiets_behind_records));
        end
        if (at_once_behind_records < rounds / 4) begin
          report($sformatf("only %0d quiets found their count zero while a record was owed",
                           at_once_behind_records));
        end
        if (most_behind < RetireAhead) report("the records never fell three retirements behind");
      end
      "cancel_counter": begin
        $display("%s: %0d cancelled counter commands reported", name, counters_cancelled);
        if (counters_cancelled != rounds * round_posts) begin
          report($sformatf("%0d cancelled counter commands reported of %0d", counters_cancelled,
                           rounds * round_posts));
        end
      end
      "disable_sweep": begin
        if (sweeps < rounds) report("too few disable sweeps");
        if (releases_cancelled < rounds * round_posts / 2) report("too few releases cancelled");
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned start_cycle;
    int unsigned start_issued;
    errors = 0;
    cycle = 0;
    accepted = 0;
    issued = 0;
    issued_stream = 0;
    completed = 0;
    outputs = 0;
    untracked = 0;
    stuck = 0;
    resets_done = 0;
    same_cycle = 0;
    worst_release = 0;
    releases_timed = 0;
    offers = 0;
    held_offers = 0;
    output_wakes = 0;
    stall_on = 0;
    stall_cycles = 0;
    records_taken = 0;
    most_behind = 0;
    time_fenced = 0;
    fenced_timed = 0;
    fenced_worst = 0;
    freed_in_stall = 0;
    quiets_behind_records = 0;
    at_once_behind_records = 0;
    ctr_quiet = SleepAfter;
    evt_quiet = SleepAfter;
    waits_timed = 0;
    fences_timed = 0;
    worst_wait = 0;
    worst_wait_n = 0;
    watch_queue = NumQueues;
    watch_wait = 0;
    watch_worst = 0;
    watch_taken = 0;
    watch_beside = 0;
    switch_old_retire = 0;
    parked_at_switch = 0;
    switch_new_retire = 0;
    stream_on = 0;
    pre_fence_epoch = 0;
    last_pre_fence_cpl = 0;
    stream_release_cycle = 0;
    stream_issued = 0;
    room_ahead = 0;
    room_free = 0;
    room_marked = 0;
    for (int unsigned q = 0; q < NumQueues; q++) room_waiting[q] = 0;
    room_worst = 0;
    room_sends = 0;
    for (int unsigned q = 0; q < NumQueues; q++) answer_delay_of[q] = 0;
    for (int unsigned q = 0; q < NumQueues; q++) open_waits[q] = 0;
    finished = 0;
    draining = 0;
    next_queue = 0;
    blockers_fence = 0;
    send_queue = 0;
    generated = 0;
    taken_count = 0;
    rewinds = 0;
    resumes = 0;
    stale_sent = 0;
    notices = 0;
    disabled_waits = 0;
    posts_taken = 0;
    posts_sent = 0;
    posts_failed = 0;
    counters_taken = 0;
    counters_sent = 0;
    answers_at_once = 0;
    answers_stored = 0;
    answer_waits = 0;
    quiet_after_at_once = 0;
    handbacks = 0;
    room_waits = 0;
    sweeps = 0;
    releases_cancelled = 0;
    counters_cancelled = 0;
    issued_beside_room = 0;
    reset_model();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("%s: %0d operations on %0d queues to %0d nodes, %0d table entries, %0d slots", name,
             num_ops, num_queues, num_dests, DestEntries, NumParking);

    if (reset_at != 0) begin
      wait (accepted >= reset_at);
      @(negedge clk);
      $display("%s: reset with %0d operations open at cycle %0d", name, ops.size(), cycle);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      reset_model();
      accepted = 0;
      generated = 0;
      resets_done++;
      rst_n = 1'b1;
    end

    if (directed) begin
      num_ops = '1;
      run_scenario();
    end

    // measure the issue rate between a tenth and nine tenths of the operations
    if (throughput && (blockers == 0)) begin
      real rate;
      wait (accepted >= num_ops / 10);
      start_cycle  = cycle;
      start_issued = issued_stream;
      wait (accepted >= num_ops * 9 / 10);
      rate = real'(issued_stream - start_issued) / real'(cycle - start_cycle);
      $display("%s: %0.3f operations issued per cycle", name, rate);
      if (rate < 0.95) report($sformatf("issue rate %0.3f is below 0.95 per cycle", rate));
    end

    // The first queues send puts to a fast node, and then puts and fences to
    // a node that acknowledges slowly. The other queues' rate in the second
    // half must stay within a tenth of their rate in the first.
    if (throughput && (blockers != 0)) begin
      real plain_rate;
      real fenced_rate;
      wait (accepted >= num_ops / 10);
      start_cycle  = cycle;
      start_issued = issued_stream;
      wait (accepted >= num_ops * 4 / 10);
      plain_rate = real'(issued_stream - start_issued) / real'(cycle - start_cycle);
      blockers_fence = 1;
      $display("%s: queues below %0d now fence behind a slow node at cycle %0d", name, blockers,
               cycle);
      wait (accepted >= num_ops * 6 / 10);
      start_cycle  = cycle;
      start_issued = issued_stream;
      wait (accepted >= num_ops * 9 / 10);
      fenced_rate = real'(issued_stream - start_issued) / real'(cycle - start_cycle);
      $display("%s: queues %0d and up issue %0.3f per cycle alone and %0.3f beside %0d rewinds",
               name, blockers, plain_rate, fenced_rate, rewinds);
      if (fenced_rate < 0.9 * plain_rate) begin
        report($sformatf("rate %0.3f beside fenced queues is below 0.9 of %0.3f", fenced_rate,
                         plain_rate));
      end
      if (rewinds == 0) report("no queue was blocked or parked");
    end
    while (accepted < num_ops) begin
      repeat (500) @(posedge clk);
      $display("%s: cycle %0d, %0d accepted, %0d issued, %0d completed, %0d untracked, %0d tags free",
               name, cycle, accepted, issued, completed, untracked, free_tags.size());
    end

    draining = 1;
    begin
      int unsigned waited;
      bit open;
      waited = 0;
      open   = 1;
      while (open && (waited < 50000)) begin
        @(posedge clk);
        waited++;
        open = op_valid || rel_valid || (rel_flight.size() != 0) || (list_pending.size() != 0)
               || (flight.size() != 0) || (owed.size() != 0) || trk_retire_valid
               || (answer_due.size() != 0)
               || (list_due.size() != 0) || ctr_cmd_valid || sweep_valid || sweep_done_valid
               || trk_cpl_valid || park_busy || !idle;
        for (int unsigned q = 0; q < NumQueues; q++) begin
          if ((ring_cmds[q].size() != 0) || (rel_list[q].size() != 0) || sweep_open[q]) open = 1;
        end
        foreach (ops[key]) begin
          if ((ops[key].takes_tag && !ops[key].completed) || (ops[key].seen_ctr != ops[key].want_ctr)
              || (ops[key].seen_evt != ops[key].want_evt)) begin
            open = 1;
          end
        end
      end
      if (open) begin
        $fatal(1, "FAIL %s did not drain, %0d operations open", name, ops.size());
      end
    end
    repeat (10) @(posedge clk);
    finished = 1;
    $display("%s: %0d issued, %0d completions out, %0d untracked, %0d same-entry cycles", name,
             issued, outputs, untracked, same_cycle);
    if (latency) begin
      $display("%s: longest retirement to issue %0d cycles over %0d releases", name, worst_release,
               releases_timed);
      if ((releases_timed == 0) || (worst_release > 1)) begin
        report("a parked operation took more than one cycle to leave after its last retirement");
      end
    end
    $display("%s: %0d cycles gated", name, gated_cycles);
    $display("%s: %0d records, at most %0d behind their retirements", name, records_taken,
             most_behind);
    $display("%s: %0d taken, %0d rewinds, %0d resumes, %0d stale commands sent, %0d notices",
             name, taken_count, rewinds, resumes, stale_sent, notices);
    $display("%s: %0d disabled events held for their queue", name, disabled_waits);
    $display("%s: %0d posts taken, %0d sent, %0d failed for no slot, %0d answered at once, %0d stored",
             name, posts_taken, posts_sent, posts_failed, answers_at_once, answers_stored);
    $display("%s: %0d counter commands taken, %0d sent, %0d quiets after a release at once",
             name, counters_taken, counters_sent, quiet_after_at_once);
    $display("%s: %0d fences or quiets held for answers", name, answer_waits);
    $display("%s: %0d releases handed back, %0d cancelled, %0d posts held for room, %0d sweeps",
             name, handbacks, releases_cancelled, room_waits, sweeps);
    if (handbacks < expect_handbacks) begin
      report($sformatf("only %0d releases were handed back", handbacks));
    end
    if (room_waits < expect_room_waits) begin
      report($sformatf("only %0d posts waited for post room", room_waits));
    end
    if (sweeps < expect_sweeps) begin
      report($sformatf("only %0d disable sweeps", sweeps));
    end
    if (posts_taken != posts_sent + posts_failed) begin
      report($sformatf("%0d posts taken, but %0d sent and %0d failed", posts_taken, posts_sent,
                       posts_failed));
    end
    if (counters_taken != counters_sent) begin
      report($sformatf("%0d counter commands taken, %0d sent", counters_taken, counters_sent));
    end
    if (posts_failed < expect_failed) begin
      report($sformatf("only %0d posts failed for no trigger slot", posts_failed));
    end
    if (quiet_after_at_once < expect_quiet_at_once) begin
      report($sformatf("only %0d quiets followed a release at once", quiet_after_at_once));
    end
    if (answer_waits < expect_answer_waits) begin
      report($sformatf("only %0d fences or quiets waited for answers", answer_waits));
    end
    if (directed) check_scenario();
    if (gating && (gated_cycles == 0)) report("the clock was never gated");
    if (errors != 0) begin
      $fatal(1, "FAIL %s %0d errors", name, errors);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
