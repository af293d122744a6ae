`include "avr_assert.svh"

module avr_mlsd_block
  import avr_pkg::*;
  import avr_mlsd_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  sample_t     [    Pairs-1:0][1:0] sample_i,
    input  near_table_t [    Pairs-1:0]      expected_i,
    input  shift_t      [    Pairs-1:0]      merge_shift_i,
    input  shift_t      [    Pairs-1:0]      stage_shift_i,
    input  logic                             valid_i,
    output det_sym_t    [BlockSyms-1:0]      det_o
);

  // one copy of the code per module keeps the simulator build small
  /* verilator no_inline_module */

  // pair units
  merge_t merge[Pairs][States][States];

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    avr_mlsd_pair u_pair (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .sample_i   (sample_i[pair]),
        .expected_i (expected_i[pair]),
        .rel_shift_i(merge_shift_i[pair]),
        .merge_o    (merge[pair])
    );
  end

  // trellis stages
  metric_t [States-1:0] pm [Pairs+1];
  pam4_t                sym[Pairs+1] [States][BlockSyms];
  rel_t                 rel[Pairs+1] [States][BlockSyms] [2];

  assign pm[0]  = '0;
  assign sym[0] = '{default: '0};
  assign rel[0] = '{default: '0};

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_stage
    avr_mlsd_stage #(
        .Pair(pair)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rel_shift_i(stage_shift_i[pair]),
        .merge_i    (merge[pair]),
        .pm_i       (pm[pair]),
        .sym_i      (sym[pair]),
        .rel_i      (rel[pair]),
        .pm_o       (pm[pair+1]),
        .sym_o      (sym[pair+1]),
        .rel_o      (rel[pair+1])
    );
  end

  // best final state
  logic  [States-1:0][States-1:0] ahead;
  logic  [       1:0][States-1:0] pick;
  pam4_t                          best;

  always_comb begin
    ahead = '0;
    for (int a = 0; a < States; a++) begin
      for (int b = a + 1; b < States; b++) begin
        metric_t gap;
        gap         = pm[Pairs][a] - pm[Pairs][b];
        ahead[a][b] = gap[MetricWidth-1] || (gap == '0);
      end
    end
  end

  assign pick = rank_pick(ahead);

  logic unused_second;

  assign unused_second = ^pick[1];

  always_comb begin
    best = '0;
    for (int state = 0; state < States; state++) begin
      if (pick[0][state]) begin
        best = pam4_t'(state);
      end
    end
  end

  // output register
  det_sym_t [BlockSyms-1:0] det_d;
  det_sym_t [BlockSyms-1:0] det_q;

  always_comb begin
    det_d = '0;
    if (valid_i) begin
      for (int slot = 0; slot < BlockSyms; slot++) begin
        det_d[slot].sym     = sym[Pairs][best][slot];
        det_d[slot].rel_msb = rel[Pairs][best][slot][1];
        det_d[slot].rel_lsb = rel[Pairs][best][slot][0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_q <= '0;
    end else begin
      det_q <= det_d;
    end
  end

  assign det_o = det_q;

  // invariants
  `AVR_ASSERT(a_best_onehot, $onehot(pick[0]))
  `AVR_ASSERT_KNOWN(a_det_known, det_q)
  `AVR_COVER(c_best_not_zero, valid_i && !pick[0][0])

endmodule
