module avr_coef_fv
  import avr_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 dp_rst_ni,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic          [11:0] paddr_i,
    input logic          [31:0] pwdata_i,
    input logic          [ 3:0] pstrb_i,
    input logic                 auto_mode_i,
    input adapt_groups_t        run_i,
    input logic                 start_load_i,
    input logic                 cdr_closed_i,
    input logic                 hunt_enable_i
);

  localparam build_e BUILD = BUILD_SMALL;
  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Taps = 12;
  localparam int unsigned SubAdcs = 16;
  localparam int unsigned Groups = Syms / 16;

  // register block, adaptation and equalizer as the top level joins them
  logic        [          31:0] prdata;
  logic                         pready;
  logic                         pslverr;
  ffe_ctl_t                     ffe_ctl;
  ffe_status_t                  ffe_status;
  ffe_update_t                  ffe_update;
  reg_req_t                     unit_req;
  reg_rsp_t    [  RegUnits-1:0] unit_rsp;
  trim_t       [MaxSubAdcs-1:0] trim;
  det_cfg_t                     det;
  slope_tap_t  [ SlopeTaps-1:0] slope;

  reg_rsp_t                     adapt_rsp;

  always_comb begin
    unit_rsp                 = '0;
    unit_rsp[REG_UNIT_ADAPT] = adapt_rsp;
  end

  avr_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (3'd0),
      .prdata_o              (prdata),
      .pready_o              (pready),
      .pslverr_o             (pslverr),
      .dp_reset_o            (),
      .dp_reset_active_i     (!dp_rst_ni),
      .cap_stat_window_log2_o(),
      .cap_stat_select_o     (),
      .cap_status_i          ('0),
      .ffe_ctl_o             (ffe_ctl),
      .ffe_status_i          (ffe_status),
      .det_rel_shift_o       (),
      .dec_cfg_o             (),
      .precode_mode_i        (1'b0),
      .chase_mode_i          (1'b0),
      .cw_status_i           ('0),
      .auto_mode_i           (auto_mode_i),
      .seq_status_i          ('0),
      .seq_manual_o          (),
      .cdr_step_up_o         (),
      .cdr_step_down_o       (),
      .cdr_phase_lock_i      (1'b0),
      .cdr_eye_lock_i        (1'b0),
      .unit_req_o            (unit_req),
      .unit_rsp_i            (unit_rsp)
  );

  avr_adapt #(
      .BUILD(BUILD)
  ) u_adapt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dp_rst_ni     (dp_rst_ni),
      .reg_req_i     (unit_req),
      .reg_rsp_o     (adapt_rsp),
      .auto_mode_i   (auto_mode_i),
      .run_i         (run_i),
      .start_load_i  (start_load_i),
      .cdr_closed_i  (cdr_closed_i),
      .hunt_enable_i (hunt_enable_i),
      .sample_i      ('0),
      .slice_i       ('0),
      .ffe_active_i  (ffe_status.active),
      .ffe_swap_i    (ffe_ctl.swap),
      .ffe_update_o  (ffe_update),
      .trim_o        (trim),
      .det_o         (det),
      .vote_err_pos_i('0),
      .vote_dec_pos_i('0),
      .vote_phase_i  ('0),
      .slope_o       (slope)
  );

  avr_ffe #(
      .BUILD(BUILD)
  ) u_ffe (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .sample_i ('0),
      .ctl_i    (ffe_ctl),
      .update_i (ffe_update),
      .target_i ('0),
      .eq_o     (),
      .slice_o  (),
      .status_o (ffe_status)
  );

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  logic access;
  logic write;
  logic [11:0] address;

  assign access  = rst_ni && psel_i && penable_i;
  assign write   = access && pwrite_i;
  assign address = {paddr_i[11:2], 2'b00};

  // previous cycle of the port
  logic        prev_psel_q;
  logic        prev_penable_q;
  logic        prev_pready_q;
  logic        prev_pwrite_q;
  logic [11:0] prev_paddr_q;
  logic [31:0] prev_pwdata_q;
  logic [ 3:0] prev_pstrb_q;
  logic        prev_write_q;
  logic        prev_auto_mode_q;
  logic        transfer_open;

  always_ff @(posedge clk_i) begin
    prev_psel_q      <= psel_i;
    prev_penable_q   <= penable_i;
    prev_pready_q    <= pready;
    prev_pwrite_q    <= pwrite_i;
    prev_paddr_q     <= paddr_i;
    prev_pwdata_q    <= pwdata_i;
    prev_pstrb_q     <= pstrb_i;
    prev_write_q     <= write;
    prev_auto_mode_q <= auto_mode_i;
  end

  assign transfer_open = prev_psel_q && (!prev_penable_q || !prev_pready_q);

  // apb4 master
  always_comb begin
    if (penable_i) assume (psel_i);
    if (!first_q && transfer_open) begin
      assume (psel_i && penable_i);
      assume ((paddr_i == prev_paddr_q) && (pwrite_i == prev_pwrite_q));
      if (prev_pwrite_q) assume ((pwdata_i == prev_pwdata_q) && (pstrb_i == prev_pstrb_q));
    end
    if (!first_q && !transfer_open) assume (!penable_i);
  end

  // the top level drives auto_mode_i from a register that only an APB write changes, and the
  // sequencer, held in reset with the register block, drives no start-set load in the reset
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!rst_ni) assume (!dp_rst_ni);
    if (!rst_ni) assume (!start_load_i);
    if (!first_q && rst_ni && !prev_write_q) assume (auto_mode_i == prev_auto_mode_q);
  end

  // bank model of the equalizer document
  typedef coef_t [Taps-1:0] bank_t;

  bank_t [1:0] bank_q;
  logic        active_q;
  bank_t [1:0] bank_d;
  logic        active_d;

  always_comb begin
    bank_d   = bank_q;
    active_d = active_q ^ ffe_ctl.swap;
    if (ffe_update.valid && !ffe_ctl.swap) begin
      for (int tap = 0; tap < Taps; tap++) bank_d[active_q][tap] = ffe_update.coef[tap];
    end
    if (ffe_ctl.wr_valid && (32'(ffe_ctl.wr_tap) < Taps)) begin
      bank_d[!active_d][ffe_ctl.wr_tap] = ffe_ctl.wr_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int tap = 0; tap < Taps; tap++) bank_q[bank][tap] <= (tap == 4) ? 8'sd64 : 8'sd0;
      end
    end else begin
      active_q <= active_d;
      bank_q   <= bank_d;
    end
  end

  // ownership model of the adaptation document
  logic [4:0] manual_q;
  logic [4:0] freeze_q;
  logic [7:0] ratio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      manual_q <= '0;
      freeze_q <= '0;
      ratio_q  <= 8'd96;
    end else begin
      if (write && (address == 12'h600)) begin
        if (pstrb_i[0]) manual_q <= pwdata_i[4:0];
        if (pstrb_i[1]) freeze_q <= pwdata_i[12:8];
      end
      if (write && (address == 12'h608) && pstrb_i[1]) ratio_q <= pwdata_i[15:8];
    end
  end

  // group order: taps, estimates, levels, trims, slopes
  logic [4:0] owned;
  logic [4:0] load;

  assign owned = (auto_mode_i ? 5'h1F : manual_q) & ~freeze_q;
  assign load  = start_load_i ? ~freeze_q : 5'h0;

  // value registers and the write that targets them
  logic        target_write;
  logic        levels_write;
  logic        trim_write;
  logic        slope_write;
  logic [ 3:0] trim_index;
  logic [31:0] target_now;
  logic [31:0] levels_now;
  logic [31:0] trim_now;

  assign target_write = write && (address == 12'h400);
  assign levels_write = write && (address == 12'h404);
  assign trim_write   = write && (address >= 12'h100) && (address < 12'h100 + 12'(4 * SubAdcs));
  assign slope_write  = write && (address >= 12'hA40) && (address < 12'hA40 + 12'(4 * SlopeTaps));
  assign trim_index   = paddr_i[5:2];
  assign target_now   = {16'd0, det.h1, det.h0};
  assign levels_now   = {det.level[3], det.level[2], det.level[1], det.level[0]};
  assign trim_now     = {7'd0, trim[trim_index].gain, 8'd0, trim[trim_index].offset};

  function automatic logic [31:0] merged(logic [31:0] current);
    logic [31:0] value;
    value = current;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (pstrb_i[byte_index]) value[8*byte_index+:8] = pwdata_i[8*byte_index+:8];
    end
    return value;
  endfunction

  function automatic logic [8:0] magnitude(logic [7:0] value);
    return value[7] ? 9'(-$signed({value[7], value})) : 9'(value);
  endfunction

  function automatic logic breaks_ratio(logic [15:0] value);
    return (17'(magnitude(value[15:8])) * 17'd128) > (17'(ratio_q) * 17'(magnitude(value[7:0])));
  endfunction

  // start target, refused by the ratio only
  logic        start_write;
  logic [15:0] start_target_q;
  logic [31:0] start_merged;

  assign start_write  = write && (address == 12'h610);
  assign start_merged = merged({16'd0, start_target_q});

  logic [31:0] target_merged;
  logic        ratio_broken;
  logic        expect_refused;

  assign target_merged = merged(target_now);
  assign ratio_broken  = breaks_ratio(target_merged[15:0]);

  always_comb begin
    expect_refused = 1'b0;
    if (target_write) expect_refused = owned[1] || load[1] || ratio_broken;
    if (levels_write) expect_refused = owned[2] || load[2];
    if (trim_write) expect_refused = owned[3] || load[3];
    if (slope_write) expect_refused = owned[4] || load[4];
    if (start_write) expect_refused = breaks_ratio(start_merged[15:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_target_q <= 16'h1428;
    end else if (start_write && !expect_refused) begin
      start_target_q <= start_merged[15:0];
    end
  end

  // previous cycle
  logic                 past_valid_q;
  logic                 past_target_write_q;
  logic                 past_levels_write_q;
  logic                 past_trim_write_q;
  logic          [ 3:0] past_trim_index_q;
  logic                 past_refused_q;
  logic          [31:0] past_target_merged_q;
  logic          [31:0] past_levels_merged_q;
  logic          [31:0] past_trim_merged_q;
  logic          [31:0] past_target_q;
  logic          [31:0] past_levels_q;
  logic          [31:0] past_trim_q;
  logic          [ 4:0] past_updated_q;
  logic          [ 4:0] past_load_q;
  logic                 past_swap_q;
  logic                 past_wr_valid_q;
  logic          [ 4:0] past_wr_tap_q;
  coef_t                past_wr_data_q;
  logic                 past_update_valid_q;
  bank_t                past_update_coef_q;
  bank_t                past_shadow_q;

  adapt_groups_t        update_write;
  bank_t                active_view;
  bank_t                shadow_view;

  assign active_view  = ffe_status.active[Taps-1:0];
  assign shadow_view  = ffe_status.shadow[Taps-1:0];

  assign update_write = u_adapt.update_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_target_write_q <= target_write;
    past_levels_write_q <= levels_write;
    past_trim_write_q <= trim_write;
    past_trim_index_q <= trim_index;
    past_refused_q <= pslverr;
    past_target_merged_q <= target_merged;
    past_levels_merged_q <= merged(levels_now);
    past_trim_merged_q <= merged(trim_now);
    past_target_q <= target_now;
    past_levels_q <= levels_now;
    past_trim_q <= {7'd0, trim[trim_index].gain, 8'd0, trim[trim_index].offset};
    past_updated_q <= update_write;
    past_load_q <= load;
    past_swap_q <= ffe_ctl.swap;
    past_wr_valid_q <= ffe_ctl.wr_valid;
    past_wr_tap_q <= ffe_ctl.wr_tap;
    past_wr_data_q <= ffe_ctl.wr_data;
    past_update_valid_q <= ffe_update.valid;
    past_update_coef_q <= ffe_update.coef[Taps-1:0];
    past_shadow_q <= shadow_view;
  end

  logic [31:0] trim_then;


  assign trim_then = {7'd0, trim[past_trim_index_q].gain, 8'd0, trim[past_trim_index_q].offset};

  // a start-set tap write waits out every swap that meets it
  logic  start_pending_q;
  bank_t start_taps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pending_q <= 1'b0;
      start_taps_q    <= '0;
    end else if (load[0]) begin
      start_pending_q <= 1'b1;
      start_taps_q    <= u_adapt.u_regs.start_tap_q[Taps-1:0];
    end else if (start_pending_q && !ffe_ctl.swap) begin
      start_pending_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && start_pending_q) begin
      f_start_taps_wait : assert (ffe_update.valid && (ffe_update.coef[Taps-1:0] == start_taps_q));
    end
  end

  // a word is multiplied with one whole bank
  for (genvar group = 0; group < Groups; group++) begin : g_group
    always_comb begin
      if (rst_ni) begin
        f_word_one_bank : assert (u_ffe.g_group[group].u_group.coef_i == bank_q[active_q]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      f_active_index : assert (ffe_status.active_bank == active_q);
      f_active_bank : assert (active_view == bank_q[active_q]);
      f_shadow_bank : assert (shadow_view == bank_q[!active_q]);
      f_model_ctrl :
      assert ((u_adapt.u_regs.manual_q == manual_q)
                            && (u_adapt.u_regs.freeze_q == freeze_q)
                            && (u_adapt.u_regs.ratio_q == ratio_q)
                            && (u_adapt.u_regs.start_target_q == start_target_q));
    end

    // a value write is refused exactly when the rules say so
    if (target_write || levels_write || trim_write || slope_write || start_write) begin
      f_refusal : assert (pslverr == expect_refused);
    end

    // an update writes only a group that adaptation owns, so it never meets an accepted write
    if (rst_ni) begin
      f_update_owned : assert ((update_write & ~owned) == 5'h0);
    end

    if (rst_ni && past_valid_q) begin
      // an accepted write lands whole, a refused one leaves the value to its owner
      if (past_target_write_q && !past_refused_q) begin
        f_target_write_lands : assert (target_now == {16'd0, past_target_merged_q[15:0]});
      end
      if (past_levels_write_q && !past_refused_q) begin
        f_levels_write_lands : assert (levels_now == past_levels_merged_q);
      end
      if (past_trim_write_q && !past_refused_q) begin
        f_trim_write_lands : assert (trim_then == (past_trim_merged_q & 32'h01FF_00FF));
      end
      if (past_target_write_q && past_refused_q && !past_updated_q[1] && !past_load_q[1]) begin
        f_target_refused_kept : assert (target_now == past_target_q);
      end
      if (past_levels_write_q && past_refused_q && !past_updated_q[2] && !past_load_q[2]) begin
        f_levels_refused_kept : assert (levels_now == past_levels_q);
      end
      if (past_trim_write_q && past_refused_q && !past_updated_q[3] && !past_load_q[3]) begin
        f_trim_refused_kept : assert (trim_then == past_trim_q);
      end

      // a shadow write and a tap update in one cycle both land, unless a swap drops the update
      if (past_wr_valid_q && (32'(past_wr_tap_q) < Taps)) begin
        f_shadow_write_lands : assert (ffe_status.shadow[past_wr_tap_q] == past_wr_data_q);
      end
      if (past_update_valid_q && !past_swap_q) begin
        f_update_lands : assert (active_view == past_update_coef_q);
      end
      if (past_swap_q && !past_wr_valid_q) begin
        f_swap_whole_bank : assert (active_view == past_shadow_q);
      end
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      c_write_meets_update : cover (past_wr_valid_q && past_update_valid_q && !past_swap_q);
      c_swap_meets_update : cover (past_swap_q && past_update_valid_q);
      c_target_refused_owned : cover (target_write && pslverr && owned[1] && !load[1]);
      c_target_accepted : cover (target_write && !pslverr);
      c_estimates_updated : cover (update_write.estimates && (levels_write || target_write));
      c_target_refused_ratio : cover (target_write && pslverr && !owned[1] && !load[1]);
      c_target_after_load : cover (target_write && !pslverr && past_load_q[1]);
      c_start_refused : cover (start_write && pslverr);
      c_start_accepted : cover (start_write && !pslverr && (pstrb_i[1:0] == 2'b01));
    end

    // a transfer held in its access phase through the reset
    if (rst_ni && prev_penable_q && !prev_pready_q) begin
      c_held_target_accepted : cover (target_write && !pslverr && (pstrb_i[1:0] == 2'b10));
      c_held_target_refused : cover (target_write && pslverr && !owned[1] && !load[1]);
    end
  end
`endif

endmodule
