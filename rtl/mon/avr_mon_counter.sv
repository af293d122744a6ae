`include "avr_assert.svh"

module avr_mon_counter
  import avr_mon_pkg::*;
#(
    parameter int unsigned IncWidth = 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic   [IncWidth-1:0] inc_i,
    output count_t                count_o
);

  // a clear keeps the increment of its own edge, so no event is lost
  logic   [CountWidth:0] sum;
  count_t                count_d;
  count_t                count_q;

  assign sum = {1'b0, count_q} + (CountWidth + 1)'(inc_i);

  always_comb begin
    if (clear_i) begin
      count_d = CountWidth'(inc_i);
    end else if (sum[CountWidth]) begin
      count_d = '1;
    end else begin
      count_d = sum[CountWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  `AVR_ASSERT(a_never_wraps, !clear_i |=> (count_q >= $past(count_q)))
  `AVR_ASSERT(a_saturated_holds, (!clear_i && (count_q == '1)) |=> (count_q == '1))
  `AVR_COVER(c_saturates, !clear_i && (inc_i != '0) && (count_q == '1))

  if (IncWidth >= CountWidth) begin : g_width_check
    $error("increment must be narrower than the counter");
  end

endmodule
