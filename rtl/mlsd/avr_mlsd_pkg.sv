package avr_mlsd_pkg;

  import avr_pkg::*;

  // trellis shape
  localparam int unsigned States = 4;
  localparam int unsigned WindowSyms = WarmupSyms + BlockSyms + LookaheadSyms;
  localparam int unsigned Pairs = WindowSyms / 2;
  localparam int unsigned ShiftWidth = 4;

  // branch metric arithmetic
  localparam int unsigned MagMax = 39;
  localparam int unsigned MagWidth = $clog2(MagMax + 1);
  localparam int unsigned SquareWidth = 2 * MagWidth;
  localparam int unsigned BmFracBits = 5;
  localparam int unsigned BmMax = (MagMax * MagMax) >> BmFracBits;
  localparam int unsigned BmWidth = $clog2(BmMax + 1);

  // Expected values beyond the sample range by more than the clip give a
  // clipped distance for every sample, so they are clamped to NearMax.
  localparam int unsigned NearMax = (1 << (SampleWidth - 1)) + MagMax;
  localparam int unsigned NearWidth = $clog2(NearMax + 1) + 1;
  localparam int unsigned DiffWidth = NearWidth + 1;

  // two-step and path metrics, candidates of one end state lie within GapMax
  localparam int unsigned PairWidth = BmWidth + 1;
  localparam int unsigned PairMax = 2 * BmMax;
  localparam int unsigned GapMax = 2 * PairMax;
  localparam int unsigned GapWidth = $clog2(GapMax + 1);
  localparam int unsigned MetricWidth = GapWidth + 1;

  // reliability unit, 1/16 of a squared sample unit
  localparam int unsigned RelUnitShift = BmFracBits - 4;

  localparam rel_t RelMax = rel_t'((1 << RelWidth) - 1);

  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [BmWidth-1:0] bm_t;
  typedef logic [PairWidth-1:0] pair_metric_t;
  typedef logic [MetricWidth-1:0] metric_t;
  typedef logic [GapWidth-1:0] gap_t;
  typedef logic signed [NearWidth-1:0] near_t;
  typedef near_t [States-1:0][States-1:0] near_table_t;

  // two-step result for one start and end state
  typedef struct packed {
    pair_metric_t metric;
    pam4_t        mid;
    logic [1:0]   mid_split;
    rel_t         mid_rel;
  } merge_t;

  // gray bits {g1, g0} of a level index
  function automatic logic [1:0] gray(pam4_t level);
    return {level[1], level[1] ^ level[0]};
  endfunction

  function automatic pam4_t onehot_index(logic [States-1:0] onehot);
    pam4_t index;
    index = '0;
    for (int state = 0; state < States; state++) begin
      if (onehot[state]) begin
        index = pam4_t'(state);
      end
    end
    return index;
  endfunction

  // min(15, gap >> shift) in reliability units
  function automatic rel_t rel_scale(gap_t gap, shift_t shift);
    logic [GapWidth+RelUnitShift-1:0] scaled;
    scaled = {gap, RelUnitShift'(0)} >> shift;
    return (scaled > (GapWidth + RelUnitShift)'(RelMax)) ? RelMax : rel_t'(scaled);
  endfunction

  // clamp to +-NearMax
  function automatic near_t near_expected(expect_t expected);
    if (expected > $signed(ExpectWidth'(NearMax))) begin
      return near_t'(NearMax);
    end else if (expected < -$signed(ExpectWidth'(NearMax))) begin
      return -near_t'(NearMax);
    end
    return near_t'(expected);
  endfunction

  function automatic logic single_bit(logic [States-1:0] value);
    return (value != '0) && ((value & (value - 1'b1)) == '0);
  endfunction

  // soft update of one bit
  function automatic rel_t lower_rel(rel_t old, rel_t cut, logic differs);
    return (differs && (cut < old)) ? cut : old;
  endfunction

  function automatic metric_t metric_mag(metric_t gap);
    return gap[MetricWidth-1] ? metric_t'(-gap) : gap;
  endfunction

  // sign of a modulo difference, equals rank first
  function automatic logic metric_ahead(metric_t first, metric_t second);
    metric_t gap;
    gap = first - second;
    return gap[MetricWidth-1] || (gap == '0);
  endfunction

  // first and second in rank, ahead[a][b] (a < b) set when a ranks before b
  // only the upper triangle of the order matrix is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0][States-1:0] rank_pick(logic [States-1:0][States-1:0] ahead);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [States-1:0][2:0] beaten;
    logic [1:0][States-1:0] pick;
    beaten[0] = {!ahead[0][3], !ahead[0][2], !ahead[0][1]};
    beaten[1] = {!ahead[1][3], !ahead[1][2], ahead[0][1]};
    beaten[2] = {!ahead[2][3], ahead[1][2], ahead[0][2]};
    beaten[3] = {ahead[2][3], ahead[1][3], ahead[0][3]};
    for (int x = 0; x < States; x++) begin
      pick[0][x] = (beaten[x] == 3'b000);
      pick[1][x] = single_bit({1'b0, beaten[x]});
    end
    return pick;
  endfunction

endpackage
