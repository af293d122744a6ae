package avr_regs_pkg;

  localparam int unsigned WordAddrWidth = 10;

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  // word addresses
  localparam word_addr_t AddrId = 10'h000;
  localparam word_addr_t AddrBuild = 10'h001;
  localparam word_addr_t AddrCtrl = 10'h002;
  localparam word_addr_t AddrCmd = 10'h003;
  localparam word_addr_t AddrStatus = 10'h004;
  localparam word_addr_t AddrEnable = 10'h005;
  localparam word_addr_t AddrDecCfg = 10'h006;
  localparam word_addr_t AddrDecStatus = 10'h007;
  localparam word_addr_t AddrCapStatCfg = 10'h060;
  localparam word_addr_t AddrCapStatSum = 10'h061;
  localparam word_addr_t AddrCapStatMag = 10'h062;
  localparam word_addr_t AddrFfeShadowBase = 10'h080;
  localparam word_addr_t AddrFfeActiveBase = 10'h0A0;
  localparam word_addr_t AddrDetCfg = 10'h102;
  localparam word_addr_t AddrCwStatus = 10'h140;
  localparam word_addr_t AddrCwCount = 10'h141;
  localparam word_addr_t AddrCwCoset = 10'h142;
  localparam word_addr_t AddrCwProgress = 10'h143;

  // fixed values and reset values
  localparam logic [31:0] IdValue = 32'h4156_5258;
  localparam logic [31:0] DetCfgReset = 32'h0000_0002;
  localparam logic [31:0] CapStatCfgReset = 32'h0000_000A;

  // register fields
  typedef struct packed {
    logic [18:0] reserved_31_13;
    logic [4:0]  select;
    logic [3:0]  reserved_7_4;
    logic [3:0]  window_log2;
  } cap_stat_cfg_reg_t;

  typedef struct packed {
    logic [22:0] reserved_31_9;
    logic        adapt_slopes;
    logic        adapt_trims;
    logic        adapt_levels;
    logic        adapt_estimates;
    logic        adapt_taps;
    logic        eye_arm;
    logic        output_enable;
    logic        hunt_enable;
    logic        cdr_enable;
  } enable_reg_t;

  typedef struct packed {
    logic [29:0] reserved_31_2;
    logic        precode_enable;
    logic        chase_enable;
  } dec_cfg_reg_t;

  typedef struct packed {
    logic start_load;
    logic hunt_restart;
    logic cdr_step_down;
    logic cdr_step_up;
    logic ffe_swap;
  } cmd_reg_t;

endpackage
