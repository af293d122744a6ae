package avr_mon_pkg;

  import avr_pkg::*;

  // word addresses of the window
  typedef logic [RegAddrWidth-1:0] mon_addr_t;

  localparam mon_addr_t AddrMonCfg = 10'h240;
  localparam mon_addr_t AddrMonCmd = 10'h241;
  localparam mon_addr_t AddrMonStatus = 10'h242;
  localparam mon_addr_t AddrMonDisagree = 10'h244;
  localparam mon_addr_t AddrMonCompared = 10'h245;
  localparam mon_addr_t AddrFecBase = 10'h248;
  localparam mon_addr_t AddrPrbsErrors = 10'h250;
  localparam mon_addr_t AddrPrbsBits = 10'h251;
  localparam mon_addr_t AddrHistIndex = 10'h260;
  localparam mon_addr_t AddrHistData = 10'h261;

  localparam int unsigned MaxLanes = 2;

  // counters
  localparam int unsigned CountWidth = 32;
  localparam int unsigned BinCountWidth = 16;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BinCountWidth-1:0] bin_count_t;

  typedef struct packed {
    count_t codewords;
    count_t corrected;
    count_t uncorrectable;
    count_t bits;
  } fec_counts_t;

  typedef struct packed {
    count_t disagree;
    count_t compared;
    count_t prbs_errors;
    count_t prbs_bits;
  } mon_counts_t;

  // checker patterns
  typedef enum logic [1:0] {
    PRBS_7    = 2'd0,
    PRBS_15   = 2'd1,
    PRBS_31   = 2'd2,
    PRBS_IDLE = 2'd3
  } prbs_sel_e;

  // MON_CFG
  typedef struct packed {
    logic [4:0] reserved_31_27;
    logic [2:0] hist_shift;
    sample_t    hist_low;
    logic [3:0] hist_decim;
    logic [2:0] reserved_11_9;
    logic       hist_enable;
    logic [2:0] reserved_7_5;
    logic       prbs_invert;
    logic [1:0] reserved_3_2;
    prbs_sel_e  prbs_sel;
  } mon_cfg_t;

  localparam logic [31:0] MonCfgMask = 32'h07FF_F113;

  // MON_CMD pulses
  typedef struct packed {
    logic prbs_resync;
    logic hist_clear;
    logic clear;
    logic snapshot;
  } mon_cmd_t;

  // histogram
  localparam int unsigned HistLevels = 4;
  localparam int unsigned HistBins = 32;
  localparam int unsigned BinWidth = $clog2(HistBins);
  localparam int unsigned HistWordWidth = 15;

  typedef struct packed {
    logic [BinWidth-1:0] bin;
    pam4_t               level;
  } hist_index_t;

  localparam logic [31:0] HistIndexMask = 32'h0000_007F;

  // taps against the ADC word: equalized word j in cycle j+4, slicer word in j+5,
  // detector word in j+29 (large) or j+30 (small)
  localparam int unsigned EqCycle = CapLatency + FfeLatency;
  localparam int unsigned SliceCycle = EqCycle + 1;

  function automatic int unsigned slice_delay(build_e build);
    return det_latency(build) - SliceCycle;
  endfunction

  function automatic int unsigned compare_start(build_e build);
    return det_latency(build) + 1;
  endfunction
  localparam int unsigned SliceShift = MlsdShift;

  // popcount groups
  localparam int unsigned GroupBits = 16;
  localparam int unsigned PopcountLatency = 2;

  // checker
  localparam int unsigned PrbsStateBits = 31;
  localparam int unsigned LaneWordBits = CwDataBits;
  localparam int unsigned PrbsMaxBits = MaxLanes * LaneWordBits;
  localparam int unsigned PrbsGroups = LaneWordBits / GroupBits;
  localparam int unsigned PrbsBadGroups = 5;
  localparam int unsigned PrbsLockWords = 4;
  localparam int unsigned PrbsUnlockWords = 4;
  localparam int unsigned PrbsRunWidth = 3;

  typedef logic [PrbsStateBits-1:0] prbs_state_t;
  typedef logic [PrbsMaxBits-1:0][PrbsStateBits-1:0] prbs_rows_t;

  function automatic int unsigned prbs_tap_short(prbs_sel_e sel);
    unique case (sel)
      PRBS_7:  return 6;
      PRBS_15: return 14;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned prbs_tap_long(prbs_sel_e sel);
    unique case (sel)
      PRBS_7:  return 7;
      PRBS_15: return 15;
      default: return 31;
    endcase
  endfunction

  // Row n selects the state bits whose sum is stream bit n. State bit i is
  // stream bit i - 31, so the newest bit before the word is bit 30.
  function automatic prbs_rows_t prbs_rows(prbs_sel_e sel);
    logic [PrbsStateBits+PrbsMaxBits-1:0][PrbsStateBits-1:0] row;
    int unsigned tap_short;
    int unsigned tap_long;
    tap_short = prbs_tap_short(sel);
    tap_long  = prbs_tap_long(sel);
    for (int i = 0; i < PrbsStateBits + PrbsMaxBits; i++) begin
      row[i] = '0;
    end
    for (int i = 0; i < PrbsStateBits; i++) begin
      row[i][i] = 1'b1;
    end
    for (int n = PrbsStateBits; n < PrbsStateBits + PrbsMaxBits; n++) begin
      row[n] = row[n-tap_short] ^ row[n-tap_long];
    end
    return row[PrbsStateBits+PrbsMaxBits-1:PrbsStateBits];
  endfunction

endpackage
