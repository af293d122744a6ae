`include "avr_assert.svh"

module avr_cwlock_hunt
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  bit_pair_t [syms_per_word(BUILD)-1:0] bits_i,
    input  logic                                 launch_i,
    input  offset_t                              candidate_i,
    output logic                                 zero_o,
    output offset_t                              tested_offset_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned History = align_window_words(BUILD) - 1;
  localparam int unsigned WindowSyms = Syms + PairSyms - 1;
  localparam int unsigned ShiftWidth = $clog2(Syms);

  typedef logic [1:0] hard_t;

  // hard decisions of the older words, newest first
  hard_t [History-1:0][Syms-1:0] hard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hard_q <= '0;
    end else begin
      for (int i = 0; i < Syms; i++) begin
        hard_q[0][i] <= {bits_i[i].msb, bits_i[i].lsb};
      end
      for (int k = 1; k < History; k++) begin
        hard_q[k] <= hard_q[k-1];
      end
    end
  end

  // window from the first possible pair symbol on
  hard_t [WindowSyms-1:0] window;

  always_comb begin
    for (int x = 0; x < WindowSyms; x++) begin
      int unsigned index;
      index = x + StreamShift;
      if (index < History * Syms) begin
        window[x] = hard_q[History-1-index/Syms][index%Syms];
      end else begin
        window[x] = {bits_i[index-History*Syms].msb, bits_i[index-History*Syms].lsb};
      end
    end
  end

  // shift to the candidate, one power of two per level
  logic [ShiftWidth-1:0] shift;

  assign shift = (candidate_i >= offset_t'(Syms)) ? ShiftWidth'(candidate_i - offset_t'(Syms))
      : ShiftWidth'(candidate_i);

  hard_t [ShiftWidth:0][WindowSyms-1:0] level;

  assign level[0] = window;

  for (genvar k = 0; k < ShiftWidth; k++) begin : g_level
    for (genvar x = 0; x < WindowSyms; x++) begin : g_sym
      if (x + (1 << k) < WindowSyms) begin : g_shift
        assign level[k+1][x] = shift[k] ? level[k][x+(1<<k)] : level[k][x];
      end else begin : g_edge
        assign level[k+1][x] = shift[k] ? '0 : level[k][x];
      end
    end
  end

  // candidate pair register
  hard_t   [PairSyms-1:0] pair_q;
  logic                   tested_q;
  offset_t                tested_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q          <= '0;
      tested_q        <= 1'b0;
      tested_offset_q <= '0;
    end else begin
      tested_q <= launch_i;
      if (launch_i) begin
        pair_q          <= level[ShiftWidth][PairSyms-1:0];
        tested_offset_q <= candidate_i;
      end
    end
  end

  // codewords with the coset removed
  logic [CwBits-1:0] bits_a;
  logic [CwBits-1:0] bits_b;

  always_comb begin
    for (int i = 0; i < CwSyms; i++) begin
      bits_a[2*i]   = pair_q[2*i][1];
      bits_a[2*i+1] = pair_q[2*i][0];
      bits_b[2*i]   = pair_q[2*i+1][1];
      bits_b[2*i+1] = pair_q[2*i+1][0];
    end
    bits_a[CwBits-1:CwDataBits] = bits_a[CwBits-1:CwDataBits] ^ avr_bch_pkg::CosetA;
    bits_b[CwBits-1:CwDataBits] = bits_b[CwBits-1:CwDataBits] ^ avr_bch_pkg::CosetB;
  end

  // syndromes
  gf_t syndrome1_a;
  gf_t syndrome3_a;
  gf_t syndrome1_b;
  gf_t syndrome3_b;

  avr_bch_syndrome u_syndrome_a (
      .bits_i     (bits_a),
      .syndrome1_o(syndrome1_a),
      .syndrome3_o(syndrome3_a)
  );

  avr_bch_syndrome u_syndrome_b (
      .bits_i     (bits_b),
      .syndrome1_o(syndrome1_b),
      .syndrome3_o(syndrome3_b)
  );

  assign zero_o = tested_q && (syndrome1_a == '0) && (syndrome3_a == '0) && (syndrome1_b == '0)
      && (syndrome3_b == '0);
  assign tested_offset_o = tested_offset_q;

  // checks
  `AVR_ASSERT_KNOWN(a_launch_known, launch_i)
  `AVR_ASSERT(a_candidate_range, launch_i |-> candidate_i < offset_t'(PairSyms))
  `AVR_ASSERT(a_zero_needs_test, zero_o |-> tested_q)
  `AVR_COVER(c_zero, zero_o)
  `AVR_COVER(c_last_candidate, launch_i && (candidate_i == offset_t'(PairSyms - 1)))

endmodule
