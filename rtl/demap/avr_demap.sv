`include "avr_assert.svh"

module avr_demap
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  det_sym_t  [syms_per_word(BUILD)-1:0] det_i,
    input  logic                                 precode_enable_i,
    input  logic                                 chase_enable_i,
    input  offset_t                              pair_offset_i,
    output bit_pair_t [syms_per_word(BUILD)-1:0] bits_o,
    output logic                                 precode_mode_o,
    output logic                                 chase_mode_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned BoundWidth = OffsetWidth + 1;
  localparam int unsigned DetLatency = det_latency(BUILD);

  // word parity, seen by the small build only
  logic cycle_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_odd_q <= 1'b0;
    end else begin
      cycle_odd_q <= !cycle_odd_q;
    end
  end

  // pair boundary in the word on det_i
  logic                  word_odd;
  logic [BoundWidth-1:0] boundary_sum;
  logic [BoundWidth-1:0] boundary;
  logic                  has_boundary;

  // The word on det_i in cycle c is ADC word c-DetLatency, so the cycle parity
  // is inverted when that latency is odd.
  assign word_odd = (Syms < PairSyms) && (cycle_odd_q ^ DetLatency[0]);

  always_comb begin
    boundary_sum = BoundWidth'(pair_offset_i) + BoundWidth'(StreamShift)
        + (word_odd ? BoundWidth'(PairSyms - Syms) : '0);
    boundary = (boundary_sum >= BoundWidth'(PairSyms)) ? boundary_sum - BoundWidth'(PairSyms)
        : boundary_sum;
    has_boundary = boundary < BoundWidth'(Syms);
  end

  // applied modes, both taken at the same pair boundary
  logic mode_q;
  logic chase_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= 1'b0;
      chase_mode_q <= 1'b0;
    end else if (has_boundary) begin
      mode_q       <= precode_enable_i;
      chase_mode_q <= chase_enable_i;
    end
  end

  assign precode_mode_o = mode_q;
  assign chase_mode_o   = chase_mode_q;

  // previous symbol across the word boundary
  pam4_t carry_sym_q;
  rel_t  carry_rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_sym_q <= '0;
      carry_rel_q <= '0;
    end else begin
      carry_sym_q <= det_i[Syms-1].sym;
      carry_rel_q <= (det_i[Syms-1].rel_msb < det_i[Syms-1].rel_lsb) ? det_i[Syms-1].rel_msb
          : det_i[Syms-1].rel_lsb;
    end
  end

  // precoding inverse and gray decoding
  bit_pair_t [Syms-1:0] bits_d;
  bit_pair_t [Syms-1:0] bits_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      logic  precoded;
      pam4_t prev_sym;
      rel_t  prev_rel;
      rel_t  sym_rel;
      pam4_t gray;
      rel_t  joint_rel;

      precoded = (has_boundary && (BoundWidth'(i) >= boundary)) ? precode_enable_i : mode_q;

      if (i == 0) begin
        prev_sym = carry_sym_q;
        prev_rel = carry_rel_q;
      end else begin
        prev_sym = det_i[i-1].sym;
        prev_rel = (det_i[i-1].rel_msb < det_i[i-1].rel_lsb) ? det_i[i-1].rel_msb
            : det_i[i-1].rel_lsb;
      end
      sym_rel = (det_i[i].rel_msb < det_i[i].rel_lsb) ? det_i[i].rel_msb : det_i[i].rel_lsb;
      joint_rel = (sym_rel < prev_rel) ? sym_rel : prev_rel;

      gray = precoded ? pam4_t'(det_i[i].sym + prev_sym) : det_i[i].sym;
      bits_d[i].msb = gray[1];
      bits_d[i].lsb = gray[1] ^ gray[0];
      bits_d[i].rel_msb = precoded ? joint_rel : det_i[i].rel_msb;
      bits_d[i].rel_lsb = precoded ? joint_rel : det_i[i].rel_lsb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else begin
      bits_q <= bits_d;
    end
  end

  assign bits_o = bits_q;

  // checks
  `AVR_ASSERT_KNOWN(a_det_known, det_i)
  `AVR_ASSERT_KNOWN(a_offset_known, pair_offset_i)
  `AVR_ASSERT_KNOWN(a_mode_known, {precode_enable_i, chase_enable_i})
  `AVR_ASSERT_KNOWN(a_bits_known, bits_o)
  `AVR_ASSERT(a_offset_range, pair_offset_i < offset_t'(PairSyms))
  `AVR_ASSERT(a_mode_at_boundary, (mode_q != $past(mode_q)) |-> $past(has_boundary))
  `AVR_ASSERT(a_chase_at_boundary, (chase_mode_q != $past(chase_mode_q)) |-> $past(has_boundary))
  `AVR_ASSERT(a_boundary_rate, (Syms < PairSyms) || has_boundary)
  `AVR_COVER(c_mode_on, has_boundary && precode_enable_i && !mode_q)
  `AVR_COVER(c_mode_off, has_boundary && !precode_enable_i && mode_q)
  `AVR_COVER(c_boundary_last, has_boundary && (boundary == BoundWidth'(Syms - 1)))

endmodule
