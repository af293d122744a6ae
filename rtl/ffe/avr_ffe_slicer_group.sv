`include "avr_assert.svh"

module avr_ffe_slicer_group
  import avr_pkg::*;
#(
    parameter int unsigned GroupSyms = 16
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  sample_t [GroupSyms-1:0]                     eq_i,
    input  target_t                                     target_i,
    output logic    [          3:0][1:0][GroupSyms-1:0] decision_o,
    input  logic    [          3:0][1:0][GroupSyms-1:0] chain_i,
    input  logic    [          3:0][1:0][GroupSyms-1:0] preceding_i,
    input  pam4_t   [          3:0]                     last_i,
    output pam4_t                                       carry_o,
    output slice_t  [GroupSyms-1:0]                     slice_o
);

  // one copy of the code per module keeps the simulator build small
  /* verilator no_inline_module */

  localparam int unsigned Levels = 4;
  localparam int unsigned LevelBits = $bits(pam4_t);
  localparam int unsigned Pairs = 6;
  localparam int unsigned ThresholdWidth = SampleWidth + 1;

  typedef logic signed [ThresholdWidth-1:0] threshold_t;
  typedef logic [GroupSyms-1:0] plane_t;

  // symbols whose entry equals the level
  function automatic plane_t select(plane_t [LevelBits-1:0] entry, pam4_t level);
    select = '1;
    for (int bit_index = 0; bit_index < LevelBits; bit_index++) begin
      select &= level[bit_index] ? entry[bit_index] : ~entry[bit_index];
    end
  endfunction

  // the expected values are the detector's
  logic unused_expected;

  assign unused_expected = ^target_i.expected;

  // speculative decisions and error signs
  plane_t [Levels-1:0] err_pos_map;

  // the symbol loop stays rolled in simulation, synthesis unrolls it as usual
  always_comb begin
    /* verilator unroll_disable */
    for (int i = 0; i < GroupSyms; i++) begin
      threshold_t y;

      y = threshold_t'(eq_i[i]);
      for (int previous = 0; previous < Levels; previous++) begin
        logic [ Pairs-1:0] upper_closer;
        logic [Levels-1:0] nearest;
        logic [Levels-1:0] at_or_above;

        for (int pair = 0; pair < Pairs; pair++) begin
          upper_closer[pair] = (y >= threshold_t'(target_i.pair_threshold[pair][previous]))
              ^ target_i.pair_descending[pair][previous];
        end

        // nearest level, lowest index on equal distance
        nearest[0] = !upper_closer[0] && !upper_closer[1] && !upper_closer[2];
        nearest[1] = upper_closer[0] && !upper_closer[3] && !upper_closer[4];
        nearest[2] = upper_closer[1] && upper_closer[3] && !upper_closer[5];
        nearest[3] = upper_closer[2] && upper_closer[4] && upper_closer[5];

        for (int current = 0; current < Levels; current++) begin
          at_or_above[current] = y >= threshold_t'(target_i.level_threshold[current][previous]);
        end

        decision_o[previous][1][i] = nearest[2] || nearest[3];
        decision_o[previous][0][i] = nearest[1] || nearest[3];
        err_pos_map[previous][i]   = |(nearest & at_or_above);
      end
    end
  end

  // local copy of the carry
  pam4_t carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
    end else begin
      carry_q <= last_i[carry_q];
    end
  end

  assign carry_o = carry_q;

  // resolve with the carry
  plane_t [LevelBits-1:0] decision;
  plane_t [LevelBits-1:0] previous;
  plane_t                 err_pos;
  slice_t [GroupSyms-1:0] slice_d;
  slice_t [GroupSyms-1:0] slice_q;

  assign decision = chain_i[carry_q];
  assign previous = preceding_i[carry_q];

  always_comb begin
    err_pos = '0;
    for (int level = 0; level < Levels; level++) begin
      err_pos |= err_pos_map[level] & select(previous, pam4_t'(level));
    end

    for (int i = 0; i < GroupSyms; i++) begin
      slice_d[i].dec     = {decision[1][i], decision[0][i]};
      slice_d[i].err_pos = err_pos[i];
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
  `AVR_ASSERT_KNOWN(a_carry_known, carry_o)

endmodule
