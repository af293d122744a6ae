`include "avr_assert.svh"

module avr_cdr_pd
  import avr_pkg::*;
#(
    parameter int unsigned Syms = MaxSyms,
    parameter int unsigned SumWidth = 10
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  slice_t      [    Syms-1:0] slice_i,
    output logic signed [SumWidth-1:0] sum_o
);

  localparam int unsigned VoteWidth = 3;
  localparam int unsigned TreeDepth = $clog2(Syms);
  localparam int unsigned Leaves = 1 << TreeDepth;
  localparam int signed SumLimit = 3 * Syms;

  typedef logic signed [VoteWidth-1:0] vote_t;

  function automatic logic is_outer(pam4_t level);
    return level[1] ~^ level[0];
  endfunction

  // half of e(k) d(k-1) - e(k-1) d(k), equal-magnitude pairs only
  function automatic vote_t pair_vote(slice_t previous, slice_t current);
    logic later;
    logic earlier;

    later   = current.err_pos ~^ previous.dec[1];
    earlier = previous.err_pos ~^ current.dec[1];

    if ((is_outer(previous.dec) != is_outer(current.dec)) || (later == earlier)) begin
      return '0;
    end
    if (is_outer(current.dec)) begin
      return later ? vote_t'(3) : vote_t'(-3);
    end
    return later ? vote_t'(1) : vote_t'(-1);
  endfunction

  // last symbol of the previous word
  slice_t last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= slice_i[Syms-1];
    end
  end

  // votes
  vote_t [Syms-1:0] vote;

  always_comb begin
    vote[0] = pair_vote(last_q, slice_i[0]);
    for (int i = 1; i < Syms; i++) begin
      vote[i] = pair_vote(slice_i[i-1], slice_i[i]);
    end
  end

  // balanced adder tree, one bit wider per level
  for (genvar level = 0; level <= TreeDepth; level++) begin : g_level
    localparam int unsigned Count = Leaves >> level;
    localparam int unsigned Width = VoteWidth + level;

    logic signed [Width-1:0] node[Count];

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < Count; i++) begin : g_node
        if (i < Syms) begin : g_vote
          assign node[i] = vote[i];
        end else begin : g_pad
          assign node[i] = '0;
        end
      end
    end else begin : g_add
      for (genvar i = 0; i < Count; i++) begin : g_node
        assign node[i] = Width'(g_level[level-1].node[2*i]) + Width'(g_level[level-1].node[2*i+1]);
      end
    end
  end

  // registered sum
  logic signed [SumWidth-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= SumWidth'(g_level[TreeDepth].node[0]);
    end
  end

  assign sum_o = sum_q;

  `AVR_ASSERT_KNOWN(a_sum_known, sum_q)
  `AVR_ASSERT(a_sum_range, (int'(sum_q) <= SumLimit) && (int'(sum_q) >= -SumLimit))
  `AVR_COVER(c_sum_positive, sum_q > 0)
  `AVR_COVER(c_sum_negative, sum_q < 0)

endmodule
