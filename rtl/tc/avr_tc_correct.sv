`include "avr_assert.svh"

module avr_tc_correct
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e      BUILD  = BUILD_LARGE,
    parameter int unsigned Blocks = 1
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  sample_t      [Blocks*BlockSyms-1:0]                eq_i,
    input  pam4_t        [Blocks*BlockSyms-1:0]                dec_i,
    input  pam4_t        [     SlopeBefore-1:0]                dec_before_i,
    input  pam4_t        [       SlopeLead-1:0]                dec_after_i,
    input  slice_error_t [Blocks*BlockSyms-1:0]                error_i,
    input  block_phase_t [          Blocks-1:0]                tau_i,
    input  phase_tap_t   [          Blocks-1:0][SlopeTaps-1:0] phase_tap_i,
    input  logic                                               enable_i,
    output sample_t      [Blocks*BlockSyms-1:0]                eq_o,
    output logic         [Blocks*BlockSyms-1:0]                vote_err_pos_o,
    output logic         [Blocks*BlockSyms-1:0]                vote_dec_pos_o,
    output block_phase_t [          Blocks-1:0]                vote_phase_o
);

  localparam int unsigned Syms = Blocks * BlockSyms;
  localparam int unsigned Lookahead = lookahead_words(BUILD);
  localparam int unsigned StreamSyms = SlopeBefore + Syms + SlopeLead;
  localparam int unsigned TotalWidth = SlopeSumWidth + 2;
  localparam int unsigned OutWidth = TotalWidth - CorrShift;
  localparam int unsigned ErrorWidth = $bits(slice_error_t);
  localparam int unsigned VoteErrorWidth = ErrorWidth + 2;
  localparam int signed SampleMax = 2 ** (SampleWidth - 1) - 1;
  localparam int signed SampleMin = -(2 ** (SampleWidth - 1));

  typedef logic signed [LevelTapWidth-1:0] level_tap_t;
  typedef logic signed [TotalWidth-1:0] total_t;
  typedef logic signed [OutWidth-1:0] out_t;
  typedef logic signed [VoteErrorWidth-1:0] vote_error_t;

  // samples, decisions and errors wait for the products of their blocks
  sample_t      [       Syms-1:0] held;
  pam4_t        [       Syms-1:0] dec_own;
  pam4_t        [SlopeBefore-1:0] dec_before;
  pam4_t        [  SlopeLead-1:0] dec_after;
  slice_error_t [       Syms-1:0] error;

  avr_delay_line #(
      .Width($bits(eq_i)),
      .Depth(4 + Lookahead)
  ) u_eq_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(eq_i),
      .data_o(held)
  );

  avr_delay_line #(
      .Width($bits(dec_i) + $bits(dec_before_i)),
      .Depth(3 + Lookahead)
  ) u_dec_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({dec_i, dec_before_i}),
      .data_o({dec_own, dec_before})
  );

  avr_delay_line #(
      .Width($bits(dec_after_i) + $bits(error_i)),
      .Depth(2 + Lookahead)
  ) u_after_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({dec_after_i, error_i}),
      .data_o({dec_after, error})
  );

  // decisions with those of the neighbouring symbols, oldest first
  pam4_t [StreamSyms-1:0] stream;

  assign stream = {dec_after, dec_own, dec_before};

  // enable of the cycle in which the products were formed
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  // the four level multiples of each product, once per block
  level_tap_t [Blocks-1:0][SlopeTaps-1:0][3:0] multiple;

  always_comb begin
    for (int b = 0; b < Blocks; b++) begin
      for (int m = 0; m < SlopeTaps; m++) begin
        level_tap_t single;
        level_tap_t triple;

        single            = level_tap_t'(phase_tap_i[b][m]);
        triple            = single + (single <<< 1);
        multiple[b][m][0] = -triple;
        multiple[b][m][1] = -single;
        multiple[b][m][2] = single;
        multiple[b][m][3] = triple;
      end
    end
  end

  // each symbol selects one multiple per tap by its neighbours' decisions
  sample_t [Syms-1:0] out_d;
  logic    [Syms-1:0] err_pos_d;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      total_t      total;
      out_t        rounded;
      sample_t     corrected;
      vote_error_t corrected_error;

      total = total_t'(held[i]) <<< CorrShift;
      total = total + total_t'(2 ** (CorrShift - 1));
      for (int m = 0; m < SlopeTaps; m++) begin
        total = total + total_t'(multiple[i/BlockSyms][m][stream[i+SlopeBefore+SlopeLead-m]]);
      end
      rounded = out_t'(total >>> CorrShift);
      if (!enable_q) begin
        corrected = held[i];
      end else if (rounded > out_t'(SampleMax)) begin
        corrected = sample_t'(SampleMax);
      end else if (rounded < out_t'(SampleMin)) begin
        corrected = sample_t'(SampleMin);
      end else begin
        corrected = sample_t'(rounded);
      end
      corrected_error = vote_error_t'(error[i]) + vote_error_t'(corrected) - vote_error_t'(held[i]);
      out_d[i] = corrected;
      err_pos_d[i] = !corrected_error[VoteErrorWidth-1];
    end
  end

  // output word and votes
  sample_t      [  Syms-1:0] out_q;
  logic         [  Syms-1:0] err_pos_q;
  logic         [  Syms-1:0] dec_pos_q;
  block_phase_t [Blocks-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q     <= '0;
      err_pos_q <= '0;
      dec_pos_q <= '0;
      phase_q   <= '0;
    end else begin
      out_q <= out_d;
      err_pos_q <= err_pos_d;
      for (int i = 0; i < Syms; i++) begin
        dec_pos_q[i] <= dec_own[i][1];
      end
      phase_q <= enable_q ? tau_i : '0;
    end
  end

  assign eq_o           = out_q;
  assign vote_err_pos_o = err_pos_q;
  assign vote_dec_pos_o = dec_pos_q;
  assign vote_phase_o   = phase_q;

  `AVR_ASSERT_KNOWN(a_eq_known, eq_o)
  `AVR_ASSERT_KNOWN(a_vote_known, {vote_err_pos_o, vote_dec_pos_o, vote_phase_o})
`ifndef SYNTHESIS
  // reference correction with each product multiplied by the decided level
  sample_t [Syms-1:0] expected_d;
  logic    [Syms-1:0] expected_pos_d;
  sample_t [Syms-1:0] expected_q;
  logic    [Syms-1:0] expected_pos_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      longint sum;
      longint value;

      sum = 0;
      for (int m = 0; m < SlopeTaps; m++) begin
        sum += (2 * longint'(stream[i+SlopeBefore+SlopeLead-m]) - 3) *
            longint'(phase_tap_i[i/BlockSyms][m]);
      end
      value = longint'(held[i]) + ((sum + (longint'(1) <<< (CorrShift - 1))) >>> CorrShift);
      if (!enable_q) begin
        value = longint'(held[i]);
      end else if (value > longint'(SampleMax)) begin
        value = longint'(SampleMax);
      end else if (value < longint'(SampleMin)) begin
        value = longint'(SampleMin);
      end
      expected_d[i] = sample_t'(value);
      expected_pos_d[i] = longint'(error[i]) + value - longint'(held[i]) >= 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q     <= '0;
      expected_pos_q <= '0;
    end else begin
      expected_q     <= expected_d;
      expected_pos_q <= expected_pos_d;
    end
  end

  `AVR_ASSERT(a_correction, eq_o == expected_q && vote_err_pos_o == expected_pos_q)
`endif

endmodule
