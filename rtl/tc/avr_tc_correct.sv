`include "avr_assert.svh"

module avr_tc_correct
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e      BUILD  = BUILD_LARGE,
    parameter int unsigned Blocks = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  sample_t [Blocks*BlockSyms-1:0] eq_i,
    input  sample_t [      DerivReach-1:0] before_i,
    input  sample_t [      DerivReach-1:0] after_i,
    input  tau_t    [          Blocks-1:0] tau_i,
    input  logic                           enable_i,
    output sample_t [Blocks*BlockSyms-1:0] eq_o
);

  localparam int unsigned Syms = Blocks * BlockSyms;
  localparam int unsigned Lookahead = lookahead_words(BUILD);
  localparam int unsigned OutWidth = SampleWidth + 2;
  localparam int signed SampleMax = 2 ** (SampleWidth - 1) - 1;
  localparam int signed SampleMin = -(2 ** (SampleWidth - 1));

  typedef logic signed [CorrProductWidth-1:0] product_t;

  // Samples wait for the phase, and the derivative is formed one cycle before the correction
  // so that only 8-bit samples are delayed. The samples after the word arrive a cycle later.
  sample_t [      Syms-1:0] held;
  sample_t [      Syms-1:0] slope_own;
  sample_t [DerivReach-1:0] slope_before;
  sample_t [DerivReach-1:0] slope_after;

  avr_delay_line #(
      .Width($bits(eq_i)),
      .Depth(3 + Lookahead)
  ) u_own_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(eq_i),
      .data_o(slope_own)
  );

  avr_delay_line #(
      .Width($bits(eq_i)),
      .Depth(1)
  ) u_held_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(slope_own),
      .data_o(held)
  );

  avr_delay_line #(
      .Width($bits(before_i)),
      .Depth(3 + Lookahead)
  ) u_before_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(before_i),
      .data_o(slope_before)
  );

  avr_delay_line #(
      .Width($bits(after_i)),
      .Depth(2 + Lookahead)
  ) u_after_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(after_i),
      .data_o(slope_after)
  );

  // derivative
  slope_t [Syms-1:0] slope;

  avr_tc_slope #(
      .Syms(Syms)
  ) u_slope (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .stream_i({slope_after, slope_own, slope_before}),
      .slope_o (slope)
  );

  // enable of the cycle in which the phase was formed
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  // first-order correction
  sample_t [Syms-1:0] out_d;
  sample_t [Syms-1:0] out_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      product_t                   product;
      logic signed [OutWidth-1:0] rounded;
      logic signed [OutWidth-1:0] corrected;

      product   = product_t'(tau_i[i/BlockSyms]) * product_t'(slope[i]);
      rounded   = OutWidth'((product + product_t'(2 ** (CorrShift - 1))) >>> CorrShift);
      corrected = OutWidth'(held[i]) + rounded;
      if (!enable_q) begin
        out_d[i] = held[i];
      end else if (corrected > OutWidth'(SampleMax)) begin
        out_d[i] = sample_t'(SampleMax);
      end else if (corrected < OutWidth'(SampleMin)) begin
        out_d[i] = sample_t'(SampleMin);
      end else begin
        out_d[i] = sample_t'(corrected);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_d;
    end
  end

  assign eq_o = out_q;

  `AVR_ASSERT_KNOWN(a_eq_known, eq_o)

endmodule
