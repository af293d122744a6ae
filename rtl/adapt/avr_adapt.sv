`include "avr_assert.svh"

module avr_adapt
  import avr_pkg::*;
  import avr_adapt_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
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
    input  coef_t         [                       MaxTaps-1:0] ffe_active_i,
    input  logic                                               ffe_swap_i,
    output ffe_update_t                                        ffe_update_o,
    output trim_t         [                    MaxSubAdcs-1:0] trim_o,
    output det_cfg_t                                           det_o,
    input  logic          [          syms_per_word(BUILD)-1:0] vote_err_pos_i,
    input  logic          [          syms_per_word(BUILD)-1:0] vote_dec_pos_i,
    input  block_phase_t  [syms_per_word(BUILD)/BlockSyms-1:0] vote_phase_i,
    output slope_tap_t    [                     SlopeTaps-1:0] slope_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned SubAdcs = sub_adc_count(BUILD);
  localparam int unsigned Taps = ffe_tap_count(BUILD);
  localparam int unsigned Groups = Syms / GroupSyms;
  localparam int unsigned MainTap = PreTaps;
  localparam int unsigned ComputePhase = VoteStart + Groups + 1;
  localparam int unsigned CommitPhase = ComputePhase + 1;

  typedef logic [PhaseWidth-1:0] phase_t;

  // registers and values
  values_t                              values;
  values_t                              update_values;
  adapt_groups_t                        active;
  logic                                 load_taps;
  adapt_groups_t                        update_write;
  steps_t                               steps;
  ratio_t                               ratio;
  threshold_t                           threshold;
  logic          [                 3:0] decim_log2;
  coef_t         [         MaxTaps-1:0] start_taps;
  logic                                 outer_ok;
  logic                                 offset_ok;
  logic                                 gain_ok;
  logic          [UpdateCountWidth-1:0] update_count_q;

  avr_adapt_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_rst_ni      (dp_rst_ni),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp_o),
      .auto_mode_i    (auto_mode_i),
      .run_i          (run_i),
      .start_load_i   (start_load_i),
      .update_write_i (update_write),
      .update_values_i(update_values),
      .outer_ok_i     (outer_ok),
      .offset_ok_i    (offset_ok),
      .gain_ok_i      (gain_ok),
      .update_count_i (update_count_q),
      .values_o       (values),
      .active_o       (active),
      .load_taps_o    (load_taps),
      .steps_o        (steps),
      .ratio_o        (ratio),
      .threshold_o    (threshold),
      .decim_log2_o   (decim_log2),
      .start_taps_o   (start_taps)
  );

  // period counter
  logic   flush;
  phase_t phase_q;
  phase_t phase_last;
  logic   vote;
  logic   compute;
  logic   commit;

  assign flush = ffe_swap_i || start_load_i;
  assign phase_last = (decim_log2 < 4'(MinDecimLog2))
      ? phase_t'((1 << MinDecimLog2) - 1) : phase_t'((1 << decim_log2) - 1);

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      phase_q <= '0;
    end else if (flush || phase_q >= phase_last) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign vote    = (phase_q >= phase_t'(VoteStart)) && (phase_q < phase_t'(VoteStart + Groups));
  assign compute = (phase_q == phase_t'(ComputePhase));
  assign commit  = (phase_q == phase_t'(CommitPhase));

  // a group updates only if it was active in every cycle of the period so far
  adapt_groups_t eligible_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      eligible_q <= '0;
    end else if (phase_q == '0) begin
      eligible_q <= active;
    end else begin
      eligible_q <= eligible_q & active;
    end
  end

  // The slope votes lag the slice words and their phases span words on either side, so a period
  // that a flush or the data-path reset opens still sees words from before it and leaves the
  // slope taps alone.
  logic wrapped_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      wrapped_q <= 1'b0;
    end else if (flush) begin
      wrapped_q <= 1'b0;
    end else if (phase_q >= phase_last) begin
      wrapped_q <= 1'b1;
    end
  end

  always_comb begin
    update_write = '0;
    if (commit && !flush) begin
      update_write        = eligible_q & active;
      update_write.slopes = eligible_q.slopes && active.slopes && wrapped_q;
    end
  end

  // votes
  totals_t totals;

  avr_adapt_vote #(
      .BUILD(BUILD)
  ) u_vote (
      .clk_i          (clk_i),
      .rst_ni         (dp_rst_ni),
      .sample_i       (sample_i),
      .slice_i        (slice_i),
      .main_negative_i(ffe_active_i[MainTap][CoefWidth-1]),
      .vote_i         (vote),
      .first_i        (phase_q == phase_t'(VoteStart)),
      .group_i        (GroupIndexWidth'(phase_q - phase_t'(VoteStart))),
      .clear_i        (flush),
      .totals_o       (totals)
  );

  slope_totals_t slope_totals;

  avr_adapt_slope_vote #(
      .BUILD(BUILD)
  ) u_slope_vote (
      .clk_i      (clk_i),
      .rst_ni     (dp_rst_ni),
      .err_pos_i  (vote_err_pos_i),
      .dec_pos_i  (vote_dec_pos_i),
      .phase_i    (vote_phase_i),
      .threshold_i(threshold),
      .vote_i     (vote),
      .first_i    (phase_q == phase_t'(VoteStart)),
      .group_i    (GroupIndexWidth'(phase_q - phase_t'(VoteStart))),
      .clear_i    (flush),
      .totals_o   (slope_totals)
  );

  // update arithmetic
  frac_t [MaxTaps-1:0] frac_q;
  coef_t [MaxTaps-1:0] update_taps;
  frac_t [MaxTaps-1:0] update_frac;

  avr_adapt_update #(
      .BUILD(BUILD)
  ) u_update (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_ni),
      .compute_i     (compute),
      .totals_i      (totals),
      .slope_totals_i(slope_totals),
      .values_i      (values),
      .taps_i        (ffe_active_i),
      .frac_i        (frac_q),
      .steps_i       (steps),
      .ratio_i       (ratio),
      .cdr_closed_i  (cdr_closed_i),
      .hunt_enable_i (hunt_enable_i),
      .values_o      (update_values),
      .taps_o        (update_taps),
      .frac_o        (update_frac),
      .outer_ok_o    (outer_ok),
      .offset_ok_o   (offset_ok),
      .gain_ok_o     (gain_ok)
  );

  // tap fractions, the integer parts live in the active bank
  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      frac_q <= {MaxTaps{FracHalf}};
    end else if (ffe_swap_i || load_taps) begin
      frac_q <= {MaxTaps{FracHalf}};
    end else if (update_write.taps) begin
      frac_q <= update_frac;
    end
  end

  // bank write, a start-set write is repeated until no swap meets it
  ffe_update_t update_q;
  logic        retry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
      retry_q  <= 1'b0;
    end else if (load_taps) begin
      update_q.valid <= 1'b1;
      retry_q        <= 1'b1;
      for (int tap = 0; tap < MaxTaps; tap++) begin
        update_q.coef[tap] <= (tap < Taps) ? start_taps[tap] : '0;
      end
    end else if (update_write.taps) begin
      update_q.valid <= 1'b1;
      retry_q        <= 1'b0;
      update_q.coef  <= update_taps;
    end else if (!(update_q.valid && retry_q && ffe_swap_i)) begin
      update_q.valid <= 1'b0;
      retry_q        <= 1'b0;
    end
  end

  assign ffe_update_o = update_q;

  // update count
  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      update_count_q <= '0;
    end else if (update_write != '0) begin
      update_count_q <= update_count_q + 1'b1;
    end
  end

  // values to the data path
  always_comb begin
    for (int sub_adc = 0; sub_adc < MaxSubAdcs; sub_adc++) begin
      if (sub_adc < SubAdcs) begin
        trim_o[sub_adc].offset = values.offset[sub_adc][OffsetAccWidth-1-:TrimOffsetWidth];
        trim_o[sub_adc].gain   = values.gain[sub_adc][GainAccWidth-1-:TrimGainWidth];
      end else begin
        trim_o[sub_adc].offset = '0;
        trim_o[sub_adc].gain   = TrimGainUnity;
      end
    end
  end

  always_comb begin
    det_o    = '0;
    det_o.h0 = coef_t'(values.h0 >>> FracBits);
    det_o.h1 = coef_t'(values.h1 >>> FracBits);
    for (int level = 0; level < 4; level++) begin
      det_o.level[level] = sample_t'(values.level[level] >>> FracBits);
    end
  end

  always_comb begin
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      slope_o[tap] = slope_tap_t'(values.slope[tap] >>> FracBits);
    end
  end

  if (CommitPhase + 6 > (1 << MinDecimLog2) + VoteStart) begin : g_period_check
    $error("the shortest period must let an update reach the data path before the next votes");
  end

  // new slope taps must reach every vote word of the next period
  localparam int unsigned SlopeReach = CommitPhase + 1 + SlopeSettle;

  if (SlopeReach > (1 << MinDecimLog2) + VoteStart - 1) begin : g_slope_period_check
    $error("the shortest period must let new slope taps reach the vote words of the next period");
  end

  // invariants
  `AVR_ASSERT(a_update_not_with_flush, update_write != '0 |-> !flush, clk_i, dp_rst_ni)
  `AVR_ASSERT(a_main_tap_held, update_write.taps |-> update_taps[MainTap] == ffe_active_i[MainTap],
              clk_i, dp_rst_ni)
  `AVR_ASSERT(a_first_pre_held, update_write.taps && cdr_closed_i && $past(cdr_closed_i)
                                |-> update_taps[MainTap-1] == ffe_active_i[MainTap-1], clk_i,
              dp_rst_ni)
  `AVR_ASSERT(a_span_held, !$past(start_load_i) && !$past(reg_req_i.write)
                           |-> (det_o.level[3] - det_o.level[0]) == $past
                           (det_o.level[3] - det_o.level[0]))
  `AVR_ASSERT(a_ratio_held,
              $past(update_write.estimates)
              |-> 128 * (det_o.h1 < 0 ? -int'(det_o.h1) : int'(det_o.h1)) <= int'($past(ratio, 2)
              ) * (det_o.h0 < 0 ? -int'(det_o.h0) : int'(det_o.h0)))
  `AVR_ASSERT(a_write_once,
              update_q.valid && !ffe_swap_i && !load_taps && !update_write.taps |=> !update_q.valid)
  `AVR_ASSERT(
      a_start_taps_wait,
      update_q.valid && retry_q && ffe_swap_i && !load_taps |=> update_q.valid && (update_q.coef == $past
      (update_q.coef)))
  `AVR_ASSERT_KNOWN(a_update_known, ffe_update_o)
  `AVR_ASSERT_KNOWN(a_values_known, {trim_o, det_o, slope_o})
  `AVR_COVER(c_update_with_swap, ffe_update_o.valid && ffe_swap_i)
  `AVR_COVER(c_load_with_swap, start_load_i && ffe_swap_i)
  `AVR_COVER(c_slope_update_withheld,
             commit && !flush && eligible_q.slopes && active.slopes && !wrapped_q, clk_i, dp_rst_ni)
  `AVR_COVER(c_swap_at_commit, commit && ffe_swap_i && ((eligible_q & active) != '0), clk_i,
             dp_rst_ni)

endmodule
