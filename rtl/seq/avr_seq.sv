`include "avr_assert.svh"

module avr_seq
  import avr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,

    // register window
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // manual enables and lane state
    input seq_manual_t manual_i,
    input logic        phase_lock_i,
    input logic        eye_lock_i,
    input logic        cw_locked_i,
    input los_status_t los_i,

    output los_cfg_t    los_cfg_o,
    output logic        auto_mode_o,
    output seq_status_t status_o,

    // lane control
    output logic          cdr_enable_o,
    output logic          cdr_restart_o,
    output logic          eye_arm_o,
    output logic          settle_o,
    output adapt_groups_t adapt_run_o,
    output logic          start_load_o,
    output logic          hunt_enable_o,
    output logic          hunt_restart_o,
    output logic          output_enable_o
);

  // word addresses of the window
  localparam logic [RegAddrWidth-1:0] AddrCtrl = 10'h200;
  localparam logic [RegAddrWidth-1:0] AddrCdrTimeout = 10'h201;
  localparam logic [RegAddrWidth-1:0] AddrEqDwell = 10'h202;
  localparam logic [RegAddrWidth-1:0] AddrEstDwell = 10'h203;
  localparam logic [RegAddrWidth-1:0] AddrEstTimeout = 10'h204;
  localparam logic [RegAddrWidth-1:0] AddrLockTimeout = 10'h205;
  localparam logic [RegAddrWidth-1:0] AddrLosCfg = 10'h206;
  localparam logic [RegAddrWidth-1:0] AddrStatus = 10'h207;
  localparam logic [RegAddrWidth-1:0] AddrLosStat = 10'h208;
  localparam logic [RegAddrWidth-1:0] AddrRestartsA = 10'h209;
  localparam logic [RegAddrWidth-1:0] AddrRestartsB = 10'h20A;
  localparam logic [RegAddrWidth-1:0] AddrRestartsC = 10'h20B;
  localparam logic [RegAddrWidth-1:0] AddrRestartsD = 10'h20C;

  // reset values
  localparam logic [31:0] CtrlReset = 32'h0000_0400;
  localparam logic [31:0] CdrTimeoutReset = 32'h0000_0200;
  localparam logic [31:0] EqDwellReset = 32'h0000_0020;
  localparam logic [31:0] EstDwellReset = 32'h0000_0200;
  localparam logic [31:0] EstTimeoutReset = 32'h0000_0400;
  localparam logic [31:0] LockTimeoutReset = 32'h0000_0080;
  localparam logic [31:0] LosCfgReset = 32'h0000_0806;

  // writable bits
  localparam logic [31:0] CtrlMask = 32'h0000_0F03;
  localparam logic [31:0] TimeMask = 32'h0000_FFFF;
  localparam logic [31:0] LosCfgMask = 32'h0000_FF0F;

  // decode
  logic hit;
  logic read_only;

  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    unique case (reg_req_i.addr)
      AddrCtrl, AddrCdrTimeout, AddrEqDwell, AddrEstDwell, AddrEstTimeout, AddrLockTimeout,
      AddrLosCfg: begin
        read_only = 1'b0;
      end
      AddrStatus, AddrLosStat, AddrRestartsA, AddrRestartsB, AddrRestartsC, AddrRestartsD: begin
        read_only = 1'b1;
      end
      default: begin
        hit = 1'b0;
      end
    endcase
  end

  // configuration registers
  logic [31:0] ctrl_q;
  logic [31:0] cdr_timeout_q;
  logic [31:0] eq_dwell_q;
  logic [31:0] est_dwell_q;
  logic [31:0] est_timeout_q;
  logic [31:0] lock_timeout_q;
  logic [31:0] los_cfg_q;
  logic        write_ok;

  assign write_ok = reg_req_i.write && hit && !read_only;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q         <= CtrlReset;
      cdr_timeout_q  <= CdrTimeoutReset;
      eq_dwell_q     <= EqDwellReset;
      est_dwell_q    <= EstDwellReset;
      est_timeout_q  <= EstTimeoutReset;
      lock_timeout_q <= LockTimeoutReset;
      los_cfg_q      <= LosCfgReset;
    end else if (write_ok) begin
      unique case (reg_req_i.addr)
        AddrCtrl: ctrl_q <= merge_bytes(ctrl_q, reg_req_i.wdata, reg_req_i.strb, CtrlMask);
        AddrCdrTimeout:
        cdr_timeout_q <= merge_bytes(cdr_timeout_q, reg_req_i.wdata, reg_req_i.strb, TimeMask);
        AddrEqDwell:
        eq_dwell_q <= merge_bytes(eq_dwell_q, reg_req_i.wdata, reg_req_i.strb, TimeMask);
        AddrEstDwell:
        est_dwell_q <= merge_bytes(est_dwell_q, reg_req_i.wdata, reg_req_i.strb, TimeMask);
        AddrEstTimeout:
        est_timeout_q <= merge_bytes(est_timeout_q, reg_req_i.wdata, reg_req_i.strb, TimeMask);
        AddrLockTimeout:
        lock_timeout_q <= merge_bytes(lock_timeout_q, reg_req_i.wdata, reg_req_i.strb, TimeMask);
        AddrLosCfg:
        los_cfg_q <= merge_bytes(los_cfg_q, reg_req_i.wdata, reg_req_i.strb, LosCfgMask);
        default: begin
        end
      endcase
    end
  end

  seq_cfg_t cfg;

  assign cfg.auto_mode         = ctrl_q[0];
  assign cfg.eye_gate          = ctrl_q[1];
  assign cfg.lock_limit        = ctrl_q[11:8];
  assign cfg.cdr_timeout       = cdr_timeout_q[SeqTimeWidth-1:0];
  assign cfg.eq_dwell          = eq_dwell_q[SeqTimeWidth-1:0];
  assign cfg.est_dwell         = est_dwell_q[SeqTimeWidth-1:0];
  assign cfg.est_timeout       = est_timeout_q[SeqTimeWidth-1:0];
  assign cfg.lock_timeout      = lock_timeout_q[SeqTimeWidth-1:0];

  assign los_cfg_o.window_log2 = los_cfg_q[3:0];
  assign los_cfg_o.threshold   = los_cfg_q[15:8];

  // step machine
  seq_step_e                                     step;
  seq_cause_e                                    cause;
  logic       [          3:0]                    lock_timeouts;
  logic                                          eye_armed;
  logic       [SeqCauses-1:0][SeqCountWidth-1:0] restarts;

  avr_seq_fsm u_fsm (
      .clk_i          (clk_i),
      .rst_ni         (dp_rst_ni),
      .cfg_i          (cfg),
      .manual_i       (manual_i),
      .phase_lock_i   (phase_lock_i),
      .eye_lock_i     (eye_lock_i),
      .cw_locked_i    (cw_locked_i),
      .signal_low_i   (los_i.signal_low),
      .cdr_enable_o   (cdr_enable_o),
      .cdr_restart_o  (cdr_restart_o),
      .eye_arm_o      (eye_arm_o),
      .settle_o       (settle_o),
      .adapt_run_o    (adapt_run_o),
      .start_load_o   (start_load_o),
      .hunt_enable_o  (hunt_enable_o),
      .hunt_restart_o (hunt_restart_o),
      .output_enable_o(output_enable_o),
      .step_o         (step),
      .cause_o        (cause),
      .lock_timeouts_o(lock_timeouts),
      .eye_armed_o    (eye_armed),
      .restarts_o     (restarts)
  );

  assign auto_mode_o         = cfg.auto_mode;
  assign status_o.step       = step;
  assign status_o.auto_mode  = cfg.auto_mode;
  assign status_o.signal_low = los_i.signal_low;

  // read data
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (reg_req_i.addr)
      AddrCtrl:        read_data = ctrl_q;
      AddrCdrTimeout:  read_data = cdr_timeout_q;
      AddrEqDwell:     read_data = eq_dwell_q;
      AddrEstDwell:    read_data = est_dwell_q;
      AddrEstTimeout:  read_data = est_timeout_q;
      AddrLockTimeout: read_data = lock_timeout_q;
      AddrLosCfg:      read_data = los_cfg_q;
      AddrStatus: begin
        read_data[2:0]  = step;
        read_data[7:4]  = cause;
        read_data[11:8] = lock_timeouts;
        read_data[12]   = los_i.signal_low;
        read_data[13]   = eye_armed;
      end
      AddrLosStat:     read_data = 32'(los_i.magnitude);
      AddrRestartsA:   read_data = {restarts[1], restarts[0]};
      AddrRestartsB:   read_data = {restarts[3], restarts[2]};
      AddrRestartsC:   read_data = {restarts[5], restarts[4]};
      AddrRestartsD:   read_data = {restarts[7], restarts[6]};
      default:         read_data = '0;
    endcase
  end

  assign reg_rsp_o.hit   = hit;
  assign reg_rsp_o.error = reg_req_i.write && read_only;
  assign reg_rsp_o.rdata = (hit && reg_req_i.read) ? read_data : '0;

  // invariants
  `AVR_ASSERT(a_write_only_when_mapped, write_ok |-> hit)
  `AVR_ASSERT_KNOWN(a_rsp_known, reg_rsp_o)
  `AVR_ASSERT(
      a_manual_outputs,
      (step == SEQ_IDLE) |-> (output_enable_o == (manual_i.output_enable && !cfg.auto_mode)) && (cdr_enable_o == manual_i.cdr_enable),
      clk_i, dp_rst_ni)
  `AVR_COVER(c_read_only_write, reg_req_i.write && read_only)

endmodule
