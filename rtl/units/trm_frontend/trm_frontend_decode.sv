// Command decoder

module trm_frontend_decode
  import trm_pkg::*;
(
    // Only the fields that the rules look at are used
    // verilator lint_off UNUSEDSIGNAL
    input  trm_cmd_t cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic     malformed_o
);

  localparam logic [31:0] MaxInlineBytes = 32'(InlineBytes);
  localparam logic [31:0] MaxTriggeredInlineBytes = 32'(InlineBytes / 2);

  // Trigger counters are 11 bits wide in every configuration
  localparam int unsigned TriggerCounterBits = 11;

  // verilator lint_off UNUSEDSIGNAL
  trm_cmd_trigger_t trigger;
  // verilator lint_on UNUSEDSIGNAL
  logic triggered;
  logic zero_length;
  logic reserved_set;
  logic trigger_fields_bad;
  logic atomic_op_known;
  logic atomic_misaligned;
  logic bad;

  assign trigger = trm_cmd_trigger_t'(cmd_i.payload);
  assign triggered = cmd_i.flags.triggered;
  assign zero_length = (cmd_i.length == '0);

  // Flag and field bits that must be zero
  assign reserved_set = (cmd_i.flags.reserved != '0) || (cmd_i.counter.reserved != '0);
  assign trigger_fields_bad = (trigger.reserved != '0) ||
      (trigger.trigger_counter[15:TriggerCounterBits] != '0);

  // Atomic operation and alignment
  always_comb begin
    unique case (cmd_i.atomic_op.op)
      AOP_ADD, AOP_AND, AOP_OR, AOP_XOR, AOP_SWAP, AOP_CSWAP, AOP_MIN_S, AOP_MAX_S, AOP_MIN_U,
      AOP_MAX_U, AOP_FADD:
      atomic_op_known = (cmd_i.atomic_op.reserved == '0);
      default: atomic_op_known = 1'b0;
    endcase
  end

  always_comb begin
    if (cmd_i.atomic_op.wide) begin
      atomic_misaligned = (cmd_i.remote_addr[2:0] != '0) ||
          (cmd_i.atomic_op.fetch && cmd_i.local_addr[2:0] != '0);
    end else begin
      atomic_misaligned = (cmd_i.remote_addr[1:0] != '0) ||
          (cmd_i.atomic_op.fetch && cmd_i.local_addr[1:0] != '0);
    end
  end

  // Per-opcode rules
  always_comb begin
    bad = 1'b0;
    unique case (cmd_i.opcode)
      OP_NOP: bad = triggered;
      OP_PUT, OP_PUT_SIGNAL, OP_GET: bad = zero_length;
      OP_PUT_INLINE: begin
        bad = zero_length || (cmd_i.length > MaxInlineBytes) ||
            (triggered && cmd_i.length > MaxTriggeredInlineBytes);
      end
      OP_ATOMIC: bad = !atomic_op_known || atomic_misaligned;
      OP_FENCE, OP_QUIET, OP_CTR_ADD, OP_CTR_SET: bad = triggered;
      default: bad = 1'b1;
    endcase

    // A triggered command also needs its trigger fields clear
    if (triggered) begin
      bad = bad || trigger_fields_bad;
    end
  end

  assign malformed_o = bad || reserved_set;

endmodule
