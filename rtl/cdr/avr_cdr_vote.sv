`include "avr_assert.svh"

module avr_cdr_vote #(
    parameter int unsigned PdSumWidth    = 10,
    parameter int unsigned MagWidth      = 17,
    parameter int unsigned MaxWindowLog2 = 5,
    parameter int unsigned MaxDeadShift  = 7
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic signed [PdSumWidth-1:0] pd_sum_i,
    input  logic        [  MagWidth-1:0] mag_i,
    input  logic        [           2:0] window_log2_i,
    input  logic        [           2:0] dead_shift_i,
    output logic                         window_end_o,
    output logic                         vote_valid_o,
    output logic                         vote_down_o
);

  localparam int unsigned CycleWidth = (MaxWindowLog2 > 0) ? MaxWindowLog2 : 1;
  localparam int unsigned VoteSumWidth = PdSumWidth + MaxWindowLog2;
  localparam int unsigned PairSumWidth = VoteSumWidth + 1;
  localparam int unsigned MagSumWidth = MagWidth + MaxWindowLog2;
  localparam int unsigned ChangeWidth = MagSumWidth + 1;
  localparam int unsigned DeadWidth = MagSumWidth + MaxDeadShift;

  typedef logic [CycleWidth-1:0] cycle_t;
  typedef logic signed [VoteSumWidth-1:0] vote_sum_t;
  typedef logic signed [PairSumWidth-1:0] pair_sum_t;
  typedef logic [MagSumWidth-1:0] mag_sum_t;
  typedef logic signed [ChangeWidth-1:0] change_t;
  typedef logic [DeadWidth-1:0] dead_t;

  // window state
  cycle_t          cycle_q;
  vote_sum_t       votes_q;
  mag_sum_t        mag_q;
  vote_sum_t       votes_previous_q;
  mag_sum_t        mag_previous_q;
  logic            previous_valid_q;

  // window end
  logic      [2:0] window_log2;
  cycle_t          window_last;
  logic            window_end;

  assign window_log2 = (window_log2_i > 3'(MaxWindowLog2)) ? 3'(MaxWindowLog2) : window_log2_i;
  assign window_last = cycle_t'((32'd1 << window_log2) - 32'd1);
  assign window_end  = cycle_q >= window_last;

  // sums over this window and the pair of windows
  vote_sum_t votes_total;
  mag_sum_t  mag_total;
  pair_sum_t votes_pair;
  change_t   change;
  mag_sum_t  change_magnitude;
  dead_t     change_scaled;

  assign votes_total = votes_q + vote_sum_t'(pd_sum_i);
  assign mag_total = mag_q + mag_sum_t'(mag_i);
  assign votes_pair = pair_sum_t'(votes_total) + pair_sum_t'(votes_previous_q);
  assign change = change_t'(mag_total) - change_t'(mag_previous_q);
  assign change_magnitude = change[ChangeWidth-1] ? mag_sum_t'(-change) : mag_sum_t'(change);
  assign change_scaled = dead_t'(change_magnitude) << dead_shift_i;

  // vote: positive when the sampling phase moves earlier
  assign vote_valid_o = window_end && previous_valid_q && (votes_pair != '0)
      && (change_scaled > dead_t'(mag_previous_q));
  assign vote_down_o = votes_pair[PairSumWidth-1] ^ change[ChangeWidth-1];
  assign window_end_o = window_end;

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

  `AVR_ASSERT(a_dead_shift_in_range, 32'(dead_shift_i) <= MaxDeadShift)
  `AVR_ASSERT(a_vote_at_window_end, vote_valid_o |-> window_end)

endmodule
