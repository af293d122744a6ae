`include "avr_assert.svh"

module avr_mon
  import avr_pkg::*;
  import avr_mon_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,

    // register window
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // taps
    input sample_t       [syms_per_word(BUILD)-1:0] eq_i,
    input slice_t        [syms_per_word(BUILD)-1:0] slice_i,
    input det_sym_t      [syms_per_word(BUILD)-1:0] det_i,
    input change_count_t [   lane_count(BUILD)-1:0] change_count_i,

    // payload ports of the top
    input logic [lane_count(BUILD)-1:0][CwDataBits-1:0] payload_i,
    input logic [lane_count(BUILD)-1:0]                 payload_valid_i,
    input logic [lane_count(BUILD)-1:0]                 payload_corrected_i,
    input logic [lane_count(BUILD)-1:0]                 payload_uncorrectable_i
);

  localparam int unsigned Lanes = lane_count(BUILD);

  // registers
  mon_cfg_t                cfg;
  hist_index_t             hist_index;
  mon_cmd_t                cmd;
  count_t                  disagree;
  count_t                  compared;
  fec_counts_t [Lanes-1:0] fec;
  count_t                  prbs_errors;
  count_t                  prbs_bits;
  logic                    prbs_locked;
  bin_count_t              hist_count;

  avr_mon_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dp_rst_ni    (dp_rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .cfg_o        (cfg),
      .hist_index_o (hist_index),
      .cmd_o        (cmd),
      .disagree_i   (disagree),
      .compared_i   (compared),
      .fec_i        (fec),
      .prbs_errors_i(prbs_errors),
      .prbs_bits_i  (prbs_bits),
      .prbs_locked_i(prbs_locked),
      .hist_count_i (hist_count)
  );

  // level histograms
  avr_mon_hist #(
      .BUILD(BUILD)
  ) u_hist (
      .clk_i  (clk_i),
      .rst_ni (dp_rst_ni),
      .eq_i   (eq_i),
      .slice_i(slice_i),
      .cfg_i  (cfg),
      .clear_i(cmd.hist_clear),
      .index_i(hist_index),
      .count_o(hist_count)
  );

  // slicer against detector
  avr_mon_disagree #(
      .BUILD(BUILD)
  ) u_disagree (
      .clk_i     (clk_i),
      .rst_ni    (dp_rst_ni),
      .slice_i   (slice_i),
      .det_i     (det_i),
      .clear_i   (cmd.clear),
      .disagree_o(disagree),
      .compared_o(compared)
  );

  // decoder counters per lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_fec
    avr_mon_fec u_fec (
        .clk_i          (clk_i),
        .rst_ni         (dp_rst_ni),
        .change_count_i (change_count_i[lane]),
        .valid_i        (payload_valid_i[lane]),
        .corrected_i    (payload_corrected_i[lane]),
        .uncorrectable_i(payload_uncorrectable_i[lane]),
        .clear_i        (cmd.clear),
        .counts_o       (fec[lane])
    );
  end

  // payload pattern checker
  avr_mon_prbs #(
      .BUILD(BUILD)
  ) u_prbs (
      .clk_i    (clk_i),
      .rst_ni   (dp_rst_ni),
      .payload_i(payload_i),
      .valid_i  (payload_valid_i),
      .sel_i    (cfg.prbs_sel),
      .invert_i (cfg.prbs_invert),
      .resync_i (cmd.prbs_resync),
      .clear_i  (cmd.clear),
      .locked_o (prbs_locked),
      .errors_o (prbs_errors),
      .bits_o   (prbs_bits)
  );

  // the snapshot pulse acts inside the register block
  logic unused_command;

  assign unused_command = cmd.snapshot;

  `AVR_ASSERT_KNOWN(a_response_known, {reg_rsp_o.hit, reg_rsp_o.error})
  `AVR_ASSERT_KNOWN(a_lock_known, prbs_locked, clk_i, dp_rst_ni)

endmodule
