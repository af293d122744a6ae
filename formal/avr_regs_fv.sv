module avr_regs_fv
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       psel_i,
    input logic                       penable_i,
    input logic                       pwrite_i,
    input logic        [        11:0] paddr_i,
    input logic        [        31:0] pwdata_i,
    input logic        [         3:0] pstrb_i,
    input logic        [         2:0] pprot_i,
    input logic                       dp_reset_active_i,
    input cap_status_t                cap_status_i,
    input ffe_status_t                ffe_status_i,
    input logic                       precode_mode_i,
    input logic                       chase_mode_i,
    input cw_status_t                 cw_status_i,
    input logic                       auto_mode_i,
    input seq_status_t                seq_status_i,
    input logic                       cdr_phase_lock_i,
    input logic                       cdr_eye_lock_i,
    input reg_rsp_t    [RegUnits-1:0] unit_rsp_i
);

  localparam int unsigned Taps = (BUILD == BUILD_LARGE) ? 24 : 12;
  localparam logic [31:0] BuildValue = (BUILD == BUILD_LARGE) ? 32'h0218_20A0 : 32'h010C_1050;

  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  logic               dp_reset;
  logic        [ 3:0] cap_window_log2;
  logic        [ 4:0] cap_select;
  ffe_ctl_t           ffe_ctl;
  logic        [ 3:0] det_rel_shift;
  dec_cfg_t           dec_cfg;
  seq_manual_t        seq_manual;
  logic               step_up;
  logic               step_down;
  reg_req_t           unit_req;

  avr_regs #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .prdata_o              (prdata),
      .pready_o              (pready),
      .pslverr_o             (pslverr),
      .dp_reset_o            (dp_reset),
      .dp_reset_active_i     (dp_reset_active_i),
      .cap_stat_window_log2_o(cap_window_log2),
      .cap_stat_select_o     (cap_select),
      .cap_status_i          (cap_status_i),
      .ffe_ctl_o             (ffe_ctl),
      .ffe_status_i          (ffe_status_i),
      .det_rel_shift_o       (det_rel_shift),
      .dec_cfg_o             (dec_cfg),
      .precode_mode_i        (precode_mode_i),
      .chase_mode_i          (chase_mode_i),
      .cw_status_i           (cw_status_i),
      .auto_mode_i           (auto_mode_i),
      .seq_status_i          (seq_status_i),
      .seq_manual_o          (seq_manual),
      .cdr_step_up_o         (step_up),
      .cdr_step_down_o       (step_down),
      .cdr_phase_lock_i      (cdr_phase_lock_i),
      .cdr_eye_lock_i        (cdr_eye_lock_i),
      .unit_req_o            (unit_req),
      .unit_rsp_i            (unit_rsp_i)
  );

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // register map of the interface specification, by byte address
  logic [11:0] address;
  logic [ 9:0] word;
  logic [ 4:0] index;

  assign address = {paddr_i[11:2], 2'b00};
  assign word    = paddr_i[11:2];
  assign index   = word[4:0];

  // unit windows
  logic [RegUnits-1:0] in_window;

  assign in_window[REG_UNIT_CDR] = (address >= 12'h300) && (address <= 12'h3FC);
  assign in_window[REG_UNIT_ADAPT] = ((address >= 12'h600) && (address <= 12'h7FC))
      || ((address >= 12'h100) && (address <= 12'h17C)) || (address == 12'h400)
      || (address == 12'h404);
  assign in_window[REG_UNIT_SEQ] = (address >= 12'h800) && (address <= 12'h8FC);
  assign in_window[REG_UNIT_MON] = (address >= 12'h900) && (address <= 12'h9FC);
  assign in_window[REG_UNIT_TC] = (address >= 12'hA00) && (address <= 12'hAFC);

  // a unit answers only inside its own window
  always_comb begin
    if (first_q) assume (!rst_ni);
    for (int unit = 0; unit < RegUnits; unit++) begin
      if (unit_rsp_i[unit].hit) assume (in_window[unit]);
    end
  end

  // registers of the register block
  logic shadow_tap;
  logic active_tap;
  logic own_rw;
  logic own_ro;
  logic own_cmd;

  assign shadow_tap = (address >= 12'h200) && (address < 12'h200 + 12'(4 * Taps));
  assign active_tap = (address >= 12'h280) && (address < 12'h280 + 12'(4 * Taps));
  assign own_cmd = address == 12'h00C;
  assign own_rw = (address inside {12'h008, 12'h014, 12'h018, 12'h180, 12'h408}) || shadow_tap;
  assign own_ro     = (address inside {12'h000, 12'h004, 12'h010, 12'h01C, 12'h184, 12'h188,
                                      12'h500, 12'h504, 12'h508, 12'h50C}) || active_tap;

  logic     access;
  logic     unit_answers;
  reg_rsp_t unit_answer;
  logic     expect_error;

  assign access = psel_i && penable_i;

  always_comb begin
    unit_answers = 1'b0;
    unit_answer  = '0;
    for (int unit = 0; unit < RegUnits; unit++) begin
      if (unit_rsp_i[unit].hit) begin
        unit_answers = 1'b1;
        unit_answer  = unit_rsp_i[unit];
      end
    end
  end

  always_comb begin
    if (unit_answers) begin
      expect_error = unit_answer.error;
    end else if (own_rw || own_cmd) begin
      expect_error = pwrite_i && (address == 12'h014) && auto_mode_i;
    end else if (own_ro) begin
      expect_error = pwrite_i;
    end else begin
      expect_error = 1'b1;
    end
  end

  // reference copies of the read-write registers
  function automatic logic [31:0] merged(logic [31:0] current, logic [31:0] mask);
    logic [31:0] value;
    value = current;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (pstrb_i[byte_index]) value[8*byte_index+:8] = pwdata_i[8*byte_index+:8];
    end
    return value & mask;
  endfunction

  logic [31:0] ctrl_q;
  logic [31:0] enable_q;
  logic [31:0] dec_cfg_q;
  logic [31:0] cap_cfg_q;
  logic [31:0] det_cfg_q;
  logic [ 4:0] pulse_q;
  logic        coef_valid_q;
  logic [ 4:0] coef_tap_q;
  logic [ 7:0] coef_data_q;
  logic        accepted;

  assign accepted = rst_ni && access && pwrite_i && !expect_error && !unit_answers;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= '0;
      enable_q     <= '0;
      dec_cfg_q    <= '0;
      cap_cfg_q    <= 32'h0000_000A;
      det_cfg_q    <= 32'h0000_0002;
      pulse_q      <= '0;
      coef_valid_q <= 1'b0;
      coef_tap_q   <= '0;
      coef_data_q  <= '0;
    end else begin
      pulse_q      <= '0;
      coef_valid_q <= 1'b0;
      if (accepted) begin
        unique case (address)
          12'h008: ctrl_q <= merged(ctrl_q, 32'h0000_0001);
          12'h00C: pulse_q <= pstrb_i[0] ? pwdata_i[4:0] : '0;
          12'h014: enable_q <= merged(enable_q, 32'h0000_01FF);
          12'h018: dec_cfg_q <= merged(dec_cfg_q, 32'h0000_0003);
          12'h180: cap_cfg_q <= merged(cap_cfg_q, 32'h0000_1F0F);
          12'h408: det_cfg_q <= merged(det_cfg_q, 32'h0000_000F);
          default: begin
            if (shadow_tap && pstrb_i[0]) begin
              coef_valid_q <= 1'b1;
              coef_tap_q   <= index;
              coef_data_q  <= pwdata_i[7:0];
            end
          end
        endcase
      end
    end
  end

  // read values of the field table
  logic [31:0] status_value;
  logic [31:0] expect_read;
  logic        read_checked;

  always_comb begin
    status_value       = '0;
    status_value[0]    = dp_reset_active_i;
    status_value[1]    = cdr_phase_lock_i;
    status_value[2]    = cw_status_i.state == CW_LOCKED;
    status_value[3]    = ffe_status_i.active_bank;
    status_value[4]    = seq_status_i.auto_mode;
    status_value[5]    = seq_status_i.signal_low;
    status_value[6]    = cdr_eye_lock_i;
    status_value[10:8] = seq_status_i.step;
  end

  always_comb begin
    read_checked = 1'b1;
    expect_read  = '0;
    if (unit_answers) begin
      expect_read = unit_answer.rdata;
    end else if (shadow_tap) begin
      expect_read = {24'd0, ffe_status_i.shadow[index]};
    end else if (active_tap) begin
      expect_read = {24'd0, ffe_status_i.active[index]};
    end else begin
      unique case (address)
        12'h000: expect_read = 32'h4156_5258;
        12'h004: expect_read = BuildValue;
        12'h008: expect_read = ctrl_q;
        12'h00C: expect_read = '0;
        12'h010: expect_read = status_value;
        12'h014: expect_read = enable_q;
        12'h018: expect_read = dec_cfg_q;
        12'h01C: expect_read = {30'd0, precode_mode_i, chase_mode_i};
        12'h180: expect_read = cap_cfg_q;
        12'h184: expect_read = cap_status_i.stat_sum;
        12'h188: expect_read = cap_status_i.stat_mag;
        12'h408: expect_read = det_cfg_q;
        12'h500:
        expect_read = {14'd0, cw_status_i.epoch, cw_status_i.offset, 6'd0, cw_status_i.state};
        12'h504: expect_read = {cw_status_i.loss_count, cw_status_i.move_count};
        12'h508: expect_read = 32'hDA57_25A8;
        12'h50C:
        expect_read = {
          cw_status_i.syndrome_run,
          cw_status_i.window_errors,
          cw_status_i.confirm_count,
          cw_status_i.candidate
        };
        default: read_checked = 1'b0;
      endcase
    end
  end

  always_comb begin
    // zero wait states outside the hardware reset, no completion inside it
    f_ready : assert (pready == rst_ni);

    // an error answers only an access phase, and exactly where the map says
    if (!(rst_ni && access)) begin
      f_error_in_access : assert (!pslverr);
    end else begin
      f_error_as_map : assert (pslverr == expect_error);
    end

    // reads of mapped registers
    if (rst_ni && access && !pwrite_i && !expect_error && read_checked) begin
      f_read_data : assert (prdata == expect_read);
    end

    // the units see a request only in an access phase
    f_unit_read : assert (unit_req.read == (rst_ni && access && !pwrite_i));
    f_unit_write : assert (unit_req.write == (rst_ni && access && pwrite_i));
    f_unit_address : assert (unit_req.addr == word);
    f_unit_data : assert ((unit_req.wdata == pwdata_i) && (unit_req.strb == pstrb_i));

    // written settings, commands and shadow writes act only after an accepted write
    f_ctrl : assert (dp_reset == ctrl_q[0]);
    f_enable :
    assert ({seq_manual.adapt_run, seq_manual.eye_arm, seq_manual.output_enable,
                       seq_manual.hunt_enable, seq_manual.cdr_enable} == enable_q[8:0]);
    f_enable_units :
    assert ((dec_cfg.hunt_enable == enable_q[1]) && (dec_cfg.output_enable == enable_q[2]));
    f_dec_cfg : assert ({dec_cfg.precode_enable, dec_cfg.chase_enable} == dec_cfg_q[1:0]);
    f_cap_cfg : assert ((cap_window_log2 == cap_cfg_q[3:0]) && (cap_select == cap_cfg_q[12:8]));
    f_det_cfg : assert (det_rel_shift == det_cfg_q[3:0]);
    f_held_values :
    assert ((u_dut.ctrl_q == ctrl_q) && (32'(u_dut.enable_q) == enable_q)
                           && (32'(u_dut.dec_cfg_q) == dec_cfg_q)
                           && (32'(u_dut.cap_stat_cfg_q) == cap_cfg_q)
                           && (u_dut.det_cfg_q == det_cfg_q));
    f_commands :
    assert ({seq_manual.start_load, dec_cfg.hunt_restart, step_down, step_up,
                         ffe_ctl.swap} == pulse_q);
    f_shadow_write : assert (ffe_ctl.wr_valid == coef_valid_q);
    if (coef_valid_q) begin
      f_shadow_data : assert ((ffe_ctl.wr_tap == coef_tap_q) && (ffe_ctl.wr_data == coef_data_q));
    end
  end
`endif

endmodule
