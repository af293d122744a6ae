`include "avr_assert.svh"

module avr_timing_corr
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    dp_rst_ni,
    input  sample_t      [syms_per_word(BUILD)-1:0] eq_i,
    // only the decisions of the slicer word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_t       [syms_per_word(BUILD)-1:0] slice_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slice_error_t [syms_per_word(BUILD)-1:0] error_i,
    input  reg_req_t                                reg_req_i,
    output reg_rsp_t                                reg_rsp_o,
    output sample_t      [syms_per_word(BUILD)-1:0] eq_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Blocks = det_block_count(BUILD);
  localparam int unsigned UnitLatency = timing_corr_latency(BUILD);

  // registers
  tc_cfg_t cfg;

  avr_tc_regs u_regs (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_o (reg_rsp_o),
      .cfg_o (cfg)
  );

  // last symbol of the previous word, for the vote of position 0
  pam4_t        [      Syms-1:0] dec;
  pam4_t                         last_dec_q;
  slice_error_t                  last_error_q;
  sample_t      [DerivReach-1:0] last_eq_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      dec[i] = slice_i[i].dec;
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      last_dec_q   <= '0;
      last_error_q <= '0;
      last_eq_q    <= '0;
    end else begin
      last_dec_q   <= dec[Syms-1];
      last_error_q <= error_i[Syms-1];
      last_eq_q    <= eq_i[Syms-1-:DerivReach];
    end
  end

  // one estimate per block, each seeing the registered sums of the others
  block_sum_t [Blocks-1:0] word_sum;
  tau_t       [Blocks-1:0] tau;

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
      assign lead_dec   = last_dec_q;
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
        .sum_o          (word_sum[g]),
        .tau_o          (tau[g])
    );
  end

  // correction of the whole word, the samples after it come with the next word
  avr_tc_correct #(
      .BUILD (BUILD),
      .Blocks(Blocks)
  ) u_correct (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_ni),
      .eq_i    (eq_i),
      .before_i(last_eq_q),
      .after_i (eq_i[DerivReach-1:0]),
      .tau_i   (tau),
      .enable_i(cfg.enable),
      .eq_o    (eq_o)
  );

  if (UnitLatency != 5 + lookahead_words(BUILD)) begin : g_latency_check
    $error("timing_corr_latency does not match the window look-ahead");
  end

  `AVR_ASSERT_KNOWN(a_eq_known, eq_o, clk_i, dp_rst_ni)
`ifndef SYNTHESIS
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
`endif

endmodule
