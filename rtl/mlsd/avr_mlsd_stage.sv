`include "avr_assert.svh"

module avr_mlsd_stage
  import avr_pkg::*;
  import avr_mlsd_pkg::*;
#(
    parameter int unsigned Pair = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  shift_t               rel_shift_i,
    input  merge_t               merge_i    [States][   States],
    input  metric_t [States-1:0] pm_i,
    input  pam4_t                sym_i      [States][BlockSyms],
    input  rel_t                 rel_i      [States][BlockSyms][2],
    output metric_t [States-1:0] pm_o,
    output pam4_t                sym_o      [States][BlockSyms],
    output rel_t                 rel_o      [States][BlockSyms][2]
);

  // one copy of the code per module keeps the simulator build small
  /* verilator no_inline_module */

  // slots of the kept steps
  localparam int MidSlot = 2 * int'(Pair) - int'(WarmupSyms);
  localparam int EndSlot = MidSlot + 1;
  localparam bit KeepMid = (MidSlot >= 0) && (MidSlot < int'(BlockSyms));
  localparam bit KeepEnd = (EndSlot >= 0) && (EndSlot < int'(BlockSyms));
  localparam int EndIndex = KeepEnd ? EndSlot : 0;
  localparam int OldSlots = (MidSlot < 0) ? 0
      : ((MidSlot > int'(BlockSyms)) ? int'(BlockSyms) : MidSlot);

  metric_t [States-1:0] pm_d;
  pam4_t                sym_d     [States] [BlockSyms];
  rel_t                 rel_d     [States] [BlockSyms] [2];
  logic                 select_bad[States];
  logic                 cut_zero  [States];

  // the loops stay rolled in simulation, synthesis unrolls them as usual
  always_comb begin
    /* verilator unroll_disable */
    for (int last = 0; last < States; last++) begin
      metric_t [States-1:0]             cand;
      logic    [States-1:0][States-1:0] ahead;
      logic    [       1:0][States-1:0] pick;
      metric_t                          win_cand;
      metric_t                          rival_cand;
      metric_t                          cut;
      rel_t                             cut_rel;
      rel_t    [       1:0]             mid_start;
      pam4_t                            winner;
      pam4_t                            rival;

      // add
      for (int first = 0; first < States; first++) begin
        cand[first] = pm_i[first] + metric_t'(merge_i[last][first].metric);
      end

      // pairwise order, modulo compare
      ahead = '0;
      for (int a = 0; a < States; a++) begin
        for (int b = a + 1; b < States; b++) begin
          ahead[a][b] = metric_ahead(cand[a], cand[b]);
        end
      end

      pick = rank_pick(ahead);

      // winner, rival and one scaled difference
      winner = onehot_index(pick[0]);
      rival = onehot_index(pick[1]);
      win_cand = '0;
      rival_cand = '0;
      for (int a = 0; a < States; a++) begin
        win_cand |= pick[0][a] ? cand[a] : '0;
        rival_cand |= pick[1][a] ? cand[a] : '0;
      end

      cut = rival_cand - win_cand;
      cut_rel = rel_scale(gap_t'(cut), rel_shift_i);

      pm_d[last] = win_cand;

      for (int bit_index = 0; bit_index < 2; bit_index++) begin
        mid_start[bit_index] = merge_i[last][winner].mid_split[bit_index] ?
            merge_i[last][winner].mid_rel : RelMax;
      end

      // survivor exchange and soft update
      /* verilator unroll_disable */
      for (int slot = 0; slot < int'(BlockSyms); slot++) begin
        logic [1:0] differs;
        sym_d[last][slot]    = '0;
        rel_d[last][slot][0] = '0;
        rel_d[last][slot][1] = '0;
        differs              = '0;
        if (slot < OldSlots) begin
          differs = gray(sym_i[winner][slot]) ^ gray(sym_i[rival][slot]);
          sym_d[last][slot] = sym_i[winner][slot];
          for (int bit_index = 0; bit_index < 2; bit_index++) begin
            rel_d[last][slot][bit_index] =
                lower_rel(rel_i[winner][slot][bit_index], cut_rel, differs[bit_index]);
          end
        end else if (KeepMid && (slot == MidSlot)) begin
          differs = gray(merge_i[last][winner].mid) ^ gray(merge_i[last][rival].mid);
          sym_d[last][slot] = merge_i[last][winner].mid;
          for (int bit_index = 0; bit_index < 2; bit_index++) begin
            rel_d[last][slot][bit_index] =
                lower_rel(mid_start[bit_index], cut_rel, differs[bit_index]);
          end
        end else if (KeepEnd && (slot == EndSlot)) begin
          sym_d[last][slot]    = pam4_t'(last);
          rel_d[last][slot][0] = RelMax;
          rel_d[last][slot][1] = RelMax;
        end
      end

      select_bad[last] = !single_bit(pick[0]) || !single_bit(pick[1]) ||
          ((pick[0] & pick[1]) != '0) || (cut > metric_t'(GapMax));
      cut_zero[last] = (cut_rel == '0);
    end
  end

  metric_t [States-1:0] pm_q;
  pam4_t                sym_q[States][BlockSyms];
  rel_t                 rel_q[States][BlockSyms] [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_q  <= '0;
      sym_q <= '{default: '0};
      rel_q <= '{default: '0};
    end else begin
      pm_q  <= pm_d;
      sym_q <= sym_d;
      rel_q <= rel_d;
    end
  end

  assign pm_o  = pm_q;
  assign sym_o = sym_q;
  assign rel_o = rel_q;

  // invariants
  logic pm_wide;
  logic any_select_bad;
  logic any_cut_zero;
  logic end_bad;
  logic loaded_q;

  // the survivors hold reset values until the first edge after release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    pm_wide        = 1'b0;
    any_select_bad = 1'b0;
    any_cut_zero   = 1'b0;
    end_bad        = 1'b0;
    for (int a = 0; a < States; a++) begin
      any_select_bad = any_select_bad || select_bad[a];
      any_cut_zero   = any_cut_zero || cut_zero[a];
      end_bad        = end_bad || (KeepEnd && (sym_q[a][EndIndex] != pam4_t'(a)));
      for (int b = a + 1; b < States; b++) begin
        pm_wide = pm_wide || (metric_mag(pm_q[a] - pm_q[b]) > metric_t'(PairMax));
      end
    end
  end

  // one assertion per check, because every assertion is built per instance in simulation
  `AVR_ASSERT(a_select_order, !any_select_bad)
  `AVR_ASSERT(a_pm_spread, !pm_wide)
  `AVR_ASSERT(a_end_symbol, !loaded_q || !end_bad)
  `AVR_ASSERT_KNOWN(a_pm_known, pm_q)
  `AVR_COVER(c_cut_zero, any_cut_zero)

endmodule
