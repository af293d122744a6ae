`include "avr_assert.svh"

module avr_ffe_group
  import avr_pkg::*;
#(
    parameter int unsigned Taps      = MaxTaps,
    parameter int unsigned GroupSyms = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  sample_t [GroupSyms+Taps-2:0] window_i,
    input  coef_t   [          Taps-1:0] coef_i,
    output sample_t [     GroupSyms-1:0] eq_o
);

  // one copy of the code per module keeps the simulator build small
  /* verilator no_inline_module */

  localparam int unsigned KeptSamples = Taps - 1;
  localparam int unsigned ProductWidth = SampleWidth + CoefWidth;
  localparam int unsigned AccWidth = ProductWidth + $clog2(Taps) + 1;
  localparam logic signed [AccWidth-1:0] AccRound = AccWidth'(1 << (CoefFracBits - 1));
  localparam logic signed [AccWidth-1:0] SampleMax = AccWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [AccWidth-1:0] SampleMin = -AccWidth'(1 << (SampleWidth - 1));

  typedef logic signed [ProductWidth-1:0] product_t;

  // products
  product_t [GroupSyms-1:0][Taps-1:0] product_d;
  product_t [GroupSyms-1:0][Taps-1:0] product_q;

  always_comb begin
    for (int i = 0; i < GroupSyms; i++) begin
      for (int tap = 0; tap < Taps; tap++) begin
        product_d[i][tap] = $signed(coef_i[tap]) * $signed(window_i[i+KeptSamples-tap]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else begin
      product_q <= product_d;
    end
  end

  // sum, round and saturate
  sample_t [GroupSyms-1:0] eq_d;
  sample_t [GroupSyms-1:0] eq_q;

  always_comb begin
    for (int i = 0; i < GroupSyms; i++) begin
      logic signed [AccWidth-1:0] acc;
      logic signed [AccWidth-1:0] rounded;

      acc = '0;
      for (int tap = 0; tap < Taps; tap++) begin
        acc += AccWidth'(product_q[i][tap]);
      end
      rounded = (acc + AccRound) >>> CoefFracBits;

      if (rounded > SampleMax) begin
        eq_d[i] = sample_t'(SampleMax);
      end else if (rounded < SampleMin) begin
        eq_d[i] = sample_t'(SampleMin);
      end else begin
        eq_d[i] = sample_t'(rounded);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_q <= '0;
    end else begin
      eq_q <= eq_d;
    end
  end

  assign eq_o = eq_q;

  `AVR_ASSERT_KNOWN(a_eq_known, eq_o)

endmodule
