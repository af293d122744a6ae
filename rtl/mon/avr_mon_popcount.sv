`include "avr_assert.svh"

module avr_mon_popcount
  import avr_mon_pkg::*;
#(
    parameter int unsigned Width = 160,

    localparam int unsigned SumWidth = $clog2(Width + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [   Width-1:0] bits_i,
    output logic [SumWidth-1:0] count_o
);

  localparam int unsigned Groups = (Width + GroupBits - 1) / GroupBits;
  localparam int unsigned GroupWidth = $clog2(GroupBits + 1);
  localparam int unsigned Levels = $clog2(Groups);

  // stage 1: one count per group of 16
  logic [Groups*GroupBits-1:0] padded;
  logic [Groups-1:0][GroupWidth-1:0] group_count;
  logic [Groups-1:0][GroupWidth-1:0] group_count_q;

  assign padded = (Groups * GroupBits)'(bits_i);

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_count[g] = GroupWidth'($countones(padded[g*GroupBits+:GroupBits]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_count_q <= '0;
    end else begin
      group_count_q <= group_count;
    end
  end

  // stage 2: balanced tree over the groups
  logic [Levels:0][Groups-1:0][SumWidth-1:0] tree;

  always_comb begin
    int unsigned nodes;
    tree  = '0;
    nodes = Groups;
    for (int g = 0; g < Groups; g++) begin
      tree[0][g] = SumWidth'(group_count_q[g]);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int node = 0; node < Groups; node++) begin
        if (2 * node + 1 < nodes) begin
          tree[level+1][node] = tree[level][2*node] + tree[level][2*node+1];
        end else if (2 * node < nodes) begin
          tree[level+1][node] = tree[level][2*node];
        end
      end
      nodes = (nodes + 1) / 2;
    end
  end

  logic [SumWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= tree[Levels][0];
    end
  end

  assign count_o = count_q;

  `AVR_ASSERT(a_count_bound, count_o <= SumWidth'(Width))

`ifndef SYNTHESIS
  // the count of the input two cycles back, once both stages hold words taken out of reset
  logic filled;

  avr_delay_line #(
      .Width(1),
      .Depth(PopcountLatency)
  ) u_filled (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(1'b1),
      .data_o(filled)
  );

  `AVR_ASSERT(a_count_matches_input, filled |-> (count_o == SumWidth'($countones
                                     ($past(bits_i, PopcountLatency)))))
`endif

endmodule
