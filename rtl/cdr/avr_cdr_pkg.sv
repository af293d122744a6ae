package avr_cdr_pkg;

  import avr_pkg::*;

  // word addresses of the clock-recovery window
  typedef logic [RegAddrWidth-1:0] cdr_addr_t;

  localparam cdr_addr_t AddrCdrCfg = 10'h0C0;
  localparam cdr_addr_t AddrCdrLockCfg = 10'h0C1;
  localparam cdr_addr_t AddrCdrStatus = 10'h0C2;
  localparam cdr_addr_t AddrCdrInteg = 10'h0C3;
  localparam cdr_addr_t AddrCdrPhase = 10'h0C4;
  localparam cdr_addr_t AddrCdrAcqCfg = 10'h0C5;
  localparam cdr_addr_t AddrCdrLimitCfg = 10'h0C6;
  localparam cdr_addr_t AddrCdrEyeCfg = 10'h0C7;
  localparam cdr_addr_t AddrCdrEyeCount = 10'h0C8;
  localparam cdr_addr_t AddrCdrFdCount = 10'h0C9;
  localparam cdr_addr_t AddrCdrRotCfg = 10'h0CA;
  localparam cdr_addr_t AddrCdrRotSum = 10'h0CB;
  localparam cdr_addr_t AddrCdrMagCfg = 10'h0CC;
  localparam cdr_addr_t AddrCdrMagSum = 10'h0CD;
  localparam cdr_addr_t AddrCdrMagFloor = 10'h0CE;

  // dead zone of the rotational detector, mantissa * 2^exponent
  typedef struct packed {
    logic [4:0] exponent;
    logic [7:0] mantissa;
  } cdr_dead_t;

  // reset values
  localparam logic [31:0] CdrCfgResetLarge = 32'h0000_0F07;
  localparam logic [31:0] CdrCfgResetSmall = 32'h0000_1008;
  localparam logic [31:0] CdrLockCfgReset = 32'h0823_2008;
  localparam logic [31:0] CdrAcqCfgResetLarge = 32'h0116_0323;
  localparam logic [31:0] CdrAcqCfgResetSmall = 32'h0115_0324;
  localparam logic [31:0] CdrLimitCfgReset = 32'h0000_20F8;
  localparam logic [31:0] CdrEyeCfgReset = 32'h0000_6017;
  localparam logic [31:0] CdrMagCfgReset = 32'h0001_0421;

  // dead zones at reset
  localparam cdr_dead_t CdrFastDeadLarge = '{exponent: 5'd12, mantissa: 8'd130};
  localparam cdr_dead_t CdrFastDeadSmall = '{exponent: 5'd12, mantissa: 8'd168};
  localparam cdr_dead_t CdrRotationDeadLarge = '{exponent: 5'd13, mantissa: 8'd149};
  localparam cdr_dead_t CdrRotationDeadSmall = '{exponent: 5'd13, mantissa: 8'd139};

  localparam logic [31:0] CdrRotCfgResetLarge = {
    3'b0, CdrRotationDeadLarge, 3'b0, CdrFastDeadLarge
  };
  localparam logic [31:0] CdrRotCfgResetSmall = {
    3'b0, CdrRotationDeadSmall, 3'b0, CdrFastDeadSmall
  };

  // register fields
  typedef struct packed {
    logic [14:0] reserved_31_17;
    logic        hold;
    logic [2:0]  reserved_15_13;
    logic [4:0]  ki_shift;
    logic [2:0]  reserved_7_5;
    logic [4:0]  kp_shift;
  } cdr_cfg_reg_t;

  typedef struct packed {
    logic [7:0] sat_max;
    logic [3:0] unlock_windows;
    logic [3:0] lock_windows;
    logic [7:0] threshold;
    logic [3:0] reserved_7_4;
    logic [3:0] window_log2;
  } cdr_lock_cfg_reg_t;

  typedef struct packed {
    logic [6:0] reserved_31_25;
    logic       fd_enable;
    logic [1:0] reserved_23_22;
    logic [1:0] ki_extra;
    logic       reserved_19;
    logic [2:0] rotation_log2;
    logic [2:0] reserved_15_13;
    logic [4:0] step_shift;
    logic [1:0] reserved_7_6;
    logic [1:0] fast_log2;
    logic       reserved_3;
    logic [2:0] window_log2;
  } cdr_acq_cfg_reg_t;

  typedef struct packed {
    logic [2:0] reserved_31_29;
    cdr_dead_t  rotation_dead;
    logic [2:0] reserved_15_13;
    cdr_dead_t  fast_dead;
  } cdr_rot_cfg_reg_t;

  typedef struct packed {
    logic [15:0] reserved_31_16;
    logic [7:0]  wrap_min;
    logic [7:0]  integ_limit;
  } cdr_limit_cfg_reg_t;

  typedef struct packed {
    logic [15:0] reserved_31_16;
    logic [7:0]  eye_limit;
    logic [1:0]  reserved_7_6;
    logic [5:0]  fraction;
  } cdr_eye_cfg_reg_t;

  typedef struct packed {
    logic [14:0] reserved_31_17;
    logic        enable;
    logic [4:0]  reserved_15_11;
    logic [2:0]  creep;
    logic        reserved_7;
    logic [2:0]  rise;
    logic        reserved_3;
    logic [2:0]  margin;
  } cdr_mag_cfg_reg_t;

  localparam logic [31:0] CdrCfgMask = 32'h0001_1F1F;
  localparam logic [31:0] CdrLockCfgMask = 32'hFFFF_FF0F;
  localparam logic [31:0] CdrAcqCfgMask = 32'h0137_1F37;
  localparam logic [31:0] CdrLimitCfgMask = 32'h0000_FFFF;
  localparam logic [31:0] CdrEyeCfgMask = 32'h0000_FF3F;
  localparam logic [31:0] CdrRotCfgMask = 32'h1FFF_1FFF;
  localparam logic [31:0] CdrMagCfgMask = 32'h0001_0777;

  // settings the loop sees
  typedef struct packed {
    logic       hold;
    logic [4:0] kp_shift;
    logic [4:0] ki_shift;
    logic [3:0] window_log2;
    logic [7:0] threshold;
    logic [3:0] lock_windows;
    logic [3:0] unlock_windows;
    logic [7:0] sat_max;
    logic       fd_enable;
    logic [4:0] fd_step_shift;
    logic [1:0] fd_ki_extra;
    logic [2:0] half_log2;
    logic [1:0] fast_log2;
    logic [2:0] rotation_log2;
    cdr_dead_t  fast_dead;
    cdr_dead_t  rotation_dead;
    logic [7:0] integ_limit;
    logic [7:0] wrap_min;
    logic [5:0] eye_fraction;
    logic [7:0] eye_limit;
    logic [2:0] mag_margin;
    logic [2:0] mag_rise;
    logic [2:0] mag_creep;
    logic       mag_enable;
  } cdr_settings_t;

  // state the registers show
  localparam int unsigned EyeTotalWidth = 23;
  localparam int unsigned FdCountWidth = 16;
  localparam int unsigned MagTotalWidth = 32;

  typedef struct packed {
    code_t                    code;
    logic                     phase_lock;
    logic                     eye_lock;
    logic                     acquire;
    logic                     rotation;
    logic signed [31:0]       integ;
    logic [31:0]              phase;
    logic [EyeTotalWidth-1:0] eye_count;
    logic [FdCountWidth-1:0]  fd_count;
    logic signed [31:0]       rotation_sum;
    logic [MagTotalWidth-1:0] mag_total;
    logic [MagTotalWidth-1:0] mag_floor;
  } cdr_state_t;

endpackage
