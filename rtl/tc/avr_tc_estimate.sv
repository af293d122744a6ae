`include "avr_assert.svh"

module avr_tc_estimate
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e      BUILD      = BUILD_LARGE,
    parameter int unsigned Blocks     = 1,
    parameter int unsigned FirstBlock = 0
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  pam4_t        [             Blocks*BlockSyms-1:0]                dec_i,
    input  pam4_t                                                           lead_dec_i,
    input  slice_error_t [             Blocks*BlockSyms-1:0]                error_i,
    input  slice_error_t                                                    lead_error_i,
    input  block_sum_t   [det_block_count(BUILD)-Blocks-1:0]                neighbour_sum_i,
    input  logic         [                    GainWidth-1:0]                gain_i,
    input  tap_gain_t    [                    SlopeTaps-1:0]                tap_gain_i,
    input  slope_tap_t   [                    SlopeTaps-1:0]                tap_i,
    output block_sum_t   [                       Blocks-1:0]                sum_o,
    output block_phase_t [                       Blocks-1:0]                tau_o,
    output phase_tap_t   [                       Blocks-1:0][SlopeTaps-1:0] phase_tap_o
);

  localparam int unsigned WordBlocks = det_block_count(BUILD);
  localparam int unsigned Lookahead = lookahead_words(BUILD);
  localparam int unsigned Syms = Blocks * BlockSyms;
  localparam int unsigned KeptBlocks = (2 * Lookahead - 1) * WordBlocks - FirstBlock;
  localparam int signed ClipMax = ErrorClip;
  localparam int signed ClipMin = -ErrorClip;

  // error clipped to the vote range
  function automatic clip_t clip(slice_error_t error);
    clip_t result;
    if (error > slice_error_t'(ClipMax)) begin
      result = clip_t'(ClipMax);
    end else if (error < slice_error_t'(ClipMin)) begin
      result = clip_t'(ClipMin);
    end else begin
      result = clip_t'(error);
    end
    return result;
  endfunction

  // clipped error times the decision level -3, -1, +1 or +3
  function automatic vote_t scale(clip_t error, pam4_t dec);
    vote_t value;
    vote_t scaled;

    value = vote_t'(error);
    case (dec)
      2'd0: scaled = -(value + (value <<< 1));
      2'd1: scaled = -value;
      2'd2: scaled = value;
      default: scaled = value + (value <<< 1);
    endcase
    return scaled;
  endfunction

  // decisions of the word whose errors come next
  pam4_t [Syms-1:0] dec_q;
  pam4_t            lead_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q      <= '0;
      lead_dec_q <= '0;
    end else begin
      dec_q      <= dec_i;
      lead_dec_q <= lead_dec_i;
    end
  end

  // Mueller-Muller votes and one sum per block
  clip_t      [  Syms-1:0] clipped;
  vote_t      [  Syms-1:0] vote;
  block_sum_t [Blocks-1:0] sum_d;
  block_sum_t [Blocks-1:0] sum_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      clipped[i] = clip(error_i[i]);
    end
    for (int i = 0; i < Syms; i++) begin
      clip_t previous_clip;
      pam4_t previous_dec;

      previous_clip = (i == 0) ? clip(lead_error_i) : clipped[i-1];
      previous_dec = (i == 0) ? lead_dec_q : dec_q[i-1];
      vote[i] = scale(clipped[i], previous_dec) - scale(previous_clip, dec_q[i]);
    end
    for (int b = 0; b < Blocks; b++) begin
      sum_d[b] = '0;
      for (int i = 0; i < BlockSyms; i++) begin
        sum_d[b] = sum_d[b] + block_sum_t'(vote[b*BlockSyms+i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  assign sum_o = sum_q;

  // block sums of the word, own and neighbouring
  block_sum_t [WordBlocks-1:0] word_sum;

  for (genvar h = 0; h < WordBlocks; h++) begin : g_word_sum
    if (h >= FirstBlock && h < FirstBlock + Blocks) begin : g_own
      assign word_sum[h] = sum_q[h-FirstBlock];
    end else if (h < FirstBlock) begin : g_before
      assign word_sum[h] = neighbour_sum_i[h];
    end else begin : g_after
      assign word_sum[h] = neighbour_sum_i[h-Blocks];
    end
  end

  // Earlier block sums of the stream, oldest first. Only the blocks from FirstBlock of the
  // oldest word on are kept, since no window of these blocks reaches further back.
  block_sum_t [KeptBlocks-1:0] kept_q;
  block_sum_t [KeptBlocks-1:0] kept_d;

  if (KeptBlocks > WordBlocks) begin : g_kept_words
    assign kept_d = {word_sum, kept_q[KeptBlocks-1:WordBlocks]};
  end else begin : g_kept_part
    assign kept_d = word_sum[WordBlocks-1:WordBlocks-KeptBlocks];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
    end else begin
      kept_q <= kept_d;
    end
  end

  // window of each block, early part from the kept words, late part from the next word
  for (genvar b = 0; b < Blocks; b++) begin : g_window
    localparam int unsigned Block = FirstBlock + b;
    localparam int unsigned Early = KeptBlocks - b + WordBlocks;

    block_sum_t [Early-1:0] early;

    always_comb begin
      for (int j = 0; j < KeptBlocks - b; j++) begin
        early[j] = kept_q[j+b];
      end
      for (int h = 0; h < WordBlocks; h++) begin
        early[KeptBlocks-b+h] = word_sum[h];
      end
    end

    avr_tc_window #(
        .Early(Early),
        .Late (Block + 1)
    ) u_window (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .early_i    (early),
        .late_i     (word_sum[Block:0]),
        .gain_i     (gain_i),
        .tap_gain_i (tap_gain_i),
        .tap_i      (tap_i),
        .tau_o      (tau_o[b]),
        .phase_tap_o(phase_tap_o[b])
    );
  end

  `AVR_ASSERT_KNOWN(a_sum_known, sum_o)
`ifndef SYNTHESIS
  // The reference window is summed over the stream positions of its 21 blocks from a
  // history of whole words, and the phase and the products with the taps that follow from it
  // are checked one cycle later. The products are formed from the held phase and the taps,
  // not from the gain-tap products.
  localparam int unsigned StreamBlocks = (2 * Lookahead + 1) * WordBlocks;
  localparam int signed TauMax = 2 ** (BlockPhaseWidth - 1) - 1;
  localparam int signed TauMin = -(2 ** (BlockPhaseWidth - 1));
  localparam longint PhaseHold = longint'(1) <<< PhaseHoldShift;

  block_sum_t   [ 2*Lookahead-1:0][WordBlocks-1:0] history_q;
  block_sum_t   [StreamBlocks-1:0]                 stream;
  block_phase_t [      Blocks-1:0]                 expected_d;
  block_phase_t [      Blocks-1:0]                 expected_q;
  phase_tap_t   [      Blocks-1:0][ SlopeTaps-1:0] expected_tap_d;
  phase_tap_t   [      Blocks-1:0][ SlopeTaps-1:0] expected_tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q      <= '0;
      expected_q     <= '0;
      expected_tap_q <= '0;
    end else begin
      history_q      <= {history_q[2*Lookahead-2:0], word_sum};
      expected_q     <= expected_d;
      expected_tap_q <= expected_tap_d;
    end
  end

  always_comb begin
    for (int w = 0; w < 2 * Lookahead; w++) begin
      for (int h = 0; h < WordBlocks; h++) begin
        stream[w*WordBlocks+h] = history_q[2*Lookahead-1-w][h];
      end
    end
    for (int h = 0; h < WordBlocks; h++) begin
      stream[2*Lookahead*WordBlocks+h] = word_sum[h];
    end
    for (int b = 0; b < Blocks; b++) begin
      longint total;
      longint rounded;
      longint phase;

      total = 0;
      for (int k = 0; k < WindowBlocks; k++) begin
        total += longint'(stream[FirstBlock+b+k]);
      end
      rounded = (total * longint'(gain_i) + (longint'(1) <<< (TauShift - 1))) >>> TauShift;
      if (rounded > longint'(TauMax)) begin
        expected_d[b] = block_phase_t'(TauMax);
      end else if (rounded < longint'(TauMin)) begin
        expected_d[b] = block_phase_t'(TauMin);
      end else begin
        expected_d[b] = block_phase_t'(rounded);
      end
      phase = total * longint'(gain_i);
      if (phase > PhaseHold) begin
        phase = PhaseHold;
      end else if (phase < -PhaseHold) begin
        phase = -PhaseHold;
      end
      for (int m = 0; m < SlopeTaps; m++) begin
        expected_tap_d[b][m] = phase_tap_t'((phase * longint'(tap_i[m]) +
                                             (longint'(1) <<< (PhaseTapShift - 1))) >>> PhaseTapShift);
      end
    end
  end

  `AVR_ASSERT(a_window_sum, tau_o == expected_q)
  `AVR_ASSERT(a_phase_tap, phase_tap_o == expected_tap_q)
`endif

endmodule
