`include "avr_assert.svh"

module avr_adapt_update
  import avr_pkg::*;
  import avr_adapt_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        compute_i,
    input  totals_t                     totals_i,
    input  slope_totals_t               slope_totals_i,
    input  values_t                     values_i,
    input  coef_t         [MaxTaps-1:0] taps_i,
    input  frac_t         [MaxTaps-1:0] frac_i,
    input  steps_t                      steps_i,
    input  ratio_t                      ratio_i,
    input  logic                        cdr_closed_i,
    input  logic                        hunt_enable_i,
    output values_t                     values_o,
    output coef_t         [MaxTaps-1:0] taps_o,
    output frac_t         [MaxTaps-1:0] frac_o,
    output logic                        outer_ok_o,
    output logic                        offset_ok_o,
    output logic                        gain_ok_o
);

  localparam int unsigned SubAdcs = sub_adc_count(BUILD);
  localparam int unsigned Taps = ffe_tap_count(BUILD);
  localparam int unsigned MainTap = PreTaps;
  localparam int unsigned FirstPreTap = PreTaps - 1;
  localparam int unsigned SubAdcLog2 = $clog2(SubAdcs);
  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam count_t SpreadLow = count_t'(Syms >> TapSpreadLog2);
  localparam count_t SpreadHigh = count_t'(Syms - (Syms >> TapSpreadLog2));
  localparam count_t LevelLeast = count_t'(Syms >> LevelSpreadLog2);

  // two guard bits above the accumulator
  localparam int unsigned SumWidth = AccWidth + 2;
  localparam int unsigned OffsetSumWidth = OffsetAccWidth + 2;
  localparam int unsigned GainSumWidth = GainAccWidth + 2;
  localparam int unsigned TrimDiffWidth = VoteWidth + 1;
  localparam int unsigned LimitWidth = RatioWidth + ValueWidth + 1;
  localparam int unsigned SpreadWidth = CountWidth + 2;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [OffsetSumWidth-1:0] offset_sum_t;
  typedef logic signed [GainSumWidth-1:0] gain_sum_t;
  typedef logic signed [TrimDiffWidth-1:0] trim_diff_t;
  typedef logic [SpreadWidth-1:0] spread_t;

  localparam sum_t AccMin = -sum_t'(1 << (AccWidth - 1));
  localparam sum_t AccMax = sum_t'((1 << (AccWidth - 1)) - 1);
  localparam offset_sum_t OffsetMin = -offset_sum_t'(1 << (OffsetAccWidth - 1));
  localparam offset_sum_t OffsetMax = offset_sum_t'((1 << (OffsetAccWidth - 1)) - 1);
  localparam gain_sum_t GainMax = gain_sum_t'((1 << GainAccWidth) - 1);

  function automatic sum_t scaled_vote(vote_t vote, step_t step);
    return sum_t'(vote) <<< (FracBits - 32'(step));
  endfunction

  function automatic acc_t clamp_acc(sum_t value);
    if (value > AccMax) begin
      return acc_t'(AccMax);
    end else if (value < AccMin) begin
      return acc_t'(AccMin);
    end
    return acc_t'(value);
  endfunction

  function automatic logic acc_inside(sum_t value);
    return (value <= AccMax) && (value >= AccMin);
  endfunction

  // trim step, the mean correction divides by the sub-ADC count exactly
  function automatic trim_diff_t trim_diff(vote_t sum, trim_vote_t vote);
    return trim_diff_t'(sum) - (trim_diff_t'(vote) <<< SubAdcLog2);
  endfunction

  function automatic trim_vote_t vote_sign(trim_vote_t total);
    if (total > 0) begin
      return trim_vote_t'(1);
    end else if (total < 0) begin
      return -trim_vote_t'(1);
    end
    return '0;
  endfunction

  // tap step exponent
  step_t tap_step_log2;

  assign tap_step_log2 = hunt_enable_i ? steps_i.taps_lock : steps_i.taps;

  // first stage
  acc_t        [   MaxTaps-1:0] tap_acc_d;
  acc_t                         h0_d;
  sum_t                         h1_raw_d;
  acc_t        [           3:0] level_d;
  logic                         outer_ok_d;
  offset_sum_t [MaxSubAdcs-1:0] offset_sum_d;
  gain_sum_t   [MaxSubAdcs-1:0] gain_sum_d;
  trim_vote_t  [MaxSubAdcs-1:0] offset_vote;
  trim_vote_t  [MaxSubAdcs-1:0] gain_vote;
  vote_t                        offset_total;
  vote_t                        gain_total;
  logic                         levels_spread;
  acc_t        [ SlopeTaps-1:0] slope_acc_d;
  logic        [ SlopeTaps-1:0] slope_spread;

  always_comb begin
    sum_t tap_step;
    sum_t outer_low;
    sum_t outer_high;
    vote_t outer_vote;
    vote_t inner1_vote;
    vote_t inner2_vote;
    int unsigned trim_shift;

    // taps move against their votes, counted only with samples of both signs
    tap_acc_d = '0;
    for (int tap = 0; tap < Taps; tap++) begin
      acc_t  current;
      vote_t vote;
      current = {taps_i[tap], frac_i[tap]};
      vote = (totals_i.tap_plus[tap] >= SpreadLow && totals_i.tap_plus[tap] <= SpreadHigh)
          ? totals_i.tap[tap] : '0;
      tap_step = scaled_vote(vote, tap_step_log2);
      if (tap == MainTap || (tap == FirstPreTap && cdr_closed_i)) begin
        tap_acc_d[tap] = current;
      end else begin
        tap_acc_d[tap] = clamp_acc(sum_t'(current) - tap_step);
      end
    end

    // estimates
    h0_d = clamp_acc(sum_t'(values_i.h0) + scaled_vote(totals_i.h0, steps_i.estimates));
    h1_raw_d = sum_t'(values_i.h1) + scaled_vote(totals_i.h1, steps_i.estimates);

    // levels and trims vote only in a period that decided every level often enough
    levels_spread = 1'b1;
    for (int level = 0; level < 4; level++) begin
      if (totals_i.level_count[level] < LevelLeast) begin
        levels_spread = 1'b0;
      end
    end
    outer_vote = levels_spread ? totals_i.outer : '0;
    inner1_vote = levels_spread ? totals_i.inner1 : '0;
    inner2_vote = levels_spread ? totals_i.inner2 : '0;

    // levels, the outer pair moves together to hold the span
    outer_low = sum_t'(values_i.level[0]) + scaled_vote(outer_vote, steps_i.levels);
    outer_high = sum_t'(values_i.level[3]) + scaled_vote(outer_vote, steps_i.levels);
    outer_ok_d = acc_inside(outer_low) && acc_inside(outer_high);
    level_d[0] = acc_t'(outer_low);
    level_d[3] = acc_t'(outer_high);
    level_d[1] = clamp_acc(sum_t'(values_i.level[1]) + scaled_vote(inner1_vote, steps_i.levels));
    level_d[2] = clamp_acc(sum_t'(values_i.level[2]) + scaled_vote(inner2_vote, steps_i.levels));

    // trim votes, only from sub-ADCs that decided both halves of the eye
    offset_vote = '0;
    gain_vote = '0;
    offset_total = '0;
    gain_total = '0;
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      if (levels_spread && totals_i.seen_upper[sub_adc] && totals_i.seen_lower[sub_adc]) begin
        offset_vote[sub_adc] = (vote_sign(totals_i.upper[sub_adc]) +
                                vote_sign(totals_i.lower[sub_adc])) <<< TrimWeightLog2;
        gain_vote[sub_adc] = (vote_sign(totals_i.upper[sub_adc]) -
                              vote_sign(totals_i.lower[sub_adc])) <<< TrimWeightLog2;
      end
      offset_total = offset_total + vote_t'(offset_vote[sub_adc]);
      gain_total   = gain_total + vote_t'(gain_vote[sub_adc]);
    end

    // trims, each field keeps the sum of its accumulators
    trim_shift = TrimFracBits - 32'(steps_i.trims) - SubAdcLog2;
    for (int sub_adc = 0; sub_adc < MaxSubAdcs; sub_adc++) begin
      offset_sum_d[sub_adc] = offset_sum_t'(values_i.offset[sub_adc]);
      gain_sum_d[sub_adc]   = gain_sum_t'({1'b0, values_i.gain[sub_adc]});
    end
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      offset_sum_t offset_next;
      gain_sum_t   gain_next;
      offset_next = offset_sum_t'(values_i.offset[sub_adc]) +
          (offset_sum_t'(trim_diff(offset_total, offset_vote[sub_adc])) <<< trim_shift);
      gain_next = gain_sum_t'({1'b0, values_i.gain[sub_adc]}) +
          (gain_sum_t'(trim_diff(gain_total, gain_vote[sub_adc])) <<< trim_shift);
      offset_sum_d[sub_adc] = offset_next;
      gain_sum_d[sub_adc] = gain_next;
    end

    // slope taps move against their votes, counted only with decisions of both signs
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      spread_t plus_scaled;
      spread_t count_scaled;
      vote_t   vote;
      plus_scaled = spread_t'(slope_totals_i.plus[tap]) << 2;
      count_scaled = spread_t'(slope_totals_i.count);
      slope_spread[tap] = (plus_scaled >= count_scaled)
          && (plus_scaled <= (count_scaled << 1) + count_scaled);
      vote = slope_spread[tap] ? slope_totals_i.vote[tap] : '0;
      slope_acc_d[tap] = clamp_acc(sum_t'(values_i.slope[tap]) - scaled_vote(vote, steps_i.slopes));
    end
  end

  acc_t        [   MaxTaps-1:0] tap_acc_q;
  acc_t                         h0_q;
  sum_t                         h1_raw_q;
  acc_t        [           3:0] level_q;
  logic                         outer_ok_q;
  offset_sum_t [MaxSubAdcs-1:0] offset_sum_q;
  gain_sum_t   [MaxSubAdcs-1:0] gain_sum_q;
  logic                         computed_q;
  ratio_t                       ratio_q;
  acc_t        [ SlopeTaps-1:0] slope_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_acc_q    <= '0;
      h0_q         <= '0;
      h1_raw_q     <= '0;
      level_q      <= '0;
      outer_ok_q   <= 1'b0;
      offset_sum_q <= '0;
      gain_sum_q   <= '0;
      computed_q   <= 1'b0;
      ratio_q      <= '0;
      slope_acc_q  <= '0;
    end else if (compute_i) begin
      tap_acc_q    <= tap_acc_d;
      h0_q         <= h0_d;
      h1_raw_q     <= h1_raw_d;
      level_q      <= level_d;
      outer_ok_q   <= outer_ok_d;
      offset_sum_q <= offset_sum_d;
      gain_sum_q   <= gain_sum_d;
      computed_q   <= 1'b1;
      ratio_q      <= ratio_i;
      slope_acc_q  <= slope_acc_d;
    end
  end

  // second stage: post-cursor limit from the new main estimate
  logic [ValueWidth:0] h0_magnitude;
  logic [LimitWidth-1:0] limit_product;
  logic signed [ValueWidth+1:0] limit;
  logic signed [ValueWidth+1:0] h1_low;
  logic signed [ValueWidth+1:0] h1_high;
  sum_t h1_floor;
  sum_t h1_ceiling;

  always_comb begin
    logic signed [ValueWidth:0] h0_value;
    h0_value = (ValueWidth + 1)'(h0_q >>> FracBits);
    h0_magnitude = h0_value[ValueWidth] ? (ValueWidth + 1)'(-h0_value) : (ValueWidth + 1)'(h0_value);
    limit_product = LimitWidth'(ratio_q) * LimitWidth'(h0_magnitude);
    limit = (ValueWidth + 2)'(limit_product >> RatioFracBits);
    h1_low = (-limit < -(ValueWidth + 2)'(128)) ? -(ValueWidth + 2)'(128) : -limit;
    h1_high = (limit > (ValueWidth + 2)'(127)) ? (ValueWidth + 2)'(127) : limit;
    h1_floor = sum_t'(h1_low) <<< FracBits;
    h1_ceiling = (sum_t'(h1_high) <<< FracBits) + sum_t'((1 << FracBits) - 1);
  end

  always_comb begin
    values_o       = values_i;
    values_o.h0    = h0_q;
    values_o.level = level_q;
    values_o.slope = slope_acc_q;
    if (h1_raw_q > h1_ceiling) begin
      values_o.h1 = acc_t'(h1_ceiling);
    end else if (h1_raw_q < h1_floor) begin
      values_o.h1 = acc_t'(h1_floor);
    end else begin
      values_o.h1 = acc_t'(h1_raw_q);
    end
    for (int sub_adc = 0; sub_adc < MaxSubAdcs; sub_adc++) begin
      values_o.offset[sub_adc] = offset_acc_t'(offset_sum_q[sub_adc]);
      values_o.gain[sub_adc]   = gain_acc_t'(gain_sum_q[sub_adc]);
    end
  end

  // The trim range checks read the registered sums. Made in the first stage
  // they sat behind the vote total, the shift and the add of every trim.
  always_comb begin
    offset_ok_o = computed_q;
    gain_ok_o   = computed_q;
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      offset_ok_o = offset_ok_o && (offset_sum_q[sub_adc] <= OffsetMax)
          && (offset_sum_q[sub_adc] >= OffsetMin);
      gain_ok_o = gain_ok_o && (gain_sum_q[sub_adc] <= GainMax) && (gain_sum_q[sub_adc] >= 0);
    end
  end

  always_comb begin
    for (int tap = 0; tap < MaxTaps; tap++) begin
      taps_o[tap] = coef_t'(tap_acc_q[tap] >>> FracBits);
      frac_o[tap] = frac_t'(tap_acc_q[tap]);
    end
  end

  assign outer_ok_o = outer_ok_q;

  // a slope tap moves by at most the whole word's votes at its step
  sum_t                 slope_move_max;
  sum_t [SlopeTaps-1:0] slope_move;

  always_comb begin
    slope_move_max = sum_t'(Syms) <<< (FracBits - 32'(steps_i.slopes));
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      slope_move[tap] = sum_t'(slope_acc_d[tap]) - sum_t'(values_i.slope[tap]);
    end
  end

  for (genvar tap = 0; tap < SlopeTaps; tap++) begin : g_slope
    `AVR_ASSERT(
        a_slope_step_bounded,
        compute_i |-> slope_move[tap] <= slope_move_max && slope_move[tap] >= -slope_move_max)
  end
  `AVR_COVER(c_slope_spread_withheld,
             compute_i && (slope_totals_i.count != '0) && (slope_spread != '1))
  `AVR_COVER(
      c_slope_clamped,
      compute_i && ((slope_acc_d[0] == acc_t'(AccMax)) || (slope_acc_d[0] == acc_t'(AccMin))))
  `AVR_COVER(c_tap_lock_step, compute_i && hunt_enable_i && (steps_i.taps_lock != steps_i.taps))
  `AVR_COVER(c_tap_plain_step, compute_i && !hunt_enable_i && (steps_i.taps_lock != steps_i.taps))
  `AVR_ASSERT(a_limit_in_range, limit >= 0 && limit <= 255)
  `AVR_ASSERT(a_trim_shift_whole, compute_i |-> 32'(steps_i.trims) + SubAdcLog2 <= TrimFracBits)

endmodule
