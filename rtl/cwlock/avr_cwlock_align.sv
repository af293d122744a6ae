`include "avr_assert.svh"

module avr_cwlock_align
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  bit_pair_t [syms_per_word(BUILD)-1:0] bits_i,
    input  offset_t                              offset_i,
    input  epoch_t                               epoch_i,
    input  logic                                 moved_i,
    input  logic                                 chase_mode_i,
    input  logic                                 cycle_odd_i,
    output codeword_t [   lane_count(BUILD)-1:0] cw_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Lanes = lane_count(BUILD);
  localparam int unsigned Depth = align_cycles(BUILD);
  localparam int unsigned History = Depth - 1;
  localparam int unsigned StreamShift = FfeShift + MlsdShift;
  localparam int unsigned AmountWidth = $clog2(Syms);
  localparam int unsigned LastWordSyms = StreamShift - 1;

  // offset within the word and rotation amount
  offset_t                   offset_in_word;
  offset_t                   amount_sum;
  logic    [AmountWidth-1:0] amount;

  always_comb begin
    offset_in_word = (offset_i >= offset_t'(Syms)) ? offset_i - offset_t'(Syms) : offset_i;
    amount_sum = offset_in_word + offset_t'(StreamShift);
    amount = (amount_sum >= offset_t'(Syms)) ? AmountWidth'(amount_sum - offset_t'(Syms))
        : AmountWidth'(amount_sum);
  end

  // rotation, one power of two per level
  bit_pair_t [AmountWidth:0][Syms-1:0] level;

  assign level[0] = bits_i;

  for (genvar k = 0; k < AmountWidth; k++) begin : g_level
    for (genvar r = 0; r < Syms; r++) begin : g_sym
      assign level[k+1][r] = amount[k] ? level[k][(r+(1<<k))%Syms] : level[k][r];
    end
  end

  // rotated words, newest first
  bit_pair_t [History-1:0][Syms-1:0] rotated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotated_q <= '0;
    end else begin
      rotated_q[0] <= level[AmountWidth];
      for (int k = 1; k < History; k++) begin
        rotated_q[k] <= rotated_q[k-1];
      end
    end
  end

  // chase mode that the demapper applied to each of those words
  logic [History-1:0] chase_mode_q;
  logic               pair_chase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chase_mode_q <= '0;
    end else begin
      chase_mode_q[0] <= chase_mode_i;
      for (int k = 1; k < History; k++) begin
        chase_mode_q[k] <= chase_mode_q[k-1];
      end
    end
  end

  // the pair takes the mode of the word that holds its first symbol
  assign pair_chase = (amount_sum >= offset_t'(Syms)) ? chase_mode_q[History-2]
      : chase_mode_q[History-1];

  // moves seen in the cycles before this one, reset counts as a move
  logic               reset_cycle_q;
  logic               realign;
  logic [History-2:0] moved_hist_q;
  logic               pair_valid;

  assign realign = moved_i || reset_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_cycle_q <= 1'b1;
      moved_hist_q  <= '0;
    end else begin
      reset_cycle_q   <= 1'b0;
      moved_hist_q[0] <= realign;
      for (int k = 1; k < History - 1; k++) begin
        moved_hist_q[k] <= moved_hist_q[k-1];
      end
    end
  end

  assign pair_valid = !realign && (moved_hist_q == '0);

  // pair assembly
  bit_pair_t [PairSyms-1:0] pair;

  always_comb begin
    for (int p = 0; p < PairSyms; p++) begin
      int unsigned index;
      index   = int'(offset_in_word) + StreamShift + p;
      pair[p] = '0;

      // older words, already rotated
      for (int k = 0; k < History; k++) begin
        if (index >= k * Syms && index < (k + 1) * Syms) begin
          pair[p] = rotated_q[History-1-k][p%Syms];
        end
      end

      // last word, straight from the input
      for (int q = 0; q < LastWordSyms; q++) begin
        if (History * Syms + q >= StreamShift + p && History * Syms + q < StreamShift + p + Syms)
        begin
          if (index == History * Syms + q) begin
            pair[p] = bits_i[q];
          end
        end
      end
    end
  end

  // split into codewords and remove the coset
  codeword_t cw_a;
  codeword_t cw_b;

  always_comb begin
    cw_a.valid = pair_valid;
    cw_a.epoch = epoch_i;
    cw_a.chase_enable = pair_chase;
    cw_b.valid = pair_valid;
    cw_b.epoch = epoch_i;
    cw_b.chase_enable = pair_chase;
    for (int i = 0; i < CwSyms; i++) begin
      cw_a.bits[2*i] = pair[2*i].msb;
      cw_a.bits[2*i+1] = pair[2*i].lsb;
      cw_a.rel[2*i] = pair[2*i].rel_msb;
      cw_a.rel[2*i+1] = pair[2*i].rel_lsb;
      cw_b.bits[2*i] = pair[2*i+1].msb;
      cw_b.bits[2*i+1] = pair[2*i+1].lsb;
      cw_b.rel[2*i] = pair[2*i+1].rel_msb;
      cw_b.rel[2*i+1] = pair[2*i+1].rel_lsb;
    end
    cw_a.bits[CwBits-1:CwDataBits] = cw_a.bits[CwBits-1:CwDataBits] ^ avr_bch_pkg::CosetA;
    cw_b.bits[CwBits-1:CwDataBits] = cw_b.bits[CwBits-1:CwDataBits] ^ avr_bch_pkg::CosetB;
  end

  // output registers
  codeword_t [Lanes-1:0] cw_q;

  if (Lanes == 2) begin : g_two_lanes
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cw_q <= '0;
      end else begin
        cw_q[0] <= cw_a;
        cw_q[1] <= cw_b;
      end
    end

    logic unused_cycle_odd;
    assign unused_cycle_odd = cycle_odd_i;

    `AVR_ASSERT(a_move_invalidates, $past(moved_i) |-> !cw_o[0].valid && !cw_o[1].valid)
  end else begin : g_one_lane
    // A leaves in the word slot of the pair start, B is held for one cycle
    logic      a_slot;
    codeword_t held_b_q;

    assign a_slot = cycle_odd_i != (offset_i >= offset_t'(CwSyms));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cw_q     <= '0;
        held_b_q <= '0;
      end else if (a_slot) begin
        cw_q[0]  <= cw_a;
        held_b_q <= cw_b;
      end else begin
        cw_q[0]        <= held_b_q;
        held_b_q.valid <= 1'b0;
      end
    end

    `AVR_ASSERT(a_move_invalidates, $past(moved_i) && $past(a_slot) |-> !cw_o[0].valid)
    `AVR_COVER(c_double_a, a_slot && $past(a_slot))
    `AVR_COVER(c_double_b, !a_slot && !$past(a_slot))
  end

  assign cw_o = cw_q;

  // checks
  `AVR_ASSERT_KNOWN(a_offset_known, offset_i)
  `AVR_ASSERT_KNOWN(a_cw_known, cw_o)
  `AVR_ASSERT(a_offset_range, offset_i < offset_t'(PairSyms))
  `AVR_ASSERT(a_amount_range, amount < AmountWidth'(Syms))
  `AVR_COVER(c_last_word_used, int'(offset_in_word) + StreamShift + PairSyms > History * Syms)

endmodule
