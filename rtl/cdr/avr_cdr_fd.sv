`include "avr_assert.svh"

module avr_cdr_fd #(
    parameter int unsigned PdSumWidth = 10,
    parameter int unsigned MagWidth   = 17,
    parameter int unsigned CountWidth = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         restart_i,
    input  logic signed [PdSumWidth-1:0] pd_sum_i,
    input  logic        [  MagWidth-1:0] mag_i,
    input  logic        [           2:0] window_log2_i,
    input  logic        [           3:0] agree_i,
    input  logic        [           2:0] dead_shift_i,
    output logic                         step_up_o,
    output logic                         step_down_o,
    output logic        [CountWidth-1:0] count_o
);

  localparam int unsigned MaxWindowLog2 = 5;
  localparam int unsigned CycleWidth = MaxWindowLog2;
  localparam int unsigned VoteSumWidth = PdSumWidth + MaxWindowLog2;
  localparam int unsigned PairSumWidth = VoteSumWidth + 1;
  localparam int unsigned MagSumWidth = MagWidth + MaxWindowLog2;
  localparam int unsigned ChangeWidth = MagSumWidth + 1;
  localparam int unsigned DeadWidth = MagSumWidth + 7;
  localparam int unsigned AgreeWidth = 4;

  typedef logic [CycleWidth-1:0] cycle_t;
  typedef logic signed [VoteSumWidth-1:0] vote_sum_t;
  typedef logic signed [PairSumWidth-1:0] pair_sum_t;
  typedef logic [MagSumWidth-1:0] mag_sum_t;
  typedef logic signed [ChangeWidth-1:0] change_t;
  typedef logic [DeadWidth-1:0] dead_t;
  typedef logic [AgreeWidth-1:0] agree_t;

  // detector state
  cycle_t          cycle_q;
  vote_sum_t       votes_q;
  mag_sum_t        mag_q;
  vote_sum_t       votes_previous_q;
  mag_sum_t        mag_previous_q;
  logic            previous_valid_q;
  agree_t          agree_q;
  logic            sign_valid_q;
  logic            sign_down_q;
  logic            step_up_q;
  logic            step_down_q;

  // window end
  logic      [2:0] window_log2;
  cycle_t          window_last;
  logic            window_end;

  assign window_log2 = (window_log2_i > 3'(MaxWindowLog2)) ? 3'(MaxWindowLog2) : window_log2_i;
  assign window_last = cycle_t'((6'd1 << window_log2) - 6'd1);
  assign window_end  = cycle_q >= window_last;

  // sums over this window and the pair of windows
  vote_sum_t votes_total;
  mag_sum_t  mag_total;
  pair_sum_t votes_pair;
  change_t   change;
  mag_sum_t  change_magnitude;
  dead_t     change_scaled;

  assign votes_total      = votes_q + vote_sum_t'(pd_sum_i);
  assign mag_total        = mag_q + mag_sum_t'(mag_i);
  assign votes_pair       = pair_sum_t'(votes_total) + pair_sum_t'(votes_previous_q);
  assign change           = change_t'(mag_total) - change_t'(mag_previous_q);
  assign change_magnitude = change[ChangeWidth-1] ? mag_sum_t'(-change) : mag_sum_t'(change);
  assign change_scaled    = dead_t'(change_magnitude) << dead_shift_i;

  // vote: positive when the sampling phase moves earlier
  logic vote_valid;
  logic vote_down;

  assign vote_valid = previous_valid_q && (votes_pair != '0)
      && (change_scaled > dead_t'(mag_previous_q));
  assign vote_down = votes_pair[PairSumWidth-1] ^ change[ChangeWidth-1];

  // agreement
  agree_t agree_next;
  logic   agree_reached;

  always_comb begin
    if (!vote_valid) begin
      agree_next = agree_q;
    end else if (sign_valid_q && (sign_down_q == vote_down)) begin
      agree_next = (agree_q == '1) ? agree_q : agree_q + 1'b1;
    end else begin
      agree_next = agree_t'(1);
    end
  end

  assign agree_reached = vote_valid && (agree_next >= agree_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q          <= '0;
      votes_q          <= '0;
      mag_q            <= '0;
      votes_previous_q <= '0;
      mag_previous_q   <= '0;
      previous_valid_q <= 1'b0;
      agree_q          <= '0;
      sign_valid_q     <= 1'b0;
      sign_down_q      <= 1'b0;
      step_up_q        <= 1'b0;
      step_down_q      <= 1'b0;
    end else if (clear_i) begin
      cycle_q          <= '0;
      votes_q          <= '0;
      mag_q            <= '0;
      votes_previous_q <= '0;
      mag_previous_q   <= '0;
      previous_valid_q <= 1'b0;
      agree_q          <= '0;
      sign_valid_q     <= 1'b0;
      sign_down_q      <= 1'b0;
      step_up_q        <= 1'b0;
      step_down_q      <= 1'b0;
    end else if (!window_end) begin
      cycle_q     <= cycle_q + 1'b1;
      votes_q     <= votes_total;
      mag_q       <= mag_total;
      step_up_q   <= 1'b0;
      step_down_q <= 1'b0;
    end else begin
      cycle_q          <= '0;
      votes_q          <= '0;
      mag_q            <= '0;
      votes_previous_q <= votes_total;
      mag_previous_q   <= mag_total;
      previous_valid_q <= 1'b1;
      agree_q          <= agree_reached ? '0 : agree_next;
      if (vote_valid) begin
        sign_valid_q <= 1'b1;
        sign_down_q  <= vote_down;
      end
      step_up_q   <= agree_reached && !vote_down;
      step_down_q <= agree_reached && vote_down;
    end
  end

  // steps made since the data-path reset or a restart
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (restart_i) begin
      count_q <= '0;
    end else if (!clear_i && window_end && agree_reached && (count_q != '1)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign step_up_o   = step_up_q;
  assign step_down_o = step_down_q;
  assign count_o     = count_q;

  `AVR_ASSERT(a_one_direction, !(step_up_q && step_down_q))
  `AVR_ASSERT(a_step_after_window, (step_up_q || step_down_q) |-> $past(window_end && !clear_i))
  `AVR_COVER(c_step_up, step_up_q)
  `AVR_COVER(c_step_down, step_down_q)

endmodule
