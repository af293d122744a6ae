`include "avr_assert.svh"

module avr_cdr_rotation #(
    parameter int unsigned PdSumWidth = 10,
    parameter int unsigned MagWidth   = 17,
    parameter int unsigned WindowLog2 = 2,
    parameter int unsigned DeadShift  = 3,
    parameter int unsigned Limit      = 8,
    parameter int unsigned CountWidth = 15
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         lock_end_i,
    input  logic signed [PdSumWidth-1:0] pd_sum_i,
    input  logic        [  MagWidth-1:0] mag_i,
    output logic                         still_o
);

  localparam int unsigned NetWidth = CountWidth + 1;
  localparam int unsigned TestWidth = CountWidth + 3;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic signed [NetWidth-1:0] net_t;
  typedef logic [TestWidth-1:0] test_t;

  // monitor state
  net_t   net_q;
  count_t count_q;

  // vote of the rotation direction
  logic   vote_valid;
  logic   vote_down;

  avr_cdr_vote #(
      .PdSumWidth   (PdSumWidth),
      .MagWidth     (MagWidth),
      .MaxWindowLog2(WindowLog2),
      .MaxDeadShift (DeadShift)
  ) u_vote (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .pd_sum_i     (pd_sum_i),
      .mag_i        (mag_i),
      .window_log2_i(3'(WindowLog2)),
      .dead_shift_i (3'(DeadShift)),
      // the monitor counts votes only, so the window end is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .window_end_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .vote_valid_o (vote_valid),
      .vote_down_o  (vote_down)
  );

  // net votes and vote count of the lock window, this cycle included
  net_t   net_total;
  count_t count_total;

  always_comb begin
    net_total   = net_q;
    count_total = count_q;
    if (vote_valid) begin
      net_total   = vote_down ? net_q - 1'b1 : net_q + 1'b1;
      count_total = count_q + 1'b1;
    end
  end

  // the lock window shows no rotation when 4 |net| <= count + 4 Limit
  net_t  net_magnitude;
  test_t net_scaled;
  test_t count_allowed;

  assign net_magnitude = net_total[NetWidth-1] ? -net_total : net_total;
  assign net_scaled    = test_t'(net_magnitude) << 2;
  assign count_allowed = test_t'(count_total) + test_t'(4 * Limit);
  assign still_o       = net_scaled <= count_allowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      net_q   <= '0;
      count_q <= '0;
    end else if (clear_i || lock_end_i) begin
      net_q   <= '0;
      count_q <= '0;
    end else begin
      net_q   <= net_total;
      count_q <= count_total;
    end
  end

  `AVR_ASSERT(a_count_bounds_net,
              (net_q <= net_t'({1'b0, count_q})) && (net_q >= -net_t'({1'b0, count_q})))
  `AVR_COVER(c_vote_up, vote_valid && !vote_down)
  `AVR_COVER(c_vote_down, vote_valid && vote_down)
  `AVR_COVER(c_rotation_seen, lock_end_i && !clear_i && !still_o)

endmodule
