`include "avr_assert.svh"

module avr_tc_slope
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter int unsigned Syms = MaxSyms
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  sample_t [     Syms-1:0] prev_i,
    input  sample_t [     Syms-1:0] cur_i,
    input  sample_t [     Syms-1:0] next_i,
    input  logic    [GainWidth-1:0] gain_i,
    output scaled_t [     Syms-1:0] scaled_o
);

  localparam int unsigned ProductWidth = SlopeWidth + GainWidth + 1;
  localparam int signed ScaledMax = 2 ** (ScaledWidth - 1) - 1;
  localparam int signed ScaledMin = -(2 ** (ScaledWidth - 1));

  // nine-tap differentiator across the word edges
  slope_t [Syms-1:0] slope_d;
  slope_t [Syms-1:0] slope_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      slope_t acc;

      acc = '0;
      for (int distance = 1; distance <= DerivReach; distance++) begin
        sample_t later;
        sample_t earlier;

        later = (i + distance < Syms) ? cur_i[i+distance] : next_i[i+distance-Syms];
        earlier = (i >= distance) ? cur_i[i-distance] : prev_i[Syms+i-distance];
        acc = acc + slope_t'(deriv_tap(distance)) * (slope_t'(later) - slope_t'(earlier));
      end
      slope_d[i] = acc;
    end
  end

  // gain, round and saturate
  scaled_t [Syms-1:0] scaled_d;
  scaled_t [Syms-1:0] scaled_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      logic signed [ProductWidth-1:0] product;
      logic signed [ProductWidth-1:0] rounded;

      product = ProductWidth'(slope_q[i]) * $signed({1'b0, gain_i});
      rounded = (product + ProductWidth'(2 ** (GainShift - 1))) >>> GainShift;
      if (rounded > ProductWidth'(ScaledMax)) begin
        scaled_d[i] = scaled_t'(ScaledMax);
      end else if (rounded < ProductWidth'(ScaledMin)) begin
        scaled_d[i] = scaled_t'(ScaledMin);
      end else begin
        scaled_d[i] = scaled_t'(rounded);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_q  <= '0;
      scaled_q <= '0;
    end else begin
      slope_q  <= slope_d;
      scaled_q <= scaled_d;
    end
  end

  assign scaled_o = scaled_q;

  `AVR_ASSERT_KNOWN(a_scaled_known, scaled_o)

endmodule
