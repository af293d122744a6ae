`include "avr_assert.svh"

module avr_chase
  import avr_pkg::*;
#(
    parameter int unsigned TestBits       = 3,
    parameter int unsigned SolvedPatterns = 1 << TestBits
) (
    input logic clk_i,
    // the assertions sample the reset in their disable condition, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input codeword_t cw_i,
    output dec_result_t result_o
);

  localparam int unsigned Patterns = 1 << TestBits;
  localparam int unsigned FirstSolved = Patterns - SolvedPatterns + 1;
  localparam int unsigned IndexWidth = $clog2(CwBits);
  localparam int unsigned SlotRelWidth = RelWidth + 1;
  localparam int unsigned MaxRel = (1 << RelWidth) - 1;
  localparam int unsigned WeightWidth = $clog2((TestBits + 2) * MaxRel + 1);
  localparam int unsigned TreeLevels = $clog2(CwBits);
  localparam int unsigned FirstLevels = TreeLevels / 2;
  localparam int unsigned Groups = (CwBits + (1 << FirstLevels) - 1) >> FirstLevels;
  localparam int unsigned LastStage = ChaseLatency - 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [WeightWidth-1:0] weight_t;

  // control pipeline
  logic   [LastStage:1] valid_q;
  epoch_t [LastStage:1] epoch_q;
  logic   [LastStage:1] chase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      epoch_q <= '0;
      chase_q <= '0;
    end else begin
      valid_q[1] <= cw_i.valid;
      epoch_q[1] <= cw_i.epoch;
      chase_q[1] <= cw_i.chase_enable;
      for (int stage = 2; stage <= LastStage; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        epoch_q[stage] <= epoch_q[stage-1];
        chase_q[stage] <= chase_q[stage-1];
      end
    end
  end

  // codeword pipeline
  logic [LastStage:1][CwBits-1:0]               bits_q;
  logic [LastStage:1]                           syndrome_zero_q;
  logic [        6:1][CwBits-1:0][RelWidth-1:0] rel_q;

  // stage 1: syndromes, first half of the least-reliable-bit tree
  gf_t                                          rx_syndrome1;
  gf_t                                          rx_syndrome3;

  avr_bch_syndrome u_syndrome (
      .bits_i     (cw_i.bits),
      .syndrome1_o(rx_syndrome1),
      .syndrome3_o(rx_syndrome3)
  );

  logic [CwBits-1:0][TestBits-1:0][SlotRelWidth-1:0] leaf_rel;
  logic [CwBits-1:0][TestBits-1:0][  IndexWidth-1:0] leaf_index;
  logic [Groups-1:0][TestBits-1:0][SlotRelWidth-1:0] group_rel;
  logic [Groups-1:0][TestBits-1:0][  IndexWidth-1:0] group_index;

  // every bit starts as a list of one, the other slots hold an empty entry
  // whose reliability is above every real one
  always_comb begin
    for (int b = 0; b < CwBits; b++) begin
      for (int slot = 0; slot < TestBits; slot++) begin
        leaf_rel[b][slot]   = (slot == 0) ? {1'b0, cw_i.rel[b]} : SlotRelWidth'(MaxRel + 1);
        leaf_index[b][slot] = (slot == 0) ? index_t'(b) : '0;
      end
    end
  end

  avr_chase_lrb_tree #(
      .Inputs   (CwBits),
      .Levels   (FirstLevels),
      .Depth    (TestBits),
      .RelBits  (SlotRelWidth),
      .IndexBits(IndexWidth)
  ) u_lrb_first (
      .rel_i  (leaf_rel),
      .index_i(leaf_index),
      .rel_o  (group_rel),
      .index_o(group_index)
  );

  gf_t [2:1] syndrome1_q;
  gf_t [2:1] syndrome3_q;
  logic [Groups-1:0][TestBits-1:0][SlotRelWidth-1:0] group_rel_q;
  logic [Groups-1:0][TestBits-1:0][IndexWidth-1:0] group_index_q;

  // stage 2: second half of the tree
  logic [0:0][TestBits-1:0][SlotRelWidth-1:0] lrb_slot_rel;
  logic [0:0][TestBits-1:0][IndexWidth-1:0] lrb_slot_index;

  avr_chase_lrb_tree #(
      .Inputs   (Groups),
      .Levels   (TreeLevels - FirstLevels),
      .Depth    (TestBits),
      .RelBits  (SlotRelWidth),
      .IndexBits(IndexWidth)
  ) u_lrb_last (
      .rel_i  (group_rel_q),
      .index_i(group_index_q),
      .rel_o  (lrb_slot_rel),
      .index_o(lrb_slot_index)
  );

  logic   [TestBits-1:0]               lrb_empty;
  rel_t   [TestBits-1:0]               lrb_rel;
  rel_t   [         6:2][TestBits-1:0] lrb_rel_q;
  index_t [ LastStage:2][TestBits-1:0] lrb_index_q;

  always_comb begin
    for (int j = 0; j < TestBits; j++) begin
      {lrb_empty[j], lrb_rel[j]} = lrb_slot_rel[0][j];
    end
  end

  // stage 3: test-pattern syndromes
  gf_t [TestBits-1:0] flip_syndrome1;
  gf_t [TestBits-1:0] flip_syndrome3;
  gf_t [Patterns-1:0] pattern_syndrome1;
  gf_t [Patterns-1:0] pattern_syndrome3;

  always_comb begin
    for (int j = 0; j < TestBits; j++) begin
      flip_syndrome1[j] = avr_bch_pkg::PositionAlpha[lrb_index_q[2][j]];
      flip_syndrome3[j] = avr_bch_pkg::PositionAlphaCube[lrb_index_q[2][j]];
    end
    for (int p = 0; p < Patterns; p++) begin
      pattern_syndrome1[p] = syndrome1_q[2];
      pattern_syndrome3[p] = syndrome3_q[2];
      for (int j = 0; j < TestBits; j++) begin
        if (p[j]) begin
          pattern_syndrome1[p] ^= flip_syndrome1[j];
          pattern_syndrome3[p] ^= flip_syndrome3[j];
        end
      end
    end
  end

  gf_t [Patterns-1:0] pattern_syndrome1_q;
  gf_t [Patterns-1:0] pattern_syndrome3_q;

  // stage 4: square, cube and determinant
  gf_t [Patterns-1:0] syndrome1_square;
  gf_t [Patterns-1:0] syndrome1_cube;
  gf_t [Patterns-1:0] determinant;

  for (genvar p = 0; p < Patterns; p++) begin : g_locator
    avr_gf_square u_square (
        .value_i (pattern_syndrome1_q[p]),
        .square_o(syndrome1_square[p])
    );

    avr_gf_mult u_cube (
        .multiplicand_i(syndrome1_square[p]),
        .multiplier_i  (pattern_syndrome1_q[p]),
        .product_o     (syndrome1_cube[p])
    );

    assign determinant[p] = syndrome1_cube[p] ^ pattern_syndrome3_q[p];
  end

  gf_t [5:4][Patterns-1:0] locator_syndrome1_q;
  gf_t [5:4][Patterns-1:0] locator_square_q;
  gf_t [5:4][Patterns-1:0] locator_determinant_q;

  // stage 5: locator case, two roots expected whenever D is nonzero
  logic [Patterns-1:0] no_error;
  logic [Patterns-1:0] expect_two;

  always_comb begin
    for (int p = 0; p < Patterns; p++) begin
      no_error[p]   = (locator_syndrome1_q[4][p] == '0) && (locator_determinant_q[4][p] == '0);
      expect_two[p] = (locator_determinant_q[4][p] != '0);
    end
  end

  logic [6:5][Patterns-1:0] no_error_q;
  logic [6:5][Patterns-1:0] expect_two_q;

  // stage 6: position match
  logic [Patterns-1:0][CwBits-1:0] match;

  for (genvar p = 0; p < Patterns; p++) begin : g_match
    if (p == 0 || p >= FirstSolved) begin : g_solved
      avr_chase_match u_match (
          .syndrome1_i       (locator_syndrome1_q[5][p]),
          .syndrome1_square_i(locator_square_q[5][p]),
          .determinant_i     (locator_determinant_q[5][p]),
          .match_o           (match[p])
      );
    end else begin : g_reused
      assign match[p] = '0;
    end
  end

  logic [Patterns-1:0][CwBits-1:0] match_q;

  // stage 7: error positions, weights, decode flags
  logic [Patterns-1:0] first_valid;
  index_t [Patterns-1:0] first_index;
  rel_t [Patterns-1:0] first_rel;
  logic [Patterns-1:0] second_valid;
  index_t [Patterns-1:0] second_index;
  rel_t [Patterns-1:0] second_rel;
  weight_t [Patterns-1:0] weight;
  change_count_t [Patterns-1:0] change_count;
  logic [Patterns-1:0] decodes;

  for (genvar p = 0; p < Patterns; p++) begin : g_candidate
    if (p == 0 || p >= FirstSolved) begin : g_solved
      avr_chase_errors u_errors (
          .match_i       (match_q[p]),
          .rel_i         (rel_q[6]),
          .first_valid_o (first_valid[p]),
          .first_index_o (first_index[p]),
          .first_rel_o   (first_rel[p]),
          .second_valid_o(second_valid[p]),
          .second_index_o(second_index[p]),
          .second_rel_o  (second_rel[p])
      );

      assign decodes[p] = no_error_q[6][p]
          || (expect_two_q[6][p] ? second_valid[p] : first_valid[p]);
    end else begin : g_reused
      // reduced layout size only, the pattern takes the errors of a solved one;
      // pattern 0 stays solved, as a pattern sharing its errors would never win
      localparam int unsigned Source = FirstSolved + (p - 1) % (SolvedPatterns - 1);

      assign first_valid[p]  = first_valid[Source];
      assign first_index[p]  = first_index[Source];
      assign first_rel[p]    = first_rel[Source];
      assign second_valid[p] = second_valid[Source];
      assign second_index[p] = second_index[Source];
      assign second_rel[p]   = second_rel[Source];
      assign decodes[p]      = decodes[Source];
    end

    avr_chase_weight #(
        .TestBits   (TestBits),
        .Pattern    (p),
        .WeightWidth(WeightWidth)
    ) u_weight (
        .lrb_index_i   (lrb_index_q[6]),
        .lrb_rel_i     (lrb_rel_q[6]),
        .first_valid_i (first_valid[p]),
        .first_index_i (first_index[p]),
        .first_rel_i   (first_rel[p]),
        .second_valid_i(second_valid[p]),
        .second_index_i(second_index[p]),
        .second_rel_i  (second_rel[p]),
        .weight_o      (weight[p]),
        .change_count_o(change_count[p])
    );
  end

  logic          [Patterns-1:0] decodes_q;
  weight_t       [Patterns-1:0] weight_q;
  change_count_t [Patterns-1:0] change_count_q;
  logic          [Patterns-1:0] first_valid_q;
  index_t        [Patterns-1:0] first_index_q;
  logic          [Patterns-1:0] second_valid_q;
  index_t        [Patterns-1:0] second_index_q;

  // stage 8: selection
  logic                         found;
  logic          [TestBits-1:0] pattern;
  weight_t                      selected_weight;

  avr_chase_select #(
      .TestBits   (TestBits),
      .WeightWidth(WeightWidth)
  ) u_select (
      .decodes_i     (decodes_q),
      .weight_i      (weight_q[Patterns-1:1]),
      .chase_enable_i(chase_q[7]),
      .found_o       (found),
      .pattern_o     (pattern),
      .weight_o      (selected_weight)
  );

  logic                         found_q;
  logic          [TestBits-1:0] pattern_q;
  logic                         error1_valid_q;
  index_t                       error1_index_q;
  logic                         error2_valid_q;
  index_t                       error2_index_q;
  change_count_t                selected_changes_q;

  // stage 9: correction and flags
  logic          [  CwBits-1:0] change;
  logic          [  CwBits-1:0] decoded;
  dec_result_t                  result_d;
  dec_result_t                  result_q;

  always_comb begin
    for (int b = 0; b < CwBits; b++) begin
      logic flip;
      logic error;
      flip = 1'b0;
      for (int j = 0; j < TestBits; j++) begin
        flip = flip || (pattern_q[j] && (lrb_index_q[LastStage][j] == index_t'(b)));
      end
      error = (error1_valid_q && (error1_index_q == index_t'(b)))
          || (error2_valid_q && (error2_index_q == index_t'(b)));
      change[b] = found_q && (flip ^ error);
    end
  end

  assign decoded = bits_q[LastStage] ^ change;

  always_comb begin
    result_d.valid         = valid_q[LastStage];
    result_d.epoch         = epoch_q[LastStage];
    result_d.data          = decoded[CwDataBits-1:0];
    result_d.syndrome_zero = valid_q[LastStage] && syndrome_zero_q[LastStage];
    result_d.corrected     = valid_q[LastStage] && found_q && (|change);
    result_d.uncorrectable = valid_q[LastStage] && !found_q;
    result_d.change_count  = (valid_q[LastStage] && found_q) ? selected_changes_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d;
    end
  end

  assign result_o = result_q;

  // data registers, not reset
  always_ff @(posedge clk_i) begin
    bits_q[1]                <= cw_i.bits;
    rel_q[1]                 <= cw_i.rel;
    syndrome_zero_q[1]       <= (rx_syndrome1 == '0) && (rx_syndrome3 == '0);
    syndrome1_q[1]           <= rx_syndrome1;
    syndrome3_q[1]           <= rx_syndrome3;
    group_rel_q              <= group_rel;
    group_index_q            <= group_index;

    syndrome1_q[2]           <= syndrome1_q[1];
    syndrome3_q[2]           <= syndrome3_q[1];
    lrb_rel_q[2]             <= lrb_rel;
    lrb_index_q[2]           <= lrb_slot_index[0];

    pattern_syndrome1_q      <= pattern_syndrome1;
    pattern_syndrome3_q      <= pattern_syndrome3;

    locator_syndrome1_q[4]   <= pattern_syndrome1_q;
    locator_square_q[4]      <= syndrome1_square;
    locator_determinant_q[4] <= determinant;

    locator_syndrome1_q[5]   <= locator_syndrome1_q[4];
    locator_square_q[5]      <= locator_square_q[4];
    locator_determinant_q[5] <= locator_determinant_q[4];
    no_error_q[5]            <= no_error;
    expect_two_q[5]          <= expect_two;

    match_q                  <= match;
    no_error_q[6]            <= no_error_q[5];
    expect_two_q[6]          <= expect_two_q[5];

    decodes_q                <= decodes;
    weight_q                 <= weight;
    change_count_q           <= change_count;
    first_valid_q            <= first_valid;
    first_index_q            <= first_index;
    second_valid_q           <= second_valid;
    second_index_q           <= second_index;

    found_q                  <= found;
    pattern_q                <= pattern;
    error1_valid_q           <= first_valid_q[pattern];
    error1_index_q           <= first_index_q[pattern];
    error2_valid_q           <= second_valid_q[pattern];
    error2_index_q           <= second_index_q[pattern];
    selected_changes_q       <= change_count_q[pattern];

    for (int stage = 2; stage <= LastStage; stage++) begin
      bits_q[stage]          <= bits_q[stage-1];
      syndrome_zero_q[stage] <= syndrome_zero_q[stage-1];
    end
    for (int stage = 2; stage <= 6; stage++) begin
      rel_q[stage] <= rel_q[stage-1];
    end
    for (int stage = 3; stage <= 6; stage++) begin
      lrb_rel_q[stage] <= lrb_rel_q[stage-1];
    end
    for (int stage = 3; stage <= LastStage; stage++) begin
      lrb_index_q[stage] <= lrb_index_q[stage-1];
    end
  end

`ifndef SYNTHESIS
  // reference checks, simulation only
  logic lrb_outranked;
  gf_t decoded_syndrome1;
  gf_t decoded_syndrome3;
  logic tie_at_best;
  logic lighter_than_pattern0;
  logic [IndexWidth:0] change_total;

  assign change_total = (IndexWidth + 1)'($countones(change));

  always_comb begin
    lrb_outranked = 1'b0;
    for (int b = 0; b < CwBits; b++) begin
      logic listed;
      listed = 1'b0;
      for (int j = 0; j < TestBits; j++) begin
        listed = listed || (lrb_index_q[2][j] == index_t'(b));
      end
      if (!listed && ({rel_q[2][b], index_t'(b)}
                      < {lrb_rel_q[2][TestBits-1], lrb_index_q[2][TestBits-1]})) begin
        lrb_outranked = 1'b1;
      end
    end
  end

  avr_bch_syndrome u_decoded_syndrome (
      .bits_i     (decoded),
      .syndrome1_o(decoded_syndrome1),
      .syndrome3_o(decoded_syndrome3)
  );

  always_comb begin
    tie_at_best           = 1'b0;
    lighter_than_pattern0 = 1'b0;
    for (int p = 1; p < Patterns; p++) begin
      if (decodes_q[p] && (weight_q[p] < weight_q[0])) begin
        lighter_than_pattern0 = 1'b1;
      end
      if (decodes_q[p] && (p != int'(pattern)) && (weight_q[p] == selected_weight)) begin
        tie_at_best = 1'b1;
      end
    end
  end

  // least reliable bits
  for (genvar j = 0; j + 1 < TestBits; j++) begin : g_lrb_order
    `AVR_ASSERT(a_lrb_order,
                valid_q[2] |-> ({lrb_rel_q[2][j], lrb_index_q[2][j]}
                < {lrb_rel_q[2][j+1], lrb_index_q[2][j+1]}))
  end
  `AVR_ASSERT(a_lrb_real, valid_q[1] |-> (lrb_empty == '0))
  `AVR_ASSERT(a_lrb_least, valid_q[2] |-> !lrb_outranked)

  // locator roots
  for (genvar p = 0; p < Patterns; p++) begin : g_root_count
    `AVR_ASSERT(a_root_count, valid_q[6] |-> ($countones(match_q[p]) <= 2))
  end

  // selection
  `AVR_ASSERT(a_pattern0_priority, valid_q[7] && decodes_q[0] |-> found && (pattern == '0))
  `AVR_ASSERT(a_chase_off, valid_q[7] && !chase_q[7] |-> !found || (pattern == '0))
  for (genvar p = 1; p < Patterns; p++) begin : g_lightest
    `AVR_ASSERT(a_lightest,
                valid_q[7] && chase_q[7] && !decodes_q[0] && decodes_q[p]
                |-> found && (selected_weight <= weight_q[p]))
  end

  // output
  `AVR_ASSERT(a_corrected_syndrome,
              result_d.corrected |-> (decoded_syndrome1 == '0) && (decoded_syndrome3 == '0))
  `AVR_ASSERT(a_uncorrectable_hard, result_d.uncorrectable |-> (decoded == bits_q[LastStage]))
  `AVR_ASSERT(a_change_count,
              valid_q[LastStage] |-> (change_total == (IndexWidth + 1)'(result_d.change_count)))
  `AVR_ASSERT(a_flags_exclusive, !(result_o.corrected && result_o.uncorrectable))
  `AVR_ASSERT(
      a_flags_need_valid,
      !result_o.valid |-> !(result_o.corrected || result_o.uncorrectable || result_o.syndrome_zero))
  `AVR_ASSERT(a_changes_need_valid, !result_o.valid |-> (result_o.change_count == '0))
  `AVR_ASSERT_KNOWN(a_input_valid_known, cw_i.valid)
  `AVR_ASSERT_KNOWN(a_result_flags_known, {result_o.valid, result_o.epoch, result_o.syndrome_zero,
                                           result_o.corrected, result_o.uncorrectable,
                                           result_o.change_count})

  `AVR_COVER(c_chase_correction, valid_q[7] && found && (pattern != '0))
  `AVR_COVER(c_equal_weights, valid_q[7] && found && (pattern != '0) && tie_at_best)
  `AVR_COVER(c_pattern0_over_lighter,
             valid_q[7] && chase_q[7] && decodes_q[0] && lighter_than_pattern0)
  `AVR_COVER(c_uncorrectable, result_o.valid && result_o.uncorrectable)
`endif

  if (TestBits < 1 || TestBits > 3) begin : g_test_bits_check
    $error("TestBits must be 1 to 3");
  end

  if (SolvedPatterns < 2 || SolvedPatterns > Patterns) begin : g_solved_check
    $error("SolvedPatterns must be 2 to 2^TestBits");
  end

endmodule
