`include "avr_assert.svh"

module avr_cdr_error
  import avr_pkg::*;
#(
    parameter int unsigned Syms = MaxSyms,
    parameter int unsigned MagWidth = 17,
    parameter int unsigned CountWidth = 8,
    parameter int unsigned EyeDelay = 5
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  slice_error_t [      Syms-1:0] error_i,
    input  slice_t       [      Syms-1:0] slice_i,
    input  sample_t      [      Syms-1:0] eye_sample_i,
    input  target_t                       target_i,
    input  logic         [           5:0] fraction_i,
    output logic         [  MagWidth-1:0] mag_o,
    output logic         [CountWidth-1:0] eye_count_o
);

  localparam int unsigned ErrorWidth = $bits(slice_error_t);
  localparam int unsigned AbsWidth = ErrorWidth;
  localparam int unsigned AbsMax = 2 ** (ErrorWidth - 1);
  localparam int unsigned SpacingWidth = ExpectWidth + 1;
  localparam int unsigned ProductWidth = SpacingWidth + 7;
  localparam int unsigned DiffWidth = ExpectWidth + 2;
  localparam int unsigned TreeDepth = $clog2(Syms);
  localparam int unsigned Leaves = 1 << TreeDepth;

  typedef logic signed [SpacingWidth-1:0] spacing_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  // eye threshold from the inner level spacing
  spacing_t spacing;
  product_t product;
  spacing_t threshold_q;

  assign spacing = spacing_t'(target_i.expected[2][0]) - spacing_t'(target_i.expected[1][0]);
  assign product = product_t'(spacing) * product_t'({1'b0, fraction_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= '0;
    end else begin
      threshold_q <= spacing_t'(product >>> 6);
    end
  end

  // slicer decisions
  pam4_t [Syms-1:0] dec;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      dec[i] = slice_i[i].dec;
    end
  end

  // the error word of this cycle belongs to last cycle's slicer word, so its
  // inner-level flags are registered to meet it
  logic [Syms-1:0] inner_d;
  logic [Syms-1:0] inner_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      inner_d[i] = (dec[i] == pam4_t'(1)) || (dec[i] == pam4_t'(2));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_q <= '0;
    end else begin
      inner_q <= inner_d;
    end
  end

  // error magnitudes of inner-level decisions
  logic [AbsWidth-1:0] magnitude[Syms];

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      if (!inner_q[i]) begin
        magnitude[i] = '0;
      end else if (error_i[i][ErrorWidth-1]) begin
        magnitude[i] = AbsWidth'(-error_i[i]);
      end else begin
        magnitude[i] = AbsWidth'(error_i[i]);
      end
    end
  end

  // decisions of the corrected word, which leaves the timing correction EyeDelay cycles
  // after its decisions reach this unit
  pam4_t [Syms-1:0] eye_dec;
  pam4_t            eye_last_q;

  avr_delay_line #(
      .Width($bits(dec)),
      .Depth(EyeDelay)
  ) u_eye_dec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(dec),
      .data_o(eye_dec)
  );

  // corrected symbols beyond the threshold
  logic [Syms-1:0] beyond_d;
  logic [Syms-1:0] beyond_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      pam4_t previous;
      diff_t difference;

      previous = (i == 0) ? eye_last_q : eye_dec[i-1];
      difference = diff_t'($signed(eye_sample_i[i])) -
          diff_t'($signed(target_i.expected[eye_dec[i]][previous]));
      beyond_d[i] = (difference > diff_t'(threshold_q)) || (difference < -diff_t'(threshold_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eye_last_q <= '0;
      beyond_q   <= '0;
    end else begin
      eye_last_q <= eye_dec[Syms-1];
      beyond_q   <= beyond_d;
    end
  end

  // balanced adder trees, one bit wider per level
  for (genvar level = 0; level <= TreeDepth; level++) begin : g_level
    localparam int unsigned MagLevelWidth = AbsWidth + level;
    localparam int unsigned CountLevelWidth = 1 + level;
    localparam int unsigned Count = Leaves >> level;

    logic [  MagLevelWidth-1:0] mag_node  [Count];
    logic [CountLevelWidth-1:0] count_node[Count];

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < Count; i++) begin : g_node
        if (i < Syms) begin : g_symbol
          assign mag_node[i]   = magnitude[i];
          assign count_node[i] = beyond_q[i];
        end else begin : g_pad
          assign mag_node[i]   = '0;
          assign count_node[i] = '0;
        end
      end
    end else begin : g_add
      for (genvar i = 0; i < Count; i++) begin : g_node
        assign mag_node[i] = MagLevelWidth'(g_level[level-1].mag_node[2*i])
            + MagLevelWidth'(g_level[level-1].mag_node[2*i+1]);
        assign count_node[i] = CountLevelWidth'(g_level[level-1].count_node[2*i])
            + CountLevelWidth'(g_level[level-1].count_node[2*i+1]);
      end
    end
  end

  // registered sums
  logic [  MagWidth-1:0] mag_q;
  logic [CountWidth-1:0] eye_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_q       <= '0;
      eye_count_q <= '0;
    end else begin
      mag_q       <= MagWidth'(g_level[TreeDepth].mag_node[0]);
      eye_count_q <= CountWidth'(g_level[TreeDepth].count_node[0]);
    end
  end

  // only the expected values and the decisions are used
  logic unused_inputs;
  assign unused_inputs = ^{target_i.pair_threshold, target_i.pair_descending,
                           target_i.level_threshold, slice_i};

  assign mag_o = mag_q;
  assign eye_count_o = eye_count_q;

  `AVR_ASSERT_KNOWN(a_mag_known, mag_q)
  `AVR_ASSERT_KNOWN(a_inner_known, inner_q)
  `AVR_ASSERT(a_mag_inner_bound, 32'(mag_q) <= $countones($past(inner_q)) * AbsMax)
  `AVR_COVER(c_outer_error_dropped, !inner_q[0] && (error_i[0] != '0))
  `AVR_ASSERT(a_count_range, 32'(eye_count_q) <= Syms)
  `AVR_COVER(c_threshold_negative, threshold_q < 0)

endmodule
