// Leading zero count

module trm_atomic_fpadd_lzc #(
    parameter  int unsigned Levels = 6,
    localparam int unsigned Width  = 2 ** Levels
) (
    input  logic [ Width-1:0] value_i,
    output logic [Levels-1:0] count_o,
    output logic              zero_o
);

  // Node n of level l covers 2^l bits, most significant first, and its count
  // holds l bits
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Width >> level;

    logic [Nodes-1:0] zero;
    logic [level-1:0] count[Nodes];

    for (genvar node = 0; node < Nodes; node++) begin : g_node
      if (level == 1) begin : g_pair
        logic upper_bit;
        logic lower_bit;
        assign upper_bit   = value_i[Width-1-2*node];
        assign lower_bit   = value_i[Width-2-2*node];
        assign zero[node]  = !upper_bit && !lower_bit;
        assign count[node] = !upper_bit;
      end else begin : g_merge
        logic upper_zero;
        assign upper_zero = g_level[level-1].zero[2*node];
        assign zero[node] = upper_zero && g_level[level-1].zero[2*node+1];
        assign count[node] = upper_zero ? {1'b1, g_level[level-1].count[2*node+1]} :
                                          {1'b0, g_level[level-1].count[2*node]};
      end
    end
  end

  assign count_o = g_level[Levels].count[0];
  assign zero_o  = g_level[Levels].zero[0];

endmodule
