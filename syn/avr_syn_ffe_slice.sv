module avr_syn_ffe_slice
  import avr_pkg::*;
#(
    parameter build_e      BUILD  = BUILD_LARGE,
    parameter int unsigned Symbol = syms_per_word(BUILD) - 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   dp_rst_ni,
    input  sample_t     [syms_per_word(BUILD)-1:0] sample_i,
    input  ffe_ctl_t                               ctl_i,
    input  ffe_update_t                            update_i,
    input  target_t                                target_i,
    output sample_t                                eq_o,
    output slice_t      [syms_per_word(BUILD)-1:0] slice_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);

  // equalizer, cut down to one output symbol by the unused outputs
  sample_t     [Syms-1:0] eq;
  slice_t      [Syms-1:0] unused_slice;
  ffe_status_t            unused_status;

  avr_ffe #(
      .BUILD(BUILD)
  ) u_ffe (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .sample_i (sample_i),
      .ctl_i    (ctl_i),
      .update_i (update_i),
      .target_i (target_i),
      .eq_o     (eq),
      .slice_o  (unused_slice),
      .status_o (unused_status)
  );

  assign eq_o = eq[Symbol];

  // Every slicer input carries the kept symbol, so synthesis merges the per-symbol
  // comparators and keeps one full-depth prefix path.
  avr_ffe_slicer #(
      .Syms(Syms)
  ) u_slicer (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_ni),
      .eq_i    ({Syms{eq[Symbol]}}),
      .target_i(target_i),
      .slice_o (slice_o)
  );

endmodule
