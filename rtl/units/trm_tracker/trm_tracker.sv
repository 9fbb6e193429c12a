// Request tracker

`include "trm_assert.svh"

module trm_tracker
  import trm_pkg::*;
  import trm_tracker_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clk_en_i,
    output logic                 idle_o,
    output trm_err_t             err_o,
    input  logic     [NodeW-1:0] node_id_i,

    // register window
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // free tags
    output logic     tag_valid_o,
    input  logic     tag_ready_i,
    output trm_tag_t tag_o,

    // issued operations and work for the initiator
    input  logic       issue_valid_i,
    output logic       issue_ready_o,
    input  trm_issue_t issue_i,
    output logic       work_valid_o,
    input  logic       work_ready_i,
    output trm_work_t  work_o,

    // puts that ended without work
    output logic     drop_valid_o,
    input  logic     drop_ready_i,
    output trm_tag_t drop_o,

    // retirements and completions to the ordering unit
    output logic        cpl_retire_valid_o,
    input  logic        cpl_retire_ready_i,
    output trm_retire_t cpl_retire_o,
    output logic        cpl_valid_o,
    input  logic        cpl_ready_i,
    output trm_cpl_t    cpl_o,

    // response channel
    input  logic      rsp_valid_i,
    output logic      rsp_ready_o,
    input  trm_axis_t rsp_i,

    // failure notices
    input  logic             fail_valid_i,
    output logic             fail_ready_o,
    input  logic [NodeW-1:0] fail_node_i,

    // local writes
    output logic         lw_req_valid_o,
    input  logic         lw_req_ready_i,
    output trm_wr_req_t  lw_req_o,
    output logic         lw_data_valid_o,
    input  logic         lw_data_ready_i,
    output trm_wr_data_t lw_data_o,
    input  logic         lw_rsp_valid_i,
    output logic         lw_rsp_ready_o,
    input  trm_wr_rsp_t  lw_rsp_i,

    // coherence interlock
    output logic                        lock_req_valid_o,
    input  logic                        lock_req_ready_i,
    output trm_lock_req_t               lock_req_o,
    input  logic                        lock_gnt_valid_i,
    output logic                        lock_gnt_ready_o,
    input  logic          [LockIdW-1:0] lock_gnt_id_i,
    output logic                        lock_rel_valid_o,
    input  logic                        lock_rel_ready_i,
    output logic          [LockIdW-1:0] lock_rel_id_o
);

  localparam int unsigned ActiveW = TagW + 1;
  localparam logic [TagW-1:0] LastTag = TagW'(NumTags - 1);

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  logic free_valid;
  trm_tag_t free_tag;

  trm_tracker_tags u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clk_en_i    (clk_en_i),
      .free_valid_i(free_valid),
      .free_i      (free_tag),
      .tag_valid_o (tag_valid_o),
      .tag_ready_i (tag_ready_i),
      .tag_o       (tag_o)
  );

  // ---------------------------------------------------------------------------
  // Failed-node map and registers
  // ---------------------------------------------------------------------------

  logic lookup_valid;
  logic lookup_failed;
  logic map_block;
  logic map_idle;
  logic issue_busy;
  logic [ActiveW-1:0] active_q;
  logic running_q;
  logic enabled;
  logic sweep_start;
  logic [MapIndexW-1:0] sweep_index;
  logic sweep_active_q;
  logic sweep_busy;

  // Take no transfer until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign enabled = clk_en_i && running_q;

  trm_tracker_map u_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (enabled),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_o      (reg_rsp_o),
      .fail_valid_i   (fail_valid_i),
      .fail_ready_o   (fail_ready_o),
      .fail_node_i    (fail_node_i),
      .lookup_valid_i (lookup_valid),
      .lookup_node_i  (issue_i.op.cmd.dest),
      .lookup_failed_o(lookup_failed),
      .issue_busy_i   (issue_busy),
      .issue_block_o  (map_block),
      .sweep_start_o  (sweep_start),
      .sweep_index_o  (sweep_index),
      .sweep_busy_i   (sweep_busy),
      .active_i       (active_q),
      .idle_o         (map_idle)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  logic commit;
  logic commit_want;
  logic commit_ready;
  logic [TagW-1:0] commit_tag;
  trm_trk_entry_t issue_entry;
  logic [LengthW-1:0] issue_remaining;
  logic issue_held;
  trm_trk_held_t issue_held_fields;
  logic handback_work_valid;
  logic handback_work_ready;
  trm_work_t handback_work;
  logic failed_valid;
  logic failed_ready;
  trm_trk_failed_t failed;
  logic issue_pending;

  trm_tracker_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .enabled_i       (enabled),
      .issue_valid_i   (issue_valid_i),
      .issue_ready_o   (issue_ready_o),
      .issue_i         (issue_i),
      .lookup_valid_o  (lookup_valid),
      .lookup_failed_i (lookup_failed),
      .block_i         (map_block),
      .busy_o          (issue_busy),
      .commit_want_o   (commit_want),
      .commit_ready_i  (commit_ready),
      .commit_o        (commit),
      .commit_tag_o    (commit_tag),
      .entry_o         (issue_entry),
      .remaining_o     (issue_remaining),
      .held_o          (issue_held),
      .held_fields_o   (issue_held_fields),
      .handback_valid_i(handback_work_valid),
      .handback_ready_o(handback_work_ready),
      .handback_i      (handback_work),
      .work_valid_o    (work_valid_o),
      .work_ready_i    (work_ready_i),
      .work_o          (work_o),
      .failed_valid_o  (failed_valid),
      .failed_ready_i  (failed_ready),
      .failed_o        (failed),
      .drop_valid_o    (drop_valid_o),
      .drop_ready_i    (drop_ready_i),
      .drop_o          (drop_o),
      .pending_o       (issue_pending)
  );

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  logic entry_re;
  logic [TagW-1:0] entry_raddr;
  trm_trk_word_t r1_word;
  trm_trk_entry_t entry_rdata;
  trm_trk_progress_t progress_rdata;
  trm_trk_progress_t progress_wdata;
  logic progress_we;
  trm_trk_word_t commit_word;
  trm_trk_word_t update_word;
  logic r0_load;
  logic r1_stall;
  trm_trk_event_t r1_q;
  logic [1:0] read_block;

  // A new entry starts with nothing received and the fabric's bytes owed
  always_comb begin
    commit_word.entry = issue_entry;
    commit_word.progress.remaining = issue_remaining;
    commit_word.progress.pending = '0;
    commit_word.progress.status = ST_OK;
    commit_word.progress.handed = 1'b0;
    commit_word.progress.queued = 1'b0;
    commit_word.progress.swept = 1'b0;
    commit_word.held = issue_held ? issue_held_fields : '0;
  end

  // Entries in two one-port banks by tag bit 0
  trm_tracker_entries u_entries (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .commit_want_i (commit_want),
      .commit_ready_o(commit_ready),
      .commit_i      (commit),
      .commit_tag_i  (commit_tag),
      .commit_word_i (commit_word),
      .read_block_o  (read_block),
      .read_i        (entry_re),
      .read_tag_i    (entry_raddr),
      .load_i        (r0_load),
      .stall_i       (r1_stall),
      .word_o        (r1_word),
      .update_i      (progress_we),
      .update_tag_i  (r1_q.tag),
      .update_word_i (update_word)
  );

  // ---------------------------------------------------------------------------
  // Response pipeline
  // ---------------------------------------------------------------------------

  trm_pkt_hdr_t rsp_hdr;
  trm_pkt_atomic_t rsp_upper;
  trm_trk_reply_e rsp_reply;
  logic rsp_accept;
  logic rsp_header;
  logic rsp_counted;
  logic rsp_writes;
  logic rsp_tag_ok;
  logic [TagW-1:0] rsp_tag;
  logic in_packet_q;
  logic packet_get_q;
  logic write_room;

  logic retire_valid;
  trm_trk_retire_t retire;
  logic retire_pop;
  logic handback_pop_valid;
  trm_tag_t handback_pop_tag;
  logic handback_pop;
  logic internal_valid;
  logic internal_go;
  logic internal_last_q;
  logic header_waited_q;
  logic header_bank_held;
  logic prefer_handback_q;
  logic pick_retire;
  trm_tag_t internal_tag;

  logic [TagW-1:0] r0_tag;
  trm_trk_event_t r0_event;
  logic sweep_odd_q;
  logic sweep_turn;
  logic sweep_read;
  logic [TagW-1:0] sweep_ptr_q;
  logic [MapIndexW-1:0] sweep_node_q;

  logic r1_valid_q;
  logic r1_go;
  logic [AddrW-1:0] r1_local_q;
  logic [63:0] r1_value_q;
  logic r1_live_q;
  logic bypass_valid_q;
  trm_trk_progress_t bypass_q;
  trm_trk_decision_t r1;
  trm_cpl_t r1_cpl;

  logic verdict_valid;
  trm_trk_verdict_t verdict;
  logic [TagW-1:0] drop_tag;
  logic write_busy;
  logic handback_busy;
  trm_trk_handback_t handback_entry;

  logic cpl_push;
  logic cpl_busy;

  // Header of the first beat
  assign rsp_hdr   = trm_pkt_hdr_t'(rsp_i.data[HdrW-1:0]);
  assign rsp_upper = trm_pkt_atomic_t'(rsp_i.data[DataW-1:HdrW]);
  assign rsp_tag   = TagW'(rsp_hdr.tag.tag);
  if (PktTagW > TagW) begin : g_tag_range
    assign rsp_tag_ok = (rsp_hdr.tag.tag[PktTagW-1:TagW] == '0);
  end else begin : g_tag_full
    assign rsp_tag_ok = 1'b1;
  end

  // Alternate write retirements with handbacks, and give every other header
  // slot to the response channel
  assign pick_retire = retire_valid && (!handback_pop_valid || !prefer_handback_q);
  assign internal_valid = retire_valid || handback_pop_valid;
  assign internal_go = internal_valid && running_q && !sweep_turn && !r1_stall
                       && (in_packet_q || (!internal_last_q && !header_waited_q))
                       && !read_block[internal_tag.tag[0]];
  assign retire_pop = internal_go && pick_retire;
  assign handback_pop = internal_go && !pick_retire;
  assign internal_tag = pick_retire ? retire.tag : handback_pop_tag;

  // A sweep's slots leave the turn as it was, so headers still get every
  // other slot that the sweep leaves. A header that its bank held takes the
  // next slot ahead of the sweep and internal events, so that a bank conflict
  // does not also cost it its turn.
  assign header_bank_held = rsp_valid_i && !in_packet_q && enabled && !r1_stall && !sweep_turn
                            && write_room && !internal_go && read_block[rsp_tag[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      internal_last_q   <= 1'b0;
      header_waited_q   <= 1'b0;
      prefer_handback_q <= 1'b0;
    end else begin
      header_waited_q <= header_bank_held;
      if (!sweep_turn) begin
        internal_last_q <= internal_go;
      end
      if (internal_go) begin
        prefer_handback_q <= pick_retire;
      end
    end
  end

  // Hold responses while a completion cannot leave, while the local write
  // buffer is short of room, and every other cycle of a sweep, which then
  // reads an entry in their place
  assign r1_go = r1_valid_q && !r1_stall;
  assign rsp_ready_o = enabled && !r1_stall && !sweep_turn && write_room
                       && (in_packet_q
                           || (!internal_go && !(rsp_valid_i && read_block[rsp_tag[0]])));
  assign rsp_accept = rsp_valid_i && rsp_ready_o;
  assign rsp_header = rsp_accept && !in_packet_q;
  assign sweep_turn = sweep_active_q && sweep_odd_q && !header_waited_q;
  assign sweep_read = sweep_turn && !r1_stall && !read_block[sweep_ptr_q[0]];

  // Start no sweep until the last step of the one before has been decided,
  // because a waiting decision reads the sweep's node
  assign sweep_busy = sweep_active_q || (r1_valid_q && (r1_q.kind == KindSweep));

  // Sweep every entry once for the failed node
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
      sweep_odd_q <= 1'b0;
      sweep_ptr_q <= '0;
      sweep_node_q <= '0;
    end else begin
      if (sweep_start) begin
        sweep_active_q <= 1'b1;
        sweep_odd_q <= 1'b0;
        sweep_ptr_q <= '0;
        sweep_node_q <= sweep_index;
      end else if (sweep_active_q) begin
        sweep_odd_q <= !sweep_odd_q;
        if (sweep_read) begin
          sweep_ptr_q <= sweep_ptr_q + 1'b1;
          if (sweep_ptr_q == LastTag) begin
            sweep_active_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q  <= 1'b0;
      packet_get_q <= 1'b0;
    end else begin
      if (rsp_accept) begin
        in_packet_q <= !rsp_i.last;
      end
      if (rsp_header) begin
        packet_get_q <= (rsp_hdr.pkt_type == PKT_GET_RSP);
      end
    end
  end

  // Sort the header: counted types read their entry, and get data and
  // fetched values add to the bytes waiting for local writes
  assign rsp_counted = (rsp_hdr.pkt_type inside {PKT_ACK, PKT_ATOMIC_RSP, PKT_GET_RSP});
  assign rsp_writes = (rsp_hdr.status == ST_OK) && ((rsp_hdr.pkt_type == PKT_GET_RSP)
                      || ((rsp_hdr.pkt_type == PKT_ATOMIC_RSP) && rsp_hdr.atomic_op.fetch));

  always_comb begin
    case (rsp_hdr.pkt_type)
      PKT_ACK: rsp_reply = ReplyAck;
      PKT_GET_RSP: rsp_reply = ReplyGet;
      PKT_ATOMIC_RSP: rsp_reply = ReplyAtomic;
      default: rsp_reply = ReplyNone;
    endcase
  end

  // Pick what enters the pipeline
  assign r0_load = rsp_header || sweep_read || internal_go;
  assign r0_tag = sweep_read ? sweep_ptr_q : (internal_go ? internal_tag.tag : rsp_tag);
  assign entry_re = (rsp_header && rsp_counted && rsp_tag_ok) || sweep_read || internal_go;
  assign entry_raddr = r0_tag;

  always_comb begin
    r0_event = '0;
    r0_event.tag = r0_tag;
    if (sweep_read) begin
      r0_event.kind   = KindSweep;
      r0_event.status = ST_DEST_FAILED;
    end else if (internal_go) begin
      r0_event.kind  = pick_retire ? KindRetire : KindHandback;
      r0_event.gen   = internal_tag.gen;
      r0_event.info  = '{gen: internal_tag.gen, tag: PktTagW'(internal_tag.tag)};
      r0_event.check = 1'b1;
      if (pick_retire) begin
        r0_event.delta = '0 - PendingW'(retire.bytes);
        r0_event.neg = PendingW'(retire.bytes);
        r0_event.status = retire.status;
      end else begin
        r0_event.status = ST_OK;
      end
    end else begin
      r0_event.kind = KindResponse;
      r0_event.gen = rsp_hdr.tag.gen;
      r0_event.info = rsp_hdr.tag;
      r0_event.check = rsp_counted && rsp_tag_ok && (rsp_hdr.dst_node == node_id_i);
      r0_event.node_check = 1'b1;
      r0_event.src = rsp_hdr.src_node;
      r0_event.reply = rsp_reply;
      r0_event.fetch_check = (rsp_hdr.pkt_type == PKT_ATOMIC_RSP);
      r0_event.fetch = rsp_hdr.atomic_op.fetch;
      r0_event.length = rsp_counted ? rsp_hdr.length : '0;
      r0_event.delta = rsp_writes ? PendingW'(rsp_hdr.length) : '0;
      r0_event.grow = rsp_writes;
      r0_event.status = rsp_hdr.status;
      r0_event.get = (rsp_hdr.pkt_type == PKT_GET_RSP);
      r0_event.fetch_write = (rsp_hdr.pkt_type == PKT_ATOMIC_RSP) && rsp_writes;
    end
    r0_event.status_bad = (r0_event.status != ST_OK);
  end

  // Live and swept bits, written by issue and by the pipeline
  logic [NumTags-1:0] live_q, live_d;
  logic [NumTags-1:0] swept_q, swept_d;
  logic r1_same_tag;

  assign r1_same_tag = r1_go && (r1_q.tag == r0_tag);

  always_comb begin
    live_d  = live_q;
    swept_d = swept_q;
    if (commit) begin
      live_d[commit_tag]  = 1'b1;
      swept_d[commit_tag] = 1'b0;
    end
    if (r1_go && r1.sweep_hit && !r1.complete) begin
      swept_d[r1_q.tag] = 1'b1;
    end
    if (r1_go && r1.complete) begin
      live_d[r1_q.tag]  = 1'b0;
      swept_d[r1_q.tag] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      swept_q <= '0;
    end else begin
      live_q  <= live_d;
      swept_q <= swept_d;
    end
  end

  // Capture the event, forwarding the update that leaves in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else if (r0_load || r1_go) begin
      r1_valid_q <= r0_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_load) begin
      r1_q <= r0_event;
      r1_live_q <= live_q[r0_tag] && !(r1_same_tag && r1.complete);
      bypass_valid_q <= r1_same_tag && r1.match;
      if (r1_same_tag && r1.match) begin
        bypass_q <= progress_wdata;
      end
    end
  end

  // Keep the local write's place and value only for the headers that write
  always_ff @(posedge clk_i) begin
    if (rsp_header && rsp_writes) begin
      r1_local_q <= rsp_hdr.local_addr;
      r1_value_q <= rsp_upper.operand;
    end
  end

  trm_tracker_decide u_decide (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (r1_valid_q),
      .event_i       (r1_q),
      .live_i        (r1_live_q),
      .entry_i       (entry_rdata),
      .progress_i    (bypass_valid_q ? bypass_q : progress_rdata),
      .sweep_active_i(sweep_active_q),
      .sweep_node_i  (sweep_node_q),
      .decision_o    (r1),
      .progress_o    (progress_wdata),
      .cpl_o         (r1_cpl)
  );

  assign entry_rdata = r1_word.entry;
  assign progress_rdata = r1_word.progress;

  // Write the word back, and nothing for an entry that completes
  assign progress_we = r1_go && r1.match && !r1.complete;
  assign update_word = '{entry: entry_rdata, progress: progress_wdata, held: r1_word.held};

  // ---------------------------------------------------------------------------
  // Local writes
  // ---------------------------------------------------------------------------

  // Every get response header decides its payload, and a fetched value is
  // written from the header alone
  assign verdict_valid = r1_go && (r1_q.get || r1_q.fetch_write);
  assign verdict.keep = r1.event_match && !r1_q.status_bad;
  assign verdict.fetch = r1_q.fetch_write;
  assign verdict.tag.gen = r1_q.gen;
  assign verdict.tag.tag = r1_q.tag;
  assign verdict.local_addr = r1_q.get ? r1_local_q : entry_rdata.local_addr;
  assign verdict.length = r1_q.length;

  trm_tracker_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (enabled),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .value_i         (r1_value_q),
      .beat_valid_i    (rsp_accept && in_packet_q && packet_get_q),
      .beat_data_i     (rsp_i.data),
      .beat_poison_i   (rsp_i.poison),
      .beat_last_i     (rsp_i.last),
      .room_o          (write_room),
      .drop_tag_o      (drop_tag),
      .drop_i          (swept_q[drop_tag]),
      .retire_valid_o  (retire_valid),
      .retire_ready_i  (retire_pop),
      .retire_o        (retire),
      .lw_req_valid_o  (lw_req_valid_o),
      .lw_req_ready_i  (lw_req_ready_i),
      .lw_req_o        (lw_req_o),
      .lw_data_valid_o (lw_data_valid_o),
      .lw_data_ready_i (lw_data_ready_i),
      .lw_data_o       (lw_data_o),
      .lw_rsp_valid_i  (lw_rsp_valid_i),
      .lw_rsp_ready_o  (lw_rsp_ready_o),
      .lw_rsp_i        (lw_rsp_i),
      .lock_req_valid_o(lock_req_valid_o),
      .lock_req_ready_i(lock_req_ready_i),
      .lock_req_o      (lock_req_o),
      .lock_gnt_valid_i(lock_gnt_valid_i),
      .lock_gnt_ready_o(lock_gnt_ready_o),
      .lock_gnt_id_i   (lock_gnt_id_i),
      .lock_rel_valid_o(lock_rel_valid_o),
      .lock_rel_ready_i(lock_rel_ready_i),
      .lock_rel_id_o   (lock_rel_id_o),
      .busy_o          (write_busy)
  );

  // ---------------------------------------------------------------------------
  // Handback of held segments
  // ---------------------------------------------------------------------------

  always_comb begin
    handback_entry.tag.gen = entry_rdata.gen;
    handback_entry.tag.tag = r1_q.tag;
    handback_entry.queue = entry_rdata.queue;
    handback_entry.dest = entry_rdata.dest;
    handback_entry.counter = entry_rdata.counter;
    handback_entry.event_on_success = entry_rdata.event_on_success;
    handback_entry.event_queue = entry_rdata.event_queue;
    handback_entry.length = entry_rdata.length;
    handback_entry.remote_addr = entry_rdata.remote_addr;
    handback_entry.local_addr = entry_rdata.local_addr;
    handback_entry.held = r1_word.held;
  end

  trm_tracker_handback u_handback (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_valid_i (r1_go && r1.push),
      .ready_tag_i   (handback_entry.tag),
      .pop_valid_o   (handback_pop_valid),
      .pop_ready_i   (handback_pop),
      .pop_tag_o     (handback_pop_tag),
      .result_valid_i(r1_go && (r1_q.kind == KindHandback)),
      .result_send_i (r1.send),
      .result_i      (handback_entry),
      .work_valid_o  (handback_work_valid),
      .work_ready_i  (handback_work_ready),
      .work_o        (handback_work),
      .busy_o        (handback_busy)
  );

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  // Retire each operation as it is decided, then send its record
  trm_tracker_cpl u_cpl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .stage_valid_i   (r1_valid_q),
      .stage_complete_i(r1.complete),
      .stage_cpl_i     (r1_cpl),
      .stage_stall_o   (r1_stall),
      .failed_valid_i  (failed_valid),
      .failed_ready_o  (failed_ready),
      .failed_i        (failed.cpl),
      .push_o          (cpl_push),
      .busy_o          (cpl_busy),
      .retire_valid_o  (cpl_retire_valid_o),
      .retire_ready_i  (cpl_retire_ready_i),
      .retire_o        (cpl_retire_o),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl_o)
  );

  // Return the tag with its next generation
  assign free_valid = cpl_push;
  always_comb begin
    if (r1_valid_q) begin
      free_tag.tag = r1_q.tag;
      free_tag.gen = entry_rdata.gen + 1'b1;
    end else begin
      free_tag.tag = failed.tag.tag;
      free_tag.gen = failed.tag.gen + 1'b1;
    end
  end

  // Count entries in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (commit != (r1_go && r1.complete)) begin
      active_q <= commit ? active_q + 1'b1 : active_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  trm_err_t err_q, err_d;
  logic notice_err_q;
  logic notice_done;
  logic pipeline_err;
  logic [NodeW-1:0] notice_node_q;

  // Stray responses and local write errors go first, a failure notice waits
  // behind them
  assign notice_done  = fail_valid_i && fail_ready_o;
  assign pipeline_err = r1_go && (r1.error || r1.write_error);

  always_comb begin
    err_d = '0;
    if (pipeline_err) begin
      err_d.valid = 1'b1;
      err_d.unit  = UNIT_TRACKER;
      err_d.code  = r1.error ? ST_MALFORMED : ST_LOCAL_WRITE;
      err_d.info  = 32'(r1_q.info);
    end else if (notice_err_q) begin
      err_d.valid = 1'b1;
      err_d.unit  = UNIT_TRACKER;
      err_d.code  = ST_DEST_FAILED;
      err_d.info  = 32'(notice_node_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      notice_err_q <= 1'b0;
      notice_node_q <= '0;
    end else begin
      err_q <= err_d;
      if (notice_done) begin
        notice_err_q  <= 1'b1;
        notice_node_q <= fail_node_i;
      end else if (!pipeline_err) begin
        notice_err_q <= 1'b0;
      end
    end
  end

  assign err_o = err_q;

  // Payload keep and destination, and request fields that responses copy,
  // play no part here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{rsp_i.keep, rsp_i.dest, rsp_upper.reserved, rsp_upper.compare,
                           rsp_hdr.rkey, rsp_hdr.remote_addr, rsp_hdr.flags, rsp_hdr.atomic_op.op,
                           rsp_hdr.atomic_op.wide, rsp_hdr.atomic_op.reserved};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------

  assign idle_o = !issue_pending && !r1_valid_q && !sweep_active_q && !in_packet_q
                  && (active_q == '0) && !cpl_busy && map_idle && !notice_err_q
                  && !err_q.valid && !write_busy && !handback_busy;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(IssueOnlyFreeTag_A, commit |-> !live_q[commit_tag])
  `TRM_ASSERT(CompleteOnlyLive_A, (r1_go && r1.complete) |-> live_q[r1_q.tag])
  `TRM_ASSERT(R1DecisionHeld_A, r1_stall |=> $stable({r1.complete, r1_cpl.queue, r1_cpl.dest_slot,
                                                      r1_cpl.tracked, r1_cpl.count_select}))
  `TRM_ASSERT(OneHeaderSlot_A, !(internal_go && rsp_header) && !(internal_go && sweep_read))
  `TRM_ASSERT(ActiveBounded_A, 32'(active_q) <= NumTags)
  `TRM_ASSERT(ActiveCountsLive_A, 32'(active_q) == 32'($countones(live_q)))
  `TRM_ASSERT(SweptOnlyLive_A, (swept_q & ~live_q) == '0)
  `TRM_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_i)

endmodule
