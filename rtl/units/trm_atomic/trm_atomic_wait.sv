// Atomic operations waiting for a line or lock

`include "trm_assert.svh"

module trm_atomic_wait
  import trm_pkg::*;
  import trm_atomic_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // New waiting operation, with the older entries of its host line
    input  logic                                 push_i,
    input  trm_ato_line_addr_t                   push_line_i,
    input  trm_ato_op_t                          push_op_i,
    input  trm_ato_reason_t                      push_reason_i,
    input  logic               [WaitEntries-1:0] push_older_i,
    output logic               [      WaitW-1:0] free_entry_o,
    output logic               [        WaitW:0] free_count_o,

    // Replayed operation sent back to wait, or gone
    input logic                        return_i,
    input logic            [WaitW-1:0] return_entry_i,
    input trm_ato_reason_t             return_reason_i,
    input logic                        pop_i,
    input logic            [WaitW-1:0] pop_entry_i,

    // Owner of a line whose fill failed
    input logic             fail_i,
    input logic [WaitW-1:0] fail_entry_i,

    // What the entries wait for
    input logic [CacheLines-1:0] line_hold_i,
    input logic [  NumLocks-1:0] lock_active_i,
    input logic                  victim_ready_i,

    // Replay selection, with the operation one cycle after it is taken
    input  logic                           take_i,
    output logic                           select_valid_o,
    output logic               [WaitW-1:0] select_entry_o,
    output trm_ato_line_addr_t             select_line_o,
    output trm_ato_op_t                    read_op_o,

    // Entries of a host line
    input  trm_ato_line_addr_t                   probe_line_i,
    output logic               [WaitEntries-1:0] probe_match_o,

    output logic [WaitEntries-1:0] valid_o,
    output logic [WaitEntries-1:0] failed_o,
    output logic [WaitEntries-1:0] older_o,
    output logic                   empty_o
);

  logic [WaitEntries-1:0] valid_q, valid_d;
  logic [WaitEntries-1:0] flight_q, flight_d;
  logic [WaitEntries-1:0] failed_q, failed_d;
  logic [WaitEntries-1:0][WaitEntries-1:0] older_q, older_d;
  trm_ato_reason_t reason_q[WaitEntries];
  trm_ato_line_addr_t line_q[WaitEntries];
  logic [WaitEntries-1:0] clear;
  logic [WaitEntries-1:0] blocked;
  logic [WaitEntries-1:0] eligible;
  logic [WaitEntries-1:0] grant;
  logic [WaitW-1:0] grant_entry;
  logic grant_valid;

  // Take the lowest free entry
  always_comb begin
    free_entry_o = '0;
    for (int unsigned e = WaitEntries; e > 0; e--) begin
      if (!valid_q[e-1]) begin
        free_entry_o = WaitW'(e - 1);
      end
    end
  end

  assign free_count_o = (WaitW + 1)'(WaitEntries - $countones(valid_q));

  // Decide what each entry waits for
  always_comb begin
    for (int unsigned e = 0; e < WaitEntries; e++) begin
      case (reason_q[e].kind)
        WAIT_LINE: clear[e] = !line_hold_i[LineW'(reason_q[e].index)];
        WAIT_LOCK: clear[e] = !lock_active_i[LockW'(reason_q[e].index)];
        WAIT_VICTIM: clear[e] = victim_ready_i;
        default: clear[e] = 1'b1;
      endcase
      older_o[e] = ((older_q[e] & valid_q) != '0);
      blocked[e] = ((older_q[e] & valid_q & ~flight_q) != '0);
    end
  end

  // Replay an entry whose older entries of its line are replaying ahead of it
  assign eligible = valid_q & ~flight_q & ~blocked & (failed_q | clear);

  trm_rr_arb #(
      .N(WaitEntries)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .advance_i  (take_i),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_entry),
      .gnt_valid_o(grant_valid)
  );

  assign select_valid_o = grant_valid;
  assign select_entry_o = grant_entry;
  assign select_line_o  = line_q[grant_entry];

  // Update the entries
  always_comb begin
    valid_d  = valid_q;
    flight_d = flight_q;
    failed_d = failed_q;
    older_d  = older_q;
    if (take_i) begin
      flight_d[grant_entry] = 1'b1;
    end
    if (return_i) begin
      flight_d[return_entry_i] = 1'b0;
    end
    if (pop_i) begin
      valid_d[pop_entry_i]  = 1'b0;
      flight_d[pop_entry_i] = 1'b0;
      failed_d[pop_entry_i] = 1'b0;
      for (int unsigned e = 0; e < WaitEntries; e++) begin
        older_d[e][pop_entry_i] = 1'b0;
      end
    end
    if (fail_i) begin
      failed_d[fail_entry_i] = 1'b1;
    end
    if (push_i) begin
      valid_d[free_entry_o]  = 1'b1;
      flight_d[free_entry_o] = 1'b0;
      failed_d[free_entry_o] = 1'b0;
      older_d[free_entry_o]  = push_older_i & valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      flight_q <= '0;
      failed_q <= '0;
      older_q  <= '0;
    end else begin
      valid_q  <= valid_d;
      flight_q <= flight_d;
      failed_q <= failed_d;
      older_q  <= older_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      line_q[free_entry_o]   <= push_line_i;
      reason_q[free_entry_o] <= push_reason_i;
    end
    if (return_i) begin
      reason_q[return_entry_i] <= return_reason_i;
    end
  end

  trm_ram_1r1w #(
      .Width($bits(trm_ato_op_t)),
      .Depth(WaitEntries)
  ) u_ops (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(free_entry_o),
      .wdata_i(push_op_i),
      .re_i   (take_i),
      .raddr_i(grant_entry),
      .rdata_o(read_op_o)
  );

  always_comb begin
    for (int unsigned e = 0; e < WaitEntries; e++) begin
      probe_match_o[e] = valid_q[e] && (line_q[e] == probe_line_i);
    end
  end

  assign valid_o  = valid_q;
  assign failed_o = failed_q;
  assign empty_o  = (valid_q == '0);

  // Checks
  `TRM_ASSERT(PushIntoFree_A, push_i |-> (valid_q != '1))
  `TRM_ASSERT(TakeEligible_A, take_i |-> grant_valid)
  `TRM_ASSERT(GrantEligible_A, $onehot0(grant) && ((grant & ~eligible) == '0))
  `TRM_ASSERT(ReturnInFlight_A, return_i |-> (valid_q[return_entry_i] && flight_q[return_entry_i]))
  `TRM_ASSERT(PopInFlight_A, pop_i |-> (valid_q[pop_entry_i] && flight_q[pop_entry_i]))
  `TRM_ASSERT(PopOldest_A, pop_i |-> !older_o[pop_entry_i])
  `TRM_ASSERT(ReturnOrPop_A, !(return_i && pop_i))
  `TRM_ASSERT(FailValidEntry_A, fail_i |-> valid_q[fail_entry_i])
  `TRM_ASSERT(FlightOnlyValid_A, (flight_q & ~valid_q) == '0)
  `TRM_ASSERT(FailedOldest_A, (failed_q & older_o) == '0)

endmodule
