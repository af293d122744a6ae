module avr_syn_ffe_slice
  import avr_pkg::*;
#(
    parameter int unsigned Symbol = MaxSyms - 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   dp_rst_ni,
    input  sample_t  [MaxSyms-1:0] sample_i,
    input  ffe_ctl_t               ctl_i,
    input  target_t                target_i,
    output sample_t                eq_o,
    output slice_t   [MaxSyms-1:0] slice_o
);

  // large equalizer, cut down to one output symbol by the unused outputs
  sample_t     [MaxSyms-1:0] eq;
  slice_t      [MaxSyms-1:0] unused_slice;
  ffe_status_t               unused_status;

  avr_ffe #(
      .BUILD(BUILD_LARGE)
  ) u_ffe (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .sample_i (sample_i),
      .ctl_i    (ctl_i),
      .target_i (target_i),
      .eq_o     (eq),
      .slice_o  (unused_slice),
      .status_o (unused_status)
  );

  assign eq_o = eq[Symbol];

  // Every slicer input carries the kept symbol, so synthesis merges the per-symbol
  // comparators and keeps one full-depth prefix path.
  avr_ffe_slicer #(
      .Syms(MaxSyms)
  ) u_slicer (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_ni),
      .eq_i    ({MaxSyms{eq[Symbol]}}),
      .target_i(target_i),
      .slice_o (slice_o)
  );

endmodule
