`include "avr_assert.svh"

module avr_adapt_slope_vote
  import avr_pkg::*;
  import avr_adapt_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic          [          syms_per_word(BUILD)-1:0] err_pos_i,
    input  logic          [          syms_per_word(BUILD)-1:0] dec_pos_i,
    input  block_phase_t  [syms_per_word(BUILD)/GroupSyms-1:0] phase_i,
    input  threshold_t                                         threshold_i,
    input  logic                                               vote_i,
    input  logic                                               first_i,
    input  logic          [               GroupIndexWidth-1:0] group_i,
    input  logic                                               clear_i,
    output slope_totals_t                                      totals_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Groups = Syms / GroupSyms;
  localparam int unsigned Lag = SlopeTaps - 1 - SlopeLead;
  localparam int unsigned ExtSyms = Syms + SlopeTaps - 1;
  localparam int unsigned WindowSyms = GroupSyms + SlopeTaps - 1;

  typedef logic [BlockPhaseWidth-1:0] magnitude_t;

  // vote word of the previous cycle and the last decisions of the one before
  logic         [  Syms-1:0] err_pos_q;
  logic         [  Syms-1:0] dec_pos_q;
  block_phase_t [Groups-1:0] phase_q;
  logic         [   Lag-1:0] tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pos_q <= '0;
      dec_pos_q <= '0;
      phase_q   <= '0;
      tail_q    <= '0;
    end else begin
      err_pos_q <= err_pos_i;
      dec_pos_q <= dec_pos_i;
      phase_q   <= phase_i;
      tail_q    <= dec_pos_q[Syms-1-:Lag];
    end
  end

  // bit Lag + p holds the decision at position p of the voting word, p = -Lag to Syms + SlopeLead - 1
  logic [ExtSyms-1:0] extended;

  assign extended = {dec_pos_i[SlopeLead-1:0], dec_pos_q, tail_q};

  // group selection
  logic         [WindowSyms-1:0] window;
  logic         [ GroupSyms-1:0] group_err;
  block_phase_t                  group_phase;

  always_comb begin
    window      = '0;
    group_err   = '0;
    group_phase = '0;
    for (int group = 0; group < Groups; group++) begin
      if (group_i == GroupIndexWidth'(group)) begin
        window      = extended[group*GroupSyms+:WindowSyms];
        group_err   = err_pos_q[group*GroupSyms+:GroupSyms];
        group_phase = phase_q[group];
      end
    end
  end

  function automatic group_count_t ones(logic [GroupSyms-1:0] bits);
    group_count_t count;
    count = '0;
    for (int m = 0; m < GroupSyms; m++) begin
      count += group_count_t'(bits[m]);
    end
    return count;
  endfunction

  // tap m weighs the decision SlopeLead - m symbols after the voting one
  group_count_t [SlopeTaps-1:0] agree;
  group_count_t [SlopeTaps-1:0] plus;
  magnitude_t                   magnitude;
  logic                         counted;

  always_comb begin
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      logic [GroupSyms-1:0] dec;
      dec        = window[SlopeTaps-1-tap+:GroupSyms];
      agree[tap] = ones(~(group_err ^ dec));
      plus[tap]  = ones(dec);
    end
    magnitude = group_phase[BlockPhaseWidth-1] ? magnitude_t'(-group_phase)
                                               : magnitude_t'(group_phase);
    counted = magnitude >= magnitude_t'(threshold_i);
  end

  // stage a: group counts
  group_count_t [SlopeTaps-1:0] agree_q;
  group_count_t [SlopeTaps-1:0] plus_q;
  logic                         counted_q;
  logic                         negative_q;
  logic                         valid_q;
  logic                         first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agree_q    <= '0;
      plus_q     <= '0;
      counted_q  <= 1'b0;
      negative_q <= 1'b0;
      valid_q    <= 1'b0;
      first_q    <= 1'b0;
    end else begin
      valid_q <= vote_i && !clear_i;
      first_q <= first_i;
      if (vote_i) begin
        agree_q    <= agree;
        plus_q     <= plus;
        counted_q  <= counted;
        negative_q <= group_phase[BlockPhaseWidth-1];
      end
    end
  end

  // stage b: totals of the period, a block under the threshold adds nothing
  group_vote_t   [SlopeTaps-1:0] group_vote;
  slope_totals_t                 totals_d;
  slope_totals_t                 totals_q;

  always_comb begin
    for (int tap = 0; tap < SlopeTaps; tap++) begin
      group_vote[tap] = group_vote_t'({1'b0, agree_q[tap], 1'b0}) - group_vote_t'(GroupSyms);
      if (negative_q) begin
        group_vote[tap] = -group_vote[tap];
      end
    end
  end

  always_comb begin
    slope_totals_t base;
    base = first_q ? '0 : totals_q;
    totals_d = base;
    if (counted_q) begin
      for (int tap = 0; tap < SlopeTaps; tap++) begin
        totals_d.vote[tap] = base.vote[tap] + VoteWidth'(group_vote[tap]);
        totals_d.plus[tap] = base.plus[tap] + CountWidth'(plus_q[tap]);
      end
      totals_d.count = base.count + CountWidth'(GroupSyms);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      totals_q <= '0;
    end else if (clear_i) begin
      totals_q <= '0;
    end else if (valid_q) begin
      totals_q <= totals_d;
    end
  end

  assign totals_o = totals_q;

  if (Lag == 0 || SlopeLead == 0 || SlopeTaps - 1 > GroupSyms) begin : g_span_check
    $error("the slope taps must reach both neighbouring symbols and stay within a group");
  end

  // every counted symbol adds one vote of plus or minus one to each tap
  for (genvar tap = 0; tap < SlopeTaps; tap++) begin : g_tap
    `AVR_ASSERT(a_vote_within_count,
                totals_q.vote[tap] <= vote_t'(totals_q.count)
                && totals_q.vote[tap] >= -vote_t'(totals_q.count))
    `AVR_ASSERT(a_vote_parity, totals_q.vote[tap][0] == 1'b0)
    `AVR_ASSERT(a_plus_within_count, totals_q.plus[tap] <= totals_q.count)
  end
  `AVR_ASSERT(a_count_whole_blocks, totals_q.count[$clog2(GroupSyms)-1:0] == '0)
  `AVR_ASSERT(a_count_in_range, 32'(totals_q.count) <= Syms)
  `AVR_ASSERT(a_first_with_vote, first_i |-> vote_i)
  `AVR_ASSERT_KNOWN(a_totals_known, totals_o)
  `AVR_COVER(c_below_threshold, vote_i && !counted && (group_phase != '0))
  `AVR_COVER(c_negative_counted, vote_i && counted && group_phase[BlockPhaseWidth-1])

endmodule
