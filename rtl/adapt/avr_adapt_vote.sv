`include "avr_assert.svh"

module avr_adapt_vote
  import avr_pkg::*;
  import avr_adapt_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  sample_t [syms_per_word(BUILD)-1:0] sample_i,
    input  slice_t  [syms_per_word(BUILD)-1:0] slice_i,
    input  logic                               main_negative_i,
    input  logic                               vote_i,
    input  logic                               first_i,
    input  logic    [     GroupIndexWidth-1:0] group_i,
    input  logic                               clear_i,
    output totals_t                            totals_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned SubAdcs = sub_adc_count(BUILD);
  localparam int unsigned Taps = ffe_tap_count(BUILD);
  localparam int unsigned Groups = Syms / GroupSyms;
  localparam int unsigned Kept = Taps - 1;
  localparam int unsigned ExtSyms = Syms + Kept;
  localparam int unsigned WindowSyms = GroupSyms + Kept;
  localparam int unsigned PositionWidth = $clog2(MaxSyms) + 2;

  typedef logic [PositionWidth-1:0] position_t;

  // sample signs, one bit per symbol, set for a non-negative sample
  logic  [Syms-1:0] positive_d1_q;
  logic  [Syms-1:0] positive_d2_q;
  logic  [Syms-1:0] positive_d3_q;
  logic  [Kept-1:0] tail_d4_q;
  pam4_t            dec_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      positive_d1_q <= '1;
      positive_d2_q <= '1;
      positive_d3_q <= '1;
      tail_d4_q     <= '1;
      dec_last_q    <= '0;
    end else begin
      for (int i = 0; i < Syms; i++) begin
        positive_d1_q[i] <= !sample_i[i][SampleWidth-1];
      end
      positive_d2_q <= positive_d1_q;
      positive_d3_q <= positive_d2_q;
      tail_d4_q     <= positive_d3_q[Syms-1-:Kept];
      dec_last_q    <= slice_i[Syms-1].dec;
    end
  end

  // a sample in reset reads as zero, which is non-negative
  logic [ExtSyms-1:0] extended;

  assign extended = {positive_d3_q, tail_d4_q};

  // group selection
  logic   [WindowSyms-1:0] window;
  slice_t [ GroupSyms-1:0] group_slice;
  pam4_t  [ GroupSyms-1:0] group_prev;

  always_comb begin
    window      = '0;
    group_slice = '0;
    group_prev  = '0;
    for (int group = 0; group < Groups; group++) begin
      if (group_i == GroupIndexWidth'(group)) begin
        window        = extended[group*GroupSyms+:WindowSyms];
        group_slice   = slice_i[group*GroupSyms+:GroupSyms];
        group_prev[0] = (group == 0) ? dec_last_q : slice_i[group*GroupSyms-1].dec;
      end
    end
    for (int m = 1; m < GroupSyms; m++) begin
      group_prev[m] = group_slice[m-1].dec;
    end
  end

  function automatic group_count_t ones(logic [GroupSyms-1:0] bits);
    group_count_t count;
    count = '0;
    for (int m = 0; m < GroupSyms; m++) begin
      count += group_count_t'(bits[m]);
    end
    return count;
  endfunction

  // signed sum of sixteen votes of plus or minus one, set bits vote plus
  function automatic group_vote_t vote_sum(logic [GroupSyms-1:0] plus);
    return group_vote_t'({1'b0, ones(plus), 1'b0}) - group_vote_t'(GroupSyms);
  endfunction

  // signed sum of sixteen votes of plus one, minus one or none
  function automatic group_vote_t masked_sum(logic [GroupSyms-1:0] plus,
                                             logic [GroupSyms-1:0] counted);
    return group_vote_t'({1'b0, ones(plus & counted), 1'b0}) - group_vote_t'(ones(counted));
  endfunction

  // votes of the group
  group_vote_t  [     Taps-1:0] tap_vote;
  group_count_t [     Taps-1:0] tap_plus;
  group_vote_t                  h0_vote;
  group_vote_t                  h1_vote;
  group_vote_t                  outer_vote;
  group_vote_t                  inner1_vote;
  group_vote_t                  inner2_vote;
  group_count_t [          3:0] level_count;
  logic         [GroupSyms-1:0] trim_plus;
  logic         [GroupSyms-1:0] trim_upper;

  always_comb begin
    logic [GroupSyms-1:0] error_plus;
    logic [GroupSyms-1:0] dec_plus;
    logic [GroupSyms-1:0] prev_plus;
    logic [GroupSyms-1:0] outer;
    logic [GroupSyms-1:0] inner1;
    logic [GroupSyms-1:0] inner2;
    logic [3:0][GroupSyms-1:0] decided;

    for (int m = 0; m < GroupSyms; m++) begin
      error_plus[m] = group_slice[m].err_pos;
      dec_plus[m]   = group_slice[m].dec[1];
      prev_plus[m]  = group_prev[m][1];
      outer[m]      = (group_slice[m].dec == 2'd0) || (group_slice[m].dec == 2'd3);
      inner1[m]     = (group_slice[m].dec == 2'd1);
      inner2[m]     = (group_slice[m].dec == 2'd2);
      trim_plus[m]  = error_plus[m] ^ main_negative_i;
      trim_upper[m] = dec_plus[m];
      for (int level = 0; level < 4; level++) begin
        decided[level][m] = (group_slice[m].dec == pam4_t'(level));
      end
    end

    for (int level = 0; level < 4; level++) begin
      level_count[level] = ones(decided[level]);
    end

    for (int tap = 0; tap < Taps; tap++) begin
      logic [GroupSyms-1:0] agree;
      for (int m = 0; m < GroupSyms; m++) begin
        agree[m] = !(error_plus[m] ^ window[Kept+m-tap]);
      end
      tap_vote[tap] = vote_sum(agree);
      tap_plus[tap] = ones(window[Kept-tap+:GroupSyms]);
    end

    h0_vote     = vote_sum(~(error_plus ^ dec_plus));
    h1_vote     = vote_sum(~(error_plus ^ prev_plus));
    outer_vote  = masked_sum(error_plus, outer);
    inner1_vote = masked_sum(error_plus, inner1);
    inner2_vote = masked_sum(error_plus, inner2);
  end

  // stage a: group votes
  group_vote_t  [           Taps-1:0] tap_vote_q;
  group_count_t [           Taps-1:0] tap_plus_q;
  group_vote_t                        h0_vote_q;
  group_vote_t                        h1_vote_q;
  group_vote_t                        outer_vote_q;
  group_vote_t                        inner1_vote_q;
  group_vote_t                        inner2_vote_q;
  group_count_t [                3:0] level_count_q;
  logic         [      GroupSyms-1:0] trim_plus_q;
  logic         [      GroupSyms-1:0] trim_upper_q;
  logic         [GroupIndexWidth-1:0] group_q;
  logic                               valid_q;
  logic                               first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_vote_q    <= '0;
      tap_plus_q    <= '0;
      h0_vote_q     <= '0;
      h1_vote_q     <= '0;
      outer_vote_q  <= '0;
      inner1_vote_q <= '0;
      inner2_vote_q <= '0;
      level_count_q <= '0;
      trim_plus_q   <= '0;
      trim_upper_q  <= '0;
      group_q       <= '0;
      valid_q       <= 1'b0;
      first_q       <= 1'b0;
    end else begin
      valid_q <= vote_i && !clear_i;
      first_q <= first_i;
      if (vote_i) begin
        tap_vote_q    <= tap_vote;
        tap_plus_q    <= tap_plus;
        h0_vote_q     <= h0_vote;
        h1_vote_q     <= h1_vote;
        outer_vote_q  <= outer_vote;
        inner1_vote_q <= inner1_vote;
        inner2_vote_q <= inner2_vote;
        level_count_q <= level_count;
        trim_plus_q   <= trim_plus;
        trim_upper_q  <= trim_upper;
        group_q       <= group_i;
      end
    end
  end

  // stage b: totals of the period
  totals_t totals_d;
  totals_t totals_q;

  always_comb begin
    totals_t base;
    base = first_q ? '0 : totals_q;

    // Fields past the build's taps and sub-ADCs are held at zero. As registers
    // they would merge into one flop whose output fans out to every such bit.
    totals_d = '0;
    for (int tap = 0; tap < Taps; tap++) begin
      totals_d.tap[tap] = base.tap[tap] + VoteWidth'(tap_vote_q[tap]);
      totals_d.tap_plus[tap] = base.tap_plus[tap] + CountWidth'(tap_plus_q[tap]);
    end
    totals_d.h0     = base.h0 + VoteWidth'(h0_vote_q);
    totals_d.h1     = base.h1 + VoteWidth'(h1_vote_q);
    totals_d.outer  = base.outer + VoteWidth'(outer_vote_q);
    totals_d.inner1 = base.inner1 + VoteWidth'(inner1_vote_q);
    totals_d.inner2 = base.inner2 + VoteWidth'(inner2_vote_q);
    for (int level = 0; level < 4; level++) begin
      totals_d.level_count[level] = base.level_count[level] + CountWidth'(level_count_q[level]);
    end

    // position m of group g belongs to sub-ADC (16g + m - 4) mod S
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      totals_d.upper[sub_adc] = base.upper[sub_adc];
      totals_d.lower[sub_adc] = base.lower[sub_adc];
      totals_d.seen_upper[sub_adc] = base.seen_upper[sub_adc];
      totals_d.seen_lower[sub_adc] = base.seen_lower[sub_adc];
      for (int m = 0; m < GroupSyms; m++) begin
        position_t position;
        position = position_t'(GroupSyms * group_q) + position_t'(m + SubAdcs - PreTaps);
        if ((position & position_t'(SubAdcs - 1)) == position_t'(sub_adc)) begin
          if (trim_upper_q[m]) begin
            totals_d.upper[sub_adc] = base.upper[sub_adc]
                + (trim_plus_q[m] ? trim_vote_t'(1) : -trim_vote_t'(1));
            totals_d.seen_upper[sub_adc] = 1'b1;
          end else begin
            totals_d.lower[sub_adc] = base.lower[sub_adc]
                + (trim_plus_q[m] ? trim_vote_t'(1) : -trim_vote_t'(1));
            totals_d.seen_lower[sub_adc] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      totals_q <= '0;
    end else if (clear_i) begin
      totals_q <= '0;
    end else if (valid_q) begin
      totals_q <= totals_d;
    end
  end

  assign totals_o = totals_q;

  if (Syms % GroupSyms != 0 || GroupSyms > SubAdcs) begin : g_size_check
    $error("the word must be whole groups no wider than the sub-ADC count");
  end

  `AVR_ASSERT(a_first_with_vote, first_i |-> vote_i)
  `AVR_ASSERT(a_group_in_range, vote_i |-> 32'(group_i) < Groups)
  `AVR_ASSERT_KNOWN(a_totals_known, totals_o)

endmodule
