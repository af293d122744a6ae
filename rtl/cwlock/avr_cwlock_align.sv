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
  localparam int unsigned WindowWords = align_window_words(BUILD);
  localparam int unsigned History = WindowWords - 1;
  localparam int unsigned AmountWidth = $clog2(Syms);
  localparam int unsigned SymAmountWidth = $clog2(BlockSyms);
  localparam int unsigned BlockLevels = AmountWidth - SymAmountWidth;
  localparam int unsigned LastWordSyms = StreamShift - 1;

  // the window must reach the last symbol of a pair that starts at the end of a word
  if (Syms % BlockSyms != 0 || WindowWords * Syms < Syms - 1 + StreamShift + PairSyms) begin : g_size_check
    $error("aligner window is shorter than the furthest pair");
  end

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

  // rotation by whole blocks, one power of two per level
  bit_pair_t [BlockLevels:0][Syms-1:0] block_level;

  assign block_level[0] = bits_i;

  for (genvar k = 0; k < BlockLevels; k++) begin : g_block_level
    localparam int unsigned Shift = BlockSyms << k;

    for (genvar r = 0; r < Syms; r++) begin : g_sym
      assign block_level[k+1][r] = amount[SymAmountWidth+k] ? block_level[k][(r+Shift)%Syms]
          : block_level[k][r];
    end
  end

  // The rotation is split by a register, so every input of the assembly stage
  // is delayed with it and the unit keeps one cycle of latency more.
  bit_pair_t [          Syms-1:0] block_rotated_q;
  logic      [SymAmountWidth-1:0] sym_amount_q;
  bit_pair_t [  LastWordSyms-1:0] last_q;
  offset_t                        offset_q;
  epoch_t                         epoch_q;
  logic                           chase_mode_q;
  logic                           cycle_odd_q;
  logic                           reset_cycle_q;
  logic                           realign_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_rotated_q <= '0;
      sym_amount_q    <= '0;
      last_q          <= '0;
      offset_q        <= '0;
      epoch_q         <= '0;
      chase_mode_q    <= 1'b0;
      cycle_odd_q     <= 1'b0;
      reset_cycle_q   <= 1'b1;
      realign_q       <= 1'b1;
    end else begin
      block_rotated_q <= block_level[BlockLevels];
      sym_amount_q    <= amount[SymAmountWidth-1:0];
      last_q          <= bits_i[LastWordSyms-1:0];
      offset_q        <= offset_i;
      epoch_q         <= epoch_i;
      chase_mode_q    <= chase_mode_i;
      cycle_odd_q     <= cycle_odd_i;
      reset_cycle_q   <= 1'b0;
      realign_q       <= moved_i || reset_cycle_q;
    end
  end

  // rotation by symbols within the block span, one power of two per level
  bit_pair_t [SymAmountWidth:0][Syms-1:0] sym_level;
  bit_pair_t [        Syms-1:0]           rotated;

  assign sym_level[0] = block_rotated_q;

  for (genvar k = 0; k < SymAmountWidth; k++) begin : g_sym_level
    for (genvar r = 0; r < Syms; r++) begin : g_sym
      assign sym_level[k+1][r] = sym_amount_q[k] ? sym_level[k][(r+(1<<k))%Syms] : sym_level[k][r];
    end
  end

  assign rotated = sym_level[SymAmountWidth];

  // rotated words, newest first
  bit_pair_t [History-1:0][Syms-1:0] rotated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotated_q <= '0;
    end else begin
      rotated_q[0] <= rotated;
      for (int k = 1; k < History; k++) begin
        rotated_q[k] <= rotated_q[k-1];
      end
    end
  end

  // assembly offset
  offset_t assembly_in_word;
  logic    first_in_next_word;

  assign assembly_in_word   = (offset_q >= offset_t'(Syms)) ? offset_q - offset_t'(Syms) : offset_q;
  assign first_in_next_word = assembly_in_word + offset_t'(StreamShift) >= offset_t'(Syms);

  // chase mode that the demapper applied to each of those words
  logic [History-1:0] chase_mode_hist_q;
  logic               pair_chase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chase_mode_hist_q <= '0;
    end else begin
      chase_mode_hist_q[0] <= chase_mode_q;
      for (int k = 1; k < History; k++) begin
        chase_mode_hist_q[k] <= chase_mode_hist_q[k-1];
      end
    end
  end

  // the pair takes the mode of the word that holds its first symbol
  assign pair_chase = first_in_next_word ? chase_mode_hist_q[History-2]
      : chase_mode_hist_q[History-1];

  // moves seen in the cycles before this one, reset counts as a move
  logic [History-2:0] moved_hist_q;
  logic               pair_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_hist_q <= '0;
    end else begin
      moved_hist_q[0] <= realign_q;
      for (int k = 1; k < History - 1; k++) begin
        moved_hist_q[k] <= moved_hist_q[k-1];
      end
    end
  end

  assign pair_valid = !realign_q && (moved_hist_q == '0);

  // pair assembly
  bit_pair_t [PairSyms-1:0] pair;

  always_comb begin
    for (int p = 0; p < PairSyms; p++) begin
      int unsigned index;
      index   = int'(assembly_in_word) + StreamShift + p;
      pair[p] = '0;

      // older words, already rotated
      for (int k = 0; k < History; k++) begin
        if (index >= k * Syms && index < (k + 1) * Syms) begin
          pair[p] = rotated_q[History-1-k][p%Syms];
        end
      end

      // last word, not rotated
      for (int q = 0; q < LastWordSyms; q++) begin
        if (History * Syms + q >= StreamShift + p && History * Syms + q < StreamShift + p + Syms)
        begin
          if (index == History * Syms + q) begin
            pair[p] = last_q[q];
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
    cw_a.epoch = epoch_q;
    cw_a.chase_enable = pair_chase;
    cw_b.valid = pair_valid;
    cw_b.epoch = epoch_q;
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
    assign unused_cycle_odd = cycle_odd_q;

    `AVR_ASSERT(a_move_invalidates, $past(moved_i, 2) |-> !cw_o[0].valid && !cw_o[1].valid)
  end else begin : g_one_lane
    // A leaves in the word slot of the pair start, B is held for one cycle
    logic      a_slot;
    codeword_t held_b_q;

    assign a_slot = cycle_odd_q != (offset_q >= offset_t'(CwSyms));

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

    `AVR_ASSERT(a_move_invalidates, $past(moved_i, 2) && $past(a_slot) |-> !cw_o[0].valid)
    `AVR_COVER(c_double_a, a_slot && $past(a_slot))
    `AVR_COVER(c_double_b, !a_slot && !$past(a_slot))
  end

  assign cw_o = cw_q;

`ifndef SYNTHESIS
  // symbol 0 of each rotated word, taken from the word before it was split
  bit_pair_t first_sym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_sym_q <= '0;
    end else begin
      first_sym_q <= bits_i[amount];
    end
  end

  `AVR_ASSERT(a_rotation_first, $past(rst_ni) |-> rotated[0] == first_sym_q)
`endif

  // checks
  `AVR_ASSERT_KNOWN(a_offset_known, offset_i)
  `AVR_ASSERT_KNOWN(a_cw_known, cw_o)
  `AVR_ASSERT(a_offset_range, offset_i < offset_t'(PairSyms))
  `AVR_ASSERT(a_amount_range, amount < AmountWidth'(Syms))
  `AVR_COVER(c_last_word_used, int'(assembly_in_word) + StreamShift + PairSyms > History * Syms)

endmodule
