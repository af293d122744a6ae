`include "avr_assert.svh"

module avr_ffe
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   dp_rst_ni,
    input  sample_t     [syms_per_word(BUILD)-1:0] sample_i,
    input  ffe_ctl_t                               ctl_i,
    input  ffe_update_t                            update_i,
    input  target_t                                target_i,
    output sample_t     [syms_per_word(BUILD)-1:0] eq_o,
    output slice_t      [syms_per_word(BUILD)-1:0] slice_o,
    output ffe_status_t                            status_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Taps = ffe_tap_count(BUILD);
  localparam int unsigned MainTap = PreTaps;
  localparam int unsigned KeptSamples = Taps - 1;
  localparam int unsigned ExtSyms = Syms + KeptSamples;
  localparam int unsigned GroupSyms = 16;
  localparam int unsigned Groups = Syms / GroupSyms;
  localparam coef_t CoefUnity = coef_t'(1 << CoefFracBits);

  typedef coef_t [Taps-1:0] bank_t;

  // coefficient banks
  bank_t [1:0] bank_d;
  bank_t [1:0] bank_q;
  logic        active_d;
  logic        active_q;
  bank_t       active_coef;
  bank_t       shadow_coef;

  always_comb begin
    active_d = active_q ^ ctl_i.swap;
    bank_d   = bank_q;

    // adaptation writes the active bank, a swap in the same cycle discards it
    if (update_i.valid && !ctl_i.swap) begin
      for (int tap = 0; tap < Taps; tap++) begin
        bank_d[active_q][tap] = update_i.coef[tap];
      end
    end

    // shadow write, after the swap
    for (int tap = 0; tap < Taps; tap++) begin
      if (ctl_i.wr_valid && (ctl_i.wr_tap == TapIndexWidth'(tap))) begin
        bank_d[!active_d][tap] = ctl_i.wr_data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      bank_q   <= '0;
      for (int bank = 0; bank < 2; bank++) begin
        bank_q[bank][MainTap] <= CoefUnity;
      end
    end else begin
      active_q <= active_d;
      bank_q   <= bank_d;
    end
  end

  assign active_coef = bank_q[active_q];
  assign shadow_coef = bank_q[!active_q];

  always_comb begin
    status_o             = '0;
    status_o.active_bank = active_q;
    for (int tap = 0; tap < Taps; tap++) begin
      status_o.active[tap] = active_coef[tap];
      status_o.shadow[tap] = shadow_coef[tap];
    end
  end

  // samples kept from the previous word
  sample_t [KeptSamples-1:0] kept_q;
  sample_t [    ExtSyms-1:0] extended;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      kept_q <= '0;
    end else begin
      kept_q <= sample_i[Syms-1-:KeptSamples];
    end
  end

  assign extended = {sample_i, kept_q};

  // equalizer groups
  sample_t [Syms-1:0] eq;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    avr_ffe_group #(
        .Taps     (Taps),
        .GroupSyms(GroupSyms)
    ) u_group (
        .clk_i   (clk_i),
        .rst_ni  (dp_rst_ni),
        .window_i(extended[group*GroupSyms+:GroupSyms+KeptSamples]),
        .coef_i  (active_coef),
        .eq_o    (eq[group*GroupSyms+:GroupSyms])
    );
  end

  if (Syms % GroupSyms != 0) begin : g_group_check
    $error("the word must be a whole number of groups");
  end

  assign eq_o = eq;

  // decision slicer
  avr_ffe_slicer #(
      .Syms     (Syms),
      .GroupSyms(GroupSyms)
  ) u_slicer (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_ni),
      .eq_i    (eq),
      .target_i(target_i),
      .slice_o (slice_o)
  );

  // bank invariants
  `AVR_ASSERT(a_active_bank_stable, !ctl_i.swap && !update_i.valid |=> active_coef == $past
                                    (active_coef))
  `AVR_ASSERT(a_update_lands, !ctl_i.swap && update_i.valid |=> active_coef == $past
                              (update_i.coef[Taps-1:0]))
  `AVR_ASSERT(a_update_keeps_shadow,
              !ctl_i.swap && update_i.valid && !ctl_i.wr_valid |=> shadow_coef == $past(shadow_coef
                                                                                           ))
  `AVR_ASSERT(a_swap_whole_bank, ctl_i.swap && !ctl_i.wr_valid |=> active_coef == $past(shadow_coef
                                                                                           ))
  `AVR_ASSERT(a_swap_toggles_index, active_q == ($past(active_q) ^ $past(ctl_i.swap)))

  for (genvar tap = 0; tap < Taps; tap++) begin : g_tap_check
    `AVR_ASSERT(a_write_own_tap,
                !ctl_i.swap && !(ctl_i.wr_valid && ctl_i.wr_tap == TapIndexWidth'(tap))
                |=> shadow_coef[tap] == $past(
                    shadow_coef[tap]
                ))
    `AVR_ASSERT(a_write_lands_after_swap,
                ctl_i.swap && ctl_i.wr_valid && (ctl_i.wr_tap
                == TapIndexWidth'(tap)) |=> shadow_coef[tap] == $past(
                    ctl_i.wr_data
                ))
    `AVR_ASSERT(a_write_lands,
                !ctl_i.swap && ctl_i.wr_valid && ctl_i.wr_tap == TapIndexWidth'(tap)
                |=> shadow_coef[tap] == $past(
                    ctl_i.wr_data
                ))
  end

  `AVR_ASSERT_KNOWN(a_status_known, status_o)
  `AVR_COVER(c_swap, ctl_i.swap)
  `AVR_COVER(c_swap_with_write, ctl_i.swap && ctl_i.wr_valid)
  `AVR_COVER(c_swap_with_update, ctl_i.swap && update_i.valid)

endmodule
