`include "avr_assert.svh"

module avr_slice_error
  import avr_pkg::*;
#(
    parameter build_e      BUILD = BUILD_LARGE,
    parameter int unsigned Syms  = syms_per_word(BUILD)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  sample_t      [Syms-1:0] eq_i,
    input  slice_t       [Syms-1:0] slice_i,
    input  target_t                 target_i,
    output slice_error_t [Syms-1:0] error_o
);

  localparam int unsigned ErrorWidth = $bits(slice_error_t);
  localparam int unsigned DiffWidth = ErrorWidth + 1;
  localparam int signed ErrorMax = 2 ** (ErrorWidth - 1) - 1;
  localparam int signed ErrorMin = -(2 ** (ErrorWidth - 1));

  // the slicer word of this cycle was decided on last cycle's samples and table
  sample_t      [Syms-1:0]      eq_q;
  expect_t      [     3:0][3:0] expected_q;
  pam4_t                        last_dec_q;
  slice_error_t [Syms-1:0]      error_q;
  slice_error_t [Syms-1:0]      error_d;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      pam4_t                       previous;
      logic signed [DiffWidth-1:0] difference;

      previous   = (i == 0) ? last_dec_q : slice_i[i-1].dec;
      difference = DiffWidth'(eq_q[i]) - DiffWidth'(expected_q[slice_i[i].dec][previous]);
      if (difference > DiffWidth'(ErrorMax)) begin
        error_d[i] = slice_error_t'(ErrorMax);
      end else if (difference < DiffWidth'(ErrorMin)) begin
        error_d[i] = slice_error_t'(ErrorMin);
      end else begin
        error_d[i] = slice_error_t'(difference);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_q       <= '0;
      expected_q <= '0;
      last_dec_q <= '0;
      error_q    <= '0;
    end else begin
      eq_q       <= eq_i;
      expected_q <= target_i.expected;
      last_dec_q <= slice_i[Syms-1].dec;
      error_q    <= error_d;
    end
  end

  assign error_o = error_q;

  // the thresholds serve the slicer only
  logic unused_target;

  assign unused_target = ^{target_i.pair_threshold, target_i.pair_descending,
                           target_i.level_threshold};

  `AVR_ASSERT_KNOWN(a_error_known, error_o)

endmodule
