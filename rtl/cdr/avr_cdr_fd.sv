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
  localparam int unsigned MaxDeadShift = 7;
  localparam int unsigned AgreeWidth = 4;

  typedef logic [AgreeWidth-1:0] agree_t;

  // detector state
  agree_t agree_q;
  logic   sign_valid_q;
  logic   sign_down_q;
  logic   step_up_q;
  logic   step_down_q;

  // vote of the window pair
  logic   window_end;
  logic   vote_valid;
  logic   vote_down;

  avr_cdr_vote #(
      .PdSumWidth   (PdSumWidth),
      .MagWidth     (MagWidth),
      .MaxWindowLog2(MaxWindowLog2),
      .MaxDeadShift (MaxDeadShift)
  ) u_vote (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .pd_sum_i     (pd_sum_i),
      .mag_i        (mag_i),
      .window_log2_i(window_log2_i),
      .dead_shift_i (dead_shift_i),
      .window_end_o (window_end),
      .vote_valid_o (vote_valid),
      .vote_down_o  (vote_down)
  );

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
      agree_q      <= '0;
      sign_valid_q <= 1'b0;
      sign_down_q  <= 1'b0;
      step_up_q    <= 1'b0;
      step_down_q  <= 1'b0;
    end else if (clear_i) begin
      agree_q      <= '0;
      sign_valid_q <= 1'b0;
      sign_down_q  <= 1'b0;
      step_up_q    <= 1'b0;
      step_down_q  <= 1'b0;
    end else if (!window_end) begin
      step_up_q   <= 1'b0;
      step_down_q <= 1'b0;
    end else begin
      agree_q <= agree_reached ? '0 : agree_next;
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
