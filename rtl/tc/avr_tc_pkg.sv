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
  localparam int unsigned TauWidth = 9;

  // derivative and correction
  localparam int unsigned SlopeWidth = 15;
  localparam int unsigned CorrProductWidth = 23;
  localparam int unsigned CorrShift = 15;
  localparam int unsigned DerivReach = 4;

  // register reset values
  localparam logic [GainWidth-1:0] GainReset = 8'd136;
  localparam logic EnableReset = 1'b1;

  // register offset in the window, word address
  localparam logic [RegAddrWidth-1:0] AddrTcCfg = RegAddrWidth'(12'hA00 >> 2);

  typedef logic signed [ClipWidth-1:0] clip_t;
  typedef logic signed [VoteWidth-1:0] vote_t;
  typedef logic signed [BlockSumWidth-1:0] block_sum_t;
  typedef logic signed [WindowWidth-1:0] window_t;
  typedef logic signed [TauWidth-1:0] tau_t;
  typedef logic signed [SlopeWidth-1:0] slope_t;

  typedef struct packed {
    logic [GainWidth-1:0] gain;
    logic                 enable;
  } tc_cfg_t;

  // words of look-ahead that a window of 21 blocks needs
  function automatic int unsigned lookahead_words(build_e build);
    return WindowReach / det_block_count(build);
  endfunction

  // slope filter taps for the samples k-4 to k+4, fitted to the equalized responses
  function automatic int signed slope_tap(int unsigned position);
    case (position)
      0: return 2;
      1: return -5;
      2: return 10;
      3: return -28;
      4: return -2;
      5: return 33;
      6: return -15;
      7: return 7;
      default: return -2;
    endcase
  endfunction

endpackage
