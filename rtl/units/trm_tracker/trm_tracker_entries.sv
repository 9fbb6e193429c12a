// Tracker entry banks

`include "trm_assert.svh"

module trm_tracker_entries
  import trm_pkg::*;
  import trm_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // records from the issue stage
    input  logic                     commit_want_i,
    output logic                     commit_ready_o,
    input  logic                     commit_i,
    input  logic          [TagW-1:0] commit_tag_i,
    input  trm_trk_word_t            commit_word_i,

    // reads of the response pipeline, and the banks that reads must avoid
    output logic          [     1:0] read_block_o,
    input  logic                     read_i,
    input  logic          [TagW-1:0] read_tag_i,
    input  logic                     load_i,
    input  logic                     stall_i,
    output trm_trk_word_t            word_o,

    // write-back of a decided entry
    input logic                     update_i,
    input logic          [TagW-1:0] update_tag_i,
    input trm_trk_word_t            update_word_i
);

  localparam int unsigned Banks = 2;
  localparam int unsigned UpdatePort = 0;
  localparam int unsigned CommitPort = 1;

  logic read_ready;
  trm_trk_word_t ram_rdata;
  trm_trk_word_t hold_q;
  logic fresh_q;
  logic commit_bank;
  logic commit_wait_q;
  logic commit_held;

  logic update_valid_q;
  logic [TagW-1:0] update_tag_q;
  trm_trk_word_t update_word_q;

  logic [1:0] write_valid;
  logic [1:0] write_ready;
  logic [1:0][TagW-1:0] write_addr;
  trm_trk_word_t [1:0] write_data;
  logic [Banks-1:0] bank_draining;
  logic [Banks-1:0] bank_full_q;
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0] bank_read;

  // Every access that is offered to the banks is taken in its cycle, because
  // the access that would meet a full write buffer is held here instead: a
  // read waits for a write to its bank, and a commit waits for an update to
  // its bank.
  assign write_valid[UpdatePort] = update_valid_q;
  assign write_addr[UpdatePort]  = update_tag_q;
  assign write_data[UpdatePort]  = update_word_q;
  assign write_valid[CommitPort] = commit_i;
  assign write_addr[CommitPort]  = commit_tag_i;
  assign write_data[CommitPort]  = commit_word_i;

  trm_ram_banked #(
      .Width     ($bits(trm_trk_word_t)),
      .Depth     (NumTags),
      .Banks     (Banks),
      .ReadPorts (1),
      .WritePorts(2)
  ) u_entries (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_valid_i   (read_i),
      .read_ready_o   (read_ready),
      .read_addr_i    (read_tag_i),
      .read_data_o    (ram_rdata),
      .write_valid_i  (write_valid),
      .write_ready_o  (write_ready),
      .write_addr_i   (write_addr),
      .write_data_i   (write_data),
      .bank_draining_o(bank_draining)
  );

  // A commit gives way to an update of its bank, and to a full write buffer
  // for one cycle, after which reads of its bank give way to it
  assign commit_bank = commit_tag_i[0];
  assign commit_ready_o = !(update_valid_q && (update_tag_q[0] == commit_bank))
                          && (!bank_full_q[commit_bank] || commit_wait_q);
  assign commit_held = commit_want_i && !commit_ready_o;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_write[b] = (update_valid_q && (update_tag_q[0] == 1'(b)))
                           || (commit_i && (commit_bank == 1'(b)));
    assign bank_read[b] = read_i && (read_tag_i[0] == 1'(b));
    assign read_block_o[b] = (bank_full_q[b] && bank_write[b])
                             || (commit_wait_q && commit_want_i && (commit_bank == 1'(b)));
  end

  // Follow the banks' write buffers, which fill when a write meets a read and
  // drain in a cycle without a read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_full_q   <= '0;
      commit_wait_q <= 1'b0;
    end else begin
      bank_full_q   <= (bank_write & (bank_read | bank_full_q)) | (bank_full_q & bank_read);
      commit_wait_q <= commit_held;
    end
  end

  // Take the read data while the event waits, because a write to its bank
  // leaves the macro output undefined
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q && stall_i) begin
      hold_q <= ram_rdata;
    end
  end

  assign word_o = fresh_q ? ram_rdata : hold_q;

  // Write the whole word back a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= update_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_i) begin
      update_tag_q  <= update_tag_i;
      update_word_q <= update_word_i;
    end
  end

  // Count the cycles that a commit has waited for its bank
`ifndef SYNTHESIS
  logic [1:0] commit_held_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_held_cycles_q <= '0;
    end else if (!commit_held) begin
      commit_held_cycles_q <= '0;
    end else if (commit_held_cycles_q != 2'd3) begin
      commit_held_cycles_q <= commit_held_cycles_q + 1'b1;
    end
  end
`endif

  // Checks
  `TRM_ASSERT(ReadTaken_A, read_i |-> read_ready)
  `TRM_ASSERT(WritesTaken_A, write_ready == write_valid)
  `TRM_ASSERT(BanksNeverDrain_A, bank_draining == '0)
  `TRM_ASSERT(NoReadOfHeldBank_A, !(read_i && read_block_o[read_tag_i[0]]))
  `TRM_ASSERT(CommitHeldAtMostThree_A, !(commit_held && (commit_held_cycles_q == 2'd3)))
  `TRM_ASSERT(CommitWhenReady_A, commit_i |-> commit_ready_o)
  `TRM_ASSERT_KNOWN(ReadKnown_A, read_i)

endmodule
