`include "avr_assert.svh"

module avr_cdr
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   dp_rst_ni,
    input  slice_t      [syms_per_word(BUILD)-1:0] slice_i,
    input  cdr_cfg_t                               cfg_i,
    output code_t                                  code_o,
    output cdr_status_t                            status_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned PdSumWidth = $clog2(3 * Syms + 1) + 1;
  localparam int unsigned FracBits = 24;
  localparam int unsigned PhaseOffsetWidth = FracBits + 2;
  localparam int unsigned IntegWidth = 27;
  localparam int unsigned PhaseWidth = CodeWidth + FracBits;
  localparam int unsigned GainShift = (BUILD == BUILD_LARGE) ? 1 : 0;

  // 300 ppm is 0.0003 N 64 steps per cycle, rounded up
  localparam longint unsigned IntegMax =
      (longint'(Syms) * 3 * (longint'(1) << (FracBits + CodeWidth)) + 9999) / 10000;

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

  // loop filter and code
  code_t                              code;
  logic signed [PhaseOffsetWidth-1:0] offset;
  logic signed [      IntegWidth-1:0] integ;
  logic                               run;
  logic                               saturated;

  avr_cdr_loop #(
      .PdSumWidth(PdSumWidth),
      .FracBits  (FracBits),
      .IntegWidth(IntegWidth),
      .GainShift (GainShift),
      .IntegMax  (IntegMax)
  ) u_loop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dp_rst_ni  (dp_rst_ni),
      .pd_sum_i   (pd_sum),
      .enable_i   (cfg_i.enable),
      .hold_i     (cfg_i.hold),
      .step_up_i  (cfg_i.step_up),
      .step_down_i(cfg_i.step_down),
      .kp_shift_i (cfg_i.kp_shift),
      .ki_shift_i (cfg_i.ki_shift),
      .code_o     (code),
      .offset_o   (offset),
      .integ_o    (integ),
      .run_o      (run),
      .saturated_o(saturated)
  );

  // lock detector
  logic locked;

  avr_cdr_lock #(
      .PdSumWidth(PdSumWidth),
      .IntegWidth(IntegWidth)
  ) u_lock (
      .clk_i        (clk_i),
      .rst_ni       (dp_rst_ni),
      .run_i        (run),
      .saturated_i  (saturated),
      .pd_sum_i     (pd_sum),
      .integ_i      (integ),
      .window_log2_i(cfg_i.lock_window_log2),
      .threshold_i  (cfg_i.lock_threshold),
      .locked_o     (locked)
  );

  // status
  logic [PhaseWidth-1:0] phase;

  assign phase           = {code, FracBits'(0)} + PhaseWidth'(offset);

  assign code_o          = code;
  assign status_o.code   = code;
  assign status_o.locked = locked;
  assign status_o.integ  = 32'(integ);
  assign status_o.phase  = 32'(phase);

  `AVR_ASSERT_KNOWN(a_code_known, code_o)
  `AVR_ASSERT_KNOWN(a_status_known, status_o, clk_i, dp_rst_ni)

endmodule
