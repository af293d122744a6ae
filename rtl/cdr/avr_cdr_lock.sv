`include "avr_assert.svh"

module avr_cdr_lock #(
    parameter int unsigned Syms = 160,
    parameter int unsigned PdSumWidth = 10,
    parameter int unsigned IntegWidth = 27,
    parameter int unsigned EyeCountWidth = 8,
    parameter int unsigned EyeTotalWidth = 23,
    parameter int unsigned MagWidth = 17,
    parameter int unsigned MagTotalWidth = 32
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            run_i,
    input  logic                            restart_i,
    input  logic                            eye_arm_i,
    input  logic                            settle_i,
    input  logic                            saturated_i,
    input  logic                            wrap_up_i,
    input  logic                            wrap_down_i,
    input  logic signed [   PdSumWidth-1:0] pd_sum_i,
    input  logic        [EyeCountWidth-1:0] eye_count_i,
    input  logic        [     MagWidth-1:0] mag_i,
    input  logic signed [   IntegWidth-1:0] integ_i,
    input  logic        [              3:0] window_log2_i,
    input  logic        [              7:0] threshold_i,
    input  logic        [              3:0] lock_windows_i,
    input  logic        [              3:0] unlock_windows_i,
    input  logic        [              7:0] sat_max_i,
    input  logic        [              7:0] integ_limit_i,
    input  logic        [              7:0] wrap_min_i,
    input  logic        [              7:0] eye_limit_i,
    input  logic        [              2:0] mag_margin_i,
    input  logic        [              2:0] mag_rise_i,
    input  logic        [              2:0] mag_creep_i,
    input  logic                            mag_enable_i,
    input  logic                            rotation_i,
    input  logic                            decided_i,
    output logic                            phase_lock_o,
    output logic                            eye_lock_o,
    output logic        [EyeTotalWidth-1:0] eye_total_o,
    output logic        [MagTotalWidth-1:0] mag_total_o,
    output logic        [MagTotalWidth-1:0] mag_floor_o
);

  localparam int unsigned CycleWidth = 15;
  localparam int unsigned SaturatedWidth = CycleWidth + 1;
  localparam int unsigned BalanceWidth = 25;
  localparam int unsigned WrapWidth = 11;
  localparam int unsigned DriftWidth = IntegWidth + 1;
  localparam int unsigned DriftShift = 14;
  localparam int unsigned LimitShift = 16;
  localparam int unsigned WrapShift = 14;
  localparam int unsigned ShareShift = 10;
  localparam int unsigned ShareWidth = EyeTotalWidth + ShareShift;
  localparam int unsigned RunWidth = 4;

  typedef logic [CycleWidth-1:0] cycle_t;
  typedef logic [SaturatedWidth-1:0] saturated_count_t;
  typedef logic signed [BalanceWidth-1:0] balance_t;
  typedef logic signed [WrapWidth-1:0] wrap_t;
  typedef logic signed [DriftWidth-1:0] drift_t;
  typedef logic [EyeTotalWidth-1:0] eye_total_t;
  typedef logic [ShareWidth-1:0] share_t;
  typedef logic [RunWidth-1:0] run_count_t;
  typedef logic [MagTotalWidth-1:0] mag_total_t;
  typedef logic [MagTotalWidth:0] mag_limit_t;

  cycle_t                            cycle_q;
  balance_t                          balance_q;
  saturated_count_t                  saturated_q;
  wrap_t                             wraps_q;
  eye_total_t                        eye_q;
  logic signed      [IntegWidth-1:0] reference_q;
  run_count_t                        phase_pass_q;
  run_count_t                        phase_fail_q;
  run_count_t                        eye_pass_q;
  run_count_t                        eye_fail_q;
  logic                              phase_lock_q;
  logic                              eye_lock_q;
  eye_total_t                        eye_total_q;
  mag_total_t                        mag_sum_q;
  mag_total_t                        mag_last_q;
  logic                              mag_last_valid_q;
  mag_total_t                        mag_earlier_q;
  logic                              mag_earlier_valid_q;
  mag_total_t                        floor_q;
  logic                              floor_valid_q;
  logic                              settle_seen_q;
  mag_total_t                        mag_total_q;

  // window sums including this cycle
  cycle_t                            window_last;
  logic                              window_end;
  balance_t                          balance_total;
  saturated_count_t                  saturated_total;
  wrap_t                             wraps_total;
  eye_total_t                        eye_totals;

  assign window_last = cycle_t'((32'd1 << window_log2_i) - 1);
  assign window_end = cycle_q >= window_last;
  assign balance_total = balance_q + balance_t'(pd_sum_i);
  assign saturated_total = saturated_q + saturated_count_t'(saturated_i);
  assign wraps_total = wraps_q + (wrap_up_i ? wrap_t'(1) : '0) - (wrap_down_i ? wrap_t'(1) : '0);
  assign eye_totals = eye_q + eye_total_t'(eye_count_i);

  // magnitude sum, each cycle's magnitude capped at twice the floor's mean
  mag_limit_t                mag_cap;
  logic                      mag_capped;
  logic       [MagWidth-1:0] mag_taken;
  mag_total_t                mag_totals;
  logic                      settle_seen;

  assign mag_cap = {floor_q, 1'b0} >> window_log2_i;
  assign mag_capped = floor_valid_q && (mag_limit_t'(mag_i) > mag_cap);
  assign mag_taken = mag_capped ? MagWidth'(mag_cap) : mag_i;
  assign mag_totals = mag_sum_q + mag_total_t'(mag_taken);
  assign settle_seen = settle_seen_q || settle_i;

  // phase lock tests
  balance_t balance_limit;
  drift_t   drift;
  drift_t   drift_limit;
  drift_t   integ_magnitude;
  drift_t   integ_limit;
  drift_t   wrap_limit;
  logic     balance_ok;
  logic     drift_ok;
  logic     saturated_ok;
  logic     integ_ok;
  logic     wraps_ok;
  logic     phase_pass;

  assign balance_limit = balance_t'({1'b0, threshold_i}) <<< window_log2_i;
  assign drift = drift_t'(integ_i) - drift_t'(reference_q);
  assign drift_limit = drift_t'({1'b0, threshold_i}) <<< DriftShift;
  assign integ_magnitude = integ_i[IntegWidth-1] ? -drift_t'(integ_i) : drift_t'(integ_i);
  assign integ_limit = drift_t'({1'b0, integ_limit_i}) <<< LimitShift;
  assign wrap_limit = drift_t'({1'b0, wrap_min_i}) <<< WrapShift;

  assign balance_ok = (balance_total <= balance_limit) && (balance_total >= -balance_limit);
  assign drift_ok = (drift <= drift_limit) && (drift >= -drift_limit);
  assign saturated_ok = saturated_total <= saturated_count_t'(sat_max_i);
  assign integ_ok = integ_magnitude <= integ_limit;
  assign wraps_ok = !((drift_t'(integ_i) > wrap_limit) && (wraps_total < 0))
      && !((drift_t'(integ_i) < -wrap_limit) && (wraps_total > 0));

  // magnitude term against the floor and the smaller of the last two windows
  mag_total_t rise_base;
  mag_limit_t floor_limit;
  mag_limit_t rise_limit;
  mag_limit_t creep_limit;
  logic       floor_ok;
  logic       rise_ok;
  logic       mag_pass;
  mag_total_t floor_next;

  assign floor_limit = mag_limit_t'(floor_q) + (mag_limit_t'(floor_q) >> mag_margin_i);
  assign rise_base = (mag_earlier_valid_q && (mag_earlier_q < mag_last_q)) ? mag_earlier_q : mag_last_q;
  assign rise_limit = mag_limit_t'(rise_base) + (mag_limit_t'(rise_base) >> mag_rise_i);
  assign creep_limit = mag_limit_t'(floor_q) + (mag_limit_t'(floor_q) >> mag_creep_i);
  assign floor_ok = !floor_valid_q || (mag_limit_t'(mag_totals) <= floor_limit);
  assign rise_ok = !mag_last_valid_q || (mag_limit_t'(mag_totals) <= rise_limit);
  // the error scale moves while settle_i is set, so such a window passes and restarts the floor
  assign mag_pass = !mag_enable_i || settle_seen || (floor_ok && rise_ok);
  assign floor_next = (!floor_valid_q || settle_seen || (mag_limit_t'(mag_totals) <= creep_limit))
      ? mag_totals : mag_total_t'(creep_limit);

  assign phase_pass = balance_ok && drift_ok && saturated_ok && integ_ok && wraps_ok && mag_pass;

  // eye share, in 1/1024 of the window's symbols
  share_t eye_share;
  share_t eye_share_limit;
  logic   eye_pass;

  assign eye_share = share_t'(eye_totals) << ShareShift;
  assign eye_share_limit = (share_t'(eye_limit_i) * share_t'(Syms)) << window_log2_i;
  assign eye_pass = phase_pass && (eye_share <= eye_share_limit);

  // flag updates at the window end
  run_count_t phase_pass_next;
  run_count_t phase_fail_next;
  logic       phase_lock_next;
  run_count_t eye_pass_next;
  run_count_t eye_fail_next;
  logic       eye_lock_next;

  always_comb begin
    phase_pass_next = '0;
    phase_fail_next = '0;
    phase_lock_next = phase_lock_q;
    if (phase_pass) begin
      phase_pass_next = (phase_pass_q == '1) ? phase_pass_q : phase_pass_q + 1'b1;
      if (phase_pass_next >= lock_windows_i) begin
        phase_lock_next = 1'b1;
      end
    end else begin
      phase_fail_next = (phase_fail_q == '1) ? phase_fail_q : phase_fail_q + 1'b1;
      if (phase_fail_next >= unlock_windows_i) begin
        phase_lock_next = 1'b0;
      end
    end
    // passing windows still count while the phase rotates, so lock follows the span that ends it
    if (rotation_i || !decided_i || !mag_pass) begin
      phase_lock_next = 1'b0;
    end

    eye_pass_next = '0;
    eye_fail_next = '0;
    eye_lock_next = eye_lock_q;
    if (eye_pass) begin
      eye_pass_next = (eye_pass_q == '1) ? eye_pass_q : eye_pass_q + 1'b1;
      if (eye_pass_next >= lock_windows_i) begin
        eye_lock_next = 1'b1;
      end
    end else begin
      eye_fail_next = (eye_fail_q == '1) ? eye_fail_q : eye_fail_q + 1'b1;
      if (eye_fail_next >= unlock_windows_i) begin
        eye_lock_next = 1'b0;
      end
    end
    if (!eye_arm_i) begin
      eye_pass_next = '0;
      eye_fail_next = '0;
      eye_lock_next = 1'b0;
    end
    if (!phase_lock_next) begin
      eye_lock_next = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q      <= '0;
      balance_q    <= '0;
      saturated_q  <= '0;
      wraps_q      <= '0;
      eye_q        <= '0;
      reference_q  <= '0;
      phase_pass_q <= '0;
      phase_fail_q <= '0;
      eye_pass_q   <= '0;
      eye_fail_q   <= '0;
      phase_lock_q <= 1'b0;
      eye_lock_q   <= 1'b0;
    end else if (!run_i || restart_i) begin
      cycle_q      <= '0;
      balance_q    <= '0;
      saturated_q  <= '0;
      wraps_q      <= '0;
      eye_q        <= '0;
      reference_q  <= restart_i ? '0 : integ_i;
      phase_pass_q <= '0;
      phase_fail_q <= '0;
      eye_pass_q   <= '0;
      eye_fail_q   <= '0;
      phase_lock_q <= 1'b0;
      eye_lock_q   <= 1'b0;
    end else if (window_end) begin
      cycle_q      <= '0;
      balance_q    <= '0;
      saturated_q  <= '0;
      wraps_q      <= '0;
      eye_q        <= '0;
      reference_q  <= integ_i;
      phase_pass_q <= phase_pass_next;
      phase_fail_q <= phase_fail_next;
      eye_pass_q   <= eye_pass_next;
      eye_fail_q   <= eye_fail_next;
      phase_lock_q <= phase_lock_next;
      eye_lock_q   <= eye_lock_next;
    end else begin
      cycle_q     <= cycle_q + 1'b1;
      balance_q   <= balance_total;
      saturated_q <= saturated_total;
      wraps_q     <= wraps_total;
      eye_q       <= eye_totals;
      if (rotation_i) begin
        phase_lock_q <= 1'b0;
        eye_lock_q   <= 1'b0;
      end
      if (!eye_arm_i) begin
        eye_pass_q <= '0;
        eye_fail_q <= '0;
        eye_lock_q <= 1'b0;
      end
    end
  end

  // eye count of the last completed window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eye_total_q <= '0;
    end else if (run_i && !restart_i && window_end) begin
      eye_total_q <= eye_totals;
    end
  end

  // magnitude sums, last window and floor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_sum_q           <= '0;
      mag_last_q          <= '0;
      mag_last_valid_q    <= 1'b0;
      mag_earlier_q       <= '0;
      mag_earlier_valid_q <= 1'b0;
      floor_q             <= '0;
      floor_valid_q       <= 1'b0;
      settle_seen_q       <= 1'b0;
    end else if (!run_i || restart_i) begin
      mag_sum_q           <= '0;
      mag_last_q          <= '0;
      mag_last_valid_q    <= 1'b0;
      mag_earlier_q       <= '0;
      mag_earlier_valid_q <= 1'b0;
      floor_q             <= '0;
      floor_valid_q       <= 1'b0;
      settle_seen_q       <= 1'b0;
    end else if (window_end) begin
      mag_sum_q           <= '0;
      mag_last_q          <= mag_totals;
      mag_last_valid_q    <= 1'b1;
      mag_earlier_q       <= mag_last_q;
      mag_earlier_valid_q <= mag_last_valid_q && !settle_seen;
      floor_q             <= floor_next;
      floor_valid_q       <= floor_next != '0;
      settle_seen_q       <= 1'b0;
    end else begin
      mag_sum_q     <= mag_totals;
      settle_seen_q <= settle_seen;
    end
  end

  // magnitude sum of the last completed window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_total_q <= '0;
    end else if (run_i && !restart_i && window_end) begin
      mag_total_q <= mag_totals;
    end
  end

  assign phase_lock_o = phase_lock_q;
  assign eye_lock_o   = eye_lock_q;
  assign eye_total_o  = eye_total_q;
  assign mag_total_o  = mag_total_q;
  assign mag_floor_o  = floor_q;

  `AVR_ASSERT_KNOWN(a_lock_known, {phase_lock_q, eye_lock_q})
  `AVR_ASSERT(a_lock_needs_run, phase_lock_q |-> $past(run_i))
  `AVR_ASSERT(a_eye_needs_phase, eye_lock_q |-> phase_lock_q)
  `AVR_ASSERT(a_eye_needs_arm, eye_lock_q |-> $past(eye_arm_i))
  `AVR_ASSERT(a_lock_needs_steady_rotation,
              $past(run_i && !restart_i && window_end && (rotation_i || !decided_i))
              |-> !phase_lock_q)
  `AVR_ASSERT(a_lock_needs_magnitude, $past(run_i && !restart_i && window_end && !mag_pass)
                                      |-> !phase_lock_q)
  `AVR_ASSERT(a_rotation_clears_lock, $past(rotation_i) |-> !phase_lock_q)
  `AVR_ASSERT(a_floor_below_last, floor_valid_q |-> (mag_last_valid_q && (floor_q <= mag_last_q)))
  `AVR_ASSERT(a_earlier_needs_last, mag_earlier_valid_q |-> mag_last_valid_q)
  `AVR_COVER(c_phase_lock_gained, run_i && window_end && !phase_lock_q && phase_lock_next)
  `AVR_COVER(c_phase_lock_lost, run_i && window_end && phase_lock_q && !phase_lock_next)
  `AVR_COVER(c_wrap_judged, run_i && window_end && !wraps_ok)
  `AVR_COVER(c_lock_lost_to_rotation,
             run_i && !restart_i && !window_end && phase_lock_q && rotation_i)
  `AVR_COVER(c_pass_counted_in_rotation,
             run_i && !restart_i && window_end && phase_pass && rotation_i)
  `AVR_COVER(c_phase_lock_cleared, phase_lock_q && (!run_i || restart_i))
  `AVR_COVER(c_eye_lock_gained, run_i && !restart_i && window_end && !eye_lock_q && eye_lock_next)
  `AVR_COVER(
      c_eye_lock_lost,
      run_i && !restart_i && window_end && eye_lock_q && eye_arm_i && phase_lock_next && !eye_lock_next)
  `AVR_COVER(c_eye_lock_lost_with_phase,
             run_i && !restart_i && window_end && eye_lock_q && !phase_lock_next)
  `AVR_COVER(c_eye_lock_disarmed, run_i && !restart_i && eye_lock_q && !eye_arm_i)
  `AVR_COVER(
      c_lock_lost_to_magnitude,
      run_i && !restart_i && window_end && phase_lock_q && !mag_pass && !rotation_i && decided_i)
  `AVR_COVER(c_mag_capped, run_i && !restart_i && mag_capped)

endmodule
