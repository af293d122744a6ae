`include "avr_assert.svh"

module avr_cdr_lock #(
    parameter int unsigned PdSumWidth = 10,
    parameter int unsigned IntegWidth = 27
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         run_i,
    input  logic                         saturated_i,
    input  logic signed [PdSumWidth-1:0] pd_sum_i,
    input  logic signed [IntegWidth-1:0] integ_i,
    input  logic        [           3:0] window_log2_i,
    input  logic        [           7:0] threshold_i,
    output logic                         locked_o
);

  localparam int unsigned CountWidth = 15;
  localparam int unsigned SaturatedWidth = CountWidth + 1;
  localparam int unsigned BalanceWidth = 25;
  localparam int unsigned DriftWidth = IntegWidth + 1;
  localparam int unsigned DriftShift = 14;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SaturatedWidth-1:0] saturated_count_t;
  typedef logic signed [BalanceWidth-1:0] balance_t;
  typedef logic signed [DriftWidth-1:0] drift_t;

  count_t                            count_q;
  balance_t                          balance_q;
  saturated_count_t                  saturated_q;
  logic signed      [IntegWidth-1:0] reference_q;
  logic                              locked_q;

  // window end
  count_t                            window_last;
  logic                              window_end;
  balance_t                          balance_total;
  balance_t                          balance_limit;
  drift_t                            drift;
  drift_t                            drift_limit;
  logic                              balance_ok;
  logic                              drift_ok;
  saturated_count_t                  saturated_total;
  logic                              saturated_ok;

  assign window_last     = count_t'((32'd1 << window_log2_i) - 1);
  assign window_end      = count_q >= window_last;
  assign balance_total   = balance_q + balance_t'(pd_sum_i);
  assign balance_limit   = balance_t'({1'b0, threshold_i}) <<< window_log2_i;
  assign drift           = drift_t'(integ_i) - drift_t'(reference_q);
  assign drift_limit     = drift_t'({1'b0, threshold_i}) <<< DriftShift;

  assign balance_ok      = (balance_total <= balance_limit) && (balance_total >= -balance_limit);
  assign drift_ok        = (drift <= drift_limit) && (drift >= -drift_limit);

  // at most half of the window saturated
  assign saturated_total = saturated_q + saturated_count_t'(saturated_i);
  assign saturated_ok    = {saturated_total, 1'b0} <= ((SaturatedWidth + 1)'(1) << window_log2_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      balance_q   <= '0;
      saturated_q <= '0;
      reference_q <= '0;
      locked_q    <= 1'b0;
    end else if (!run_i) begin
      count_q     <= '0;
      balance_q   <= '0;
      saturated_q <= '0;
      reference_q <= integ_i;
      locked_q    <= 1'b0;
    end else if (window_end) begin
      count_q     <= '0;
      balance_q   <= '0;
      saturated_q <= '0;
      reference_q <= integ_i;
      locked_q    <= balance_ok && drift_ok && saturated_ok;
    end else begin
      count_q <= count_q + 1'b1;
      balance_q <= balance_total;
      saturated_q <= saturated_total;
    end
  end

  assign locked_o = locked_q;

  `AVR_ASSERT_KNOWN(a_locked_known, locked_q)
  `AVR_ASSERT(a_lock_needs_run, locked_q |-> $past(run_i))
  `AVR_COVER(c_lock_gained,
             run_i && window_end && !locked_q && balance_ok && drift_ok && saturated_ok)
  `AVR_COVER(c_lock_lost,
             run_i && window_end && locked_q && !(balance_ok && drift_ok && saturated_ok))

endmodule
