module avr_cdr_loop_fv
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       dp_rst_ni,
    input logic [9:0] pd_sum_i,
    input logic       enable_i,
    input logic       hold_i,
    input logic       step_up_i,
    input logic       step_down_i,
    input logic [4:0] kp_shift_i,
    input logic [4:0] ki_shift_i,
    input logic       fd_up_i,
    input logic       fd_down_i,
    input logic [4:0] fd_step_shift_i,
    input logic       ki_lowered_i,
    input logic [1:0] ki_extra_i,
    input logic       settle_i,
    input logic       restart_i
);

  // loop filter constants of the clock recovery document
  localparam int unsigned PdSumWidth = (BUILD == BUILD_LARGE) ? 10 : 9;
  localparam int unsigned GainShift = (BUILD == BUILD_LARGE) ? 1 : 0;
  localparam longint unsigned IntegMax = (BUILD == BUILD_LARGE) ? 64'd51539608 : 64'd25769804;
  localparam longint signed IntegLimit = longint'(IntegMax);
  localparam longint signed OffsetMax = 64'sd25165824;
  localparam longint signed HalfStep = 64'sd8388608;

  code_t              code;
  logic signed [25:0] offset;
  logic signed [26:0] integ;
  logic               run;
  logic               saturated;

  avr_cdr_loop #(
      .PdSumWidth(PdSumWidth),
      .FracBits  (24),
      .IntegWidth(27),
      .GainShift (GainShift),
      .IntegMax  (IntegMax)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_rst_ni      (dp_rst_ni),
      .pd_sum_i       (pd_sum_i[PdSumWidth-1:0]),
      .enable_i       (enable_i),
      .hold_i         (hold_i),
      .step_up_i      (step_up_i),
      .step_down_i    (step_down_i),
      .kp_shift_i     (kp_shift_i),
      .ki_shift_i     (ki_shift_i),
      .fd_up_i        (fd_up_i),
      .fd_down_i      (fd_down_i),
      .fd_step_shift_i(fd_step_shift_i),
      .ki_lowered_i   (ki_lowered_i),
      .ki_extra_i     (ki_extra_i),
      .settle_i       (settle_i),
      .restart_i      (restart_i),
      .code_o         (code),
      .offset_o       (offset),
      .integ_o        (integ),
      .run_o          (run),
      .saturated_o    (saturated),
      .wrap_up_o      (),
      .wrap_down_o    ()
  );

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // the hardware reset opens the run and always carries the data-path reset
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!rst_ni) assume (!dp_rst_ni);
  end

  // previous cycle
  logic               past_valid_q;
  code_t              past_code_q;
  logic signed [25:0] past_offset_q;
  logic signed [26:0] past_integ_q;
  logic               past_run_q;
  logic               past_manual_q;
  logic               past_saturated_q;
  logic               past_restart_q;
  logic               past_dp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_code_q      <= code;
    past_offset_q    <= offset;
    past_integ_q     <= integ;
    past_run_q       <= run;
    past_manual_q    <= dp_rst_ni && enable_i && hold_i;
    past_saturated_q <= saturated;
    past_restart_q   <= restart_i;
    past_dp_q        <= dp_rst_ni;
  end

  code_t code_change;

  assign code_change = code - past_code_q;

  always_comb begin
    if (rst_ni && past_valid_q) begin
      // one step per cycle, modulo 64
      f_code_slew : assert (code_change inside {6'd0, 6'd1, 6'd63});

      // the code moves only toward the phase, or by a step command
      if (code_change == 6'd1) begin
        f_code_up_toward_phase :
        assert ((past_run_q && (past_offset_q > HalfStep)) || (past_manual_q && !past_run_q));
      end
      if (code_change == 6'd63) begin
        f_code_down_toward_phase :
        assert ((past_run_q && (past_offset_q < -HalfStep)) || (past_manual_q && !past_run_q));
      end
      if (!past_run_q && !past_manual_q) begin
        f_code_held_open : assert (code_change == 6'd0);
      end
    end

    if (dp_rst_ni) begin
      f_offset_range : assert ((offset <= OffsetMax) && (offset >= -OffsetMax));
      f_integ_range : assert ((integ <= IntegLimit) && (integ >= -IntegLimit));
    end

    if (dp_rst_ni && past_dp_q && past_valid_q && past_saturated_q && !past_restart_q) begin
      f_integ_holds_saturated : assert (integ == past_integ_q);
    end
  end
`endif

endmodule
