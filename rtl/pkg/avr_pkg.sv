package avr_pkg;

  // builds
  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } build_e;

  // per-build sizes
  function automatic int unsigned syms_per_word(build_e build);
    return (build == BUILD_LARGE) ? 160 : 80;
  endfunction

  function automatic int unsigned sub_adc_count(build_e build);
    return (build == BUILD_LARGE) ? 32 : 16;
  endfunction

  function automatic int unsigned ffe_tap_count(build_e build);
    return (build == BUILD_LARGE) ? 24 : 12;
  endfunction

  function automatic int unsigned det_block_count(build_e build);
    return (build == BUILD_LARGE) ? 10 : 5;
  endfunction

  function automatic int unsigned lane_count(build_e build);
    return (build == BUILD_LARGE) ? 2 : 1;
  endfunction

  function automatic int unsigned words_per_pair(build_e build);
    return (build == BUILD_LARGE) ? 1 : 2;
  endfunction

  // pair window words and the register inside the rotation
  function automatic int unsigned align_cycles(build_e build);
    return align_window_words(build) + 1;
  endfunction

  // widths shared by both builds
  localparam int unsigned AdcWidth = 7;
  localparam int unsigned SampleWidth = 8;
  localparam int unsigned CoefWidth = 8;
  localparam int unsigned CoefFracBits = 6;
  localparam int unsigned PreTaps = 4;
  localparam int unsigned MaxSyms = 160;
  localparam int unsigned MaxSubAdcs = 32;
  localparam int unsigned MaxTaps = 24;
  localparam int unsigned TapIndexWidth = 5;
  localparam int unsigned SubAdcIndexWidth = 5;
  localparam int unsigned CodeWidth = 6;
  localparam int unsigned RelWidth = 4;
  localparam int unsigned ExpectWidth = 10;
  localparam int unsigned TrimOffsetWidth = 8;
  localparam int unsigned TrimGainWidth = 9;
  localparam int unsigned StatWidth = 32;
  localparam int unsigned EpochWidth = 2;

  // trellis blocks
  localparam int unsigned BlockSyms = 16;
  localparam int unsigned WarmupSyms = 8;
  localparam int unsigned LookaheadSyms = 8;

  // code
  localparam int unsigned CwBits = 160;
  localparam int unsigned CwDataBits = 144;
  localparam int unsigned CwParityBits = 16;
  localparam int unsigned PairSyms = 160;
  localparam int unsigned CwSyms = 80;
  localparam int unsigned OffsetWidth = 8;
  localparam int unsigned GfWidth = 8;

  // codeword bits a decoder result can change, three flips and two errors
  localparam int unsigned MaxChanges = 5;
  localparam int unsigned ChangeCountWidth = $clog2(MaxChanges + 1);

  // latency budget
  localparam int unsigned Latency = 48;
  localparam int unsigned CapLatency = 2;
  localparam int unsigned FfeLatency = 2;
  localparam int unsigned MlsdLatency = 19;
  localparam int unsigned DemapLatency = 1;
  localparam int unsigned ChaseLatency = 9;
  localparam int unsigned FfeShift = PreTaps;
  localparam int unsigned MlsdShift = LookaheadSyms;

  // the timing correction looks one word ahead in the large build and two in the small
  function automatic int unsigned timing_corr_latency(build_e build);
    return (build == BUILD_LARGE) ? 6 : 7;
  endfunction

  // ADC word to detector output, the reference for the word parity downstream
  function automatic int unsigned det_latency(build_e build);
    return CapLatency + FfeLatency + timing_corr_latency(build) + MlsdLatency;
  endfunction

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned RegAddrWidth = ApbAddrWidth - 2;

  // scalar types
  typedef logic signed [AdcWidth-1:0] adc_t;
  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic signed [ExpectWidth-1:0] expect_t;
  typedef logic [RelWidth-1:0] rel_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [GfWidth-1:0] gf_t;
  typedef logic [ChangeCountWidth-1:0] change_count_t;

  // level index 0..3 stands for -3, -1, +1, +3
  typedef logic [1:0] pam4_t;

  // timing correction slope taps, tap m weighs the decision SlopeLead - m symbols later
  localparam int unsigned SlopeTaps = 7;
  localparam int unsigned SlopeLead = 4;
  localparam int unsigned SlopeTapWidth = 8;
  localparam int unsigned BlockPhaseWidth = 9;

  typedef logic signed [SlopeTapWidth-1:0] slope_tap_t;
  typedef logic signed [BlockPhaseWidth-1:0] block_phase_t;

  // slicer output per symbol
  typedef struct packed {
    pam4_t dec;
    logic  err_pos;
  } slice_t;

  // detector output per symbol
  typedef struct packed {
    pam4_t sym;
    rel_t  rel_msb;
    rel_t  rel_lsb;
  } det_sym_t;

  // demapped bit pair per symbol, msb is codeword bit 2i
  typedef struct packed {
    logic msb;
    logic lsb;
    rel_t rel_msb;
    rel_t rel_lsb;
  } bit_pair_t;

  // decoder input per lane
  typedef struct packed {
    logic                            valid;
    epoch_t                          epoch;
    logic                            chase_enable;
    logic [CwBits-1:0]               bits;
    logic [CwBits-1:0][RelWidth-1:0] rel;
  } codeword_t;

  // decoder output per lane
  typedef struct packed {
    logic                  valid;
    epoch_t                epoch;
    logic [CwDataBits-1:0] data;
    logic                  syndrome_zero;
    logic                  corrected;
    logic                  uncorrectable;
    change_count_t         change_count;
  } dec_result_t;

  // decoder flags that the codeword lock counts
  typedef struct packed {
    logic   valid;
    epoch_t epoch;
    logic   syndrome_zero;
    logic   uncorrectable;
  } dec_flags_t;

  // detector target, sixteen expected values indexed [current][previous], and the
  // slicer thresholds derived from them, pairs in the order 01, 02, 03, 12, 13, 23
  typedef struct packed {
    logic [5:0][3:0][SampleWidth:0] pair_threshold;
    logic [5:0][3:0]                pair_descending;
    logic [3:0][3:0][SampleWidth:0] level_threshold;
    expect_t [3:0][3:0]             expected;
  } target_t;

  // sub-ADC trim
  typedef struct packed {
    logic [TrimGainWidth-1:0]          gain;
    logic signed [TrimOffsetWidth-1:0] offset;
  } trim_t;

  localparam logic [TrimGainWidth-1:0] TrimGainUnity = 9'd256;

  // register-side configuration and status, one struct pair per unit
  typedef struct packed {
    trim_t [MaxSubAdcs-1:0]      trim;
    logic [3:0]                  stat_window_log2;
    logic [SubAdcIndexWidth-1:0] stat_select;
  } cap_cfg_t;

  typedef struct packed {
    logic signed [StatWidth-1:0] stat_sum;
    logic [StatWidth-1:0]        stat_mag;
  } cap_status_t;

  typedef struct packed {
    logic                     wr_valid;
    logic [TapIndexWidth-1:0] wr_tap;
    coef_t                    wr_data;
    logic                     swap;
  } ffe_ctl_t;

  typedef struct packed {
    logic                active_bank;
    coef_t [MaxTaps-1:0] active;
    coef_t [MaxTaps-1:0] shadow;
  } ffe_status_t;

  typedef struct packed {
    coef_t         h0;
    coef_t         h1;
    sample_t [3:0] level;
    logic [3:0]    rel_shift;
  } det_cfg_t;

  typedef struct packed {
    logic chase_enable;
    logic precode_enable;
    logic hunt_enable;
    logic output_enable;
    logic hunt_restart;
  } dec_cfg_t;

  typedef enum logic [1:0] {
    CW_HUNT    = 2'd0,
    CW_CONFIRM = 2'd1,
    CW_LOCKED  = 2'd2
  } cw_state_e;

  typedef struct packed {
    cw_state_e   state;
    offset_t     offset;
    epoch_t      epoch;
    logic [15:0] move_count;
    logic [15:0] loss_count;
    offset_t     candidate;
    logic [7:0]  confirm_count;
    logic [7:0]  window_errors;
    logic [7:0]  syndrome_run;
  } cw_status_t;

  // adaptation groups, one freeze bit and one enable each
  typedef struct packed {
    logic slopes;
    logic trims;
    logic levels;
    logic estimates;
    logic taps;
  } adapt_groups_t;

  // sequencer steps and restart causes
  typedef enum logic [2:0] {
    SEQ_IDLE        = 3'd0,
    SEQ_CDR_ACQUIRE = 3'd1,
    SEQ_EQ_ADAPT    = 3'd2,
    SEQ_EST_ADAPT   = 3'd3,
    SEQ_CW_LOCK     = 3'd4,
    SEQ_DATA_VALID  = 3'd5
  } seq_step_e;

  typedef enum logic [3:0] {
    CAUSE_NONE         = 4'd0,
    CAUSE_LOS          = 4'd1,
    CAUSE_PHASE_LOSS   = 4'd2,
    CAUSE_EYE_LOSS     = 4'd3,
    CAUSE_CW_LOSS      = 4'd4,
    CAUSE_CDR_TIMEOUT  = 4'd5,
    CAUSE_EST_TIMEOUT  = 4'd6,
    CAUSE_LOCK_TIMEOUT = 4'd7,
    CAUSE_LOCK_LIMIT   = 4'd8
  } seq_cause_e;

  localparam int unsigned SeqCauses = 8;
  localparam int unsigned SeqTimeWidth = 16;
  localparam int unsigned SeqTimeUnitLog2 = 4;
  localparam int unsigned SeqTimerWidth = SeqTimeWidth + SeqTimeUnitLog2;
  localparam int unsigned SeqCountWidth = 16;

  typedef logic [SeqTimeWidth-1:0] seq_time_t;

  // sequencer configuration from its registers
  typedef struct packed {
    logic       auto_mode;
    logic       eye_gate;
    logic [3:0] lock_limit;
    seq_time_t  cdr_timeout;
    seq_time_t  eq_dwell;
    seq_time_t  est_dwell;
    seq_time_t  est_timeout;
    seq_time_t  lock_timeout;
  } seq_cfg_t;

  // enables of the ENABLE register, used in manual mode
  typedef struct packed {
    logic          cdr_enable;
    logic          hunt_enable;
    logic          output_enable;
    logic          eye_arm;
    adapt_groups_t adapt_run;
    logic          start_load;
  } seq_manual_t;

  typedef struct packed {
    seq_step_e step;
    logic      auto_mode;
    logic      signal_low;
  } seq_status_t;

  // loss of signal from the whole-word magnitude sum
  localparam int unsigned LosMagWidth = 30;

  typedef struct packed {
    logic [3:0] window_log2;
    logic [7:0] threshold;
  } los_cfg_t;

  typedef struct packed {
    logic                   signal_low;
    logic [LosMagWidth-1:0] magnitude;
  } los_status_t;

  // adaptation write of every tap of the active bank
  typedef struct packed {
    logic                valid;
    coef_t [MaxTaps-1:0] coef;
  } ffe_update_t;

  // multi-bit slicer error, equalized sample minus its expected value
  typedef logic signed [SampleWidth+1:0] slice_error_t;

  // write data merged under the byte strobes, limited to the writable bits
  function automatic logic [ApbDataWidth-1:0] merge_bytes(
      logic [ApbDataWidth-1:0] current, logic [ApbDataWidth-1:0] wdata, logic [3:0] strobe,
      logic [ApbDataWidth-1:0] mask = '1);
    logic [ApbDataWidth-1:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? wdata[8*byte_index+:8]
                                                   : current[8*byte_index+:8];
    end
    return merged & mask;
  endfunction

  // register window between avr_regs and a unit that keeps its own registers
  typedef struct packed {
    logic                    read;
    logic                    write;
    logic [RegAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] wdata;
    logic [3:0]              strb;
  } reg_req_t;

  typedef struct packed {
    logic                    hit;
    logic                    error;
    logic [ApbDataWidth-1:0] rdata;
  } reg_rsp_t;

  typedef enum int unsigned {
    REG_UNIT_CDR   = 0,
    REG_UNIT_ADAPT = 1,
    REG_UNIT_SEQ   = 2,
    REG_UNIT_MON   = 3,
    REG_UNIT_TC    = 4
  } reg_unit_e;

  localparam int unsigned RegUnits = 5;

  // symbols by which a demapped word trails its ADC word, pre-cursor taps and look-ahead
  localparam int unsigned StreamShift = FfeShift + MlsdShift;

  // demapped words that a pair window spans at any offset
  function automatic int unsigned align_window_words(build_e build);
    return (StreamShift + PairSyms + 2 * syms_per_word(build) - 2) / syms_per_word(build);
  endfunction

endpackage
