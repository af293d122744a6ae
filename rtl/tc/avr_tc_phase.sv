`include "avr_assert.svh"

module avr_tc_phase
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  pam4_t        [          syms_per_word(BUILD)-1:0] dec_i,
    input  slice_error_t [          syms_per_word(BUILD)-1:0] error_i,
    output tau_t         [syms_per_word(BUILD)/BlockSyms-1:0] tau_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Blocks = Syms / BlockSyms;
  localparam int unsigned Shift = tau_shift(BUILD);
  localparam int signed ClipMax = ErrorClip;
  localparam int signed ClipMin = -ErrorClip;
  localparam int signed TauMax = 2 ** (TauWidth - 1) - 1;
  localparam int signed TauMin = -(2 ** (TauWidth - 1));

  // error clipped to the vote range
  function automatic clip_t clip(slice_error_t error);
    if (error > slice_error_t'(ClipMax)) begin
      return clip_t'(ClipMax);
    end else if (error < slice_error_t'(ClipMin)) begin
      return clip_t'(ClipMin);
    end
    return clip_t'(error);
  endfunction

  // clipped error times the decision level -3, -1, +1 or +3
  function automatic vote_t scale(clip_t error, pam4_t dec);
    vote_t value;

    value = vote_t'(error);
    case (dec)
      2'd0: return -(value + (value <<< 1));
      2'd1: return -value;
      2'd2: return value;
      default: return value + (value <<< 1);
    endcase
  endfunction

  // Mueller-Muller vote of the pair ending at each symbol
  clip_t [Syms-1:0] clipped;
  vote_t [Syms-1:0] vote;
  clip_t            last_clip_q;
  pam4_t            last_dec_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      clipped[i] = clip(error_i[i]);
    end
    for (int i = 0; i < Syms; i++) begin
      clip_t previous_clip;
      pam4_t previous_dec;

      previous_clip = (i == 0) ? last_clip_q : clipped[i-1];
      previous_dec = (i == 0) ? last_dec_q : dec_i[i-1];
      vote[i] = scale(clipped[i], previous_dec) - scale(previous_clip, dec_i[i]);
    end
  end

  // Each window and partial sum is written as one flat sum of votes so that synthesis
  // builds a single carry-save tree per output instead of chained block adders.
  window_t [Blocks-1:0] prefix;
  window_t [Blocks-1:0] suffix;
  window_t              total;

  always_comb begin
    total = '0;
    for (int k = 0; k < Syms; k++) begin
      total = total + window_t'(vote[k]);
    end
    for (int g = 0; g < Blocks; g++) begin
      prefix[g] = '0;
      suffix[g] = '0;
      for (int k = 0; k < Syms; k++) begin
        if (k < (g + 1) * BlockSyms) begin
          prefix[g] = prefix[g] + window_t'(vote[k]);
        end
        if (k >= g * BlockSyms) begin
          suffix[g] = suffix[g] + window_t'(vote[k]);
        end
      end
    end
  end

  // window of the previous word, then its rounded and saturated phase
  window_t [Blocks-1:0] head_q;
  window_t [Blocks-1:0] tail_q;
  window_t [Blocks-1:0] head_d;
  tau_t    [Blocks-1:0] tau_d;
  tau_t    [Blocks-1:0] tau_q;

  always_comb begin
    for (int g = 0; g < Blocks; g++) begin
      window_t window;
      window_t rounded;

      window  = head_q[g] + prefix[g];
      rounded = (window + window_t'(2 ** (Shift - 1))) >>> Shift;
      if (rounded > window_t'(TauMax)) begin
        tau_d[g] = tau_t'(TauMax);
      end else if (rounded < window_t'(TauMin)) begin
        tau_d[g] = tau_t'(TauMin);
      end else begin
        tau_d[g] = tau_t'(rounded);
      end
      head_d[g] = tail_q[g] + total;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_clip_q <= '0;
      last_dec_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      tau_q       <= '0;
    end else begin
      last_clip_q <= clipped[Syms-1];
      last_dec_q  <= dec_i[Syms-1];
      head_q      <= head_d;
      tail_q      <= suffix;
      tau_q       <= tau_d;
    end
  end

  assign tau_o = tau_q;

  `AVR_ASSERT_KNOWN(a_tau_known, tau_o)
  `AVR_ASSERT(a_total_is_prefix, total == prefix[Blocks-1])
  `AVR_ASSERT(a_total_is_suffix, total == suffix[0])

endmodule
