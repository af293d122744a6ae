`include "avr_assert.svh"

module avr_mon_hist
  import avr_pkg::*;
  import avr_mon_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  sample_t     [syms_per_word(BUILD)-1:0] eq_i,
    // only the decisions and the histogram fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_t      [syms_per_word(BUILD)-1:0] slice_i,
    input  mon_cfg_t                               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   clear_i,
    input  hist_index_t                            index_i,
    output bin_count_t                             count_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned PositionWidth = $clog2(Syms);
  localparam int unsigned DiffWidth = SampleWidth + 1;

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [HistWordWidth-1:0] word_count_t;

  // The word count starts at minus the equalizer's delay, so it equals the ADC
  // word index of the equalized word in every cycle.
  localparam word_count_t WordCountReset = word_count_t'(-EqCycle);

  word_count_t word_q;
  logic        started_q;
  position_t   position_q;
  word_count_t decim_mask;
  logic        take;

  // words of the cycles before ADC word 0 are never taken
  assign decim_mask = word_count_t'((1 << cfg_i.hist_decim) - 1);
  assign take       = started_q && cfg_i.hist_enable && ((word_q & decim_mask) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q     <= WordCountReset;
      started_q  <= 1'b0;
      position_q <= '0;
    end else begin
      word_q <= word_q + 1'b1;
      if (word_q == '1) begin
        started_q <= 1'b1;
      end
      if (take) begin
        position_q <= (position_q == position_t'(Syms - 1)) ? '0 : position_q + 1'b1;
      end
    end
  end

  // stage 1: the sample of the rotating position
  logic            take_q;
  position_t       sample_position_q;
  sample_t         sample_q;
  sample_t         low_q;
  logic      [2:0] shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q            <= 1'b0;
      sample_position_q <= '0;
      sample_q          <= '0;
      low_q             <= '0;
      shift_q           <= '0;
    end else begin
      take_q            <= take;
      sample_position_q <= position_q;
      sample_q          <= eq_i[position_q];
      low_q             <= cfg_i.hist_low;
      shift_q           <= cfg_i.hist_shift;
    end
  end

  // stage 2: the slicer level of the same symbol and the bin
  logic signed [DiffWidth-1:0] offset;
  logic signed [DiffWidth-1:0] scaled;
  logic [BinWidth-1:0] bin;

  assign offset = DiffWidth'(sample_q) - DiffWidth'(low_q);
  assign scaled = offset >>> shift_q;

  always_comb begin
    if (scaled < 0) begin
      bin = '0;
    end else if (scaled > DiffWidth'(HistBins - 1)) begin
      bin = '1;
    end else begin
      bin = scaled[BinWidth-1:0];
    end
  end

  logic        count_q;
  hist_index_t target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= 1'b0;
      target_q <= '0;
    end else begin
      count_q        <= take_q;
      target_q.level <= slice_i[sample_position_q].dec;
      target_q.bin   <= bin;
    end
  end

  // stage 3: read-modify-write of the bin, the clear keeps the sample of its edge
  bin_count_t [HistLevels-1:0][HistBins-1:0] bins_q;
  bin_count_t                                current;
  bin_count_t                                incremented;

  assign current     = bins_q[target_q.level][target_q.bin];
  assign incremented = (current == '1) ? current : current + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q <= '0;
    end else begin
      for (int level = 0; level < HistLevels; level++) begin
        for (int b = 0; b < HistBins; b++) begin
          if (count_q && (target_q.level == pam4_t'(level)) && (target_q.bin == BinWidth'(b))) begin
            bins_q[level][b] <= clear_i ? bin_count_t'(1) : incremented;
          end else if (clear_i) begin
            bins_q[level][b] <= '0;
          end
        end
      end
    end
  end

  assign count_o = bins_q[index_i.level][index_i.bin];

  `AVR_ASSERT(a_position_in_word, position_q < position_t'(Syms))
  `AVR_ASSERT(a_bin_saturates, (count_q && !clear_i && (current == '1)) |=> (bins_q[$past
                               (target_q.level)][$past(target_q.bin)] == '1))
  `AVR_COVER(c_bin_saturated, count_q && (current == '1))
  `AVR_COVER(c_clipped_low, take_q && (scaled < 0))
  `AVR_COVER(c_clipped_high, take_q && (scaled > DiffWidth'(HistBins - 1)))

endmodule
