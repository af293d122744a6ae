module avr_cwlock_fsm_fv
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               hunt_enable_i,
    input logic                               hunt_restart_i,
    input logic                               cycle_odd_i,
    input logic                               zero_i,
    input offset_t                            tested_offset_i,
    input dec_flags_t [lane_count(BUILD)-1:0] result_i
);

  localparam int unsigned Lanes = lane_count(BUILD);

  offset_t    candidate;
  offset_t    offset;
  epoch_t     epoch;
  logic       locked;
  cw_status_t status;

  avr_cwlock_fsm #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hunt_enable_i  (hunt_enable_i),
      .hunt_restart_i (hunt_restart_i),
      .cycle_odd_i    (cycle_odd_i),
      .zero_i         (zero_i),
      .tested_offset_i(tested_offset_i),
      .result_i       (result_i),
      .launch_o       (),
      .candidate_o    (candidate),
      .offset_o       (offset),
      .epoch_o        (epoch),
      .moved_o        (),
      .locked_o       (locked),
      .status_o       (status)
  );

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // the hunt unit only reports offsets of the pair
  always_comb begin
    if (first_q) assume (!rst_ni);
    if (zero_i) assume (tested_offset_i < offset_t'(PairSyms));
  end

  // reference counting model, lanes applied in order
  cw_state_e        model_state_q;
  cw_state_e        model_state_d;
  logic      [ 6:0] model_clean_q;
  logic      [ 6:0] model_clean_d;
  logic      [63:0] model_flags_q;
  logic      [63:0] model_flags_d;
  logic      [ 6:0] model_run_q;
  logic      [ 6:0] model_run_d;
  epoch_t           model_epoch_q;
  offset_t          model_offset_q;
  logic             model_hit;

  assign model_hit = zero_i && hunt_enable_i && !hunt_restart_i && (model_state_q == CW_HUNT);

  always_comb begin
    model_state_d = model_state_q;
    model_clean_d = model_clean_q;
    model_flags_d = model_flags_q;
    model_run_d   = model_run_q;
    if (hunt_restart_i) begin
      model_state_d = CW_HUNT;
    end else if (model_hit) begin
      model_state_d = CW_CONFIRM;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (result_i[lane].valid && (result_i[lane].epoch == model_epoch_q)) begin
          if (model_state_d == CW_CONFIRM) begin
            if (result_i[lane].uncorrectable) begin
              model_state_d = CW_HUNT;
            end else begin
              model_clean_d = model_clean_d + 1'b1;
              if (model_clean_d == 7'd32) begin
                model_state_d = CW_LOCKED;
              end
            end
          end else if (model_state_d == CW_LOCKED) begin
            model_flags_d = {model_flags_d[62:0], result_i[lane].uncorrectable};
            model_run_d   = result_i[lane].syndrome_zero ? 7'd0 : model_run_d + 1'b1;
            if (($countones(model_flags_d) >= 8) || (model_run_d >= 7'd64)) begin
              model_state_d = CW_HUNT;
            end
          end
        end
        if (model_state_d != model_state_q) begin
          if (model_state_d != CW_CONFIRM) model_clean_d = '0;
          if (model_state_d != CW_LOCKED) begin
            model_flags_d = '0;
            model_run_d   = '0;
          end
        end
      end
    end
    if (model_state_d != model_state_q || hunt_restart_i || model_hit) begin
      if (model_state_d != CW_LOCKED) begin
        model_flags_d = '0;
        model_run_d   = '0;
      end
      if (model_state_d != CW_CONFIRM || model_hit) model_clean_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_state_q  <= CW_HUNT;
      model_clean_q  <= '0;
      model_flags_q  <= '0;
      model_run_q    <= '0;
      model_epoch_q  <= '0;
      model_offset_q <= '0;
    end else begin
      model_state_q <= model_state_d;
      model_clean_q <= model_clean_d;
      model_flags_q <= model_flags_d;
      model_run_q   <= model_run_d;
      if (model_hit) begin
        model_epoch_q  <= model_epoch_q + 1'b1;
        model_offset_q <= tested_offset_i;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      f_state_as_model : assert (status.state == model_state_q);
      f_locked_as_model : assert (locked == (model_state_q == CW_LOCKED));
      f_epoch_as_model : assert (epoch == model_epoch_q);
      f_offset_as_model : assert (offset == model_offset_q);
      f_confirm_count : assert (32'(status.confirm_count) == 32'(model_clean_q));
      f_window_count : assert (32'(status.window_errors) == $countones(model_flags_q));
      f_run_count : assert (32'(status.syndrome_run) == 32'(model_run_q));
      f_window_flags : assert (u_dut.window_q == model_flags_q);
      f_model_idle_counts :
      assert ((model_state_q == CW_LOCKED) || ((model_flags_q == '0) && (model_run_q == '0)));
      f_model_idle_clean : assert ((model_state_q == CW_CONFIRM) || (model_clean_q == '0));
      f_model_bounds :
      assert ((model_clean_q < 7'd32) && ($countones(model_flags_q) < 8) && (model_run_q < 7'd64));
      f_model_state_legal : assert (model_state_q inside {CW_HUNT, CW_CONFIRM, CW_LOCKED});
      f_window_sum : assert (32'(u_dut.window_sum_q) == $countones(u_dut.window_q));
      f_offset_range : assert (offset < offset_t'(PairSyms));
      f_candidate_range : assert (candidate < offset_t'(PairSyms));
    end
  end

  // reachability of the three exits
  logic past_rst_q;
  cw_state_e past_state_q;
  logic past_restart_q;

  always_ff @(posedge clk_i) begin
    past_rst_q     <= rst_ni;
    past_state_q   <= status.state;
    past_restart_q <= hunt_restart_i;
  end

  always_comb begin
    if (rst_ni && past_rst_q) begin
      c_lock : cover ((past_state_q == CW_CONFIRM) && (status.state == CW_LOCKED));
      c_loss_window :
      cover ((past_state_q == CW_LOCKED) && (status.state == CW_HUNT)
                            && !past_restart_q && (status.loss_count == 16'd1)
                            && (model_run_q == '0));
    end
  end
`endif

endmodule
