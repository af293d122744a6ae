`include "avr_assert.svh"

module avr_ffe_slicer
  import avr_pkg::*;
#(
    parameter int unsigned Syms = MaxSyms
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  sample_t [Syms-1:0] eq_i,
    input  target_t            target_i,
    output slice_t  [Syms-1:0] slice_o
);

  localparam int unsigned Levels = 4;
  localparam int unsigned PrefixDepth = $clog2(Syms);
  localparam int unsigned Pairs = 6;
  localparam int unsigned MidWidth = ExpectWidth + 2;

  typedef logic signed [MidWidth-1:0] mid_t;

  // level pairs (lower, upper) in the order 01, 02, 03, 12, 13, 23
  localparam int unsigned PairLower[Pairs] = '{0, 0, 0, 1, 1, 2};
  localparam int unsigned PairUpper[Pairs] = '{1, 2, 3, 2, 3, 3};

  // decision for each previous level, indexed by the previous level
  typedef pam4_t [Levels-1:0] level_map_t;

  // pair sums and order of the table, shared by every symbol
  mid_t [Levels-1:0][Pairs-1:0] pair_sum;
  logic [Levels-1:0][Pairs-1:0] pair_ascending;
  logic [Levels-1:0][Pairs-1:0] pair_descending;

  always_comb begin
    for (int previous = 0; previous < Levels; previous++) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        expect_t lower;
        expect_t upper;

        lower = target_i.expected[PairLower[pair]][previous];
        upper = target_i.expected[PairUpper[pair]][previous];
        pair_sum[previous][pair] = MidWidth'(lower) + MidWidth'(upper);
        pair_ascending[previous][pair] = lower < upper;
        pair_descending[previous][pair] = lower > upper;
      end
    end
  end

  // speculative decisions and error signs
  level_map_t [Syms-1:0]             decision_map;
  logic       [Syms-1:0][Levels-1:0] err_pos_map;

  for (genvar i = 0; i < Syms; i++) begin : g_symbol
    level_map_t              symbol_map;
    logic       [Levels-1:0] symbol_err_pos;
    mid_t                    twice;

    assign twice = MidWidth'(eq_i[i]) <<< 1;

    always_comb begin
      for (int previous = 0; previous < Levels; previous++) begin
        logic [ Pairs-1:0] upper_closer;
        logic [Levels-1:0] nearest;
        logic [Levels-1:0] at_or_above;

        // upper level strictly closer than lower level, from 2y against the pair sum
        for (int pair = 0; pair < Pairs; pair++) begin
          upper_closer[pair] = (pair_ascending[previous][pair] && twice > pair_sum[previous][pair])
              || (pair_descending[previous][pair] && twice < pair_sum[previous][pair]);
        end

        // nearest level, lowest index on equal distance
        nearest[0] = !upper_closer[0] && !upper_closer[1] && !upper_closer[2];
        nearest[1] = upper_closer[0] && !upper_closer[3] && !upper_closer[4];
        nearest[2] = upper_closer[1] && upper_closer[3] && !upper_closer[5];
        nearest[3] = upper_closer[2] && upper_closer[4] && upper_closer[5];

        for (int current = 0; current < Levels; current++) begin
          at_or_above[current] = ExpectWidth'(eq_i[i]) >= target_i.expected[current][previous];
        end

        symbol_map[previous] = {nearest[2] || nearest[3], nearest[1] || nearest[3]};
        symbol_err_pos[previous] = |(nearest & at_or_above);
      end
    end

    assign decision_map[i] = symbol_map;
    assign err_pos_map[i]  = symbol_err_pos;
  end

  // parallel prefix of the decision maps
  for (genvar depth = 0; depth <= PrefixDepth; depth++) begin : g_prefix
    level_map_t [Syms-1:0] map;

    if (depth == 0) begin : g_leaf
      assign map = decision_map;
    end else begin : g_compose
      localparam int unsigned Span = 1 << (depth - 1);

      for (genvar i = 0; i < Syms; i++) begin : g_sym
        if (i >= Span) begin : g_join
          for (genvar previous = 0; previous < Levels; previous++) begin : g_entry
            pam4_t earlier;

            assign earlier = g_prefix[depth-1].map[i-Span][previous];
            assign map[i][previous] = g_prefix[depth-1].map[i][earlier];
          end
        end else begin : g_pass
          assign map[i] = g_prefix[depth-1].map[i];
        end
      end
    end
  end

  level_map_t [Syms-1:0] chain_map;

  assign chain_map = g_prefix[PrefixDepth].map;

  // resolve with the carry
  slice_t [Syms-1:0] slice_d;
  slice_t [Syms-1:0] slice_q;
  pam4_t             carry;

  assign carry = slice_q[Syms-1].dec;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      pam4_t previous;
      if (i == 0) begin
        previous = carry;
      end else begin
        previous = chain_map[i-1][carry];
      end
      slice_d[i].dec     = chain_map[i][carry];
      slice_d[i].err_pos = err_pos_map[i][previous];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_q <= '0;
    end else begin
      slice_q <= slice_d;
    end
  end

  assign slice_o = slice_q;

  `AVR_ASSERT_KNOWN(a_slice_known, slice_o)
  `AVR_COVER(c_carry_nonzero, carry != 2'd0)

endmodule
