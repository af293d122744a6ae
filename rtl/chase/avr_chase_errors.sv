module avr_chase_errors
  import avr_pkg::*;
#(
    localparam int unsigned IndexWidth = $clog2(CwBits)
) (
    input  logic [    CwBits-1:0]               match_i,
    input  logic [    CwBits-1:0][RelWidth-1:0] rel_i,
    output logic                                first_valid_o,
    output logic [IndexWidth-1:0]               first_index_o,
    output rel_t                                first_rel_o,
    output logic                                second_valid_o,
    output logic [IndexWidth-1:0]               second_index_o,
    output rel_t                                second_rel_o
);

  localparam int unsigned Leaves = 1 << IndexWidth;

  // the locator is a quadratic, so the lowest and the highest match are its two
  // roots; two priority trees find them side by side, each carrying the reliability
  for (genvar level = 0; level <= IndexWidth; level++) begin : g_level
    localparam int unsigned Count = Leaves >> level;

    logic [Count-1:0]                 any;
    logic [Count-1:0]                 several;
    logic [Count-1:0][IndexWidth-1:0] low_index;
    rel_t [Count-1:0]                 low_rel;
    logic [Count-1:0][IndexWidth-1:0] high_index;
    rel_t [Count-1:0]                 high_rel;

    if (level == 0) begin : g_leaves
      for (genvar b = 0; b < Count; b++) begin : g_leaf
        if (b < CwBits) begin : g_position
          assign any[b]     = match_i[b];
          assign low_rel[b] = rel_i[b];
        end else begin : g_pad
          assign any[b]     = 1'b0;
          assign low_rel[b] = '0;
        end
        assign several[b]    = 1'b0;
        assign low_index[b]  = IndexWidth'(b);
        assign high_index[b] = IndexWidth'(b);
        assign high_rel[b]   = low_rel[b];
      end
    end else begin : g_merge
      for (genvar node = 0; node < Count; node++) begin : g_node
        logic left_any;
        logic right_any;

        assign left_any = g_level[level-1].any[2*node];
        assign right_any = g_level[level-1].any[2*node+1];

        assign any[node] = left_any || right_any;
        assign several[node] = g_level[level-1].several[2*node]
            || g_level[level-1].several[2*node+1] || (left_any && right_any);

        assign low_index[node] = left_any ? g_level[level-1].low_index[2*node]
                                          : g_level[level-1].low_index[2*node+1];
        assign low_rel[node] = left_any ? g_level[level-1].low_rel[2*node]
                                        : g_level[level-1].low_rel[2*node+1];
        assign high_index[node] = right_any ? g_level[level-1].high_index[2*node+1]
                                            : g_level[level-1].high_index[2*node];
        assign high_rel[node] = right_any ? g_level[level-1].high_rel[2*node+1]
                                          : g_level[level-1].high_rel[2*node];
      end
    end
  end

  assign first_valid_o  = g_level[IndexWidth].any[0];
  assign first_index_o  = g_level[IndexWidth].low_index[0];
  assign first_rel_o    = g_level[IndexWidth].low_rel[0];
  assign second_valid_o = g_level[IndexWidth].several[0];
  assign second_index_o = g_level[IndexWidth].high_index[0];
  assign second_rel_o   = g_level[IndexWidth].high_rel[0];

endmodule
