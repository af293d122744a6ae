`include "avr_assert.svh"

module avr_adc_cap
  import avr_pkg::*;
#(
    parameter build_e      BUILD   = BUILD_LARGE,
    parameter int unsigned SubAdcs = sub_adc_count(BUILD),
    parameter int unsigned Syms    = syms_per_word(BUILD)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  adc_t        [Syms-1:0] adc_i,
    input  cap_cfg_t               cfg_i,
    output sample_t     [Syms-1:0] sample_o,
    output cap_status_t            status_o,
    input  los_cfg_t               los_cfg_i,
    output los_status_t            los_o
);

  localparam int unsigned SamplesPerSubAdc = Syms / SubAdcs;

  // trim arithmetic
  localparam int unsigned OffsetFracBits = 3;
  localparam int unsigned TrimShift = 10;
  localparam int unsigned ScaledWidth = AdcWidth + OffsetFracBits + 1;
  localparam int unsigned TrimProductWidth = ScaledWidth + TrimGainWidth + 1;
  localparam logic signed [TrimProductWidth-1:0] TrimRound =
      TrimProductWidth'(1 << (TrimShift - 1));
  localparam logic signed [TrimProductWidth-1:0] SampleMax =
      TrimProductWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [TrimProductWidth-1:0] SampleMin =
      -TrimProductWidth'(1 << (SampleWidth - 1));

  // statistics widths, exact for the largest window
  localparam int unsigned MaxWindowLog2 = 15;
  localparam int unsigned WordCountWidth = MaxWindowLog2;
  localparam int unsigned PartSumWidth = SampleWidth + $clog2(SamplesPerSubAdc);
  localparam int unsigned PartMagWidth = SampleWidth - 1 + $clog2(SamplesPerSubAdc);
  localparam int unsigned AccSumWidth = PartSumWidth + MaxWindowLog2;
  localparam int unsigned AccMagWidth = PartMagWidth + MaxWindowLog2;

  typedef logic signed [PartSumWidth-1:0] part_sum_t;
  typedef logic [PartMagWidth-1:0] part_mag_t;
  typedef logic signed [AccSumWidth-1:0] acc_sum_t;
  typedef logic [AccMagWidth-1:0] acc_mag_t;

  function automatic sample_t trim_sample(adc_t code, trim_t trim);
    logic signed [ScaledWidth-1:0] scaled;
    logic signed [TrimProductWidth-1:0] product;
    logic signed [TrimProductWidth-1:0] rounded;

    scaled  = (ScaledWidth'(code) <<< OffsetFracBits) + ScaledWidth'(trim.offset);
    product = TrimProductWidth'(scaled) * $signed({1'b0, trim.gain});
    rounded = (product + TrimRound) >>> TrimShift;

    if (rounded > SampleMax) begin
      return sample_t'(SampleMax);
    end else if (rounded < SampleMin) begin
      return sample_t'(SampleMin);
    end
    return sample_t'(rounded);
  endfunction

  // port register
  adc_t [Syms-1:0] adc_q;
  logic            port_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q        <= '0;
      port_valid_q <= 1'b0;
    end else begin
      adc_q        <= adc_i;
      port_valid_q <= 1'b1;
    end
  end

  // trim stage
  sample_t [Syms-1:0] sample_d;
  sample_t [Syms-1:0] sample_q;
  logic               sample_valid_q;

  always_comb begin
    for (int k = 0; k < Syms; k++) begin
      sample_d[k] = trim_sample(adc_q[k], cfg_i.trim[k%SubAdcs]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q       <= '0;
      sample_valid_q <= 1'b0;
    end else begin
      sample_q       <= sample_d;
      sample_valid_q <= port_valid_q;
    end
  end

  assign sample_o = sample_q;

  // per-word sums of each sub-ADC
  part_sum_t [SubAdcs-1:0] part_sum_d;
  part_sum_t [SubAdcs-1:0] part_sum_q;
  part_mag_t [SubAdcs-1:0] part_mag_d;
  part_mag_t [SubAdcs-1:0] part_mag_q;
  logic                    part_valid_q;

  always_comb begin
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      part_sum_d[sub_adc] = '0;
      part_mag_d[sub_adc] = '0;
      for (int slot = 0; slot < SamplesPerSubAdc; slot++) begin
        sample_t value;
        value = sample_q[slot*SubAdcs+sub_adc];
        part_sum_d[sub_adc] += PartSumWidth'(value);
        if (value[SampleWidth-1]) begin
          part_mag_d[sub_adc] += PartMagWidth'(-PartSumWidth'(value));
        end else begin
          part_mag_d[sub_adc] += PartMagWidth'(value);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_sum_q   <= '0;
      part_mag_q   <= '0;
      part_valid_q <= 1'b0;
    end else begin
      part_sum_q   <= part_sum_d;
      part_mag_q   <= part_mag_d;
      part_valid_q <= sample_valid_q;
    end
  end

  // window accumulation
  logic     [WordCountWidth-1:0] word_count_q;
  logic     [WordCountWidth-1:0] window_last;
  logic                          window_end;
  acc_sum_t [       SubAdcs-1:0] acc_sum_d;
  acc_sum_t [       SubAdcs-1:0] acc_sum_q;
  acc_mag_t [       SubAdcs-1:0] acc_mag_d;
  acc_mag_t [       SubAdcs-1:0] acc_mag_q;
  acc_sum_t [       SubAdcs-1:0] stat_sum_q;
  acc_mag_t [       SubAdcs-1:0] stat_mag_q;

  assign window_last = WordCountWidth'((1 << cfg_i.stat_window_log2) - 1);
  assign window_end  = part_valid_q && (word_count_q >= window_last);

  always_comb begin
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      acc_sum_d[sub_adc] = acc_sum_q[sub_adc] + AccSumWidth'(part_sum_q[sub_adc]);
      acc_mag_d[sub_adc] = acc_mag_q[sub_adc] + AccMagWidth'(part_mag_q[sub_adc]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_count_q <= '0;
      acc_sum_q    <= '0;
      acc_mag_q    <= '0;
      stat_sum_q   <= '0;
      stat_mag_q   <= '0;
    end else if (window_end) begin
      word_count_q <= '0;
      acc_sum_q    <= '0;
      acc_mag_q    <= '0;
      stat_sum_q   <= acc_sum_d;
      stat_mag_q   <= acc_mag_d;
    end else if (part_valid_q) begin
      word_count_q <= word_count_q + 1'b1;
      acc_sum_q    <= acc_sum_d;
      acc_mag_q    <= acc_mag_d;
    end
  end

  // selected sub-ADC
  always_comb begin
    status_o = '0;
    for (int sub_adc = 0; sub_adc < SubAdcs; sub_adc++) begin
      if (cfg_i.stat_select == SubAdcIndexWidth'(sub_adc)) begin
        status_o.stat_sum = StatWidth'(stat_sum_q[sub_adc]);
        status_o.stat_mag = StatWidth'(stat_mag_q[sub_adc]);
      end
    end
  end

  // whole-word magnitude in two adder stages, groups of eight sub-ADCs first
  localparam int unsigned GroupSize = (SubAdcs < 8) ? SubAdcs : 8;
  localparam int unsigned Groups = SubAdcs / GroupSize;
  localparam int unsigned GroupMagWidth = PartMagWidth + $clog2(GroupSize);
  localparam int unsigned WordMagWidth = GroupMagWidth + $clog2(Groups + 1);
  localparam int unsigned ThresholdWidth = 8 + $clog2(Syms + 1) + MaxWindowLog2;

  logic [      Groups-1:0][GroupMagWidth-1:0] group_mag_d;
  logic [      Groups-1:0][GroupMagWidth-1:0] group_mag_q;
  logic                                       group_valid_q;
  logic [WordMagWidth-1:0]                    word_mag_d;
  logic [WordMagWidth-1:0]                    word_mag_q;
  logic                                       word_valid_q;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_mag_d[group] = '0;
      for (int member = 0; member < GroupSize; member++) begin
        group_mag_d[group] += GroupMagWidth'(part_mag_q[group*GroupSize+member]);
      end
    end
    word_mag_d = '0;
    for (int group = 0; group < Groups; group++) begin
      word_mag_d += WordMagWidth'(group_mag_q[group]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_mag_q   <= '0;
      group_valid_q <= 1'b0;
      word_mag_q    <= '0;
      word_valid_q  <= 1'b0;
    end else begin
      group_mag_q   <= group_mag_d;
      group_valid_q <= part_valid_q;
      word_mag_q    <= word_mag_d;
      word_valid_q  <= group_valid_q;
    end
  end

  // loss-of-signal window
  logic [WordCountWidth-1:0] los_count_q;
  logic [WordCountWidth-1:0] los_last;
  logic                      los_window_end;
  logic [   LosMagWidth-1:0] los_acc_d;
  logic [   LosMagWidth-1:0] los_acc_q;
  logic [   LosMagWidth-1:0] los_mag_q;
  logic [ThresholdWidth-1:0] los_threshold_d;
  logic [ThresholdWidth-1:0] los_threshold_q;
  logic                      signal_low_q;

  assign los_last = WordCountWidth'((1 << los_cfg_i.window_log2) - 1);
  assign los_window_end = word_valid_q && (los_count_q >= los_last);
  assign los_acc_d = los_acc_q + LosMagWidth'(word_mag_q);
  assign los_threshold_d = (ThresholdWidth'(los_cfg_i.threshold) * ThresholdWidth'(Syms))
      << los_cfg_i.window_log2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      los_count_q     <= '0;
      los_acc_q       <= '0;
      los_mag_q       <= '0;
      los_threshold_q <= '0;
    end else if (los_window_end) begin
      los_count_q     <= '0;
      los_acc_q       <= '0;
      los_mag_q       <= los_acc_d;
      los_threshold_q <= los_threshold_d;
    end else if (word_valid_q) begin
      los_count_q <= los_count_q + 1'b1;
      los_acc_q   <= los_acc_d;
    end
  end

  // the compare has a cycle of its own, after the latch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_low_q <= 1'b0;
    end else begin
      signal_low_q <= ThresholdWidth'(los_mag_q) < los_threshold_q;
    end
  end

  assign los_o.signal_low = signal_low_q;
  assign los_o.magnitude  = los_mag_q;

  if (Syms % SubAdcs != 0 || SubAdcs > MaxSubAdcs || SubAdcs % GroupSize != 0) begin : g_size_check
    $error("the word must hold whole rounds of at most 32 sub-ADCs in whole groups");
  end

  // invariants
  `AVR_ASSERT(a_count_restarts, window_end |=> word_count_q == '0)
  `AVR_ASSERT(a_latch_at_window_end, !window_end |=> $stable(stat_sum_q) && $stable(stat_mag_q))
  `AVR_ASSERT_KNOWN(a_sample_known, sample_o)
  `AVR_ASSERT_KNOWN(a_status_known, status_o)
  `AVR_ASSERT_KNOWN(a_los_known, los_o)
  `AVR_ASSERT(a_los_latch_at_window_end, !los_window_end |=> $stable(los_mag_q))
  `AVR_ASSERT(a_los_no_wrap, los_acc_d >= los_acc_q)
  `AVR_COVER(c_window_end, window_end)
  `AVR_COVER(c_sample_saturated,
             sample_o[0] == sample_t'(SampleMax) || sample_o[0] == sample_t'(SampleMin))

endmodule
