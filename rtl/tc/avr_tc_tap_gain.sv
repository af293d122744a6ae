`include "avr_assert.svh"

module avr_tc_tap_gain
  import avr_pkg::*;
  import avr_tc_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [GainWidth-1:0] gain_i,
    input  slope_tap_t [SlopeTaps-1:0] slope_i,
    output tap_gain_t  [SlopeTaps-1:0] tap_gain_o,
    output slope_tap_t [SlopeTaps-1:0] tap_o
);

  // gain times each tap at control rate, with the taps it was formed from
  tap_gain_t  [SlopeTaps-1:0] tap_gain_d;
  tap_gain_t  [SlopeTaps-1:0] tap_gain_q;
  slope_tap_t [SlopeTaps-1:0] tap_q;

  always_comb begin
    for (int m = 0; m < SlopeTaps; m++) begin
      tap_gain_d[m] = tap_gain_t'($signed({1'b0, gain_i})) * tap_gain_t'(slope_i[m]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_gain_q <= '0;
      tap_q      <= '0;
    end else begin
      tap_gain_q <= tap_gain_d;
      tap_q      <= slope_i;
    end
  end

  assign tap_gain_o = tap_gain_q;
  assign tap_o      = tap_q;

  `AVR_ASSERT_KNOWN(a_tap_gain_known, tap_gain_o)

endmodule
