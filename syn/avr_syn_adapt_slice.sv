module avr_syn_adapt_slice
  import avr_pkg::*;
  import avr_adapt_pkg::*;
#(
    parameter build_e      BUILD    = BUILD_LARGE,
    parameter int unsigned KeptTaps = PreTaps + 1
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               dp_rst_ni,
    input  reg_req_t                                           reg_req_i,
    output reg_rsp_t                                           reg_rsp_o,
    input  logic                                               auto_mode_i,
    input  adapt_groups_t                                      run_i,
    input  logic                                               start_load_i,
    input  logic                                               cdr_closed_i,
    input  logic                                               hunt_enable_i,
    input  sample_t       [          syms_per_word(BUILD)-1:0] sample_i,
    input  slice_t        [          syms_per_word(BUILD)-1:0] slice_i,
    input  coef_t         [                      KeptTaps-1:0] ffe_active_i,
    input  logic                                               ffe_swap_i,
    output logic                                               update_valid_o,
    output coef_t         [                      KeptTaps-1:0] update_coef_o,
    output trim_t         [                    MaxSubAdcs-1:0] trim_o,
    output det_cfg_t                                           det_o,
    input  logic          [          syms_per_word(BUILD)-1:0] vote_err_pos_i,
    input  logic          [          syms_per_word(BUILD)-1:0] vote_dec_pos_i,
    input  block_phase_t  [syms_per_word(BUILD)/BlockSyms-1:0] vote_phase_i,
    output slope_tap_t    [                     SlopeTaps-1:0] slope_o
);

  // Only the first KeptTaps taps leave the unit, so synthesis drops the votes,
  // totals, update and write registers of the others. Every sub-ADC, level and
  // estimate is kept.
  coef_t       [MaxTaps-1:0] ffe_active;
  ffe_update_t               ffe_update;

  always_comb begin
    ffe_active               = '0;
    ffe_active[KeptTaps-1:0] = ffe_active_i;
  end

  avr_adapt #(
      .BUILD(BUILD)
  ) u_adapt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dp_rst_ni     (dp_rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .auto_mode_i   (auto_mode_i),
      .run_i         (run_i),
      .start_load_i  (start_load_i),
      .cdr_closed_i  (cdr_closed_i),
      .hunt_enable_i (hunt_enable_i),
      .sample_i      (sample_i),
      .slice_i       (slice_i),
      .ffe_active_i  (ffe_active),
      .ffe_swap_i    (ffe_swap_i),
      .ffe_update_o  (ffe_update),
      .trim_o        (trim_o),
      .det_o         (det_o),
      .vote_err_pos_i(vote_err_pos_i),
      .vote_dec_pos_i(vote_dec_pos_i),
      .vote_phase_i  (vote_phase_i),
      .slope_o       (slope_o)
  );

  assign update_valid_o = ffe_update.valid;
  assign update_coef_o  = ffe_update.coef[KeptTaps-1:0];

  if (KeptTaps <= PreTaps || KeptTaps > ffe_tap_count(BUILD)) begin : g_kept_check
    $error("KeptTaps must include the main tap and be at most the build's taps");
  end

endmodule
