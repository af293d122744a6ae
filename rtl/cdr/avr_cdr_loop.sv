`include "avr_assert.svh"

module avr_cdr_loop
  import avr_pkg::*;
#(
    parameter int unsigned     PdSumWidth = 10,
    parameter int unsigned     FracBits   = 24,
    parameter int unsigned     IntegWidth = 27,
    parameter int unsigned     GainShift  = 1,
    parameter longint unsigned IntegMax   = 64'd51539608
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         dp_rst_ni,
    input  logic signed [PdSumWidth-1:0] pd_sum_i,
    input  logic                         enable_i,
    input  logic                         hold_i,
    input  logic                         step_up_i,
    input  logic                         step_down_i,
    input  logic        [           4:0] kp_shift_i,
    input  logic        [           4:0] ki_shift_i,
    input  logic                         fd_up_i,
    input  logic                         fd_down_i,
    input  logic        [           4:0] fd_step_shift_i,
    input  logic                         ki_lowered_i,
    input  logic        [           1:0] ki_extra_i,
    input  logic                         settle_i,
    input  logic                         restart_i,
    output code_t                        code_o,
    output logic signed [  FracBits+1:0] offset_o,
    output logic signed [IntegWidth-1:0] integ_o,
    output logic                         run_o,
    output logic                         saturated_o,
    output logic                         wrap_up_o,
    output logic                         wrap_down_o
);

  localparam int unsigned PhaseOffsetWidth = FracBits + 2;
  localparam int unsigned SumWidth = PdSumWidth + FracBits + 2;

  typedef logic signed [PhaseOffsetWidth-1:0] phase_offset_t;
  typedef logic signed [IntegWidth-1:0] integ_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  localparam sum_t OneStep = sum_t'(1) <<< FracBits;
  localparam sum_t HalfStep = sum_t'(1) <<< (FracBits - 1);
  localparam sum_t OffsetLimit = OneStep + HalfStep;
  localparam sum_t IntegLimit = sum_t'(IntegMax);

  // loop state
  code_t         code_q;
  code_t         code_d;
  phase_offset_t offset_q;
  phase_offset_t offset_d;
  integ_t        integ_q;
  integ_t        integ_d;

  // modes
  logic          run;
  logic          manual;
  logic          step_up_cmd;
  logic          step_down_cmd;

  assign run           = dp_rst_ni && enable_i && !hold_i;
  assign manual        = dp_rst_ni && enable_i && hold_i;
  assign step_up_cmd   = step_up_i && !step_down_i;
  assign step_down_cmd = step_down_i && !step_up_i;

  // slew step toward the phase
  logic slew_up;
  logic slew_down;
  sum_t slew;

  assign slew_up   = sum_t'(offset_q) > HalfStep;
  assign slew_down = sum_t'(offset_q) < -HalfStep;

  always_comb begin
    slew = '0;
    if (slew_up) begin
      slew = OneStep;
    end else if (slew_down) begin
      slew = -OneStep;
    end
  end

  // proportional and integral paths
  sum_t scaled;
  sum_t prop;
  sum_t fd_step;
  sum_t incr;
  sum_t raw;
  sum_t integ_sum;
  logic saturated_high;
  logic saturated_low;
  logic saturated;

  // gains per 80 symbols in both builds
  assign scaled = (sum_t'(pd_sum_i) <<< FracBits) >>> GainShift;
  assign prop   = scaled >>> kp_shift_i;
  // weaker integral path during acquisition
  logic [5:0] ki_total;

  assign ki_total = {1'b0, ki_shift_i} + (ki_lowered_i ? {4'd0, ki_extra_i} : 6'd0);
  assign fd_step  = OneStep >>> fd_step_shift_i;

  always_comb begin
    // a signed zero, or the conditional turns the shift logical
    incr = settle_i ? sum_t'(0) : scaled >>> ki_total;
    if (fd_up_i) begin
      incr = incr + fd_step;
    end else if (fd_down_i) begin
      incr = incr - fd_step;
    end
  end
  assign raw = sum_t'(offset_q) - slew + prop + sum_t'(integ_q);
  assign integ_sum = sum_t'(integ_q) + incr;

  assign saturated_high = raw > OffsetLimit;
  assign saturated_low = raw < -OffsetLimit;
  assign saturated = saturated_high || saturated_low;

  // offset clamp keeps the phase within half a step of the next code
  always_comb begin
    if (saturated_high) begin
      offset_d = phase_offset_t'(OffsetLimit);
    end else if (saturated_low) begin
      offset_d = phase_offset_t'(-OffsetLimit);
    end else begin
      offset_d = phase_offset_t'(raw);
    end
  end

  // integrator holds while the limiter is saturated
  always_comb begin
    if (saturated) begin
      integ_d = integ_q;
    end else if (integ_sum > IntegLimit) begin
      integ_d = integ_t'(IntegLimit);
    end else if (integ_sum < -IntegLimit) begin
      integ_d = integ_t'(-IntegLimit);
    end else begin
      integ_d = integ_t'(integ_sum);
    end
  end

  // code
  always_comb begin
    code_d = code_q;
    if (run) begin
      if (slew_up) begin
        code_d = code_q + 1'b1;
      end else if (slew_down) begin
        code_d = code_q - 1'b1;
      end
    end else if (manual) begin
      if (step_up_cmd) begin
        code_d = code_q + 1'b1;
      end else if (step_down_cmd) begin
        code_d = code_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
    end else begin
      code_q <= code_d;
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      offset_q <= '0;
      integ_q  <= '0;
    end else begin
      if (run) begin
        offset_q <= offset_d;
      end
      // a restart drops the integrator, so acquisition never starts from a lost lock's frequency
      if (restart_i) begin
        integ_q <= '0;
      end else if (run) begin
        integ_q <= integ_d;
      end
    end
  end

  assign code_o   = code_q;
  assign offset_o = offset_q;
  assign integ_o  = integ_q;
  assign run_o    = run;
  assign saturated_o = run && saturated;
  assign wrap_up_o = run && slew_up && (code_q == '1);
  assign wrap_down_o = run && slew_down && (code_q == '0);

  // invariants
  `AVR_ASSERT_KNOWN(a_code_known, code_q)
  `AVR_ASSERT(a_code_slew, (code_q == $past(code_q)) || (code_q == code_t'($past(code_q)
              + 1'b1)) || (code_q == code_t'($past(code_q) - 1'b1)))
  `AVR_ASSERT(a_code_up_toward_phase,
              (code_q == code_t'($past(code_q) + 1'b1)) |-> $past
              (run ? (sum_t'(offset_q) > HalfStep) : (manual && step_up_cmd)))
  `AVR_ASSERT(a_code_down_toward_phase,
              (code_q == code_t'($past(code_q) - 1'b1)) |-> $past
              (run ? (sum_t'(offset_q) < -HalfStep) : (manual && step_down_cmd)))
  `AVR_ASSERT(a_code_needs_enable, (code_q != $past(code_q)) |-> $past(dp_rst_ni && enable_i))
  `AVR_ASSERT(a_offset_range,
              (sum_t'(offset_q) <= OffsetLimit) && (sum_t'(offset_q) >= -OffsetLimit), clk_i,
              dp_rst_ni)
  `AVR_ASSERT(a_next_code_near,
              ((sum_t'(offset_q) - slew) <= HalfStep) && ((sum_t'(offset_q) - slew) >= -HalfStep),
              clk_i, dp_rst_ni)
  `AVR_ASSERT(a_integ_holds_saturated, $past(run && saturated && !restart_i) |-> (integ_q == $past
                                       (integ_q)), clk_i, dp_rst_ni)
  `AVR_ASSERT(a_restart_clears_integ, $past(restart_i) |-> (integ_q == '0), clk_i, dp_rst_ni)
  `AVR_ASSERT(a_integ_range, (sum_t'(integ_q) <= IntegLimit) && (sum_t'(integ_q) >= -IntegLimit),
              clk_i, dp_rst_ni)
  `AVR_ASSERT(a_held_when_open, $past(!run) |-> (offset_q == $past(offset_q)), clk_i, dp_rst_ni)
  `AVR_ASSERT(a_integ_held_when_open, $past(!run && !restart_i) |-> (integ_q == $past(integ_q)),
              clk_i, dp_rst_ni)
  `AVR_COVER(c_saturated_high, run && saturated_high)
  `AVR_COVER(c_saturated_low, run && saturated_low)
  `AVR_COVER(c_integ_clamp, run && (integ_sum > IntegLimit))
  `AVR_COVER(c_step_command, manual && (step_up_cmd || step_down_cmd))
  `AVR_COVER(c_settle_holds_integral, run && settle_i && (pd_sum_i != '0))
  `AVR_COVER(c_wrap_up, (code_q == 6'd63) && (code_d == 6'd0))
  `AVR_COVER(c_wrap_down, (code_q == 6'd0) && (code_d == 6'd63))

endmodule
