`include "avr_assert.svh"

module avr_tc_window
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter int unsigned Early = 2 * WindowReach,
    parameter int unsigned Late  = 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  block_sum_t [    Early-1:0] early_i,
    input  block_sum_t [     Late-1:0] late_i,
    input  logic       [GainWidth-1:0] gain_i,
    output tau_t                       tau_o
);

  localparam int signed TauMax = 2 ** (TauWidth - 1) - 1;
  localparam int signed TauMin = -(2 ** (TauWidth - 1));

  typedef logic signed [GainProductWidth-1:0] product_t;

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
  window_t  window;
  product_t product;
  product_t rounded;
  tau_t     tau_d;
  tau_t     tau_q;

  always_comb begin
    window = early_q;
    for (int h = 0; h < Late; h++) begin
      window = window + window_t'(late_i[h]);
    end
    product = product_t'(window) * $signed({1'b0, gain_i});
    rounded = (product + product_t'(2 ** (TauShift - 1))) >>> TauShift;
    if (rounded > product_t'(TauMax)) begin
      tau_d = tau_t'(TauMax);
    end else if (rounded < product_t'(TauMin)) begin
      tau_d = tau_t'(TauMin);
    end else begin
      tau_d = tau_t'(rounded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
      tau_q   <= '0;
    end else begin
      early_q <= early_d;
      tau_q   <= tau_d;
    end
  end

  assign tau_o = tau_q;

  `AVR_ASSERT_KNOWN(a_tau_known, tau_o)

endmodule
