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
  localparam int unsigned DiffWidth = ExpectWidth + 1;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [DiffWidth-1:0] distance_t;

  // decision for each previous level, indexed by the previous level
  typedef pam4_t [Levels-1:0] level_map_t;

  function automatic distance_t magnitude(diff_t diff);
    return diff[DiffWidth-1] ? distance_t'(-diff) : distance_t'(diff);
  endfunction

  // speculative decisions and error signs
  level_map_t [Syms-1:0]             decision_map;
  logic       [Syms-1:0][Levels-1:0] err_pos_map;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      for (int previous = 0; previous < Levels; previous++) begin
        diff_t [Levels-1:0] diff;
        distance_t [Levels-1:0] distance;
        pam4_t lower_best;
        pam4_t upper_best;
        pam4_t best;

        for (int current = 0; current < Levels; current++) begin
          diff[current] = DiffWidth'(eq_i[i]) - DiffWidth'(target_i.expected[current][previous]);
          distance[current] = magnitude(diff[current]);
        end

        // nearest level, lowest index on equal distance
        lower_best = (distance[1] < distance[0]) ? 2'd1 : 2'd0;
        upper_best = (distance[3] < distance[2]) ? 2'd3 : 2'd2;
        best = (distance[upper_best] < distance[lower_best]) ? upper_best : lower_best;

        decision_map[i][previous] = best;
        err_pos_map[i][previous] = !diff[best][DiffWidth-1];
      end
    end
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
