module avr_back_tb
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
    input  dec_result_t [   lane_count(BUILD)-1:0] result_i,
    output bit_pair_t   [syms_per_word(BUILD)-1:0] bits_o,
    output codeword_t   [   lane_count(BUILD)-1:0] cw_o,
    output cw_status_t                             status_o,
    output logic                                   locked_o,
    output epoch_t                                 epoch_o,
    output offset_t                                pair_offset_o
);

  dec_cfg_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.chase_enable   = chase_enable_i;
    cfg.precode_enable = precode_enable_i;
    cfg.hunt_enable    = hunt_enable_i;
    cfg.hunt_restart   = hunt_restart_i;
  end

  avr_demap #(
      .BUILD(BUILD)
  ) u_demap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .det_i           (det_i),
      .precode_enable_i(precode_enable_i),
      .pair_offset_i   (pair_offset_o),
      .bits_o          (bits_o)
  );

  avr_cwlock #(
      .BUILD(BUILD)
  ) u_cwlock (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bits_i       (bits_o),
      .cfg_i        (cfg),
      .result_i     (result_i),
      .cw_o         (cw_o),
      .pair_offset_o(pair_offset_o),
      .locked_o     (locked_o),
      .epoch_o      (epoch_o),
      .status_o     (status_o)
  );

endmodule
