module avr_cdr_rotation_fv
  import avr_pkg::*;
  import avr_cdr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input logic             restart_i,
    input logic             settle_i,
    input logic      [ 9:0] pd_sum_i,
    input logic      [16:0] mag_i,
    input logic      [ 2:0] half_log2_i,
    input logic      [ 1:0] fast_log2_i,
    input logic      [ 2:0] rotation_log2_i,
    input logic             fd_enable_i,
    input cdr_dead_t        fast_dead_i,
    input cdr_dead_t        rotation_dead_i
);

  localparam int unsigned PdSumWidth = (BUILD == BUILD_LARGE) ? 10 : 9;

  logic step_up;
  logic step_down;
  logic rotation;
  logic decided;

  avr_cdr_rotation #(
      .PdSumWidth(PdSumWidth),
      .MagWidth  (17),
      .CountWidth(16)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .restart_i      (restart_i),
      .settle_i       (settle_i),
      .pd_sum_i       (pd_sum_i[PdSumWidth-1:0]),
      .mag_i          (mag_i),
      .half_log2_i    (half_log2_i),
      .fast_log2_i    (fast_log2_i),
      .rotation_log2_i(rotation_log2_i),
      .fd_enable_i    (fd_enable_i),
      .fast_dead_i    (fast_dead_i),
      .rotation_dead_i(rotation_dead_i),
      .step_up_o      (step_up),
      .step_down_o    (step_down),
      .rotation_o     (rotation),
      .decided_o      (decided),
      .count_o        (),
      .sum_o          ()
  );

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // previous cycle
  logic       past_valid_q;
  logic       past_step_allowed_q;
  logic       past_pair_apart_q;
  logic       past_term_apart_q;
  logic       past_half_long_q;
  logic       past_void_end_q;
  logic       past_rotation_q;
  logic       past_decided_q;
  logic [1:0] past_fast_log2_q;
  logic [2:0] past_rotation_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // a rotation span has ended since the last clear
  logic span_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_ended_q <= 1'b0;
    end else if (clear_i) begin
      span_ended_q <= 1'b0;
    end else if (u_dut.term_ready_q && u_dut.span_end) begin
      span_ended_q <= 1'b1;
    end
  end

  // a pair flag is followed by another one only with half-windows of one cycle
  logic half_long;

  assign half_long = half_log2_i != '0;

  always_ff @(posedge clk_i) begin
    past_step_allowed_q <= rotation && fd_enable_i;
    past_pair_apart_q <= u_dut.pair_ready_q && half_long;
    past_term_apart_q <= u_dut.term_ready_q && past_half_long_q;
    past_half_long_q <= half_long;
    past_void_end_q      <= !clear_i && u_dut.term_ready_q && u_dut.span_end && (u_dut.void_q || settle_i);
    past_rotation_q <= rotation;
    past_decided_q <= decided;
    past_fast_log2_q <= fast_log2_i;
    past_rotation_log2_q <= rotation_log2_i;
  end

  // the span lengths are held, every other input is free
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) begin
      assume (fast_log2_i == past_fast_log2_q);
      assume (rotation_log2_i == past_rotation_log2_q);
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      f_step_needs_rotation : assert (!(step_up || step_down) || past_step_allowed_q);
      f_pair_flag_apart : assert (!(past_pair_apart_q && u_dut.pair_ready_q));
      f_term_flag_apart : assert (!(past_term_apart_q && u_dut.term_ready_q));
      if (past_void_end_q) begin
        f_void_span_keeps_flags :
        assert ((rotation == past_rotation_q) && (decided == past_decided_q));
      end
    end
    if (rst_ni) begin
      f_one_direction : assert (!(step_up && step_down));
      f_fast_count_range : assert (32'(u_dut.fast_count_q) < (32'd1 << fast_log2_i));
      f_span_count_range : assert (32'(u_dut.span_count_q) < (32'd1 << rotation_log2_i));
      f_void_first_span : assert (span_ended_q || (!rotation && !decided));
      f_rotation_decided : assert (!rotation || decided);
    end
  end
`endif

endmodule
