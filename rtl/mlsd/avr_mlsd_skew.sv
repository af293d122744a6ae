`include "avr_assert.svh"

module avr_mlsd_skew
  import avr_pkg::*;
  import avr_mlsd_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  sample_t [  syms_per_word(BUILD)-1:0]                 eq_i,
    output sample_t [det_block_count(BUILD)-1:0][Pairs-1:0][1:0] sample_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Blocks = det_block_count(BUILD);
  localparam int unsigned HalfPairs = BlockSyms / 2;

  // a sample is read by the second half of its own block and the first half of the next
  for (genvar pos = 0; pos < Syms; pos++) begin : g_pos
    localparam int unsigned Offset = pos % BlockSyms;
    localparam int unsigned Home = pos / BlockSyms;
    localparam int unsigned Depth = HalfPairs + Offset / 2;

    sample_t [Depth:1] delay_q;
    sample_t [Depth:0] tap;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delay_q <= '0;
      end else begin
        delay_q <= tap[Depth-1:0];
      end
    end

    assign tap = {delay_q, eq_i[pos]};

    assign sample_o[Home][HalfPairs+Offset/2][Offset%2] = tap[HalfPairs+Offset/2];

    // the last block hands over to block 0 of the next word
    if (Home + 1 < Blocks) begin : g_next
      assign sample_o[Home+1][Offset/2][Offset%2] = tap[Offset/2];
    end else begin : g_wrap
      assign sample_o[0][Offset/2][Offset%2] = tap[Offset/2+1];
    end
  end

  if (WindowSyms != 2 * BlockSyms || Syms != Blocks * BlockSyms) begin : g_shape_check
    $error("detector window does not match the block layout");
  end

  `AVR_ASSERT_KNOWN(a_sample_known, sample_o)

endmodule
