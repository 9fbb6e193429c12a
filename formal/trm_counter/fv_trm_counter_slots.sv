// Counter trigger slot proof harness

module fv_trm_counter_slots
  import trm_pkg::*;
  import trm_counter_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   alloc_take_i,
    input logic                   store_i,
    input slot_t                  store_slot_i,
    input trm_release_t           store_data_i,
    input link_write_t            list_next_i,
    input link_write_t            list_prev_i,
    input link_write_t            walk_next_i,
    input link_write_t            walk_prev_i,
    input logic                   listed_i,
    input slot_t                  listed_slot_i,
    input append_t                append_list_i,
    input append_t                append_run_i,
    input logic [NumQueues-1:0]   rel_open_i,
    input logic                   release_ready_i,
    input logic                   return_valid_i,
    input trm_slot_return_t       return_i,
    input logic [QueueW-1:0]      sweep_queue_i
);

  logic alloc_valid;
  slot_t alloc_slot;
  logic [2:0] word_grant;
  slot_word_t word_rdata;
  slot_t [Slots-1:0] next_links;
  slot_t [Slots-1:0] prev_links;
  slot_state_e [Slots-1:0] slot_state;
  logic [Slots-1:0][QueueW-1:0] slot_queue;
  logic sweep_queue_clear;
  logic release_valid;
  trm_release_t release_command;
  logic active;

  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    if (init_q) begin
      InitReset_M : assume (!rst_ni);
    end else begin
      NoLaterReset_M : assume (rst_ni);
    end
  end

  trm_counter_slots #(
      .Slots(Slots)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_o      (alloc_valid),
      .alloc_slot_o       (alloc_slot),
      .alloc_take_i       (alloc_take_i),
      .store_i            (store_i),
      .store_slot_i       (store_slot_i),
      .store_data_i       (store_data_i),
      .store_word_i       ('0),
      .word_request_i     ('0),
      .word_address_i     ('0),
      .word_grant_o       (word_grant),
      .word_rdata_o       (word_rdata),
      .next_o             (next_links),
      .prev_o             (prev_links),
      .list_next_i        (list_next_i),
      .list_prev_i        (list_prev_i),
      .walk_next_i        (walk_next_i),
      .walk_prev_i        (walk_prev_i),
      .listed_i           (listed_i),
      .listed_slot_i      (listed_slot_i),
      .append_list_i      (append_list_i),
      .append_run_i       (append_run_i),
      .state_o            (slot_state),
      .queue_o            (slot_queue),
      .sweep_queue_i      (sweep_queue_i),
      .sweep_queue_clear_o(sweep_queue_clear),
      .rel_open_i         (rel_open_i),
      .release_valid_o    (release_valid),
      .release_ready_i    (release_ready_i),
      .release_o          (release_command),
      .return_valid_i     (return_valid_i),
      .return_i           (return_i),
      .active_o           (active)
  );

  // Take only offered slots, and name only slots that exist. The unit's own
  // checks on its inputs become assumptions in the proof script.
  always_comb begin
    if (!init_q) begin
      TakeOffered_M : assume (!alloc_take_i || alloc_valid);
      StoreInRange_M : assume (32'(store_slot_i) < Slots);
      ListedInRange_M : assume (32'(listed_slot_i) < Slots);
      ListAppendInRange_M : assume (32'(append_list_i.slot) < Slots);
      RunAppendInRange_M : assume (32'(append_run_i.slot) < Slots);
      ReturnInRange_M : assume (32'(return_i.slot) < Slots);
      ListNextInRange_M : assume ((32'(list_next_i.address) < Slots) && (32'(list_next_i.data) < Slots));
      ListPrevInRange_M : assume ((32'(list_prev_i.address) < Slots) && (32'(list_prev_i.data) < Slots));
      WalkNextInRange_M : assume ((32'(walk_next_i.address) < Slots) && (32'(walk_next_i.data) < Slots));
      WalkPrevInRange_M : assume ((32'(walk_prev_i.address) < Slots) && (32'(walk_prev_i.data) < Slots));
    end
  end

  // Reach a release of a recycled slot
  logic [3:0] sent_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (release_valid && release_ready_i && (sent_q != '1)) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      RecycledRelease_C : cover (32'(sent_q) > Slots);
    end
  end

endmodule
