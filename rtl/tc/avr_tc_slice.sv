`include "avr_assert.svh"

module avr_tc_slice
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e      BUILD      = BUILD_SMALL,
    parameter int unsigned Blocks     = 1,
    parameter int unsigned FirstBlock = det_block_count(BUILD) - Blocks
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  sample_t      [             Blocks*BlockSyms-1:0] eq_i,
    input  pam4_t        [             Blocks*BlockSyms-1:0] dec_i,
    input  pam4_t        [                  SlopeBefore-1:0] dec_before_i,
    input  pam4_t        [                    SlopeLead-1:0] dec_after_i,
    input  slice_error_t [             Blocks*BlockSyms-1:0] error_i,
    input  slice_error_t                                     lead_error_i,
    input  block_sum_t   [det_block_count(BUILD)-Blocks-1:0] neighbour_sum_i,
    input  logic         [                    GainWidth-1:0] gain_i,
    input  logic                                             enable_i,
    input  tap_gain_t    [                    SlopeTaps-1:0] tap_gain_i,
    input  slope_tap_t   [                    SlopeTaps-1:0] tap_i,
    output block_sum_t   [                       Blocks-1:0] sum_o,
    output sample_t      [             Blocks*BlockSyms-1:0] eq_o,
    output logic         [             Blocks*BlockSyms-1:0] vote_err_pos_o,
    output logic         [             Blocks*BlockSyms-1:0] vote_dec_pos_o,
    output block_phase_t [                       Blocks-1:0] vote_phase_o
);

  block_phase_t [Blocks-1:0]                tau;
  phase_tap_t   [Blocks-1:0][SlopeTaps-1:0] phase_tap;

  avr_tc_estimate #(
      .BUILD     (BUILD),
      .Blocks    (Blocks),
      .FirstBlock(FirstBlock)
  ) u_estimate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dec_i          (dec_i),
      .lead_dec_i     (dec_before_i[SlopeBefore-1]),
      .error_i        (error_i),
      .lead_error_i   (lead_error_i),
      .neighbour_sum_i(neighbour_sum_i),
      .gain_i         (gain_i),
      .tap_gain_i     (tap_gain_i),
      .tap_i          (tap_i),
      .sum_o          (sum_o),
      .tau_o          (tau),
      .phase_tap_o    (phase_tap)
  );

  avr_tc_correct #(
      .BUILD (BUILD),
      .Blocks(Blocks)
  ) u_correct (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .eq_i          (eq_i),
      .dec_i         (dec_i),
      .dec_before_i  (dec_before_i),
      .dec_after_i   (dec_after_i),
      .error_i       (error_i),
      .tau_i         (tau),
      .phase_tap_i   (phase_tap),
      .enable_i      (enable_i),
      .eq_o          (eq_o),
      .vote_err_pos_o(vote_err_pos_o),
      .vote_dec_pos_o(vote_dec_pos_o),
      .vote_phase_o  (vote_phase_o)
  );

  `AVR_ASSERT_KNOWN(a_eq_known, eq_o)

  if (Blocks == 0 || FirstBlock + Blocks > det_block_count(
          BUILD
      ) || Blocks == det_block_count(
          BUILD
      )) begin : g_size_check
    $error("a slice holds one block up to one block less than a word");
  end

endmodule
