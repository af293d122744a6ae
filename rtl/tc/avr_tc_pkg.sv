package avr_tc_pkg;

  import avr_pkg::*;

  // block estimate
  localparam int unsigned ErrorClip = 7;
  localparam int unsigned ClipWidth = 4;
  localparam int unsigned VoteWidth = 7;
  localparam int unsigned BlockSumWidth = 11;
  localparam int unsigned WindowWidth = 15;
  localparam int unsigned WindowReach = 10;
  localparam int unsigned WindowBlocks = 2 * WindowReach + 1;
  localparam int unsigned GainWidth = 8;
  localparam int unsigned GainProductWidth = 23;
  localparam int unsigned TauShift = 12;

  // products of phase and slope taps
  localparam int unsigned TapGainWidth = GainWidth + SlopeTapWidth;
  localparam int unsigned PhaseHoldShift = 20;
  localparam int unsigned PhaseProductWidth = WindowWidth + TapGainWidth;
  localparam int unsigned PhaseTapShift = 16;
  localparam int unsigned PhaseTapWidth = 13;

  // per-symbol correction
  localparam int unsigned SlopeBefore = SlopeTaps - 1 - SlopeLead;
  localparam int unsigned LevelTapWidth = PhaseTapWidth + 1;
  localparam int unsigned SlopeSumWidth = LevelTapWidth + $clog2(SlopeTaps);
  localparam int unsigned CorrShift = 8;

  // register reset values
  localparam logic [GainWidth-1:0] GainReset = 8'd136;
  localparam logic EnableReset = 1'b1;

  // register offset in the window, word address
  localparam logic [RegAddrWidth-1:0] AddrTcCfg = RegAddrWidth'(12'hA00 >> 2);

  typedef logic signed [ClipWidth-1:0] clip_t;
  typedef logic signed [VoteWidth-1:0] vote_t;
  typedef logic signed [BlockSumWidth-1:0] block_sum_t;
  typedef logic signed [WindowWidth-1:0] window_t;
  typedef logic signed [TapGainWidth-1:0] tap_gain_t;
  typedef logic signed [PhaseTapWidth-1:0] phase_tap_t;

  typedef struct packed {
    logic [GainWidth-1:0] gain;
    logic                 enable;
  } tc_cfg_t;

  // words of look-ahead that a window of 21 blocks needs
  function automatic int unsigned lookahead_words(build_e build);
    return WindowReach / det_block_count(build);
  endfunction

endpackage
