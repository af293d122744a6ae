`include "avr_assert.svh"

module avr_timing_corr
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      dp_rst_ni,
    input  sample_t      [  syms_per_word(BUILD)-1:0] eq_i,
    // only the decisions of the slicer word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_t       [  syms_per_word(BUILD)-1:0] slice_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slice_error_t [  syms_per_word(BUILD)-1:0] error_i,
    input  slope_tap_t   [             SlopeTaps-1:0] slope_i,
    input  reg_req_t                                  reg_req_i,
    output reg_rsp_t                                  reg_rsp_o,
    output sample_t      [  syms_per_word(BUILD)-1:0] eq_o,
    output logic         [  syms_per_word(BUILD)-1:0] vote_err_pos_o,
    output logic         [  syms_per_word(BUILD)-1:0] vote_dec_pos_o,
    output block_phase_t [det_block_count(BUILD)-1:0] vote_phase_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Blocks = det_block_count(BUILD);
  localparam int unsigned UnitLatency = timing_corr_latency(BUILD);

  // registers
  tc_cfg_t                 cfg;
  logic    [GainWidth-1:0] gain_next;

  avr_tc_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (reg_req_i),
      .rsp_o      (reg_rsp_o),
      .cfg_o      (cfg),
      .gain_next_o(gain_next)
  );

  // gain times the slope taps, loaded with the gain that the register takes at the same edge
  tap_gain_t  [SlopeTaps-1:0] tap_gain;
  slope_tap_t [SlopeTaps-1:0] tap;

  avr_tc_tap_gain u_tap_gain (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .gain_i    (gain_next),
      .slope_i   (slope_i),
      .tap_gain_o(tap_gain),
      .tap_o     (tap)
  );

  // last symbols of the previous word, for the vote of position 0 and the slopes
  pam4_t        [       Syms-1:0] dec;
  pam4_t        [SlopeBefore-1:0] last_dec_q;
  slice_error_t                   last_error_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      dec[i] = slice_i[i].dec;
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      last_dec_q   <= '0;
      last_error_q <= '0;
    end else begin
      last_dec_q   <= dec[Syms-1-:SlopeBefore];
      last_error_q <= error_i[Syms-1];
    end
  end

  // one estimate per block, each seeing the registered sums of the others
  block_sum_t   [Blocks-1:0]                word_sum;
  block_phase_t [Blocks-1:0]                tau;
  phase_tap_t   [Blocks-1:0][SlopeTaps-1:0] phase_tap;

  for (genvar g = 0; g < Blocks; g++) begin : g_block
    block_sum_t   [Blocks-2:0] neighbour_sum;
    pam4_t                     lead_dec;
    slice_error_t              lead_error;

    always_comb begin
      for (int h = 0; h < Blocks - 1; h++) begin
        neighbour_sum[h] = word_sum[(h<g)?h : h+1];
      end
    end

    if (g == 0) begin : g_first
      assign lead_dec   = last_dec_q[SlopeBefore-1];
      assign lead_error = last_error_q;
    end else begin : g_inner
      assign lead_dec   = dec[g*BlockSyms-1];
      assign lead_error = error_i[g*BlockSyms-1];
    end

    avr_tc_estimate #(
        .BUILD     (BUILD),
        .Blocks    (1),
        .FirstBlock(g)
    ) u_estimate (
        .clk_i          (clk_i),
        .rst_ni         (dp_rst_ni),
        .dec_i          (dec[g*BlockSyms+:BlockSyms]),
        .lead_dec_i     (lead_dec),
        .error_i        (error_i[g*BlockSyms+:BlockSyms]),
        .lead_error_i   (lead_error),
        .neighbour_sum_i(neighbour_sum),
        .gain_i         (cfg.gain),
        .tap_gain_i     (tap_gain),
        .tap_i          (tap),
        .sum_o          (word_sum[g]),
        .tau_o          (tau[g]),
        .phase_tap_o    (phase_tap[g])
    );
  end

  // correction of the whole word, the decisions after it come with the next word
  avr_tc_correct #(
      .BUILD (BUILD),
      .Blocks(Blocks)
  ) u_correct (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_ni),
      .eq_i          (eq_i),
      .dec_i         (dec),
      .dec_before_i  (last_dec_q),
      .dec_after_i   (dec[SlopeLead-1:0]),
      .error_i       (error_i),
      .tau_i         (tau),
      .phase_tap_i   (phase_tap),
      .enable_i      (cfg.enable),
      .eq_o          (eq_o),
      .vote_err_pos_o(vote_err_pos_o),
      .vote_dec_pos_o(vote_dec_pos_o),
      .vote_phase_o  (vote_phase_o)
  );

  if (UnitLatency != 5 + lookahead_words(BUILD)) begin : g_latency_check
    $error("timing_corr_latency does not match the window look-ahead");
  end

  if (SlopeLead < 1 || SlopeBefore < 1) begin : g_span_check
    $error("the slope span needs a tap on either side of the symbol");
  end

  `AVR_ASSERT_KNOWN(a_eq_known, eq_o, clk_i, dp_rst_ni)
  `AVR_ASSERT_KNOWN(a_vote_known, {vote_err_pos_o, vote_dec_pos_o, vote_phase_o}, clk_i, dp_rst_ni)
`ifndef SYNTHESIS
  // the products follow the gain of the register in every cycle after the first load
  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  for (genvar m = 0; m < SlopeTaps; m++) begin : g_tap_gain_check
    `AVR_ASSERT(a_tap_gain,
                loaded_q |-> longint'(tap_gain[m]) == longint'(cfg.gain) * longint'(tap[m]))
  end

  // the bypass check looks back over the whole pipeline, so it waits until every stage holds
  // a word taken after the data-path reset
  logic filled;
  logic enabled;

  avr_delay_line #(
      .Width(1),
      .Depth(UnitLatency)
  ) u_filled (
      .clk_i (clk_i),
      .rst_ni(dp_rst_ni),
      .data_i(1'b1),
      .data_o(filled)
  );

  avr_delay_line #(
      .Width(1),
      .Depth(2)
  ) u_enabled (
      .clk_i (clk_i),
      .rst_ni(dp_rst_ni),
      .data_i(cfg.enable),
      .data_o(enabled)
  );

  `AVR_ASSERT(a_bypass_exact, filled && !enabled |-> (eq_o == $past(eq_i, UnitLatency)), clk_i,
              dp_rst_ni)

  // decision signs of the word on the output, from the slicer word one cycle after its samples
  logic [Syms-1:0] dec_pos;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      dec_pos[i] = dec[i][1];
    end
  end

  `AVR_ASSERT(a_vote_dec, filled |-> (vote_dec_pos_o == $past(dec_pos, UnitLatency - 1)), clk_i,
              dp_rst_ni)
`endif

endmodule
