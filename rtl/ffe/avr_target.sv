`include "avr_assert.svh"

module avr_target
  import avr_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  det_cfg_t cfg_i,
    output target_t  target_o
);

  localparam int unsigned Levels = 4;
  localparam int unsigned Pairs = 6;
  localparam int unsigned ProductWidth = CoefWidth + SampleWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned MidWidth = ExpectWidth + 2;
  localparam int unsigned ThresholdWidth = SampleWidth + 1;
  localparam logic signed [SumWidth-1:0] Round = SumWidth'(1 << (CoefFracBits - 1));
  localparam logic signed [SumWidth-1:0] ExpectMax = SumWidth'((1 << (ExpectWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] ExpectMin = -SumWidth'(1 << (ExpectWidth - 1));

  // one past the largest sample, so that no sample reaches it
  localparam logic signed [MidWidth-1:0] ThresholdMax = MidWidth'(1 << (SampleWidth - 1));
  localparam logic signed [MidWidth-1:0] ThresholdMin = -MidWidth'(1 << (SampleWidth - 1));

  // level pairs (lower, upper) in the order 01, 02, 03, 12, 13, 23
  localparam int unsigned PairLower[Pairs] = '{0, 0, 0, 1, 1, 2};
  localparam int unsigned PairUpper[Pairs] = '{1, 2, 3, 2, 3, 3};

  typedef logic signed [ThresholdWidth-1:0] threshold_t;

  // the all-zero table puts every symbol on level 0, so no upper level is ever closer
  localparam target_t TargetReset = '{
      pair_threshold: {(Pairs * Levels) {threshold_t'(ThresholdMax)}},
      pair_descending: '0,
      level_threshold: '0,
      expected: '0
  };

  function automatic threshold_t clamp_threshold(logic signed [MidWidth-1:0] value);
    if (value > ThresholdMax) begin
      return threshold_t'(ThresholdMax);
    end else if (value < ThresholdMin) begin
      return threshold_t'(ThresholdMin);
    end
    return threshold_t'(value);
  endfunction

  expect_t [Levels-1:0][Levels-1:0] expected;
  target_t                          target_d;
  target_t                          target_q;

  // the reliability shift belongs to the detector
  logic                             unused_rel_shift;

  assign unused_rel_shift = ^cfg_i.rel_shift;

  // expected values
  always_comb begin
    for (int current = 0; current < Levels; current++) begin
      for (int previous = 0; previous < Levels; previous++) begin
        logic signed [ProductWidth-1:0] main_product;
        logic signed [ProductWidth-1:0] post_product;
        logic signed [SumWidth-1:0] scaled;

        main_product = $signed(cfg_i.h0) * $signed(cfg_i.level[current]);
        post_product = $signed(cfg_i.h1) * $signed(cfg_i.level[previous]);
        scaled = (SumWidth'(main_product) + SumWidth'(post_product) + Round) >>> CoefFracBits;

        if (scaled > ExpectMax) begin
          expected[current][previous] = expect_t'(ExpectMax);
        end else if (scaled < ExpectMin) begin
          expected[current][previous] = expect_t'(ExpectMin);
        end else begin
          expected[current][previous] = expect_t'(scaled);
        end
      end
    end
  end

  // slicer thresholds
  always_comb begin
    target_d.expected = expected;
    for (int previous = 0; previous < Levels; previous++) begin
      for (int current = 0; current < Levels; current++) begin
        target_d.level_threshold[current][previous] =
            clamp_threshold(MidWidth'(expected[current][previous]));
      end

      // The upper level of a pair is strictly closer when 2y > lower + upper for an
      // ascending pair and 2y < lower + upper for a descending one. Both are turned into
      // y >= threshold, inverted for a descending pair, so that an equal distance stays
      // with the lower index.
      for (int pair = 0; pair < Pairs; pair++) begin
        expect_t lower;
        expect_t upper;
        logic descending;
        logic signed [MidWidth-1:0] bias;
        logic signed [MidWidth-1:0] half;

        lower = expected[PairLower[pair]][previous];
        upper = expected[PairUpper[pair]][previous];
        descending = lower > upper;
        bias = descending ? MidWidth'(1) : MidWidth'(2);
        half = (MidWidth'(lower) + MidWidth'(upper) + bias) >>> 1;

        target_d.pair_descending[pair][previous] = descending;
        if (lower == upper) begin
          target_d.pair_threshold[pair][previous] = threshold_t'(ThresholdMax);
        end else begin
          target_d.pair_threshold[pair][previous] = clamp_threshold(half);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= TargetReset;
    end else begin
      target_q <= target_d;
    end
  end

  assign target_o = target_q;

  `AVR_ASSERT_KNOWN(a_target_known, target_o)

  for (genvar previous = 0; previous < Levels; previous++) begin : g_order_check
    for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
      `AVR_ASSERT(a_equal_pair_never_upper,
                  target_o.expected[PairLower[pair]][previous]
                  != target_o.expected[PairUpper[pair]][previous]
                  || (!target_o.pair_descending[pair][previous]
                      && target_o.pair_threshold[pair][previous] == ThresholdWidth'(ThresholdMax)))
    end
  end

endmodule
