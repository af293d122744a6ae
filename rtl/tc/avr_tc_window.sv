`include "avr_assert.svh"

module avr_tc_window
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter int unsigned Early = 2 * WindowReach,
    parameter int unsigned Late  = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  block_sum_t   [    Early-1:0] early_i,
    input  block_sum_t   [     Late-1:0] late_i,
    input  logic         [GainWidth-1:0] gain_i,
    input  tap_gain_t    [SlopeTaps-1:0] tap_gain_i,
    input  slope_tap_t   [SlopeTaps-1:0] tap_i,
    output block_phase_t                 tau_o,
    output phase_tap_t   [SlopeTaps-1:0] phase_tap_o
);

  localparam int signed TauMax = 2 ** (BlockPhaseWidth - 1) - 1;
  localparam int signed TauMin = -(2 ** (BlockPhaseWidth - 1));
  localparam int signed PhaseHold = 2 ** PhaseHoldShift;
  localparam int unsigned HeldShift = PhaseHoldShift - PhaseTapShift;

  typedef logic signed [GainProductWidth-1:0] product_t;
  typedef logic signed [PhaseProductWidth-1:0] phase_product_t;

  // early part
  window_t early_d;
  window_t early_q;

  always_comb begin
    early_d = '0;
    for (int h = 0; h < Early; h++) begin
      early_d = early_d + window_t'(early_i[h]);
    end
  end

  // late part, gain, round and saturate
  window_t      window;
  product_t     product;
  product_t     rounded;
  block_phase_t tau_d;
  block_phase_t tau_q;

  always_comb begin
    window = early_q;
    for (int h = 0; h < Late; h++) begin
      window = window + window_t'(late_i[h]);
    end
    product = product_t'(window) * $signed({1'b0, gain_i});
    rounded = (product + product_t'(2 ** (TauShift - 1))) >>> TauShift;
    if (rounded > product_t'(TauMax)) begin
      tau_d = block_phase_t'(TauMax);
    end else if (rounded < product_t'(TauMin)) begin
      tau_d = block_phase_t'(TauMin);
    end else begin
      tau_d = block_phase_t'(rounded);
    end
  end

  // Phase times each tap. The window times the gain-tap product equals the phase times the
  // tap, and a phase held at a quarter UI gives 16 times the tap without a product.
  logic                       held_positive;
  logic                       held_negative;
  phase_tap_t [SlopeTaps-1:0] phase_tap_d;
  phase_tap_t [SlopeTaps-1:0] phase_tap_q;

  assign held_positive = product > product_t'(PhaseHold);
  assign held_negative = product < product_t'(-PhaseHold);

  always_comb begin
    for (int m = 0; m < SlopeTaps; m++) begin
      phase_product_t tap_product;
      phase_tap_t     held;

      tap_product = phase_product_t'(window) * phase_product_t'(tap_gain_i[m]);
      held = phase_tap_t'(tap_i[m]) <<< HeldShift;
      if (held_positive) begin
        phase_tap_d[m] = held;
      end else if (held_negative) begin
        phase_tap_d[m] = -held;
      end else begin
        phase_tap_d[m] = phase_tap_t'((tap_product + phase_product_t'(2 ** (PhaseTapShift - 1))) >>>
                                      PhaseTapShift);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q     <= '0;
      tau_q       <= '0;
      phase_tap_q <= '0;
    end else begin
      early_q     <= early_d;
      tau_q       <= tau_d;
      phase_tap_q <= phase_tap_d;
    end
  end

  assign tau_o       = tau_q;
  assign phase_tap_o = phase_tap_q;

  `AVR_ASSERT_KNOWN(a_tau_known, tau_o)
  `AVR_ASSERT_KNOWN(a_phase_tap_known, phase_tap_o)

endmodule
