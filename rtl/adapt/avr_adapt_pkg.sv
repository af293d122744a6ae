package avr_adapt_pkg;

  import avr_pkg::*;

  // accumulator fractions
  localparam int unsigned FracBits = 16;
  localparam int unsigned TrimFracBits = 21;
  localparam int unsigned ValueWidth = 8;
  localparam int unsigned AccWidth = ValueWidth + FracBits;
  localparam int unsigned OffsetAccWidth = TrimOffsetWidth + TrimFracBits;
  localparam int unsigned GainAccWidth = TrimGainWidth + TrimFracBits;

  // vote schedule
  localparam int unsigned GroupSyms = 16;
  localparam int unsigned VoteStart = 5;
  localparam int unsigned MinDecimLog2 = 5;
  localparam int unsigned MaxDecimLog2 = 15;
  localparam int unsigned PhaseWidth = MaxDecimLog2;
  localparam int unsigned MaxGroups = MaxSyms / GroupSyms;
  localparam int unsigned GroupIndexWidth = $clog2(MaxGroups);
  localparam int unsigned GroupVoteWidth = $clog2(GroupSyms) + 2;
  localparam int unsigned VoteWidth = $clog2(MaxSyms) + 2;
  localparam int unsigned GroupCountWidth = $clog2(GroupSyms + 1);
  localparam int unsigned CountWidth = $clog2(MaxSyms + 1);
  localparam int unsigned TapSpreadLog2 = 2;
  localparam int unsigned LevelSpreadLog2 = 4;
  localparam int unsigned TrimVoteWidth = 4;
  localparam int unsigned TrimWeightLog2 = 1;
  localparam int unsigned StepWidth = 4;
  localparam int unsigned RatioWidth = 8;
  localparam int unsigned RatioFracBits = 7;
  localparam int unsigned UpdateCountWidth = 16;
  localparam int unsigned ThresholdWidth = 8;
  localparam int unsigned SlopeIndexWidth = 4;

  // cycles from a change of slope_i to the first word that leaves avr_timing_corr with it
  localparam int unsigned SlopeSettle = 3;

  typedef logic signed [GroupVoteWidth-1:0] group_vote_t;
  typedef logic signed [VoteWidth-1:0] vote_t;
  typedef logic [GroupCountWidth-1:0] group_count_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic signed [TrimVoteWidth-1:0] trim_vote_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [OffsetAccWidth-1:0] offset_acc_t;
  typedef logic [GainAccWidth-1:0] gain_acc_t;
  typedef logic [FracBits-1:0] frac_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic [RatioWidth-1:0] ratio_t;
  typedef logic [ThresholdWidth-1:0] threshold_t;

  localparam frac_t FracHalf = frac_t'(1 << (FracBits - 1));

  // vote totals of one period
  typedef struct packed {
    vote_t [MaxTaps-1:0]         tap;
    count_t [MaxTaps-1:0]        tap_plus;
    vote_t                       h0;
    vote_t                       h1;
    vote_t                       outer;
    vote_t                       inner1;
    vote_t                       inner2;
    count_t [3:0]                level_count;
    trim_vote_t [MaxSubAdcs-1:0] upper;
    trim_vote_t [MaxSubAdcs-1:0] lower;
    logic [MaxSubAdcs-1:0]       seen_upper;
    logic [MaxSubAdcs-1:0]       seen_lower;
  } totals_t;

  // slope vote totals of one period
  typedef struct packed {
    vote_t [SlopeTaps-1:0]  vote;
    count_t [SlopeTaps-1:0] plus;
    count_t                 count;
  } slope_totals_t;

  // step exponents per group, the taps with a second one for the hunt
  typedef struct packed {
    step_t taps_lock;
    step_t slopes;
    step_t trims;
    step_t levels;
    step_t estimates;
    step_t taps;
  } steps_t;

  // values that adaptation keeps
  typedef struct packed {
    acc_t                         h0;
    acc_t                         h1;
    acc_t [3:0]                   level;
    offset_acc_t [MaxSubAdcs-1:0] offset;
    gain_acc_t [MaxSubAdcs-1:0]   gain;
    acc_t [SlopeTaps-1:0]         slope;
  } values_t;

  // word addresses of the adaptation window
  localparam logic [RegAddrWidth-1:0] AddrTrimBase = 10'h040;
  localparam logic [RegAddrWidth-1:0] AddrDetTarget = 10'h100;
  localparam logic [RegAddrWidth-1:0] AddrDetLevels = 10'h101;
  localparam logic [RegAddrWidth-1:0] AddrAdaptCtrl = 10'h180;
  localparam logic [RegAddrWidth-1:0] AddrAdaptStep = 10'h181;
  localparam logic [RegAddrWidth-1:0] AddrAdaptCfg = 10'h182;
  localparam logic [RegAddrWidth-1:0] AddrAdaptStatus = 10'h183;
  localparam logic [RegAddrWidth-1:0] AddrStartTarget = 10'h184;
  localparam logic [RegAddrWidth-1:0] AddrStartLevels = 10'h185;
  localparam logic [RegAddrWidth-1:0] AddrStartSlopeBase = 10'h190;
  localparam logic [RegAddrWidth-1:0] AddrStartTapBase = 10'h1A0;
  localparam logic [RegAddrWidth-1:0] AddrStartTrimBase = 10'h1C0;
  localparam logic [RegAddrWidth-1:0] AddrSlopeBase = 10'h290;

  // reset values
  localparam logic [15:0] TargetReset = 16'h2040;
  localparam logic [31:0] LevelsReset = 32'h3C14_ECC4;
  localparam logic [3:0] DecimReset = 4'd5;
  localparam ratio_t RatioReset = 8'd96;

  // slope taps suiting all three channel models, both the reset and the start set
  localparam slope_tap_t [SlopeTaps-1:0] SlopeReset = {
    slope_tap_t'(-14),
    slope_tap_t'(-59),
    slope_tap_t'(24),
    slope_tap_t'(62),
    slope_tap_t'(-20),
    slope_tap_t'(9),
    slope_tap_t'(-5)
  };
  localparam step_t SlopeStepReset = 4'd5;
  localparam threshold_t SlopeThresholdReset = 8'd64;

  localparam steps_t StepsReset = '{
      taps_lock: 4'd6,
      slopes: SlopeStepReset,
      trims: 4'd4,
      levels: 4'd6,
      estimates: 4'd7,
      taps: 4'd6
  };

  // start set
  localparam logic [15:0] StartTargetReset = 16'h1428;
  localparam coef_t StartPreTapReset = -coef_t'(8);
  localparam coef_t StartPostTapReset = -coef_t'(24);

  // value register masks
  localparam logic [31:0] TrimMask = 32'h01FF_00FF;

endpackage
