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
  localparam int unsigned ProductWidth = SampleWidth + CoefWidth;
  localparam int unsigned AccWidth = ProductWidth + $clog2(Taps) + 1;
  localparam coef_t CoefUnity = coef_t'(1 << CoefFracBits);
  localparam logic signed [AccWidth-1:0] AccRound = AccWidth'(1 << (CoefFracBits - 1));
  localparam logic signed [AccWidth-1:0] SampleMax = AccWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [AccWidth-1:0] SampleMin = -AccWidth'(1 << (SampleWidth - 1));

  typedef logic signed [ProductWidth-1:0] product_t;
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

  assign extended = {sample_i, kept_q};

  // products
  product_t [Syms-1:0][Taps-1:0] product_d;
  product_t [Syms-1:0][Taps-1:0] product_q;

  for (genvar i = 0; i < Syms; i++) begin : g_product
    for (genvar tap = 0; tap < Taps; tap++) begin : g_tap
      assign product_d[i][tap] = $signed(active_coef[tap]) * $signed(extended[i+KeptSamples-tap]);
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      kept_q <= '0;
      for (int i = 0; i < Syms; i++) begin
        product_q[i] <= '0;
      end
    end else begin
      kept_q    <= sample_i[Syms-1-:KeptSamples];
      product_q <= product_d;
    end
  end

  // sum, round and saturate
  sample_t [Syms-1:0] eq_d;
  sample_t [Syms-1:0] eq_q;

  for (genvar i = 0; i < Syms; i++) begin : g_sum
    logic signed [AccWidth-1:0] acc;
    logic signed [AccWidth-1:0] rounded;

    always_comb begin
      acc = '0;
      for (int tap = 0; tap < Taps; tap++) begin
        acc += AccWidth'(product_q[i][tap]);
      end
    end

    assign rounded = (acc + AccRound) >>> CoefFracBits;

    always_comb begin
      if (rounded > SampleMax) begin
        eq_d[i] = sample_t'(SampleMax);
      end else if (rounded < SampleMin) begin
        eq_d[i] = sample_t'(SampleMin);
      end else begin
        eq_d[i] = sample_t'(rounded);
      end
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      eq_q <= '0;
    end else begin
      eq_q <= eq_d;
    end
  end

  assign eq_o = eq_q;

  // decision slicer
  avr_ffe_slicer #(
      .Syms(Syms)
  ) u_slicer (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_ni),
      .eq_i    (eq_q),
      .target_i(target_i),
      .slice_o (slice_o)
  );

  // bank invariants
  `AVR_ASSERT(a_active_bank_stable, !ctl_i.swap |=> active_coef == $past(active_coef))
  `AVR_ASSERT(a_swap_whole_bank, ctl_i.swap && !ctl_i.wr_valid |=> active_coef == $past(shadow_coef
                                                                                           ))
  `AVR_ASSERT(a_swap_toggles_index, active_q == ($past(active_q) ^ $past(ctl_i.swap)))

  for (genvar tap = 0; tap < Taps; tap++) begin : g_tap_check
    `AVR_ASSERT(a_write_own_tap,
                !ctl_i.swap && !(ctl_i.wr_valid && ctl_i.wr_tap == TapIndexWidth'(tap))
                |=> shadow_coef[tap] == $past(
                    shadow_coef[tap]
                ))
    `AVR_ASSERT(a_write_lands,
                !ctl_i.swap && ctl_i.wr_valid && ctl_i.wr_tap == TapIndexWidth'(tap)
                |=> shadow_coef[tap] == $past(
                    ctl_i.wr_data
                ))
  end

  `AVR_ASSERT_KNOWN(a_status_known, status_o)
  `AVR_ASSERT_KNOWN(a_eq_known, eq_o, clk_i, dp_rst_ni)
  `AVR_COVER(c_swap, ctl_i.swap)
  `AVR_COVER(c_swap_with_write, ctl_i.swap && ctl_i.wr_valid)

endmodule
