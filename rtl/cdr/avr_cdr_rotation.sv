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

  localparam int unsigned CycleWidth = (WindowLog2 > 0) ? WindowLog2 : 1;
  localparam int unsigned VoteSumWidth = PdSumWidth + WindowLog2;
  localparam int unsigned PairSumWidth = VoteSumWidth + 1;
  localparam int unsigned MagSumWidth = MagWidth + WindowLog2;
  localparam int unsigned ChangeWidth = MagSumWidth + 1;
  localparam int unsigned DeadWidth = MagSumWidth + DeadShift;
  localparam int unsigned NetWidth = CountWidth + 1;
  localparam int unsigned TestWidth = CountWidth + 3;

  typedef logic [CycleWidth-1:0] cycle_t;
  typedef logic signed [VoteSumWidth-1:0] vote_sum_t;
  typedef logic signed [PairSumWidth-1:0] pair_sum_t;
  typedef logic [MagSumWidth-1:0] mag_sum_t;
  typedef logic signed [ChangeWidth-1:0] change_t;
  typedef logic [DeadWidth-1:0] dead_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic signed [NetWidth-1:0] net_t;
  typedef logic [TestWidth-1:0] test_t;

  localparam cycle_t WindowLast = cycle_t'((1 << WindowLog2) - 1);

  // monitor state
  cycle_t    cycle_q;
  vote_sum_t votes_q;
  mag_sum_t  mag_q;
  vote_sum_t votes_previous_q;
  mag_sum_t  mag_previous_q;
  logic      previous_valid_q;
  net_t      net_q;
  count_t    count_q;

  // sums over this window and the pair of windows
  logic      window_end;
  vote_sum_t votes_total;
  mag_sum_t  mag_total;
  pair_sum_t votes_pair;
  change_t   change;
  mag_sum_t  change_magnitude;
  dead_t     change_scaled;

  assign window_end       = cycle_q == WindowLast;
  assign votes_total      = votes_q + vote_sum_t'(pd_sum_i);
  assign mag_total        = mag_q + mag_sum_t'(mag_i);
  assign votes_pair       = pair_sum_t'(votes_total) + pair_sum_t'(votes_previous_q);
  assign change           = change_t'(mag_total) - change_t'(mag_previous_q);
  assign change_magnitude = change[ChangeWidth-1] ? mag_sum_t'(-change) : mag_sum_t'(change);
  assign change_scaled    = dead_t'(change_magnitude) << DeadShift;

  // vote of the rotation direction
  logic vote_valid;
  logic vote_down;

  assign vote_valid = window_end && previous_valid_q && (votes_pair != '0)
      && (change_scaled > dead_t'(mag_previous_q));
  assign vote_down = votes_pair[PairSumWidth-1] ^ change[ChangeWidth-1];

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
      cycle_q          <= '0;
      votes_q          <= '0;
      mag_q            <= '0;
      votes_previous_q <= '0;
      mag_previous_q   <= '0;
      previous_valid_q <= 1'b0;
    end else if (clear_i) begin
      cycle_q          <= '0;
      votes_q          <= '0;
      mag_q            <= '0;
      votes_previous_q <= '0;
      mag_previous_q   <= '0;
      previous_valid_q <= 1'b0;
    end else if (!window_end) begin
      cycle_q <= cycle_q + 1'b1;
      votes_q <= votes_total;
      mag_q   <= mag_total;
    end else begin
      cycle_q          <= '0;
      votes_q          <= '0;
      mag_q            <= '0;
      votes_previous_q <= votes_total;
      mag_previous_q   <= mag_total;
      previous_valid_q <= 1'b1;
    end
  end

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
