// Target memory engine put writes

`include "trm_assert.svh"

module trm_target_memory_put
  import trm_pkg::*;
  import trm_target_memory_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // Put segments in arrival order
    input  logic        put_valid_i,
    output logic        put_ready_o,
    input  trm_tm_put_t put_i,

    // Payload beats
    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  trm_beat_t beat_i,

    // Coherence interlock
    output logic                        lock_req_valid_o,
    input  logic                        lock_req_ready_i,
    output trm_lock_req_t               lock_req_o,
    input  logic                        lock_gnt_valid_i,
    output logic                        lock_gnt_ready_o,
    input  logic          [LockIdW-1:0] lock_gnt_id_i,
    output logic                        lock_rel_valid_o,
    input  logic                        lock_rel_ready_i,
    output logic          [LockIdW-1:0] lock_rel_id_o,

    // Host write client
    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output trm_wr_req_t  wr_req_o,
    output logic         wr_data_valid_o,
    input  logic         wr_data_ready_i,
    output trm_wr_data_t wr_data_o,
    input  logic         wr_rsp_valid_i,
    output logic         wr_rsp_ready_o,
    input  trm_wr_rsp_t  wr_rsp_i,

    // Segments written, and poisoned or malformed segments dropped
    output logic         done_valid_o,
    input  logic         done_ready_i,
    output trm_tm_done_t done_o,
    output logic         done_signal_o,
    output logic         refused_valid_o,
    input  logic         refused_ready_i,
    output trm_tm_done_t refused_o,

    output logic busy_o
);

  logic                              store;
  logic             [   BufIdxW-1:0] store_addr;
  logic             [     DataW-1:0] store_data;
  logic             [     BufIdxW:0] alloc_ptr;
  logic             [     BufIdxW:0] free_ptr;
  logic                              buf_read;
  logic             [   BufIdxW-1:0] buf_read_addr;
  logic                              buf_read_ready;
  logic             [     DataW-1:0] buf_read_data;

  logic                              seg_valid;
  logic                              seg_ready;
  trm_tm_seg_t                       seg;
  logic                              lock_seg_valid;
  logic                              lock_seg_ready;
  trm_tm_lock_seg_t                  lock_seg;

  logic                              gnt_valid;
  logic                              gnt_pop;
  logic             [   LockIdW-1:0] gnt_id;
  logic                              rel_valid;
  logic                              rel_ready;
  logic             [   LockIdW-1:0] rel_id;

  logic                              free_seg_valid;
  logic             [ WriteSegW-1:0] free_seg;
  logic                              seg_alloc;
  logic             [  RspSlotW-1:0] seg_slot;
  logic                              seg_signal;
  logic             [SegBurstsW-1:0] seg_bursts;

  logic                              stream_valid;
  logic                              stream_pop;
  trm_tm_stream_t                    stream;

  logic                              fill_busy;
  logic                              lock_busy;
  logic                              burst_busy;
  logic                              stream_busy;
  logic                              resp_busy;

  // Assemble segments into the buffer
  trm_target_memory_put_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .put_valid_i     (put_valid_i),
      .put_ready_o     (put_ready_o),
      .put_i           (put_i),
      .beat_valid_i    (beat_valid_i),
      .beat_ready_o    (beat_ready_o),
      .beat_i          (beat_i),
      .store_o         (store),
      .store_addr_o    (store_addr),
      .store_data_o    (store_data),
      .alloc_ptr_o     (alloc_ptr),
      .free_ptr_i      (free_ptr),
      .seg_valid_o     (seg_valid),
      .seg_ready_i     (seg_ready),
      .seg_o           (seg),
      .lock_seg_valid_o(lock_seg_valid),
      .lock_seg_ready_i(lock_seg_ready),
      .lock_seg_o      (lock_seg),
      .busy_o          (fill_busy)
  );

  trm_target_memory_beat_ram #(
      .Beats(BufBeats)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (store),
      .write_addr_i(store_addr),
      .write_data_i(store_data),
      .read_i      (buf_read),
      .read_addr_i (buf_read_addr),
      .read_ready_o(buf_read_ready),
      .read_data_o (buf_read_data)
  );

  // Lock each burst's block ahead of its write
  trm_target_memory_put_lock u_lock (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .seg_valid_i     (lock_seg_valid),
      .seg_ready_o     (lock_seg_ready),
      .seg_i           (lock_seg),
      .lock_req_valid_o(lock_req_valid_o),
      .lock_req_ready_i(lock_req_ready_i),
      .lock_req_o      (lock_req_o),
      .lock_gnt_valid_i(lock_gnt_valid_i),
      .lock_gnt_ready_o(lock_gnt_ready_o),
      .lock_gnt_id_i   (lock_gnt_id_i),
      .lock_rel_valid_o(lock_rel_valid_o),
      .lock_rel_ready_i(lock_rel_ready_i),
      .lock_rel_id_o   (lock_rel_id_o),
      .gnt_valid_o     (gnt_valid),
      .gnt_pop_i       (gnt_pop),
      .gnt_id_o        (gnt_id),
      .rel_valid_i     (rel_valid),
      .rel_ready_o     (rel_ready),
      .rel_id_i        (rel_id),
      .busy_o          (lock_busy)
  );

  // Issue bursts
  trm_target_memory_put_burst u_burst (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .seg_valid_i     (seg_valid),
      .seg_ready_o     (seg_ready),
      .seg_i           (seg),
      .gnt_valid_i     (gnt_valid),
      .gnt_pop_o       (gnt_pop),
      .gnt_id_i        (gnt_id),
      .free_seg_valid_i(free_seg_valid),
      .free_seg_i      (free_seg),
      .seg_alloc_o     (seg_alloc),
      .seg_slot_o      (seg_slot),
      .seg_signal_o    (seg_signal),
      .seg_bursts_o    (seg_bursts),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_req_o        (wr_req_o),
      .stream_valid_o  (stream_valid),
      .stream_pop_i    (stream_pop),
      .stream_o        (stream),
      .refused_valid_o (refused_valid_o),
      .refused_ready_i (refused_ready_i),
      .refused_o       (refused_o),
      .busy_o          (burst_busy)
  );

  // Stream buffered beats to the host
  trm_target_memory_put_stream u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clk_en_i       (clk_en_i),
      .stream_valid_i (stream_valid),
      .stream_pop_o   (stream_pop),
      .stream_i       (stream),
      .read_o         (buf_read),
      .read_addr_o    (buf_read_addr),
      .read_ready_i   (buf_read_ready),
      .read_data_i    (buf_read_data),
      .free_ptr_o     (free_ptr),
      .alloc_ptr_i    (alloc_ptr),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .busy_o         (stream_busy)
  );

  // Count write responses per segment
  trm_target_memory_put_resp u_resp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_en_i        (clk_en_i),
      .free_seg_valid_o(free_seg_valid),
      .free_seg_o      (free_seg),
      .seg_alloc_i     (seg_alloc),
      .seg_slot_i      (seg_slot),
      .seg_signal_i    (seg_signal),
      .seg_bursts_i    (seg_bursts),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_ready_o  (wr_rsp_ready_o),
      .wr_rsp_i        (wr_rsp_i),
      .rel_valid_o     (rel_valid),
      .rel_ready_i     (rel_ready),
      .rel_id_o        (rel_id),
      .done_valid_o    (done_valid_o),
      .done_ready_i    (done_ready_i),
      .done_o          (done_o),
      .done_signal_o   (done_signal_o),
      .busy_o          (resp_busy)
  );

  assign busy_o = fill_busy || lock_busy || burst_busy || stream_busy || resp_busy;

endmodule
