`include "avr_assert.svh"

module avr_rxdsp
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    // analog front end
    input  adc_t  [syms_per_word(BUILD)-1:0] adc_i,
    output code_t                            pi_code_o,

    // payload
    output logic [lane_count(BUILD)-1:0][CwDataBits-1:0] payload_o,
    output logic [lane_count(BUILD)-1:0]                 payload_valid_o,
    output logic [lane_count(BUILD)-1:0]                 payload_corrected_o,
    output logic [lane_count(BUILD)-1:0]                 payload_uncorrectable_o,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Lanes = lane_count(BUILD);
  localparam int unsigned Blocks = det_block_count(BUILD);
  localparam int unsigned PathLatency = det_latency(
      BUILD
  ) + DemapLatency + align_cycles(
      BUILD
  ) + ChaseLatency;
  localparam int unsigned OutDelay = Latency - PathLatency;

  // resets
  logic hw_rst_n;
  logic dp_reset_req;
  logic dp_rst_n;

  avr_reset_sync u_hw_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(hw_rst_n)
  );

  avr_reset_sync u_dp_reset_sync (
      .clk_i (clk_i),
      .rst_ni(hw_rst_n && !dp_reset_req),
      .rst_no(dp_rst_n)
  );

  // register block
  logic        [                 3:0] cap_stat_window_log2;
  logic        [SubAdcIndexWidth-1:0] cap_stat_select;
  logic        [                 3:0] det_rel_shift;
  cap_cfg_t                           cap_cfg;
  cap_status_t                        cap_status;
  ffe_ctl_t                           ffe_ctl;
  ffe_status_t                        ffe_status;
  det_cfg_t                           det_cfg;
  dec_cfg_t                           reg_dec_cfg;
  dec_cfg_t                           dec_cfg;
  logic                               precode_mode;
  logic                               chase_mode;
  cw_status_t                         cw_status;
  reg_req_t                           unit_req;
  reg_rsp_t    [        RegUnits-1:0] unit_rsp;
  logic                               auto_mode;
  seq_status_t                        seq_status;
  seq_manual_t                        seq_manual;
  logic                               cdr_step_up;
  logic                               cdr_step_down;
  logic                               cdr_phase_lock;
  logic                               cdr_eye_lock;
  logic                               cdr_closed;

  avr_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (hw_rst_n),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .prdata_o              (prdata_o),
      .pready_o              (pready_o),
      .pslverr_o             (pslverr_o),
      .dp_reset_o            (dp_reset_req),
      .dp_reset_active_i     (!dp_rst_n),
      .cap_stat_window_log2_o(cap_stat_window_log2),
      .cap_stat_select_o     (cap_stat_select),
      .cap_status_i          (cap_status),
      .ffe_ctl_o             (ffe_ctl),
      .ffe_status_i          (ffe_status),
      .det_rel_shift_o       (det_rel_shift),
      .dec_cfg_o             (reg_dec_cfg),
      .precode_mode_i        (precode_mode),
      .chase_mode_i          (chase_mode),
      .cw_status_i           (cw_status),
      .auto_mode_i           (auto_mode),
      .seq_status_i          (seq_status),
      .seq_manual_o          (seq_manual),
      .cdr_step_up_o         (cdr_step_up),
      .cdr_step_down_o       (cdr_step_down),
      .cdr_phase_lock_i      (cdr_phase_lock),
      .cdr_eye_lock_i        (cdr_eye_lock),
      .unit_req_o            (unit_req),
      .unit_rsp_i            (unit_rsp)
  );

  // start-up and recovery sequencer
  los_cfg_t      los_cfg;
  los_status_t   los_status;
  logic          cw_locked;
  logic          cdr_enable;
  logic          cdr_restart;
  logic          eye_arm;
  logic          cdr_settle;
  adapt_groups_t adapt_run;
  logic          start_load;
  logic          hunt_enable;
  logic          hunt_restart;
  logic          output_enable;

  avr_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (hw_rst_n),
      .dp_rst_ni      (dp_rst_n),
      .reg_req_i      (unit_req),
      .reg_rsp_o      (unit_rsp[REG_UNIT_SEQ]),
      .manual_i       (seq_manual),
      .phase_lock_i   (cdr_phase_lock),
      .eye_lock_i     (cdr_eye_lock),
      .cw_locked_i    (cw_locked),
      .los_i          (los_status),
      .los_cfg_o      (los_cfg),
      .auto_mode_o    (auto_mode),
      .status_o       (seq_status),
      .cdr_enable_o   (cdr_enable),
      .cdr_restart_o  (cdr_restart),
      .eye_arm_o      (eye_arm),
      .settle_o       (cdr_settle),
      .adapt_run_o    (adapt_run),
      .start_load_o   (start_load),
      .hunt_enable_o  (hunt_enable),
      .hunt_restart_o (hunt_restart),
      .output_enable_o(output_enable)
  );

  always_comb begin
    dec_cfg               = reg_dec_cfg;
    dec_cfg.hunt_enable   = hunt_enable;
    dec_cfg.output_enable = output_enable;
    dec_cfg.hunt_restart  = reg_dec_cfg.hunt_restart || hunt_restart;
  end

  // sample correction
  sample_t [Syms-1:0] cap_sample;
  trim_t [MaxSubAdcs-1:0] adapt_trim;

  always_comb begin
    cap_cfg.trim             = adapt_trim;
    cap_cfg.stat_window_log2 = cap_stat_window_log2;
    cap_cfg.stat_select      = cap_stat_select;
  end

  avr_adc_cap #(
      .BUILD(BUILD)
  ) u_adc_cap (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_n),
      .adc_i   (adc_i),
      .cfg_i   (cap_cfg),
      .sample_o(cap_sample),
      .status_o(cap_status),
      .los_cfg_i(los_cfg),
      .los_o   (los_status)
  );

  // detector target, estimates and levels from the adaptation unit
  target_t  target;
  det_cfg_t adapt_det;

  always_comb begin
    det_cfg           = adapt_det;
    det_cfg.rel_shift = det_rel_shift;
  end

  avr_target u_target (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_n),
      .cfg_i   (det_cfg),
      .target_o(target)
  );

  // equalizer and slicer
  ffe_update_t ffe_update;
  sample_t [Syms-1:0] eq_sample;
  slice_t [Syms-1:0] eq_slice;

  avr_ffe #(
      .BUILD(BUILD)
  ) u_ffe (
      .clk_i    (clk_i),
      .rst_ni   (hw_rst_n),
      .dp_rst_ni(dp_rst_n),
      .sample_i (cap_sample),
      .ctl_i    (ffe_ctl),
      .update_i (ffe_update),
      .target_i (target),
      .eq_o     (eq_sample),
      .slice_o  (eq_slice),
      .status_o (ffe_status)
  );

  // multi-bit slicer error
  slice_error_t [Syms-1:0] slice_error;

  avr_slice_error #(
      .BUILD(BUILD)
  ) u_slice_error (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_n),
      .eq_i    (eq_sample),
      .slice_i (eq_slice),
      .target_i(target),
      .error_o (slice_error)
  );

  // slope taps to the timing correction and its votes back
  slope_tap_t   [SlopeTaps-1:0] slope_tap;
  logic         [     Syms-1:0] vote_err_pos;
  logic         [     Syms-1:0] vote_dec_pos;
  block_phase_t [   Blocks-1:0] vote_phase;

  // adaptation
  avr_adapt #(
      .BUILD(BUILD)
  ) u_adapt (
      .clk_i         (clk_i),
      .rst_ni        (hw_rst_n),
      .dp_rst_ni     (dp_rst_n),
      .reg_req_i     (unit_req),
      .reg_rsp_o     (unit_rsp[REG_UNIT_ADAPT]),
      .auto_mode_i   (auto_mode),
      .run_i         (adapt_run),
      .start_load_i  (start_load),
      .cdr_closed_i  (cdr_closed),
      .hunt_enable_i (hunt_enable),
      .sample_i      (cap_sample),
      .slice_i       (eq_slice),
      .ffe_active_i  (ffe_status.active),
      .ffe_swap_i    (ffe_ctl.swap),
      .ffe_update_o  (ffe_update),
      .trim_o        (adapt_trim),
      .det_o         (adapt_det),
      .vote_err_pos_i(vote_err_pos),
      .vote_dec_pos_i(vote_dec_pos),
      .vote_phase_i  (vote_phase),
      .slope_o       (slope_tap)
  );

  // clock recovery, with eye quality taken after the timing correction
  sample_t [Syms-1:0] tc_sample;

  avr_cdr #(
      .BUILD(BUILD)
  ) u_cdr (
      .clk_i        (clk_i),
      .rst_ni       (hw_rst_n),
      .dp_rst_ni    (dp_rst_n),
      .enable_i     (cdr_enable),
      .restart_i    (cdr_restart),
      .eye_arm_i    (eye_arm),
      .settle_i     (cdr_settle),
      .step_up_i    (cdr_step_up),
      .step_down_i  (cdr_step_down),
      .slice_i      (eq_slice),
      .error_i      (slice_error),
      .eye_sample_i (tc_sample),
      .target_i     (target),
      .reg_req_i    (unit_req),
      .reg_rsp_o    (unit_rsp[REG_UNIT_CDR]),
      .code_o       (pi_code_o),
      .loop_closed_o(cdr_closed),
      .phase_lock_o (cdr_phase_lock),
      .eye_lock_o   (cdr_eye_lock)
  );

  // timing correction
  avr_timing_corr #(
      .BUILD(BUILD)
  ) u_timing_corr (
      .clk_i         (clk_i),
      .rst_ni        (hw_rst_n),
      .dp_rst_ni     (dp_rst_n),
      .eq_i          (eq_sample),
      .slice_i       (eq_slice),
      .error_i       (slice_error),
      .slope_i       (slope_tap),
      .reg_req_i     (unit_req),
      .reg_rsp_o     (unit_rsp[REG_UNIT_TC]),
      .eq_o          (tc_sample),
      .vote_err_pos_o(vote_err_pos),
      .vote_dec_pos_o(vote_dec_pos),
      .vote_phase_o  (vote_phase)
  );

  // sequence detector
  det_sym_t [Syms-1:0] det_sym;

  avr_mlsd #(
      .BUILD(BUILD)
  ) u_mlsd (
      .clk_i      (clk_i),
      .rst_ni     (dp_rst_n),
      .eq_i       (tc_sample),
      .target_i   (target),
      .rel_shift_i(det_cfg.rel_shift),
      .det_o      (det_sym)
  );

  // demapper
  bit_pair_t [Syms-1:0] demap_bits;
  offset_t              pair_offset;

  avr_demap #(
      .BUILD(BUILD)
  ) u_demap (
      .clk_i           (clk_i),
      .rst_ni          (dp_rst_n),
      .det_i           (det_sym),
      .precode_enable_i(dec_cfg.precode_enable),
      .chase_enable_i  (dec_cfg.chase_enable),
      .pair_offset_i   (pair_offset),
      .bits_o          (demap_bits),
      .precode_mode_o  (precode_mode),
      .chase_mode_o    (chase_mode)
  );

  // codeword lock and aligner
  codeword_t   [Lanes-1:0] aligned_cw;
  dec_result_t [Lanes-1:0] dec_result;
  dec_flags_t  [Lanes-1:0] dec_flags;
  epoch_t                  cw_epoch;

  avr_cwlock #(
      .BUILD(BUILD)
  ) u_cwlock (
      .clk_i        (clk_i),
      .rst_ni       (dp_rst_n),
      .bits_i       (demap_bits),
      .cfg_i        (dec_cfg),
      .chase_mode_i (chase_mode),
      .result_i     (dec_flags),
      .cw_o         (aligned_cw),
      .pair_offset_o(pair_offset),
      .locked_o     (cw_locked),
      .epoch_o      (cw_epoch),
      .status_o     (cw_status)
  );

  // decoder lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    avr_chase u_chase (
        .clk_i   (clk_i),
        .rst_ni  (dp_rst_n),
        .cw_i    (aligned_cw[lane]),
        .result_o(dec_result[lane])
    );
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      dec_flags[lane].valid         = dec_result[lane].valid;
      dec_flags[lane].epoch         = dec_result[lane].epoch;
      dec_flags[lane].syndrome_zero = dec_result[lane].syndrome_zero;
      dec_flags[lane].uncorrectable = dec_result[lane].uncorrectable;
    end
  end

  // delay line to the fixed latency
  dec_result_t [Lanes-1:0] out_result;

  avr_delay_line #(
      .Width(Lanes * $bits(dec_result_t)),
      .Depth(OutDelay - 1)
  ) u_out_delay (
      .clk_i (clk_i),
      .rst_ni(dp_rst_n),
      .data_i(dec_result),
      .data_o(out_result)
  );

  // output register
  logic [Lanes-1:0][CwDataBits-1:0] payload_q;
  logic [Lanes-1:0]                 valid_q;
  logic [Lanes-1:0]                 corrected_q;
  logic [Lanes-1:0]                 uncorrectable_q;

  always_ff @(posedge clk_i or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      payload_q       <= '0;
      valid_q         <= '0;
      corrected_q     <= '0;
      uncorrectable_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic lane_valid;
        lane_valid = out_result[lane].valid && cw_locked && dec_cfg.output_enable
            && (out_result[lane].epoch == cw_epoch);
        payload_q[lane]       <= out_result[lane].data;
        valid_q[lane]         <= lane_valid;
        corrected_q[lane]     <= lane_valid && out_result[lane].corrected;
        uncorrectable_q[lane] <= lane_valid && out_result[lane].uncorrectable;
      end
    end
  end

  assign payload_o               = payload_q;
  assign payload_valid_o         = valid_q;
  assign payload_corrected_o     = corrected_q;
  assign payload_uncorrectable_o = uncorrectable_q;

  // monitors, on taps only
  change_count_t [Lanes-1:0] out_change_count;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      out_change_count[lane] = out_result[lane].change_count;
    end
  end

  avr_mon #(
      .BUILD(BUILD)
  ) u_mon (
      .clk_i                  (clk_i),
      .rst_ni                 (hw_rst_n),
      .dp_rst_ni              (dp_rst_n),
      .reg_req_i              (unit_req),
      .reg_rsp_o              (unit_rsp[REG_UNIT_MON]),
      .eq_i                   (eq_sample),
      .slice_i                (eq_slice),
      .det_i                  (det_sym),
      .change_count_i         (out_change_count),
      .payload_i              (payload_q),
      .payload_valid_i        (valid_q),
      .payload_corrected_i    (corrected_q),
      .payload_uncorrectable_i(uncorrectable_q)
  );

  // invariants
  logic output_owner_enabled;

  assign output_owner_enabled = auto_mode ? (seq_status.step == SEQ_DATA_VALID)
      : seq_manual.output_enable;

  `AVR_ASSERT(a_code_slew, (pi_code_o == $past(pi_code_o)) || (pi_code_o == code_t'($past(pi_code_o)
              + 1'b1)) || (pi_code_o == code_t'($past(pi_code_o) - 1'b1)), clk_i, hw_rst_n)
  `AVR_ASSERT(a_valid_needs_lock, |payload_valid_o |-> $past(cw_locked), clk_i, dp_rst_n)
  `AVR_ASSERT(a_valid_needs_output_owner, |payload_valid_o |-> $past(output_owner_enabled), clk_i,
              dp_rst_n)
  `AVR_ASSERT(a_flags_need_valid,
              ((payload_corrected_o | payload_uncorrectable_o) & ~payload_valid_o) == '0, clk_i,
              dp_rst_n)
  `AVR_COVER(c_swap_under_traffic, ffe_ctl.swap && (|payload_valid_o), clk_i, dp_rst_n)

  if (OutDelay < 2) begin : g_latency_check
    $error("latency budget exceeded");
  end

endmodule
