`include "avr_assert.svh"

module avr_cdr
  import avr_pkg::*;
  import avr_cdr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    dp_rst_ni,
    input  logic                                    enable_i,
    input  logic                                    restart_i,
    input  logic                                    eye_arm_i,
    input  logic                                    settle_i,
    input  logic                                    step_up_i,
    input  logic                                    step_down_i,
    input  slice_t       [syms_per_word(BUILD)-1:0] slice_i,
    input  slice_error_t [syms_per_word(BUILD)-1:0] error_i,
    input  sample_t      [syms_per_word(BUILD)-1:0] eye_sample_i,
    input  target_t                                 target_i,
    input  reg_req_t                                reg_req_i,
    output reg_rsp_t                                reg_rsp_o,
    output code_t                                   code_o,
    output logic                                    loop_closed_o,
    output logic                                    phase_lock_o,
    output logic                                    eye_lock_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned PdSumWidth = $clog2(3 * Syms + 1) + 1;
  localparam int unsigned MagWidth = 17;
  localparam int unsigned EyeCountWidth = 8;
  localparam int unsigned FracBits = 24;
  localparam int unsigned PhaseOffsetWidth = FracBits + 2;
  localparam int unsigned IntegWidth = 27;
  localparam int unsigned PhaseWidth = CodeWidth + FracBits;
  localparam int unsigned GainShift = (BUILD == BUILD_LARGE) ? 1 : 0;

  // 300 ppm is 0.0003 N 64 steps per cycle, rounded up
  localparam longint unsigned IntegMax =
      (longint'(Syms) * 3 * (longint'(1) << (FracBits + CodeWidth)) + 9999) / 10000;

  // registers
  cdr_settings_t settings;
  cdr_state_t    state;

  avr_cdr_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .reg_req_i (reg_req_i),
      .reg_rsp_o (reg_rsp_o),
      .state_i   (state),
      .settings_o(settings)
  );

  // phase detector
  logic signed [PdSumWidth-1:0] pd_sum;

  avr_cdr_pd #(
      .Syms    (Syms),
      .SumWidth(PdSumWidth)
  ) u_pd (
      .clk_i  (clk_i),
      .rst_ni (dp_rst_ni),
      .slice_i(slice_i),
      .sum_o  (pd_sum)
  );

  // error magnitude, and eye count of the corrected word
  logic [     MagWidth-1:0] mag;
  logic [EyeCountWidth-1:0] eye_count;

  avr_cdr_error #(
      .Syms      (Syms),
      .MagWidth  (MagWidth),
      .CountWidth(EyeCountWidth),
      .EyeDelay  (timing_corr_latency(BUILD) - 1)
  ) u_error (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_ni),
      .error_i     (error_i),
      .slice_i     (slice_i),
      .eye_sample_i(eye_sample_i),
      .target_i    (target_i),
      .fraction_i  (settings.eye_fraction),
      .mag_o       (mag),
      .eye_count_o (eye_count)
  );

  // loop filter and code
  code_t                              code;
  logic signed [PhaseOffsetWidth-1:0] offset;
  logic signed [      IntegWidth-1:0] integ;
  logic                               run;
  logic                               saturated;
  logic                               wrap_up;
  logic                               wrap_down;
  logic                               fd_up;
  logic                               fd_down;
  logic                               acquire;
  logic                               ki_lowered;
  logic                               phase_lock;

  avr_cdr_loop #(
      .PdSumWidth(PdSumWidth),
      .FracBits  (FracBits),
      .IntegWidth(IntegWidth),
      .GainShift (GainShift),
      .IntegMax  (IntegMax)
  ) u_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_rst_ni      (dp_rst_ni),
      .pd_sum_i       (pd_sum),
      .enable_i       (enable_i),
      .hold_i         (settings.hold),
      .step_up_i      (step_up_i),
      .step_down_i    (step_down_i),
      .kp_shift_i     (settings.kp_shift),
      .ki_shift_i     (settings.ki_shift),
      .fd_up_i        (fd_up),
      .fd_down_i      (fd_down),
      .fd_step_shift_i(settings.fd_step_shift),
      .ki_lowered_i   (ki_lowered),
      .ki_extra_i     (settings.fd_ki_extra),
      .settle_i       (settle_i),
      .restart_i      (restart_i),
      .code_o         (code),
      .offset_o       (offset),
      .integ_o        (integ),
      .run_o          (run),
      .saturated_o    (saturated),
      .wrap_up_o      (wrap_up),
      .wrap_down_o    (wrap_down)
  );

  // rotational detector
  logic                           rotation;
  logic                           rotation_decided;
  logic        [FdCountWidth-1:0] fd_count;
  logic signed [            31:0] rotation_sum;

  avr_cdr_rotation #(
      .PdSumWidth(PdSumWidth),
      .MagWidth  (MagWidth),
      .CountWidth(FdCountWidth)
  ) u_rotation (
      .clk_i          (clk_i),
      .rst_ni         (dp_rst_ni),
      .clear_i        (!run || restart_i),
      .restart_i      (restart_i),
      .settle_i       (settle_i),
      .pd_sum_i       (pd_sum),
      .mag_i          (mag),
      .half_log2_i    (settings.half_log2),
      .fast_log2_i    (settings.fast_log2),
      .rotation_log2_i(settings.rotation_log2),
      .fd_enable_i    (settings.fd_enable),
      .fast_dead_i    (settings.fast_dead),
      .rotation_dead_i(settings.rotation_dead),
      .step_up_o      (fd_up),
      .step_down_o    (fd_down),
      .rotation_o     (rotation),
      .decided_o      (rotation_decided),
      .count_o        (fd_count),
      .sum_o          (rotation_sum)
  );

  // the integral gain stays lowered until phase lock, and again while the phase rotates
  assign acquire    = run && settings.fd_enable && rotation && !restart_i;
  assign ki_lowered = settings.fd_enable && (rotation || !phase_lock);

  // lock detector
  logic                     eye_lock;
  logic [EyeTotalWidth-1:0] eye_total;
  logic [MagTotalWidth-1:0] mag_total;
  logic [MagTotalWidth-1:0] mag_floor;

  avr_cdr_lock #(
      .Syms         (Syms),
      .PdSumWidth   (PdSumWidth),
      .IntegWidth   (IntegWidth),
      .EyeCountWidth(EyeCountWidth),
      .EyeTotalWidth(EyeTotalWidth),
      .MagWidth     (MagWidth),
      .MagTotalWidth(MagTotalWidth)
  ) u_lock (
      .clk_i           (clk_i),
      .rst_ni          (dp_rst_ni),
      .run_i           (run),
      .restart_i       (restart_i),
      .eye_arm_i       (eye_arm_i),
      .settle_i        (settle_i),
      .saturated_i     (saturated),
      .wrap_up_i       (wrap_up),
      .wrap_down_i     (wrap_down),
      .pd_sum_i        (pd_sum),
      .eye_count_i     (eye_count),
      .mag_i           (mag),
      .integ_i         (integ),
      .window_log2_i   (settings.window_log2),
      .threshold_i     (settings.threshold),
      .lock_windows_i  (settings.lock_windows),
      .unlock_windows_i(settings.unlock_windows),
      .sat_max_i       (settings.sat_max),
      .integ_limit_i   (settings.integ_limit),
      .wrap_min_i      (settings.wrap_min),
      .eye_limit_i     (settings.eye_limit),
      .mag_margin_i    (settings.mag_margin),
      .mag_rise_i      (settings.mag_rise),
      .mag_creep_i     (settings.mag_creep),
      .mag_enable_i    (settings.mag_enable),
      .rotation_i      (rotation),
      .decided_i       (rotation_decided),
      .phase_lock_o    (phase_lock),
      .eye_lock_o      (eye_lock),
      .eye_total_o     (eye_total),
      .mag_total_o     (mag_total),
      .mag_floor_o     (mag_floor)
  );

  // status
  logic [PhaseWidth-1:0] phase;

  assign phase              = {code, FracBits'(0)} + PhaseWidth'(offset);

  assign state.code         = code;
  assign state.phase_lock   = phase_lock;
  assign state.eye_lock     = eye_lock;
  assign state.acquire      = acquire;
  assign state.rotation     = rotation;
  assign state.integ        = 32'(integ);
  assign state.phase        = 32'(phase);
  assign state.eye_count    = eye_total;
  assign state.fd_count     = fd_count;
  assign state.rotation_sum = rotation_sum;
  assign state.mag_total    = mag_total;
  assign state.mag_floor    = mag_floor;

  assign code_o             = code;
  assign loop_closed_o      = run;
  assign phase_lock_o       = phase_lock;
  assign eye_lock_o         = eye_lock;

  `AVR_ASSERT_KNOWN(a_code_known, code_o)
  `AVR_ASSERT_KNOWN(a_state_known, state, clk_i, dp_rst_ni)
  `AVR_ASSERT(a_step_needs_rotation, (fd_up || fd_down) |-> $past(rotation && settings.fd_enable),
              clk_i, dp_rst_ni)
  `AVR_ASSERT(a_lock_needs_decided, phase_lock |-> rotation_decided, clk_i, dp_rst_ni)

endmodule
