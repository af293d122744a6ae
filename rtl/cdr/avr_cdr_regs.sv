`include "avr_assert.svh"

module avr_cdr_regs
  import avr_pkg::*;
  import avr_cdr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  reg_req_t      reg_req_i,
    output reg_rsp_t      reg_rsp_o,
    input  cdr_state_t    state_i,
    output cdr_settings_t settings_o
);

  localparam logic [31:0] CdrCfgReset = (BUILD == BUILD_LARGE) ? CdrCfgResetLarge
                                                                : CdrCfgResetSmall;
  localparam logic [31:0] CdrAcqCfgReset = (BUILD == BUILD_LARGE) ? CdrAcqCfgResetLarge
                                                                   : CdrAcqCfgResetSmall;
  localparam logic [31:0] CdrRotCfgReset = (BUILD == BUILD_LARGE) ? CdrRotCfgResetLarge
                                                                   : CdrRotCfgResetSmall;

  // decode
  logic hit;
  logic read_only;

  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    unique case (reg_req_i.addr)
      AddrCdrCfg, AddrCdrLockCfg, AddrCdrAcqCfg, AddrCdrLimitCfg, AddrCdrEyeCfg, AddrCdrRotCfg,
          AddrCdrMagCfg: begin
        read_only = 1'b0;
      end
      AddrCdrStatus, AddrCdrInteg, AddrCdrPhase, AddrCdrEyeCount, AddrCdrFdCount, AddrCdrRotSum,
          AddrCdrMagSum, AddrCdrMagFloor: begin
        read_only = 1'b1;
      end
      default: begin
        hit = 1'b0;
      end
    endcase
  end

  logic write_ok;

  assign write_ok = reg_req_i.write && hit && !read_only;

  // read-write registers
  cdr_cfg_reg_t       cfg_q;
  cdr_lock_cfg_reg_t  lock_cfg_q;
  cdr_acq_cfg_reg_t   acq_cfg_q;
  cdr_limit_cfg_reg_t limit_cfg_q;
  cdr_eye_cfg_reg_t   eye_cfg_q;
  cdr_rot_cfg_reg_t   rot_cfg_q;
  cdr_mag_cfg_reg_t   mag_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q       <= cdr_cfg_reg_t'(CdrCfgReset);
      lock_cfg_q  <= cdr_lock_cfg_reg_t'(CdrLockCfgReset);
      acq_cfg_q   <= cdr_acq_cfg_reg_t'(CdrAcqCfgReset);
      limit_cfg_q <= cdr_limit_cfg_reg_t'(CdrLimitCfgReset);
      eye_cfg_q   <= cdr_eye_cfg_reg_t'(CdrEyeCfgReset);
      rot_cfg_q   <= cdr_rot_cfg_reg_t'(CdrRotCfgReset);
      mag_cfg_q   <= cdr_mag_cfg_reg_t'(CdrMagCfgReset);
    end else if (write_ok) begin
      unique case (reg_req_i.addr)
        AddrCdrCfg:
        cfg_q <= cdr_cfg_reg_t'(merge_bytes(cfg_q, reg_req_i.wdata, reg_req_i.strb, CdrCfgMask));
        AddrCdrLockCfg:
        lock_cfg_q <= cdr_lock_cfg_reg_t'(merge_bytes(
            lock_cfg_q, reg_req_i.wdata, reg_req_i.strb, CdrLockCfgMask
        ));
        AddrCdrAcqCfg:
        acq_cfg_q <= cdr_acq_cfg_reg_t'(merge_bytes(
            acq_cfg_q, reg_req_i.wdata, reg_req_i.strb, CdrAcqCfgMask
        ));
        AddrCdrLimitCfg:
        limit_cfg_q <= cdr_limit_cfg_reg_t'(merge_bytes(
            limit_cfg_q, reg_req_i.wdata, reg_req_i.strb, CdrLimitCfgMask
        ));
        AddrCdrEyeCfg:
        eye_cfg_q <= cdr_eye_cfg_reg_t'(merge_bytes(
            eye_cfg_q, reg_req_i.wdata, reg_req_i.strb, CdrEyeCfgMask
        ));
        AddrCdrRotCfg:
        rot_cfg_q <= cdr_rot_cfg_reg_t'(merge_bytes(
            rot_cfg_q, reg_req_i.wdata, reg_req_i.strb, CdrRotCfgMask
        ));
        AddrCdrMagCfg:
        mag_cfg_q <= cdr_mag_cfg_reg_t'(merge_bytes(
            mag_cfg_q, reg_req_i.wdata, reg_req_i.strb, CdrMagCfgMask
        ));
        default: begin
        end
      endcase
    end
  end

  // settings
  always_comb begin
    settings_o.hold           = cfg_q.hold;
    settings_o.kp_shift       = cfg_q.kp_shift;
    settings_o.ki_shift       = cfg_q.ki_shift;
    settings_o.window_log2    = lock_cfg_q.window_log2;
    settings_o.threshold      = lock_cfg_q.threshold;
    settings_o.lock_windows   = lock_cfg_q.lock_windows;
    settings_o.unlock_windows = lock_cfg_q.unlock_windows;
    settings_o.sat_max        = lock_cfg_q.sat_max;
    settings_o.fd_enable      = acq_cfg_q.fd_enable;
    settings_o.fd_step_shift  = acq_cfg_q.step_shift;
    settings_o.fd_ki_extra    = acq_cfg_q.ki_extra;
    settings_o.half_log2      = acq_cfg_q.window_log2;
    settings_o.fast_log2      = acq_cfg_q.fast_log2;
    settings_o.rotation_log2  = acq_cfg_q.rotation_log2;
    settings_o.fast_dead      = rot_cfg_q.fast_dead;
    settings_o.rotation_dead  = rot_cfg_q.rotation_dead;
    settings_o.integ_limit    = limit_cfg_q.integ_limit;
    settings_o.wrap_min       = limit_cfg_q.wrap_min;
    settings_o.eye_fraction   = eye_cfg_q.fraction;
    settings_o.eye_limit      = eye_cfg_q.eye_limit;
    settings_o.mag_margin     = mag_cfg_q.margin;
    settings_o.mag_rise       = mag_cfg_q.rise;
    settings_o.mag_creep      = mag_cfg_q.creep;
    settings_o.mag_enable     = mag_cfg_q.enable;
  end

  // read data
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (reg_req_i.addr)
      AddrCdrCfg:      read_data = cfg_q;
      AddrCdrLockCfg:  read_data = lock_cfg_q;
      AddrCdrAcqCfg:   read_data = acq_cfg_q;
      AddrCdrLimitCfg: read_data = limit_cfg_q;
      AddrCdrEyeCfg:   read_data = eye_cfg_q;
      AddrCdrRotCfg:   read_data = rot_cfg_q;
      AddrCdrMagCfg:   read_data = mag_cfg_q;
      AddrCdrStatus: begin
        read_data[CodeWidth-1:0] = state_i.code;
        read_data[8]             = state_i.phase_lock;
        read_data[9]             = state_i.eye_lock;
        read_data[10]            = state_i.acquire;
        read_data[11]            = state_i.rotation;
      end
      AddrCdrInteg:    read_data = state_i.integ;
      AddrCdrPhase:    read_data = state_i.phase;
      AddrCdrEyeCount: read_data = 32'(state_i.eye_count);
      AddrCdrFdCount:  read_data = 32'(state_i.fd_count);
      AddrCdrRotSum:   read_data = state_i.rotation_sum;
      AddrCdrMagSum:   read_data = state_i.mag_total;
      AddrCdrMagFloor: read_data = state_i.mag_floor;
      default:         read_data = '0;
    endcase
  end

  assign reg_rsp_o.hit   = hit;
  assign reg_rsp_o.error = hit && reg_req_i.write && read_only;
  assign reg_rsp_o.rdata = hit ? read_data : '0;

  // the window is only read or written in an access phase
  logic unused_request;
  assign unused_request = reg_req_i.read;

  `AVR_ASSERT(a_write_needs_hit, write_ok |-> hit)
  `AVR_ASSERT(a_one_request_kind, !(reg_req_i.read && reg_req_i.write))
  `AVR_COVER(c_read_only_write, reg_req_i.write && hit && read_only)

endmodule
