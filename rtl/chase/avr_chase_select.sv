module avr_chase_select #(
    parameter int unsigned TestBits    = 3,
    parameter int unsigned WeightWidth = 7,

    localparam int unsigned Patterns = 1 << TestBits
) (
    input  logic [   Patterns-1:0]                  decodes_i,
    input  logic [   Patterns-1:1][WeightWidth-1:0] weight_i,
    input  logic                                    chase_enable_i,
    output logic                                    found_o,
    output logic [   TestBits-1:0]                  pattern_o,
    output logic [WeightWidth-1:0]                  weight_o
);

  // pattern 0 enters at weight 0, so it wins whenever it decodes
  for (genvar level = 0; level <= TestBits; level++) begin : g_level
    localparam int unsigned Count = Patterns >> level;

    logic [Count-1:0]                  valid;
    logic [Count-1:0][WeightWidth-1:0] weight;
    logic [Count-1:0][   TestBits-1:0] pattern;

    if (level == 0) begin : g_leaves
      for (genvar p = 0; p < Patterns; p++) begin : g_leaf
        if (p == 0) begin : g_hard
          assign valid[p]  = decodes_i[p];
          assign weight[p] = '0;
        end else begin : g_test
          assign valid[p]  = decodes_i[p] && chase_enable_i;
          assign weight[p] = weight_i[p];
        end
        assign pattern[p] = TestBits'(p);
      end
    end else begin : g_merge
      for (genvar node = 0; node < Count; node++) begin : g_node
        logic take_left;

        assign take_left = g_level[level-1].valid[2*node] && (!g_level[level-1].valid[2*node+1]
            || (g_level[level-1].weight[2*node] <= g_level[level-1].weight[2*node+1]));

        assign valid[node] = g_level[level-1].valid[2*node] || g_level[level-1].valid[2*node+1];
        assign weight[node] = take_left ? g_level[level-1].weight[2*node]
                                        : g_level[level-1].weight[2*node+1];
        assign pattern[node] = take_left ? g_level[level-1].pattern[2*node]
                                         : g_level[level-1].pattern[2*node+1];
      end
    end
  end

  assign found_o   = g_level[TestBits].valid[0];
  assign pattern_o = g_level[TestBits].pattern[0];
  assign weight_o  = g_level[TestBits].weight[0];

endmodule
