// Top-level cover points

`include "trm_assert.svh"

module tb_trm_cover
  import trm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    op_valid,
    input logic    op_ready,
    input trm_op_t op,
    input logic    rel_valid,
    input logic    rel_ready,
    input trm_op_t rel_op,

    input logic         ctr_cmd_valid,
    input logic         ctr_cmd_ready,
    input trm_ctr_cmd_t ctr_cmd,
    input logic         release_valid,
    input logic         release_ready,

    input logic     evt_cpl_valid,
    input logic     evt_cpl_ready,
    input trm_cpl_t evt_cpl,

    input logic      areq_valid,
    input logic      areq_ready,
    input trm_areq_t areq,
    input logic      arsp_valid,
    input logic      arsp_ready,
    input trm_arsp_t arsp,

    input logic slot_valid,
    input logic slot_ready,
    input logic req_tx_valid,
    input logic req_tx_ready,
    input logic rsp_rx_valid,
    input logic rsp_rx_ready,
    input logic tm_lock_req_valid,
    input logic tm_lock_req_ready,

    input logic [NumEventQueues-1:0] irq_o
);

  logic op_fire;
  logic ctr_fire;
  logic cpl_fire;
  logic areq_fire;

  assign op_fire   = op_valid && op_ready;
  assign ctr_fire  = ctr_cmd_valid && ctr_cmd_ready;
  assign cpl_fire  = evt_cpl_valid && evt_cpl_ready;
  assign areq_fire = areq_valid && areq_ready;

  // Operations entering the ordering unit
  `TRM_COVER(PutOp_C, op_fire && (op.cmd.opcode == OP_PUT))
  `TRM_COVER(PutInlineOp_C, op_fire && (op.cmd.opcode == OP_PUT_INLINE))
  `TRM_COVER(PutSignalOp_C, op_fire && (op.cmd.opcode == OP_PUT_SIGNAL))
  `TRM_COVER(GetOp_C, op_fire && (op.cmd.opcode == OP_GET))
  `TRM_COVER(AtomicOp_C, op_fire && (op.cmd.opcode == OP_ATOMIC))
  `TRM_COVER(FenceOp_C, op_fire && (op.cmd.opcode == OP_FENCE))
  `TRM_COVER(QuietOp_C, op_fire && (op.cmd.opcode == OP_QUIET))
  `TRM_COVER(SignalAddOp_C, op_fire && (op.cmd.opcode == OP_PUT_SIGNAL) && op.cmd.flags.signal_add)
  `TRM_COVER(LongPut_C, op_fire && (op.cmd.opcode == OP_PUT) && (op.cmd.length > MaxSegBytes))
  `TRM_COVER(
      UnalignedPut_C,
      op_fire && (op.cmd.opcode == OP_PUT) && (op.cmd.local_addr[5:0] != op.cmd.remote_addr[5:0]))
  `TRM_COVER(ReleasedOp_C, rel_valid && rel_ready && rel_op.released)
  `TRM_COVER(RejectedOp_C, op_fire && (op.status != ST_OK))

  // Counter commands and releases
  `TRM_COVER(CounterAdd_C, ctr_fire && (ctr_cmd.kind == CTR_CMD_ADD))
  `TRM_COVER(CounterSet_C, ctr_fire && (ctr_cmd.kind == CTR_CMD_SET))
  `TRM_COVER(TriggeredPost_C, ctr_fire && (ctr_cmd.kind == CTR_CMD_POST))
  `TRM_COVER(Release_C, release_valid && release_ready)

  // Atomic operations at the atomic unit
  `TRM_COVER(AtomicAdd_C, areq_fire && (areq.atomic_op.op == AOP_ADD))
  `TRM_COVER(AtomicAnd_C, areq_fire && (areq.atomic_op.op == AOP_AND))
  `TRM_COVER(AtomicOr_C, areq_fire && (areq.atomic_op.op == AOP_OR))
  `TRM_COVER(AtomicXor_C, areq_fire && (areq.atomic_op.op == AOP_XOR))
  `TRM_COVER(AtomicSwap_C, areq_fire && (areq.atomic_op.op == AOP_SWAP))
  `TRM_COVER(AtomicCswap_C, areq_fire && (areq.atomic_op.op == AOP_CSWAP))
  `TRM_COVER(AtomicMinS_C, areq_fire && (areq.atomic_op.op == AOP_MIN_S))
  `TRM_COVER(AtomicMaxS_C, areq_fire && (areq.atomic_op.op == AOP_MAX_S))
  `TRM_COVER(AtomicMinU_C, areq_fire && (areq.atomic_op.op == AOP_MIN_U))
  `TRM_COVER(AtomicMaxU_C, areq_fire && (areq.atomic_op.op == AOP_MAX_U))
  `TRM_COVER(AtomicFadd_C, areq_fire && (areq.atomic_op.op == AOP_FADD))
  `TRM_COVER(AtomicSignalSet_C, areq_fire && (areq.atomic_op.op == AOP_SIGNAL_SET))
  `TRM_COVER(AtomicSignalAdd_C, areq_fire && (areq.atomic_op.op == AOP_SIGNAL_ADD))
  `TRM_COVER(Atomic32_C, areq_fire && !areq.atomic_op.wide)
  `TRM_COVER(Atomic64_C, areq_fire && areq.atomic_op.wide)
  `TRM_COVER(AtomicFetch_C, areq_fire && areq.atomic_op.fetch)
  `TRM_COVER(AtomicError_C, arsp_valid && arsp_ready && (arsp.status != ST_OK))

  // Completion statuses and queue events
  `TRM_COVER(StatusOk_C, cpl_fire && (evt_cpl.status == ST_OK))
  `TRM_COVER(StatusKey_C, cpl_fire && (evt_cpl.status == ST_KEY))
  `TRM_COVER(StatusBounds_C, cpl_fire && (evt_cpl.status == ST_BOUNDS))
  `TRM_COVER(StatusRights_C, cpl_fire && (evt_cpl.status == ST_RIGHTS))
  `TRM_COVER(StatusPoison_C, cpl_fire && (evt_cpl.status == ST_POISON))
  `TRM_COVER(StatusTargetWrite_C, cpl_fire && (evt_cpl.status == ST_TARGET_WRITE))
  `TRM_COVER(StatusTargetRead_C, cpl_fire && (evt_cpl.status == ST_TARGET_READ))
  `TRM_COVER(StatusLocalWrite_C, cpl_fire && (evt_cpl.status == ST_LOCAL_WRITE))
  `TRM_COVER(StatusDestFailed_C, cpl_fire && (evt_cpl.status == ST_DEST_FAILED))
  `TRM_COVER(StatusMalformed_C, cpl_fire && (evt_cpl.status == ST_MALFORMED))
  `TRM_COVER(StatusCancelled_C, cpl_fire && (evt_cpl.status == ST_CANCELLED))
  `TRM_COVER(StatusFetch_C, cpl_fire && (evt_cpl.status == ST_FETCH))
  `TRM_COVER(StatusAtomicHost_C, cpl_fire && (evt_cpl.status == ST_ATOMIC_HOST))
  `TRM_COVER(StatusSourceRead_C, cpl_fire && (evt_cpl.status == ST_SOURCE_READ))
  `TRM_COVER(QueueDisabledEvent_C, cpl_fire && (evt_cpl.event_type == EV_QUEUE_DISABLED))
  `TRM_COVER(QueueErrorEvent_C, cpl_fire && (evt_cpl.event_type == EV_QUEUE_ERROR))
  `TRM_COVER(Interrupt_C, irq_o != '0)

  // Back-pressure
  `TRM_COVER(NoResponseSlot_C, slot_ready && !slot_valid)
  `TRM_COVER(RequestChannelStall_C, req_tx_valid && !req_tx_ready)
  `TRM_COVER(ResponseChannelStall_C, rsp_rx_valid && !rsp_rx_ready)
  `TRM_COVER(InterlockStall_C, tm_lock_req_valid && !tm_lock_req_ready)

endmodule

bind trm_rma tb_trm_cover u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .op_valid         (op_valid),
    .op_ready         (op_ready),
    .op               (op),
    .rel_valid        (rel_valid),
    .rel_ready        (rel_ready),
    .rel_op           (rel_op),
    .ctr_cmd_valid    (ctr_cmd_valid),
    .ctr_cmd_ready    (ctr_cmd_ready),
    .ctr_cmd          (ctr_cmd),
    .release_valid    (release_valid),
    .release_ready    (release_ready),
    .evt_cpl_valid    (evt_cpl_valid),
    .evt_cpl_ready    (evt_cpl_ready),
    .evt_cpl          (evt_cpl),
    .areq_valid       (areq_valid),
    .areq_ready       (areq_ready),
    .areq             (areq),
    .arsp_valid       (arsp_valid),
    .arsp_ready       (arsp_ready),
    .arsp             (arsp),
    .slot_valid       (slot_valid),
    .slot_ready       (slot_ready),
    .req_tx_valid     (req_tx_valid),
    .req_tx_ready     (req_tx_ready),
    .rsp_rx_valid     (rsp_rx_valid),
    .rsp_rx_ready     (rsp_rx_ready),
    .tm_lock_req_valid(tm_lock_req_valid),
    .tm_lock_req_ready(tm_lock_req_ready),
    .irq_o            (irq_o)
);
