`include "avr_assert.svh"

module avr_ffe_slicer
  import avr_pkg::*;
#(
    parameter int unsigned Syms      = MaxSyms,
    parameter int unsigned GroupSyms = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  sample_t [Syms-1:0] eq_i,
    input  target_t            target_i,
    output slice_t  [Syms-1:0] slice_o
);

  localparam int unsigned Levels = 4;
  localparam int unsigned LevelBits = $bits(pam4_t);
  localparam int unsigned Groups = Syms / GroupSyms;
  localparam int unsigned PrefixDepth = $clog2(Syms);

  // The 4-entry maps of the whole word are kept as bit planes, bit b of entry p of
  // every symbol in one vector, so that each prefix level is a few word-wide operations.
  typedef logic [Syms-1:0] plane_t;
  typedef plane_t [Levels-1:0][LevelBits-1:0] map_t;

  // symbols whose entry equals the level
  function automatic plane_t select(plane_t [LevelBits-1:0] entry, pam4_t level);
    select = '1;
    for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
      select &= level[bit_index] ? entry[bit_index] : ~entry[bit_index];
    end
  endfunction

  // the map of later after earlier, later[earlier[p]]
  function automatic map_t compose(map_t later, map_t earlier);
    compose = '0;
    for (int entry = 0; entry < Levels; entry++) begin
      for (int level = 0; level < Levels; level++) begin
        plane_t match;

        match = select(earlier[entry], pam4_t'(level));
        for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
          compose[entry][bit_index] |= match & later[level][bit_index];
        end
      end
    end
  endfunction

  // the map of the symbol span places lower, the identity map below the word
  function automatic map_t shift_up(map_t map, int unsigned span);
    plane_t below;

    below = (plane_t'(1) << span) - plane_t'(1);
    for (int entry = 0; entry < Levels; entry++) begin
      for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
        shift_up[entry][bit_index] = (map[entry][bit_index] << span)
            | (entry[bit_index] ? below : '0);
      end
    end
  endfunction

  // speculative decisions per group
  map_t               decision;
  map_t               chain;
  map_t               preceding;
  pam4_t [Levels-1:0] last;
  pam4_t [Groups-1:0] carry;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int unsigned First = group * GroupSyms;

    logic [Levels-1:0][LevelBits-1:0][GroupSyms-1:0] group_decision;
    logic [Levels-1:0][LevelBits-1:0][GroupSyms-1:0] group_chain;
    logic [Levels-1:0][LevelBits-1:0][GroupSyms-1:0] group_preceding;

    avr_ffe_slicer_group #(
        .GroupSyms(GroupSyms)
    ) u_group (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .eq_i       (eq_i[First+:GroupSyms]),
        .target_i   (target_i),
        .decision_o (group_decision),
        .chain_i    (group_chain),
        .preceding_i(group_preceding),
        .last_i     (last),
        .carry_o    (carry[group]),
        .slice_o    (slice_o[First+:GroupSyms])
    );

    always_comb begin
      for (int entry = 0; entry < Levels; entry++) begin
        for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
          decision[entry][bit_index][First+:GroupSyms] = group_decision[entry][bit_index];
          group_chain[entry][bit_index] = chain[entry][bit_index][First+:GroupSyms];
          group_preceding[entry][bit_index] = preceding[entry][bit_index][First+:GroupSyms];
        end
      end
    end
  end

  if (Syms % GroupSyms != 0) begin : g_group_check
    $error("the word must be a whole number of groups");
  end

  // parallel prefix of the decision maps
  for (genvar depth = 0; depth <= PrefixDepth; depth++) begin : g_prefix
    map_t map;

    if (depth == 0) begin : g_leaf
      assign map = decision;
    end else begin : g_compose
      assign map = compose(
          g_prefix[depth-1].map, shift_up(g_prefix[depth-1].map, 1 << (depth - 1))
      );
    end
  end

  assign chain = g_prefix[PrefixDepth].map;
  assign preceding = shift_up(chain, 1);

  always_comb begin
    for (int entry = 0; entry < Levels; entry++) begin
      for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
        last[entry][bit_index] = chain[entry][bit_index][Syms-1];
      end
    end
  end

  // decisions against the sequential chain
`ifndef SYNTHESIS
  plane_t [LevelBits-1:0] decided;
  plane_t [LevelBits-1:0] decided_preceding;
  map_t                   decision_q;
  pam4_t                  carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
      carry_q    <= '0;
    end else begin
      decision_q <= decision;
      carry_q    <= slice_o[Syms-1].dec;
    end
  end

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
        decided[bit_index][i] = slice_o[i].dec[bit_index];
      end
    end
    for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
      decided_preceding[bit_index] = {decided[bit_index][Syms-2:0], carry_q[bit_index]};
    end
  end

  for (genvar bit_index = 0; bit_index < LevelBits; bit_index++) begin : g_chain_check
    plane_t followed;

    always_comb begin
      followed = '0;
      for (int level = 0; level < Levels; level++) begin
        followed |= select(decided_preceding, pam4_t'(level)) & decision_q[level][bit_index];
      end
    end

    `AVR_ASSERT(a_chain_sequential, $past(rst_ni) |-> decided[bit_index] == followed)
  end
`endif

  for (genvar group = 0; group < Groups; group++) begin : g_carry_check
    `AVR_ASSERT(a_carry_copy, carry[group] == slice_o[Syms-1].dec)
  end

  `AVR_COVER(c_carry_nonzero, slice_o[Syms-1].dec != 2'd0)

endmodule
