`include "avr_assert.svh"

module avr_tc_slope
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter int unsigned Syms = BlockSyms
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  sample_t [Syms+2*DerivReach-1:0] stream_i,
    output slope_t  [             Syms-1:0] slope_o
);

  // nine-tap slope filter, sample i of the output is stream position i+4
  slope_t [Syms-1:0] slope_d;
  slope_t [Syms-1:0] slope_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      slope_t acc;

      acc = '0;
      for (int position = 0; position <= 2 * DerivReach; position++) begin
        acc = acc + slope_t'(slope_tap(position)) * slope_t'(stream_i[i+position]);
      end
      slope_d[i] = acc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slope_q <= '0;
    end else begin
      slope_q <= slope_d;
    end
  end

  assign slope_o = slope_q;

  `AVR_ASSERT_KNOWN(a_slope_known, slope_o)

endmodule
