// Failed-node map and tracker registers

`include "trm_assert.svh"

module trm_tracker_map
  import trm_pkg::*;
#(
    localparam int unsigned MapIndexW = $clog2(FailMapBits)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_en_i,

    // register window
    input  logic         reg_req_valid_i,
    output logic         reg_req_ready_o,
    input  trm_reg_req_t reg_req_i,
    output logic         reg_rsp_valid_o,
    output trm_reg_rsp_t reg_rsp_o,

    // failure notices from the transport
    input  logic             fail_valid_i,
    output logic             fail_ready_o,
    input  logic [NodeW-1:0] fail_node_i,

    // lookup from the issue pipeline, answered in the next cycle
    input  logic             lookup_valid_i,
    input  logic [NodeW-1:0] lookup_node_i,
    output logic             lookup_failed_o,

    // the issue pipeline holds off while the map is updated
    input  logic issue_busy_i,
    output logic issue_block_o,

    // a node marked failed starts a sweep of the entries, and no update
    // starts while one runs
    output logic                 sweep_start_o,
    output logic [MapIndexW-1:0] sweep_index_o,
    input  logic                 sweep_busy_i,

    input  logic [TagW:0] active_i,
    output logic          idle_o
);

  localparam int unsigned MapWordW = 32;
  localparam int unsigned MapWords = FailMapBits / MapWordW;
  localparam int unsigned MapAddrW = $clog2(MapWords);
  localparam int unsigned BitW = $clog2(MapWordW);
  localparam logic [UnitRegAddrW-1:0] MapBytes = UnitRegAddrW'(MapWords * 4);

  typedef enum logic [1:0] {
    MapIdle,
    MapDrain,
    MapRead,
    MapWrite
  } map_state_e;

  typedef enum logic [1:0] {
    MapSet,
    MapClear,
    MapFetch
  } map_kind_e;

  map_state_e state_q, state_d;
  map_kind_e kind_q;
  logic from_notice_q;
  logic [MapAddrW-1:0] word_q;
  logic [BitW-1:0] bit_q;
  logic [BitW-1:0] lookup_bit_q;
  logic lookup_cleared_q;
  logic lookup_fresh_q;
  logic lookup_held_q;
  logic lookup_read;
  logic [MapAddrW-1:0] clear_ptr_q;
  logic clearing_q;

  logic ram_we;
  logic ram_re;
  logic [MapAddrW-1:0] ram_raddr;
  logic [MapAddrW-1:0] ram_waddr;
  logic [MapWordW-1:0] ram_wdata;
  logic [MapWordW-1:0] ram_rdata;

  logic reg_accept;
  logic notice_start;
  logic reg_is_set;
  logic reg_is_clear;
  logic reg_is_active;
  logic reg_is_map;
  logic [UnitRegAddrW-1:0] map_offset;
  logic [MapIndexW-1:0] reg_index;
  logic [MapIndexW-1:0] notice_index;
  logic [MapIndexW-1:0] lookup_index;

  logic rsp_valid_q, rsp_valid_d;
  trm_reg_rsp_t rsp_q, rsp_d;
  logic rsp_load;

  // Decode the register offset
  assign map_offset = reg_req_i.addr - TrkRegFailMap;
  assign reg_is_set = (reg_req_i.addr == TrkRegFailSet);
  assign reg_is_clear = (reg_req_i.addr == TrkRegFailClear);
  assign reg_is_active = (reg_req_i.addr == TrkRegActive);
  assign reg_is_map = (reg_req_i.addr >= TrkRegFailMap) && (map_offset < MapBytes)
                      && (reg_req_i.addr[1:0] == 2'b00);

  // The control unit has already decoded the window, and node numbers take
  // only the low half of a write
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.window, reg_req_i.wstrb, reg_req_i.wdata};
  // verilator lint_on UNUSEDSIGNAL

  // Give every node number its own bit
  if (MapIndexW != NodeW) begin : g_map_size_check
    $error("the failed-node map must hold a bit for every node number");
  end

  assign reg_index = reg_req_i.wdata[MapIndexW-1:0];
  assign notice_index = fail_node_i[MapIndexW-1:0];
  assign lookup_index = lookup_node_i[MapIndexW-1:0];

  // Accept one request at a time, registers before notices
  assign reg_req_ready_o = clk_en_i && (state_q == MapIdle) && !rsp_valid_q && !sweep_busy_i;
  assign reg_accept = reg_req_valid_i && reg_req_ready_o;
  assign notice_start = clk_en_i && (state_q == MapIdle) && !rsp_valid_q && !sweep_busy_i
                        && !reg_req_valid_i
                        && fail_valid_i;

  // Sequence a read-modify-write once the issue pipeline is empty
  always_comb begin
    state_d = state_q;
    case (state_q)
      MapIdle: begin
        if ((reg_accept && reg_req_i.write && (reg_is_set || reg_is_clear))
            || (reg_accept && !reg_req_i.write && reg_is_map) || notice_start) begin
          state_d = MapDrain;
        end
      end
      MapDrain: begin
        if (!issue_busy_i && !clearing_q) begin
          state_d = MapRead;
        end
      end
      MapRead: begin
        state_d = MapWrite;
      end
      MapWrite: begin
        state_d = MapIdle;
      end
      default: begin
        state_d = MapIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MapIdle;
      kind_q <= MapSet;
      from_notice_q <= 1'b0;
      word_q <= '0;
      bit_q <= '0;
    end else begin
      state_q <= state_d;
      if (reg_accept) begin
        kind_q <= reg_is_clear ? MapClear : (reg_is_map ? MapFetch : MapSet);
        from_notice_q <= 1'b0;
        word_q <= reg_is_map ? map_offset[MapAddrW+1:2] : reg_index[MapIndexW-1:BitW];
        bit_q <= reg_index[BitW-1:0];
      end else if (notice_start) begin
        kind_q <= MapSet;
        from_notice_q <= 1'b1;
        word_q <= notice_index[MapIndexW-1:BitW];
        bit_q <= notice_index[BitW-1:0];
      end
    end
  end

  assign issue_block_o = (state_q != MapIdle);

  // Sweep for the node just marked failed
  assign sweep_start_o = (state_q == MapWrite) && (kind_q == MapSet);
  assign sweep_index_o = {word_q, bit_q};

  // Share the read port between the issue lookup and the update
  assign ram_re = (state_q == MapRead) || (lookup_valid_i && !clearing_q);
  assign ram_raddr = (state_q == MapRead) ? word_q : lookup_index[MapIndexW-1:BitW];
  assign ram_we = ((state_q == MapWrite) && (kind_q != MapFetch)) || clearing_q;

  // Clear the map after reset, one word in every cycle. Updates wait for the
  // end of the clear, so every node reads live until then and a lookup
  // meanwhile leaves the RAM to the clear.
  assign ram_waddr = clearing_q ? clear_ptr_q : word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b1;
      clear_ptr_q <= '0;
    end else if (clearing_q) begin
      clearing_q  <= (clear_ptr_q != MapAddrW'(MapWords - 1));
      clear_ptr_q <= clear_ptr_q + 1'b1;
    end
  end

  always_comb begin
    if (clearing_q) begin
      ram_wdata = '0;
    end else begin
      ram_wdata = ram_rdata;
      ram_wdata[bit_q] = (kind_q == MapSet);
    end
  end

  trm_ram_1p #(
      .Width(MapWordW),
      .Depth(MapWords)
  ) u_map (
      .clk_i  (clk_i),
      .cs_i   (ram_re || ram_we),
      .we_i   (ram_we),
      .addr_i (ram_we ? ram_waddr : ram_raddr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_bit_q <= '0;
      lookup_cleared_q <= 1'b0;
    end else if (lookup_valid_i) begin
      lookup_bit_q <= lookup_index[BitW-1:0];
      lookup_cleared_q <= !clearing_q;
    end
  end

  // Keep the looked-up bit while the issue stage holds it, because a later
  // write leaves the one-port RAM output undefined
  assign lookup_read = lookup_cleared_q && ram_rdata[lookup_bit_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_fresh_q <= 1'b0;
    end else begin
      lookup_fresh_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_fresh_q) begin
      lookup_held_q <= lookup_read;
    end
  end

  assign lookup_failed_o = lookup_fresh_q ? lookup_read : lookup_held_q;

  // Take the notice once its bit is written
  assign fail_ready_o = clk_en_i && (state_q == MapWrite) && from_notice_q;

  // Answer every accepted request exactly once
  always_comb begin
    rsp_valid_d = 1'b0;
    rsp_d = rsp_q;
    rsp_load = 1'b0;
    if (reg_accept) begin
      if (reg_req_i.write && (reg_is_set || reg_is_clear)) begin
        rsp_load = 1'b0;
      end else if (!reg_req_i.write && reg_is_map) begin
        rsp_load = 1'b0;
      end else begin
        rsp_load = 1'b1;
        rsp_d.error = !(reg_is_set || reg_is_clear || reg_is_active || reg_is_map);
        rsp_d.rdata = (!reg_req_i.write && reg_is_active) ? RegDataW'(active_i) : '0;
      end
    end else if ((state_q == MapWrite) && !from_notice_q) begin
      rsp_load = 1'b1;
      rsp_d.error = 1'b0;
      rsp_d.rdata = (kind_q == MapFetch) ? ram_rdata : '0;
    end
    rsp_valid_d = rsp_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q && clk_en_i;
  assign reg_rsp_o = rsp_q;
  assign idle_o = (state_q == MapIdle) && !rsp_valid_q && !clearing_q;

  // Checks
  `TRM_ASSERT(ClearBeforeUpdate_A, (state_q == MapRead) |-> !clearing_q)
  `TRM_ASSERT(ReadPortFree_A, (state_q == MapRead) |-> !lookup_valid_i)
  `TRM_ASSERT(OneAccess_A, !(ram_re && ram_we))
  `TRM_ASSERT(WriteAfterRead_A, (state_q == MapWrite) |-> ($past(state_q) == MapRead))
  `TRM_ASSERT(DrainedBeforeRead_A, (state_q == MapRead) |-> !issue_busy_i)
  `TRM_ASSERT(OneResponse_A, reg_rsp_valid_o |=> !reg_rsp_valid_o)
  `TRM_ASSERT_KNOWN(LookupKnown_A, lookup_valid_i)
  `TRM_ASSERT_KNOWN(NoticeKnown_A, fail_valid_i)

endmodule
