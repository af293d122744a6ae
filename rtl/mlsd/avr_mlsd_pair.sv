`include "avr_assert.svh"

module avr_mlsd_pair
  import avr_pkg::*;
  import avr_mlsd_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  sample_t     [1:0] sample_i,
    input  near_table_t       expected_i,
    input  shift_t            rel_shift_i,
    output merge_t            merge_o    [States][States]
);

  // one copy of the code per module keeps the simulator build small
  /* verilator no_inline_module */

  // branch metrics, [step][current][previous]
  bm_t bm_d[2][States][States];
  bm_t bm  [2][States][States];

  // the loops stay rolled in simulation, synthesis unrolls them as usual
  always_comb begin
    /* verilator unroll_disable */
    for (int step = 0; step < 2; step++) begin
      /* verilator unroll_disable */
      for (int cur = 0; cur < States; cur++) begin
        for (int prev = 0; prev < States; prev++) begin
          logic signed [  DiffWidth-1:0] diff;
          logic        [  DiffWidth-1:0] mag;
          logic        [   MagWidth-1:0] clipped;
          logic        [SquareWidth-1:0] square;
          diff = DiffWidth'($signed(sample_i[step])) - DiffWidth'($signed(expected_i[cur][prev]));
          mag = diff[DiffWidth-1] ? DiffWidth'(-diff) : DiffWidth'(diff);
          clipped = (mag > DiffWidth'(MagMax)) ? MagWidth'(MagMax) : mag[MagWidth-1:0];
          square = SquareWidth'(clipped) * SquareWidth'(clipped);
          bm_d[step][cur][prev] = BmWidth'(square >> BmFracBits);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bm <= '{default: '0};
    end else begin
      bm <= bm_d;
    end
  end

  // two-step merge over the middle state, [last][first]
  merge_t merge_d  [States][States];
  merge_t merge_q  [States][States];
  logic   merge_bad[States][States];
  logic   gap_zero [States][States];

  always_comb begin
    /* verilator unroll_disable */
    for (int last = 0; last < States; last++) begin
      /* verilator unroll_disable */
      for (int first = 0; first < States; first++) begin
        pair_metric_t [States-1:0]             sum;
        logic         [States-1:0][States-1:0] ahead;
        logic         [       1:0][States-1:0] pick;
        pam4_t                                 mid;
        pam4_t                                 alt;
        pair_metric_t                          best_sum;
        pair_metric_t                          alt_sum;
        pair_metric_t                          mid_gap;

        for (int mid_state = 0; mid_state < States; mid_state++) begin
          sum[mid_state] = PairWidth'(bm[0][mid_state][first]) + PairWidth'(bm[1][last][mid_state]);
        end

        // pairwise order
        ahead = '0;
        for (int a = 0; a < States; a++) begin
          for (int b = a + 1; b < States; b++) begin
            ahead[a][b] = (sum[a] <= sum[b]);
          end
        end

        pick = rank_pick(ahead);
        mid = onehot_index(pick[0]);
        alt = onehot_index(pick[1]);

        // one gap per merge, scaled after the selection
        best_sum = '0;
        alt_sum = '0;
        for (int a = 0; a < States; a++) begin
          best_sum |= pick[0][a] ? sum[a] : '0;
          alt_sum |= pick[1][a] ? sum[a] : '0;
        end

        mid_gap = alt_sum - best_sum;

        merge_d[last][first].metric = best_sum;
        merge_d[last][first].mid = mid;
        merge_d[last][first].mid_split = gray(mid) ^ gray(alt);
        merge_d[last][first].mid_rel = rel_scale(gap_t'(mid_gap), rel_shift_i);

        merge_bad[last][first] = !single_bit(pick[0]) || !single_bit(pick[1]) ||
            ((pick[0] & pick[1]) != '0) || (best_sum > alt_sum) || (best_sum > PairWidth'(PairMax));
        gap_zero[last][first] = (mid_gap == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= '{default: '0};
    end else begin
      merge_q <= merge_d;
    end
  end

  assign merge_o = merge_q;

  // invariants
  logic bm_wide;
  logic any_merge_bad;
  logic any_gap_zero;

  always_comb begin
    bm_wide = 1'b0;
    any_merge_bad = 1'b0;
    any_gap_zero = 1'b0;
    for (int cur = 0; cur < States; cur++) begin
      for (int prev = 0; prev < States; prev++) begin
        bm_wide = bm_wide || (bm[0][cur][prev] > BmWidth'(BmMax))
            || (bm[1][cur][prev] > BmWidth'(BmMax));
        any_merge_bad = any_merge_bad || merge_bad[cur][prev];
        any_gap_zero = any_gap_zero || gap_zero[cur][prev];
      end
    end
  end

  // one assertion per check, because every assertion is built per instance in simulation
  `AVR_ASSERT(a_bm_range, !bm_wide)
  `AVR_ASSERT(a_merge_order, !any_merge_bad)
  `AVR_ASSERT_KNOWN(a_bm_known, bm[0][0][0])
  `AVR_COVER(c_bm_clipped, bm[0][0][0] == BmWidth'(BmMax))
  `AVR_COVER(c_mid_gap_zero, any_gap_zero)

endmodule
