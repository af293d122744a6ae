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
  localparam int unsigned ProductWidth = CoefWidth + SampleWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam logic signed [SumWidth-1:0] Round = SumWidth'(1 << (CoefFracBits - 1));
  localparam logic signed [SumWidth-1:0] ExpectMax = SumWidth'((1 << (ExpectWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] ExpectMin = -SumWidth'(1 << (ExpectWidth - 1));

  target_t target_d;
  target_t target_q;

  // the reliability shift belongs to the detector
  logic unused_rel_shift;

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
          target_d.expected[current][previous] = expect_t'(ExpectMax);
        end else if (scaled < ExpectMin) begin
          target_d.expected[current][previous] = expect_t'(ExpectMin);
        end else begin
          target_d.expected[current][previous] = expect_t'(scaled);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= '0;
    end else begin
      target_q <= target_d;
    end
  end

  assign target_o = target_q;

  `AVR_ASSERT_KNOWN(a_target_known, target_o)

endmodule
