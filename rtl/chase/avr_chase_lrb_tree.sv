module avr_chase_lrb_tree #(
    parameter int unsigned Inputs    = 160,
    parameter int unsigned Levels    = 4,
    parameter int unsigned Depth     = 3,
    parameter int unsigned RelBits   = 5,
    parameter int unsigned IndexBits = 8,

    localparam int unsigned Outputs = (Inputs + (1 << Levels) - 1) >> Levels
) (
    input  logic [ Inputs-1:0][Depth-1:0][  RelBits-1:0] rel_i,
    input  logic [ Inputs-1:0][Depth-1:0][IndexBits-1:0] index_i,
    output logic [Outputs-1:0][Depth-1:0][  RelBits-1:0] rel_o,
    output logic [Outputs-1:0][Depth-1:0][IndexBits-1:0] index_o
);

  // lists left after a number of pairwise merges
  function automatic int unsigned list_count(input int unsigned merges);
    return (Inputs + (1 << merges) - 1) >> merges;
  endfunction

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = list_count(level);

    logic [Count-1:0][Depth-1:0][  RelBits-1:0] rel;
    logic [Count-1:0][Depth-1:0][IndexBits-1:0] index;

    if (level == 0) begin : g_leaves
      assign rel   = rel_i;
      assign index = index_i;
    end else begin : g_merge
      localparam int unsigned Below = list_count(level - 1);

      for (genvar node = 0; node < Count; node++) begin : g_node
        if (2 * node + 1 < Below) begin : g_pair
          avr_chase_lrb_merge #(
              .Depth    (Depth),
              .RelBits  (RelBits),
              .IndexBits(IndexBits)
          ) u_merge (
              .left_rel_i   (g_level[level-1].rel[2*node]),
              .left_index_i (g_level[level-1].index[2*node]),
              .right_rel_i  (g_level[level-1].rel[2*node+1]),
              .right_index_i(g_level[level-1].index[2*node+1]),
              .rel_o        (rel[node]),
              .index_o      (index[node])
          );
        end else begin : g_pass
          assign rel[node]   = g_level[level-1].rel[2*node];
          assign index[node] = g_level[level-1].index[2*node];
        end
      end
    end
  end

  assign rel_o   = g_level[Levels].rel;
  assign index_o = g_level[Levels].index;

endmodule
