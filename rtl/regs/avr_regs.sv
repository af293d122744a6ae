`include "avr_assert.svh"

module avr_regs
  import avr_pkg::*;
  import avr_regs_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // data-path reset
    output logic dp_reset_o,
    input  logic dp_reset_active_i,

    // unit configuration and status
    output logic        [                 3:0] cap_stat_window_log2_o,
    output logic        [SubAdcIndexWidth-1:0] cap_stat_select_o,
    input  cap_status_t                        cap_status_i,
    output ffe_ctl_t                           ffe_ctl_o,
    input  ffe_status_t                        ffe_status_i,
    output logic        [                 3:0] det_rel_shift_o,
    output dec_cfg_t                           dec_cfg_o,
    input  logic                               precode_mode_i,
    input  logic                               chase_mode_i,
    input  cw_status_t                         cw_status_i,

    // sequencer
    input  logic        auto_mode_i,
    input  seq_status_t seq_status_i,
    output seq_manual_t seq_manual_o,

    // clock recovery, whose registers sit in its own window
    output logic cdr_step_up_o,
    output logic cdr_step_down_o,
    input  logic cdr_phase_lock_i,
    input  logic cdr_eye_lock_i,

    // units with registers of their own
    output reg_req_t                unit_req_o,
    input  reg_rsp_t [RegUnits-1:0] unit_rsp_i
);

  localparam int unsigned SubAdcs = sub_adc_count(BUILD);
  localparam int unsigned Taps = ffe_tap_count(BUILD);
  localparam int unsigned Lanes = lane_count(BUILD);
  localparam logic [31:0] BuildValue = {
    4'd0, 4'(Lanes), 8'(Taps), 8'(SubAdcs), 8'(syms_per_word(BUILD))
  };

  // access decode
  logic             access;
  logic             write_access;
  word_addr_t       word_addr;
  logic             ffe_shadow_hit;
  logic             ffe_active_hit;
  logic       [4:0] index;
  logic             mapped;
  logic             read_only;
  logic             enable_refused;
  logic             write_ok;

  assign access         = psel_i && penable_i && rst_ni;
  assign word_addr      = word_addr_t'(paddr_i[ApbAddrWidth-1:2]);
  assign index          = word_addr[4:0];

  // arrays sit on 32-word boundaries
  assign ffe_shadow_hit = (word_addr[9:5] == AddrFfeShadowBase[9:5]) && (32'(index) < Taps);
  assign ffe_active_hit = (word_addr[9:5] == AddrFfeActiveBase[9:5]) && (32'(index) < Taps);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (word_addr)
      AddrCtrl, AddrCmd, AddrEnable, AddrDecCfg, AddrCapStatCfg, AddrDetCfg: begin
        read_only = 1'b0;
      end
      AddrId, AddrBuild, AddrStatus, AddrDecStatus, AddrCapStatSum, AddrCapStatMag, AddrCwStatus,
      AddrCwCount, AddrCwCoset, AddrCwProgress: begin
        read_only = 1'b1;
      end
      default: begin
        mapped    = ffe_shadow_hit || ffe_active_hit;
        read_only = ffe_active_hit;
      end
    endcase
  end

  // the sequencer owns the enables in automatic mode
  assign write_access   = access && pwrite_i;
  assign enable_refused = write_access && (word_addr == AddrEnable) && auto_mode_i;
  assign write_ok       = write_access && mapped && !read_only && !enable_refused;

  // unit windows
  logic [RegUnits-1:0] unit_hit;
  logic                unit_mapped;
  logic                unit_error;
  logic [        31:0] unit_rdata;

  assign unit_req_o.read  = access && !pwrite_i;
  assign unit_req_o.write = access && pwrite_i;
  assign unit_req_o.addr  = word_addr;
  assign unit_req_o.wdata = pwdata_i;
  assign unit_req_o.strb  = pstrb_i;

  always_comb begin
    unit_error = 1'b0;
    unit_rdata = '0;
    for (int unit = 0; unit < RegUnits; unit++) begin
      unit_hit[unit] = unit_rsp_i[unit].hit;
      if (unit_rsp_i[unit].hit) begin
        unit_error = unit_error || unit_rsp_i[unit].error;
        unit_rdata = unit_rdata | unit_rsp_i[unit].rdata;
      end
    end
  end

  assign unit_mapped = |unit_hit;

  // response
  assign pready_o = rst_ni;
  assign pslverr_o   = access && (unit_mapped ? unit_error
                                             : (!mapped || (pwrite_i && read_only) || enable_refused));

  // read-write registers
  logic              [31:0] ctrl_q;
  enable_reg_t              enable_q;
  dec_cfg_reg_t             dec_cfg_q;
  cap_stat_cfg_reg_t        cap_stat_cfg_q;
  logic              [31:0] det_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q         <= '0;
      enable_q       <= '0;
      dec_cfg_q      <= '0;
      cap_stat_cfg_q <= cap_stat_cfg_reg_t'(CapStatCfgReset);
      det_cfg_q      <= DetCfgReset;
    end else if (write_ok) begin
      unique case (word_addr)
        AddrCtrl: ctrl_q <= merge_bytes(ctrl_q, pwdata_i, pstrb_i) & 32'h0000_0001;
        AddrEnable:
        enable_q <= enable_reg_t'(merge_bytes(enable_q, pwdata_i, pstrb_i) & 32'h0000_01FF);
        AddrDecCfg:
        dec_cfg_q <= dec_cfg_reg_t'(merge_bytes(dec_cfg_q, pwdata_i, pstrb_i) & 32'h0000_0003);
        AddrCapStatCfg:
        cap_stat_cfg_q <= cap_stat_cfg_reg_t'(merge_bytes(
            cap_stat_cfg_q, pwdata_i, pstrb_i
        ) & 32'h0000_1F0F);
        AddrDetCfg: det_cfg_q <= merge_bytes(det_cfg_q, pwdata_i, pstrb_i) & 32'h0000_000F;
        default: begin
        end
      endcase
    end
  end

  // command pulses and FFE writes
  cmd_reg_t                     cmd_q;
  logic                         coef_valid_q;
  logic     [TapIndexWidth-1:0] coef_tap_q;
  coef_t                        coef_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q        <= '0;
      coef_valid_q <= 1'b0;
      coef_tap_q   <= '0;
      coef_data_q  <= '0;
    end else begin
      cmd_q        <= '0;
      coef_valid_q <= 1'b0;
      if (write_ok && (word_addr == AddrCmd) && pstrb_i[0]) begin
        cmd_q <= cmd_reg_t'(pwdata_i[4:0]);
      end
      if (write_ok && ffe_shadow_hit && pstrb_i[0]) begin
        coef_valid_q <= 1'b1;
        coef_tap_q   <= index;
        coef_data_q  <= coef_t'(pwdata_i[7:0]);
      end
    end
  end

  // outputs to the units
  assign dp_reset_o             = ctrl_q[0];

  assign cap_stat_window_log2_o = cap_stat_cfg_q.window_log2;
  assign cap_stat_select_o      = cap_stat_cfg_q.select;

  always_comb begin
    ffe_ctl_o.wr_valid = coef_valid_q;
    ffe_ctl_o.wr_tap   = coef_tap_q;
    ffe_ctl_o.wr_data  = coef_data_q;
    ffe_ctl_o.swap     = cmd_q.ffe_swap;
  end

  assign det_rel_shift_o = det_cfg_q[3:0];

  assign cdr_step_up_o   = cmd_q.cdr_step_up;
  assign cdr_step_down_o = cmd_q.cdr_step_down;

  // DEC_CFG is the shadow copy, the demapper applies it at a pair boundary
  always_comb begin
    dec_cfg_o.chase_enable   = dec_cfg_q.chase_enable;
    dec_cfg_o.precode_enable = dec_cfg_q.precode_enable;
    dec_cfg_o.hunt_enable    = enable_q.hunt_enable;
    dec_cfg_o.output_enable  = enable_q.output_enable;
    dec_cfg_o.hunt_restart   = cmd_q.hunt_restart;
  end

  always_comb begin
    seq_manual_o.cdr_enable          = enable_q.cdr_enable;
    seq_manual_o.hunt_enable         = enable_q.hunt_enable;
    seq_manual_o.output_enable       = enable_q.output_enable;
    seq_manual_o.eye_arm             = enable_q.eye_arm;
    seq_manual_o.adapt_run.taps      = enable_q.adapt_taps;
    seq_manual_o.adapt_run.estimates = enable_q.adapt_estimates;
    seq_manual_o.adapt_run.levels    = enable_q.adapt_levels;
    seq_manual_o.adapt_run.trims     = enable_q.adapt_trims;
    seq_manual_o.adapt_run.slopes    = enable_q.adapt_slopes;
    seq_manual_o.start_load          = cmd_q.start_load;
  end

  // read data
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (word_addr)
      AddrId:         read_data = IdValue;
      AddrBuild:      read_data = BuildValue;
      AddrCtrl:       read_data = ctrl_q;
      AddrStatus: begin
        read_data[0] = dp_reset_active_i;
        read_data[1] = cdr_phase_lock_i;
        read_data[2] = (cw_status_i.state == CW_LOCKED);
        read_data[3] = ffe_status_i.active_bank;
        read_data[4] = seq_status_i.auto_mode;
        read_data[5] = seq_status_i.signal_low;
        read_data[6] = cdr_eye_lock_i;
        read_data[10:8] = seq_status_i.step;
      end
      AddrEnable:     read_data = enable_q;
      AddrDecCfg:     read_data = dec_cfg_q;
      AddrDecStatus: begin
        read_data[0] = chase_mode_i;
        read_data[1] = precode_mode_i;
      end
      AddrCapStatCfg: read_data = cap_stat_cfg_q;
      AddrCapStatSum: read_data = cap_status_i.stat_sum;
      AddrCapStatMag: read_data = cap_status_i.stat_mag;
      AddrDetCfg:     read_data = det_cfg_q;
      AddrCwStatus: begin
        read_data[1:0]   = cw_status_i.state;
        read_data[15:8]  = cw_status_i.offset;
        read_data[17:16] = cw_status_i.epoch;
      end
      AddrCwCount:    read_data = {cw_status_i.loss_count, cw_status_i.move_count};
      AddrCwCoset:    read_data = {avr_bch_pkg::CosetB, avr_bch_pkg::CosetA};
      AddrCwProgress: begin
        read_data[7:0]   = cw_status_i.candidate;
        read_data[15:8]  = cw_status_i.confirm_count;
        read_data[23:16] = cw_status_i.window_errors;
        read_data[31:24] = cw_status_i.syndrome_run;
      end
      default: begin
        if (ffe_shadow_hit) begin
          read_data = 32'(unsigned'(ffe_status_i.shadow[index]));
        end else if (ffe_active_hit) begin
          read_data = 32'(unsigned'(ffe_status_i.active[index]));
        end
      end
    endcase
  end

  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i) begin
      if (unit_mapped) begin
        prdata_o = unit_rdata;
      end else if (mapped) begin
        prdata_o = read_data;
      end
    end
  end

  // invariants
  `AVR_ASSERT(a_error_only_in_access, pslverr_o |-> (psel_i && penable_i))
  `AVR_ASSERT(a_pulse_one_cycle, ffe_ctl_o.swap |=> !ffe_ctl_o.swap)
  `AVR_ASSERT(a_read_only_kept, (write_access && read_only) |-> !write_ok)
  `AVR_ASSERT(a_enable_owned_by_sequencer, enable_refused |-> !write_ok && pslverr_o)
  `AVR_ASSERT_KNOWN(a_ready_known, pready_o)
  `AVR_ASSERT_KNOWN(a_error_known, pslverr_o)
  `AVR_ASSERT(a_one_owner_per_address, !access || $onehot0({unit_hit, mapped}))
  `AVR_ASSERT(a_zero_wait, pready_o)
  `AVR_ASSERT(a_unmapped_error, access && !unit_mapped && !mapped |-> pslverr_o)
  `AVR_ASSERT(a_mapped_read_ok, access && !pwrite_i && !unit_mapped && mapped |-> !pslverr_o)
  `AVR_ASSERT(a_read_only_error, access && pwrite_i && !unit_mapped && read_only |-> pslverr_o)
  `AVR_ASSERT(a_unit_error_passed, access && unit_mapped |-> pslverr_o == unit_error)
  `AVR_ASSERT(a_request_in_access, unit_req_o.read || unit_req_o.write |-> psel_i && penable_i)
  `AVR_ASSERT(a_effect_after_write, (cmd_q != '0) || coef_valid_q |-> $past(write_ok))
  `AVR_COVER(c_unmapped_read, access && !pwrite_i && !unit_mapped && !mapped)
  `AVR_COVER(c_unmapped_write, access && pwrite_i && !unit_mapped && !mapped)
  `AVR_COVER(c_read_only_write, access && pwrite_i && !unit_mapped && mapped && read_only)
  `AVR_COVER(c_enable_refused, enable_refused)

endmodule
