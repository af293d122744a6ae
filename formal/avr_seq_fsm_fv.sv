module avr_seq_fsm_fv
  import avr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input seq_cfg_t    cfg_i,
    input seq_manual_t manual_i,
    input logic        phase_lock_i,
    input logic        eye_lock_i,
    input logic        cw_locked_i,
    input logic        signal_low_i
);

  // limits are kept small so the bounds stay short
  localparam int unsigned FieldMax = 3;

  logic                                          cdr_restart;
  seq_step_e                                     step;
  seq_cause_e                                    cause;
  logic       [          3:0]                    lock_timeouts;
  logic       [SeqCauses-1:0][SeqCountWidth-1:0] restarts;

  avr_seq_fsm u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .manual_i       (manual_i),
      .phase_lock_i   (phase_lock_i),
      .eye_lock_i     (eye_lock_i),
      .cw_locked_i    (cw_locked_i),
      .signal_low_i   (signal_low_i),
      .cdr_enable_o   (),
      .cdr_restart_o  (cdr_restart),
      .eye_arm_o      (),
      .adapt_run_o    (),
      .start_load_o   (),
      .hunt_enable_o  (),
      .hunt_restart_o (),
      .output_enable_o(),
      .step_o         (step),
      .cause_o        (cause),
      .lock_timeouts_o(lock_timeouts),
      .eye_armed_o    (),
      .settle_o       (),
      .restarts_o     (restarts)
  );

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // register fields hold one configuration, only AUTO moves
  seq_cfg_t past_cfg_q;
  logic     past_rst_q;

  always_ff @(posedge clk_i) begin
    past_cfg_q <= cfg_i;
    past_rst_q <= rst_ni;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (cfg_i.cdr_timeout <= FieldMax);
    assume (cfg_i.eq_dwell <= FieldMax);
    assume (cfg_i.est_dwell <= FieldMax);
    assume (cfg_i.est_timeout <= FieldMax);
    assume (cfg_i.lock_timeout <= FieldMax);
    if (!first_q) begin
      assume (cfg_i.eye_gate == past_cfg_q.eye_gate);
      assume (cfg_i.lock_limit == past_cfg_q.lock_limit);
      assume (cfg_i.cdr_timeout == past_cfg_q.cdr_timeout);
      assume (cfg_i.eq_dwell == past_cfg_q.eq_dwell);
      assume (cfg_i.est_dwell == past_cfg_q.est_dwell);
      assume (cfg_i.est_timeout == past_cfg_q.est_timeout);
      assume (cfg_i.lock_timeout == past_cfg_q.lock_timeout);
    end
  end

  // limits in cycles, as the control document states them
  logic [31:0] timer;
  logic [31:0] cdr_limit;
  logic [31:0] eq_limit;
  logic [31:0] est_limit;
  logic [31:0] lock_limit;
  logic [31:0] lock_steps;
  logic [31:0] attempt_bound;
  logic [31:0] eye_extra;
  logic [31:0] relock_bound;

  assign timer      = 32'(u_dut.timer_q);
  assign cdr_limit  = 16 * 32'(cfg_i.cdr_timeout);
  assign eq_limit   = (cfg_i.eq_dwell == '0) ? 32'd1 : 16 * 32'(cfg_i.eq_dwell);
  assign lock_limit = 16 * 32'(cfg_i.lock_timeout);
  assign lock_steps = (cfg_i.lock_limit == '0) ? 32'd1 : 32'(cfg_i.lock_limit);

  always_comb begin
    if (cfg_i.eye_gate) begin
      est_limit = 16 * 32'(cfg_i.est_timeout);
    end else if ((cfg_i.est_timeout != '0) && (cfg_i.est_timeout < cfg_i.est_dwell)) begin
      est_limit = 16 * 32'(cfg_i.est_timeout);
    end else begin
      est_limit = (cfg_i.est_dwell == '0) ? 32'd1 : 16 * 32'(cfg_i.est_dwell);
    end
  end

  // B and E of the re-acquisition bound
  logic [31:0] est_field;

  assign est_field = cfg_i.eye_gate ? 32'(cfg_i.est_timeout) : 32'(cfg_i.est_dwell);
  assign attempt_bound = 16 * (32'(cfg_i.cdr_timeout) + 32'(cfg_i.eq_dwell) + est_field
      + lock_steps * 32'(cfg_i.lock_timeout)) + 3 + lock_steps;
  assign eye_extra = 16 * (32'(cfg_i.eq_dwell) + est_field + 32'(cfg_i.lock_timeout)) + 3;
  assign relock_bound = lock_steps * (lock_limit + 1);

  logic all_limits;

  assign all_limits = (cfg_i.cdr_timeout != '0) && (cfg_i.eq_dwell != '0)
      && (est_field != '0) && (cfg_i.lock_timeout != '0);

  // cycles since an attempt or a re-lock began
  typedef enum logic [1:0] {
    RUN_NONE,
    RUN_ATTEMPT,
    RUN_RELOCK
  } run_e;

  seq_step_e past_step_q;

  always_ff @(posedge clk_i) past_step_q <= step;

  logic eye_restart_seen;
  logic relock_start;
  logic resting;

  assign eye_restart_seen = past_rst_q && (step == SEQ_EQ_ADAPT)
      && (past_step_q inside {SEQ_EST_ADAPT, SEQ_CW_LOCK, SEQ_DATA_VALID});
  assign relock_start = past_rst_q && (past_step_q == SEQ_DATA_VALID)
      && (step inside {SEQ_CW_LOCK, SEQ_EQ_ADAPT});
  assign resting = step inside {SEQ_IDLE, SEQ_DATA_VALID};

  run_e        run_q;
  logic [11:0] since_q;
  logic        eye_restart_q;
  run_e        run;
  logic [11:0] since;
  logic        eye_restart;

  // the entry cycle is cycle 0 of its run
  always_comb begin
    run         = run_q;
    since       = since_q;
    eye_restart = eye_restart_q || eye_restart_seen;
    if (cdr_restart) begin
      run         = RUN_ATTEMPT;
      since       = '0;
      eye_restart = 1'b0;
    end else if (relock_start) begin
      run         = RUN_RELOCK;
      since       = '0;
      eye_restart = eye_restart_seen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= RUN_NONE;
      since_q       <= '0;
      eye_restart_q <= 1'b0;
    end else begin
      run_q         <= resting ? RUN_NONE : run;
      since_q       <= (since == '1) ? since : since + 1'b1;
      eye_restart_q <= eye_restart;
    end
  end

  // step lengths and the elapsed time each step can add
  logic [31:0] lock_count;
  logic [31:0] cdr_span;
  logic [31:0] eq_span;
  logic [31:0] est_span;
  logic [31:0] lock_span;
  logic [31:0] done_steps;

  assign lock_count = 32'(lock_timeouts);
  assign cdr_span   = cdr_limit + 1;
  assign eq_span    = eq_limit + 1;
  assign est_span   = est_limit + 1;
  assign lock_span  = lock_limit + 1;

  // time already spent in earlier steps of the run, at most
  always_comb begin
    done_steps = '0;
    if (run == RUN_ATTEMPT) begin
      unique case (step)
        SEQ_EQ_ADAPT:
        done_steps = eye_restart ? cdr_span + eq_span + est_span + (lock_count + 1) * lock_span
                                 : cdr_span;
        SEQ_EST_ADAPT:
        done_steps = eye_restart ? cdr_span + 2 * eq_span + est_span + (lock_count + 1) * lock_span
                                 : cdr_span + eq_span;
        SEQ_CW_LOCK:
        done_steps = eye_restart
            ? cdr_span + 2 * eq_span + 2 * est_span + (lock_count + 1) * lock_span
            : cdr_span + eq_span + est_span + lock_count * lock_span;
        default: done_steps = '0;
      endcase
    end else if (run == RUN_RELOCK) begin
      unique case (step)
        SEQ_EQ_ADAPT: done_steps = (lock_count + 1) * lock_span;
        SEQ_EST_ADAPT: done_steps = (lock_count + 1) * lock_span + eq_span;
        SEQ_CW_LOCK:
        done_steps = eye_restart ? (lock_count + 1) * lock_span + eq_span + est_span
                                 : lock_count * lock_span;
        default: done_steps = '0;
      endcase
    end
  end

  // previous cycle
  logic                                          past_cdr_exit_q;
  logic                                          past_eq_exit_q;
  logic                                          past_est_exit_q;
  logic                                          past_lock_exit_q;
  logic                                          past_restart_q;
  seq_cause_e                                    past_cause_q;
  logic       [SeqCauses-1:0][SeqCountWidth-1:0] past_restarts_q;
  logic       [          3:0]                    past_lock_timeouts_q;

  always_ff @(posedge clk_i) begin
    past_cdr_exit_q <= (step == SEQ_CDR_ACQUIRE) && (timer >= 1) && (cfg_i.cdr_timeout != '0)
        && (timer >= cdr_limit);
    past_eq_exit_q <= (step == SEQ_EQ_ADAPT) && (timer >= 1) && (timer >= 16 * 32'(cfg_i.eq_dwell));
    past_est_exit_q <= (step == SEQ_EST_ADAPT) && (timer >= 1)
        && (((cfg_i.est_timeout != '0) && (timer >= 16 * 32'(cfg_i.est_timeout)))
        || ((timer >= 16 * 32'(cfg_i.est_dwell)) && (eye_lock_i || !cfg_i.eye_gate)));
    past_lock_exit_q <= (step == SEQ_CW_LOCK) && (timer >= 1) && (cfg_i.lock_timeout != '0)
        && (timer >= lock_limit);
    past_restart_q <= u_dut.restart;
    past_cause_q <= u_dut.cause_d;
    past_restarts_q <= restarts;
    past_lock_timeouts_q <= lock_timeouts;
  end

  always_comb begin
`ifndef FV_ATTEMPT
    if (rst_ni && past_rst_q) begin
      // a reached limit ends the step at the next edge
      if (past_cdr_exit_q || past_eq_exit_q || past_est_exit_q || past_lock_exit_q) begin
        f_limit_ends_step : assert (timer == 0);
      end

      // consecutive lock timeouts saturate at 15
      if (past_lock_timeouts_q == 4'd15) begin
        f_lock_timeouts_saturate : assert (lock_timeouts inside {4'd0, 4'd15});
      end
      f_lock_timeouts_step :
      assert ((lock_timeouts == past_lock_timeouts_q) || (lock_timeouts == 4'd0)
              || (lock_timeouts == past_lock_timeouts_q + 1'b1));
    end
`endif

    if (rst_ni) begin
      // every step with a limit ends within it
      if ((step == SEQ_CDR_ACQUIRE) && (cfg_i.cdr_timeout != '0)) begin
        f_cdr_within_timeout : assert (timer <= cdr_limit);
      end
      if (step == SEQ_EQ_ADAPT) begin
        f_eq_within_dwell : assert (timer <= eq_limit);
      end
      if ((step == SEQ_EST_ADAPT) && (est_field != '0)) begin
        f_est_within_limit : assert (timer <= est_limit);
      end
      if ((step == SEQ_CW_LOCK) && (cfg_i.lock_timeout != '0)) begin
        f_lock_within_timeout : assert (timer <= lock_limit);
      end

`ifdef FV_ATTEMPT
      // an attempt reaches data valid or a new attempt within B, or B + E with an eye loss
      if (all_limits && !resting && (run == RUN_ATTEMPT)) begin
        f_attempt_bound :
        assert (32'(since) < (eye_restart ? attempt_bound + eye_extra : attempt_bound));
      end
      if (all_limits && !resting && (run == RUN_RELOCK)) begin
        f_relock_bound :
        assert (32'(since) < (eye_restart ? relock_bound + eye_extra : relock_bound));
      end

      // supporting invariants of the run bookkeeping
      if (all_limits && !resting && (run != RUN_NONE)) begin
        f_run_elapsed : assert (32'(since) <= done_steps + timer);
        f_run_eye_flag : assert (eye_restart == u_dut.eye_restarted_q);
        f_run_lock_count : assert (lock_count < lock_steps);
        f_run_not_idle : assert (step != SEQ_IDLE);
      end
      if (all_limits && !resting && (run == RUN_ATTEMPT) && (step == SEQ_CDR_ACQUIRE)) begin
        f_run_cdr_first : assert ((32'(since) == timer) && !eye_restart);
      end
      if (all_limits && !resting && (run == RUN_ATTEMPT) && !eye_restart
          && (step inside {SEQ_CDR_ACQUIRE, SEQ_EQ_ADAPT, SEQ_EST_ADAPT})) begin
        f_run_no_timeouts_yet : assert (lock_count == 0);
      end
      if (all_limits && !resting && (run == RUN_RELOCK)) begin
        f_relock_steps :
        assert ((step != SEQ_CDR_ACQUIRE) && (eye_restart || (step == SEQ_CW_LOCK)));
      end
      if (all_limits && !resting) begin
        f_run_known : assert (run inside {RUN_ATTEMPT, RUN_RELOCK});
      end
      if (step inside {SEQ_IDLE, SEQ_DATA_VALID}) begin
        f_rest_clear : assert ((lock_timeouts == 0) && !u_dut.eye_restarted_q);
      end
      f_run_legal : assert (run_q inside {RUN_NONE, RUN_ATTEMPT, RUN_RELOCK});
      f_entry_pulse : assert (!u_dut.cdr_entry_q || ((step == SEQ_CDR_ACQUIRE) && (timer == 0)));
      f_lock_pulse : assert (!u_dut.lock_entry_q || ((step == SEQ_CW_LOCK) && (timer == 0)));
      f_step_legal :
      assert (step inside {SEQ_IDLE, SEQ_CDR_ACQUIRE, SEQ_EQ_ADAPT, SEQ_EST_ADAPT,
                                         SEQ_CW_LOCK, SEQ_DATA_VALID});
`endif
    end
  end

`ifndef FV_ATTEMPT
  // restart counters count by cause and saturate
  for (genvar index = 0; index < SeqCauses; index++) begin : g_count
    always_comb begin
      if (rst_ni && past_rst_q) begin
        if (past_restarts_q[index] == '1) begin
          f_count_saturates : assert (restarts[index] == '1);
        end
        if (past_restart_q && (32'(past_cause_q) == index + 1)) begin
          f_count_increments :
          assert (restarts[index] == ((past_restarts_q[index] == '1) ? past_restarts_q[index]
                                       : past_restarts_q[index] + 1'b1));
        end else begin
          f_count_only_by_cause : assert (restarts[index] == past_restarts_q[index]);
        end
      end
    end
  end

`endif

  always_comb begin
    if (rst_ni && all_limits && (cfg_i.lock_limit == 4'd2) && !resting) begin
      c_attempt_at_bound : cover ((run == RUN_ATTEMPT) && (32'(since) + 1 == attempt_bound));
    end
  end
`endif

endmodule
