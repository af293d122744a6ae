module avr_back_chase_tb
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  det_sym_t    [syms_per_word(BUILD)-1:0] det_i,
    input  logic                                   precode_enable_i,
    input  logic                                   chase_enable_i,
    input  logic                                   hunt_enable_i,
    input  logic                                   hunt_restart_i,
    output dec_result_t [   lane_count(BUILD)-1:0] result_o,
    output bit_pair_t   [syms_per_word(BUILD)-1:0] bits_o,
    output codeword_t   [   lane_count(BUILD)-1:0] cw_o,
    output cw_status_t                             status_o,
    output logic                                   locked_o,
    output epoch_t                                 epoch_o,
    output offset_t                                pair_offset_o
);

  avr_back_tb #(
      .BUILD(BUILD)
  ) u_back (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .det_i           (det_i),
      .precode_enable_i(precode_enable_i),
      .chase_enable_i  (chase_enable_i),
      .hunt_enable_i   (hunt_enable_i),
      .hunt_restart_i  (hunt_restart_i),
      .result_i        (result_o),
      .bits_o          (bits_o),
      .cw_o            (cw_o),
      .status_o        (status_o),
      .locked_o        (locked_o),
      .epoch_o         (epoch_o),
      .pair_offset_o   (pair_offset_o)
  );

  for (genvar lane = 0; lane < lane_count(BUILD); lane++) begin : g_lane
    avr_chase u_chase (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .cw_i    (cw_o[lane]),
        .result_o(result_o[lane])
    );
  end

endmodule
