// Request tracker

`include "trm_assert.svh"

module trm_tracker
  import trm_pkg::*;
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

    // completions to the ordering unit
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output trm_cpl_t cpl_o,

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
  localparam int unsigned LengthW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned BlockW = 8;
  localparam int unsigned MapIndexW = $clog2(FailMapBits);
  localparam logic [TagW-1:0] LastTag = TagW'(NumTags - 1);
  localparam int unsigned AtomicBytesNarrow = 4;
  localparam int unsigned AtomicBytesWide = 8;

  // Fields written at issue and read by responses
  typedef struct packed {
    logic [GenW-1:0]       gen;
    logic [QueueW-1:0]     queue;
    logic [RingIndexW-1:0] ring_index;
    trm_opcode_e           opcode;
    logic                  fetch;
    logic [NodeW-1:0]      dest;
    logic [DestSlotW-1:0]  dest_slot;
    logic                  tracked;
    trm_ctr_ref_t          counter;
    logic                  event_on_success;
    logic [7:0]            event_queue;
    logic [LengthW-1:0]    length;
    logic [63:0]           local_addr;
    logic [63:0]           remote_addr;
    logic [LengthW-1:0]    remaining;
  } entry_t;

  // Fields written by responses
  typedef struct packed {
    logic [LengthW-1:0] remaining;
    trm_status_e        status;
  } progress_t;

  typedef struct packed {
    trm_cpl_t cpl;
    trm_tag_t tag;
  } failed_t;

  // Header fields that the match needs
  typedef struct packed {
    trm_pkt_type_e pkt_type;
    logic [NodeW-1:0] src_node;
    trm_pkt_tag_t tag;
    logic [15:0] length;
    trm_status_e status;
  } rsp_fields_t;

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

  logic issue_accept;
  logic lookup_failed;
  logic map_block;
  logic map_idle;
  logic s1_valid_q;
  logic [ActiveW-1:0] active_q;
  logic running_q;
  logic sweep_start;
  logic [MapIndexW-1:0] sweep_index;
  logic sweep_active_q;

  // Take no transfer until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  trm_tracker_map u_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i && running_q),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_ready_o(reg_req_ready_o),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_o      (reg_rsp_o),
      .fail_valid_i   (fail_valid_i),
      .fail_ready_o   (fail_ready_o),
      .fail_node_i    (fail_node_i),
      .lookup_valid_i (issue_accept),
      .lookup_node_i  (issue_i.op.cmd.dest),
      .lookup_failed_o(lookup_failed),
      .issue_busy_i   (s1_valid_q),
      .issue_block_o  (map_block),
      .sweep_start_o  (sweep_start),
      .sweep_index_o  (sweep_index),
      .sweep_busy_i   (sweep_active_q),
      .active_i       (active_q),
      .idle_o         (map_idle)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  trm_issue_t s1_q;
  logic s1_go;
  logic s1_commit;
  logic s1_fail;
  entry_t issue_entry;

  logic work_in_ready;
  logic work_out_valid;
  trm_work_t work_in;

  logic failed_in_ready;
  logic failed_out_valid;
  logic failed_out_ready;
  logic [1:0] failed_count;
  failed_t failed_in;
  failed_t failed_out;

  // Move on only when both possible outlets have room
  assign s1_go = s1_valid_q && work_in_ready && failed_in_ready;
  assign issue_ready_o = clk_en_i && running_q && !map_block && (!s1_valid_q || s1_go);
  assign issue_accept = issue_valid_i && issue_ready_o;
  assign s1_commit = s1_go && !lookup_failed;
  assign s1_fail = s1_go && lookup_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (issue_accept || s1_go) begin
      s1_valid_q <= issue_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_accept) begin
      s1_q <= issue_i;
    end
  end

  // Bytes that complete the operation
  always_comb begin
    issue_entry.gen = s1_q.tag.gen;
    issue_entry.queue = s1_q.op.queue;
    issue_entry.ring_index = s1_q.op.ring_index;
    issue_entry.opcode = s1_q.op.cmd.opcode;
    issue_entry.fetch = s1_q.op.cmd.atomic_op.fetch;
    issue_entry.dest = s1_q.op.cmd.dest;
    issue_entry.dest_slot = s1_q.dest_slot;
    issue_entry.tracked = s1_q.tracked;
    issue_entry.counter = s1_q.op.cmd.counter;
    issue_entry.event_on_success = s1_q.op.cmd.flags.event_on_success;
    issue_entry.event_queue = s1_q.op.cmd.event_queue;
    issue_entry.length = s1_q.op.cmd.length;
    issue_entry.local_addr = s1_q.op.cmd.local_addr;
    issue_entry.remote_addr = s1_q.op.cmd.remote_addr;
    if (s1_q.op.cmd.opcode == OP_ATOMIC) begin
      issue_entry.remaining = s1_q.op.cmd.atomic_op.wide ? LengthW'(AtomicBytesWide)
                                                         : LengthW'(AtomicBytesNarrow);
    end else begin
      issue_entry.remaining = s1_q.op.cmd.length;
    end
  end

  // Work for the initiator
  assign work_in.cmd   = s1_q.op.cmd;
  assign work_in.tag   = s1_q.tag;
  assign work_in.queue = s1_q.op.queue;

  trm_skid #(
      .Width($bits(trm_work_t))
  ) u_work (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s1_commit),
      .in_ready_o (work_in_ready),
      .in_data_i  (work_in),
      .out_valid_o(work_out_valid),
      .out_ready_i(work_ready_i && clk_en_i),
      .out_data_o (work_o)
  );

  assign work_valid_o = work_out_valid && clk_en_i;

  // Failed destination completes without an entry
  always_comb begin
    failed_in.cpl.event_type = EV_COMPLETION;
    failed_in.cpl.opcode = s1_q.op.cmd.opcode;
    failed_in.cpl.status = ST_DEST_FAILED;
    failed_in.cpl.queue = s1_q.op.queue;
    failed_in.cpl.ring_index = s1_q.op.ring_index;
    failed_in.cpl.dest_slot = s1_q.dest_slot;
    failed_in.cpl.tracked = s1_q.tracked;
    failed_in.cpl.event_on_success = s1_q.op.cmd.flags.event_on_success;
    failed_in.cpl.counter = s1_q.op.cmd.counter;
    failed_in.cpl.event_queue = s1_q.op.cmd.event_queue;
    failed_in.cpl.dest = s1_q.op.cmd.dest;
    failed_in.cpl.length = s1_q.op.cmd.length;
    failed_in.cpl.local_addr = s1_q.op.cmd.local_addr;
    failed_in.cpl.remote_addr = s1_q.op.cmd.remote_addr;
    failed_in.tag = s1_q.tag;
  end

  trm_fifo #(
      .Width($bits(failed_t)),
      .Depth(2)
  ) u_failed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_fail),
      .in_ready_o (failed_in_ready),
      .in_data_i  (failed_in),
      .out_valid_o(failed_out_valid),
      .out_ready_i(failed_out_ready),
      .out_data_o (failed_out),
      .count_o    (failed_count)
  );

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  logic entry_re;
  logic [TagW-1:0] entry_raddr;
  entry_t entry_rdata;
  logic progress_we;
  logic [TagW-1:0] progress_waddr;
  progress_t progress_wdata;
  progress_t progress_rdata;

  trm_ram_1r1w #(
      .Width($bits(entry_t)),
      .Depth(NumTags)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (s1_commit),
      .waddr_i(s1_q.tag.tag),
      .wdata_i(issue_entry),
      .re_i   (entry_re),
      .raddr_i(entry_raddr),
      .rdata_o(entry_rdata)
  );

  trm_ram_1r1w #(
      .Width($bits(progress_t)),
      .Depth(NumTags)
  ) u_progress (
      .clk_i  (clk_i),
      .we_i   (progress_we),
      .waddr_i(progress_waddr),
      .wdata_i(progress_wdata),
      .re_i   (entry_re),
      .raddr_i(entry_raddr),
      .rdata_o(progress_rdata)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  trm_pkt_hdr_t rsp_hdr;
  logic rsp_accept;
  logic rsp_header;
  logic rsp_counted;
  logic rsp_checked;
  logic rsp_tag_ok;
  logic [TagW-1:0] rsp_tag;
  logic [TagW-1:0] r0_tag;
  logic r0_load;
  logic sweep_odd_q;
  logic sweep_turn;
  logic sweep_read;
  logic [TagW-1:0] sweep_ptr_q;
  logic [MapIndexW-1:0] sweep_node_q;
  logic in_packet_q;

  logic r1_valid_q;
  logic r1_sweep_q;
  logic r1_swept;
  trm_status_e status_failed;
  logic r1_go;
  logic r1_stall;
  logic r1_counted_q;
  logic r1_tag_ok_q;
  logic r1_dst_ok_q;
  logic r1_live_q;
  logic r1_first_q;
  rsp_fields_t r1_hdr_q;
  logic [TagW-1:0] r1_tag_q;
  logic bypass_valid_q;
  progress_t bypass_q;

  progress_t progress;
  logic [LengthW-1:0] rem_eff;
  logic [LengthW-1:0] seg_length;
  logic [LengthW-1:0] rem_new;
  trm_status_e status_eff;
  trm_status_e status_new;
  logic r1_match;
  logic r1_retire;
  logic r1_done;
  logic r1_complete;
  logic r1_error;
  trm_cpl_t r1_cpl;

  logic cpl_in_ready;
  logic cpl_in_valid;
  logic cpl_out_valid;
  trm_cpl_t cpl_in;

  // Header of the first beat
  assign rsp_hdr = trm_pkt_hdr_t'(rsp_i.data[HdrW-1:0]);
  assign rsp_tag = TagW'(rsp_hdr.tag.tag);
  if (PktTagW > TagW) begin : g_tag_range
    assign rsp_tag_ok = (rsp_hdr.tag.tag[PktTagW-1:TagW] == '0);
  end else begin : g_tag_full
    assign rsp_tag_ok = 1'b1;
  end

  // Hold responses while a completion cannot leave, and every other cycle of a
  // sweep, which then reads an entry in their place
  assign r1_stall = r1_valid_q && !cpl_in_ready;
  assign r1_go = r1_valid_q && !r1_stall;
  assign rsp_ready_o = clk_en_i && running_q && !r1_stall && !sweep_turn;
  assign rsp_accept = rsp_valid_i && rsp_ready_o;
  assign rsp_header = rsp_accept && !in_packet_q;
  assign sweep_turn = sweep_active_q && sweep_odd_q;
  assign sweep_read = sweep_turn && !r1_stall;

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

  // Get data is consumed whole, everything else but acknowledgements is checked
  assign rsp_counted = (rsp_hdr.pkt_type == PKT_ACK) || (rsp_hdr.pkt_type == PKT_ATOMIC_RSP);
  assign rsp_checked = rsp_header && (rsp_hdr.pkt_type != PKT_GET_RSP);
  assign entry_re = (rsp_header && rsp_counted && rsp_tag_ok) || sweep_read;
  assign entry_raddr = r0_tag;
  assign r0_tag = sweep_read ? sweep_ptr_q : rsp_tag;
  assign r0_load = rsp_checked || sweep_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (rsp_accept) begin
      in_packet_q <= !rsp_i.last;
    end
  end

  // Live and first-response bits, written by issue and by responses
  logic [NumTags-1:0] live_q, live_d;
  logic [NumTags-1:0] first_q, first_d;
  logic r1_same_tag;

  assign r1_same_tag = r1_go && (r1_tag_q == r0_tag);

  always_comb begin
    live_d  = live_q;
    first_d = first_q;
    if (s1_commit) begin
      live_d[s1_q.tag.tag]  = 1'b1;
      first_d[s1_q.tag.tag] = 1'b1;
    end
    if (r1_go && r1_retire) begin
      first_d[r1_tag_q] = 1'b0;
    end
    if (r1_go && r1_complete) begin
      live_d[r1_tag_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      first_q <= '0;
    end else begin
      live_q  <= live_d;
      first_q <= first_d;
    end
  end

  // Capture the header, forwarding the update that leaves in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else if (r0_load || r1_go) begin
      r1_valid_q <= r0_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_load) begin
      r1_sweep_q <= sweep_read;
      r1_hdr_q.pkt_type <= rsp_hdr.pkt_type;
      r1_hdr_q.src_node <= rsp_hdr.src_node;
      r1_hdr_q.tag <= rsp_hdr.tag;
      r1_hdr_q.length <= rsp_hdr.length;
      r1_hdr_q.status <= rsp_hdr.status;
      r1_tag_q <= r0_tag;
      r1_counted_q <= rsp_counted && !sweep_read;
      r1_tag_ok_q <= rsp_tag_ok;
      r1_dst_ok_q <= (rsp_hdr.dst_node == node_id_i);
      r1_live_q <= live_q[r0_tag] && !(r1_same_tag && r1_complete);
      r1_first_q <= first_q[r0_tag] && !(r1_same_tag && r1_retire);
      bypass_valid_q <= r1_same_tag && r1_retire;
      if (r1_same_tag && r1_retire) begin
        bypass_q <= progress_wdata;
      end
    end
  end

  // Match tag, generation and nodes
  assign progress = bypass_valid_q ? bypass_q : progress_rdata;
  assign r1_match = r1_counted_q && r1_tag_ok_q && r1_dst_ok_q && r1_live_q
                    && (entry_rdata.gen == r1_hdr_q.tag.gen)
                    && (entry_rdata.dest == r1_hdr_q.src_node);

  // A fetching atomic retires its bytes on the local write instead
  assign r1_retire = r1_match && !((r1_hdr_q.pkt_type == PKT_ATOMIC_RSP) && entry_rdata.fetch);
  assign r1_error = !r1_match && !r1_sweep_q;

  // The sweep completes every live entry of the failed node, keeping an
  // earlier error
  assign r1_swept = r1_sweep_q && r1_live_q && (entry_rdata.dest[MapIndexW-1:0] == sweep_node_q);
  assign status_failed = (status_eff != ST_OK) ? status_eff : ST_DEST_FAILED;

  // Count down the bytes and keep the first error
  assign rem_eff = r1_first_q ? entry_rdata.remaining : progress.remaining;
  assign status_eff = r1_first_q ? ST_OK : progress.status;
  assign status_new = (status_eff != ST_OK) ? status_eff : r1_hdr_q.status;
  assign r1_done = (rem_eff[LengthW-1:HalfW] == '0) && (rem_eff[HalfW-1:0] <= r1_hdr_q.length);
  assign r1_complete = (r1_retire && r1_done) || r1_swept;

  assign progress_we = r1_go && r1_retire;
  assign progress_waddr = r1_tag_q;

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

  assign seg_length = LengthW'(r1_hdr_q.length);
  assign progress_wdata.remaining = rem_new;
  assign progress_wdata.status = status_new;

  always_comb begin
    r1_cpl.event_type = EV_COMPLETION;
    r1_cpl.opcode = entry_rdata.opcode;
    r1_cpl.status = r1_sweep_q ? status_failed : status_new;
    r1_cpl.queue = entry_rdata.queue;
    r1_cpl.ring_index = entry_rdata.ring_index;
    r1_cpl.dest_slot = entry_rdata.dest_slot;
    r1_cpl.tracked = entry_rdata.tracked;
    r1_cpl.event_on_success = entry_rdata.event_on_success;
    r1_cpl.counter = entry_rdata.counter;
    r1_cpl.event_queue = entry_rdata.event_queue;
    r1_cpl.dest = entry_rdata.dest;
    r1_cpl.length = entry_rdata.length;
    r1_cpl.local_addr = entry_rdata.local_addr;
    r1_cpl.remote_addr = entry_rdata.remote_addr;
  end

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  // Responses first, failed destinations when no response is waiting
  assign failed_out_ready = cpl_in_ready && !r1_valid_q;
  assign cpl_in_valid = (r1_go && r1_complete) || (failed_out_valid && !r1_valid_q);
  assign cpl_in = r1_valid_q ? r1_cpl : failed_out.cpl;

  trm_skid #(
      .Width($bits(trm_cpl_t))
  ) u_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_in_valid),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in),
      .out_valid_o(cpl_out_valid),
      .out_ready_i(cpl_ready_i && clk_en_i),
      .out_data_o (cpl_o)
  );

  assign cpl_valid_o = cpl_out_valid && clk_en_i;

  // Return the tag with its next generation
  assign free_valid  = cpl_in_valid && cpl_in_ready;
  always_comb begin
    if (r1_valid_q) begin
      free_tag.tag = r1_tag_q;
      free_tag.gen = entry_rdata.gen + 1'b1;
    end else begin
      free_tag.tag = failed_out.tag.tag;
      free_tag.gen = failed_out.tag.gen + 1'b1;
    end
  end

  // Count entries in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (s1_commit != (r1_go && r1_complete)) begin
      active_q <= s1_commit ? active_q + 1'b1 : active_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  trm_err_t err_q, err_d;
  logic notice_err_q;
  logic notice_done;
  logic [NodeW-1:0] notice_node_q;

  // Stray responses go first, a failure notice waits one cycle behind them
  assign notice_done = fail_valid_i && fail_ready_o;

  always_comb begin
    err_d = '0;
    if (r1_go && r1_error) begin
      err_d.valid = 1'b1;
      err_d.unit  = UNIT_TRACKER;
      err_d.code  = ST_MALFORMED;
      err_d.info  = 32'(r1_hdr_q.tag);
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
      end else if (!(r1_go && r1_error)) begin
        notice_err_q <= 1'b0;
      end
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------
  // Local writes and interlock, not used yet
  // ---------------------------------------------------------------------------

  assign lw_req_valid_o = 1'b0;
  assign lw_req_o = '0;
  assign lw_data_valid_o = 1'b0;
  assign lw_data_o = '0;
  assign lw_rsp_ready_o = 1'b0;
  assign lock_req_valid_o = 1'b0;
  assign lock_req_o = '0;
  assign lock_gnt_ready_o = 1'b0;
  assign lock_rel_valid_o = 1'b0;
  assign lock_rel_id_o = '0;

  // These inputs are read once get data and fetched values are written locally
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{lw_req_ready_i, lw_data_ready_i, lw_rsp_valid_i, lw_rsp_i,
                           lock_req_ready_i, lock_gnt_valid_i, lock_gnt_id_i, lock_rel_ready_i,
                           rsp_i.keep, rsp_i.dest, rsp_i.poison, rsp_i.data[DataW-1:HdrW],
                           rsp_hdr.local_addr, rsp_hdr.atomic_op, rsp_hdr.rkey, rsp_hdr.remote_addr,
                           rsp_hdr.flags};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------

  assign idle_o = !s1_valid_q && !r1_valid_q && !sweep_active_q && !in_packet_q && (active_q == '0)
                  && !work_out_valid && !cpl_out_valid && !failed_out_valid && map_idle
                  && !notice_err_q && !err_q.valid;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `TRM_ASSERT_STABLE_VALID(WorkHeld_A, work_valid_o, work_ready_i, work_o)
  `TRM_ASSERT_STABLE_VALID(CplHeld_A, cpl_valid_o, cpl_ready_i, cpl_o)
  `TRM_ASSERT(IssueOnlyFreeTag_A, s1_commit |-> !live_q[s1_q.tag.tag])
  `TRM_ASSERT(CompleteOnlyLive_A, (r1_go && r1_complete) |-> live_q[r1_tag_q])
  `TRM_ASSERT(ActiveBounded_A, 32'(active_q) <= NumTags)
  `TRM_ASSERT(ActiveCountsLive_A, 32'(active_q) == 32'($countones(live_q)))
  `TRM_ASSERT(NoIssueDuringMapUpdate_A, map_block |-> !issue_accept)
  `TRM_ASSERT(FailedFifoNeverFull_A, s1_fail |-> failed_in_ready)
  `TRM_ASSERT(FailedFifoBounded_A, failed_count <= 2'd2)
  `TRM_ASSERT_KNOWN(IssueValidKnown_A, issue_valid_i)
  `TRM_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_i)
  `TRM_ASSERT_KNOWN(WorkReadyKnown_A, work_ready_i)
  `TRM_ASSERT_KNOWN(CplReadyKnown_A, cpl_ready_i)

endmodule
