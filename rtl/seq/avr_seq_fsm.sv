`include "avr_assert.svh"

module avr_seq_fsm
  import avr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input seq_cfg_t    cfg_i,
    input seq_manual_t manual_i,
    input logic        phase_lock_i,
    input logic        eye_lock_i,
    input logic        cw_locked_i,
    input logic        signal_low_i,

    output logic          cdr_enable_o,
    output logic          cdr_restart_o,
    output logic          eye_arm_o,
    output logic          settle_o,
    output adapt_groups_t adapt_run_o,
    output logic          start_load_o,
    output logic          hunt_enable_o,
    output logic          hunt_restart_o,
    output logic          output_enable_o,

    output seq_step_e                                     step_o,
    output seq_cause_e                                    cause_o,
    output logic       [          3:0]                    lock_timeouts_o,
    output logic                                          eye_armed_o,
    output logic       [SeqCauses-1:0][SeqCountWidth-1:0] restarts_o
);

  localparam logic [SeqTimerWidth-1:0] TimerMax = '1;
  localparam logic [3:0] LockTimeoutsMax = '1;
  localparam logic [SeqCountWidth-1:0] CountMax = '1;

  seq_step_e                      step_q;
  seq_step_e                      step_d;
  logic       [SeqTimerWidth-1:0] timer_q;
  logic       [SeqTimerWidth-1:0] timer_d;
  logic       [              3:0] lock_timeouts_q;
  logic       [              3:0] lock_timeouts_d;
  logic                           eye_seen_q;
  logic                           eye_restarted_q;
  logic                           eye_restarted_d;
  logic                           cdr_entry_q;
  logic                           cdr_entry_d;
  logic                           lock_entry_q;
  logic                           lock_entry_d;
  seq_cause_e                     cause_q;
  seq_cause_e                     cause_d;
  logic                           restart;

  // limits, in units of 16 cycles
  seq_time_t                      timer_units;
  logic                           cdr_timeout_reached;
  logic                           eq_dwell_reached;
  logic                           est_dwell_reached;
  logic                           est_timeout_reached;
  logic                           lock_timeout_reached;

  assign timer_units          = timer_q[SeqTimerWidth-1:SeqTimeUnitLog2];
  assign cdr_timeout_reached  = (cfg_i.cdr_timeout != '0) && (timer_units >= cfg_i.cdr_timeout);
  assign eq_dwell_reached     = timer_units >= cfg_i.eq_dwell;
  assign est_dwell_reached    = timer_units >= cfg_i.est_dwell;
  assign est_timeout_reached  = (cfg_i.est_timeout != '0) && (timer_units >= cfg_i.est_timeout);
  assign lock_timeout_reached = (cfg_i.lock_timeout != '0) && (timer_units >= cfg_i.lock_timeout);

  // outputs by step
  logic auto_eye_arm;

  always_comb begin
    auto_eye_arm = 1'b0;
    unique case (step_q)
      SEQ_EST_ADAPT: auto_eye_arm = cfg_i.eye_gate && est_dwell_reached;
      SEQ_CW_LOCK, SEQ_DATA_VALID: auto_eye_arm = 1'b1;
      default: auto_eye_arm = 1'b0;
    endcase
  end

  always_comb begin
    cdr_enable_o    = 1'b1;
    cdr_restart_o   = cdr_entry_q;
    eye_arm_o       = auto_eye_arm;
    settle_o        = 1'b0;
    adapt_run_o     = '0;
    start_load_o    = cdr_entry_q;
    hunt_enable_o   = 1'b0;
    hunt_restart_o  = lock_entry_q;
    output_enable_o = 1'b0;
    unique case (step_q)
      SEQ_IDLE: begin
        cdr_enable_o    = manual_i.cdr_enable;
        cdr_restart_o   = 1'b0;
        eye_arm_o       = manual_i.eye_arm;
        adapt_run_o     = manual_i.adapt_run;
        start_load_o    = manual_i.start_load;
        hunt_enable_o   = manual_i.hunt_enable;
        hunt_restart_o  = 1'b0;
        output_enable_o = manual_i.output_enable && !cfg_i.auto_mode;
      end
      SEQ_CDR_ACQUIRE: begin
        cdr_enable_o = !cdr_entry_q;
      end
      SEQ_EQ_ADAPT: begin
        settle_o         = 1'b1;
        adapt_run_o.taps = 1'b1;
      end
      SEQ_EST_ADAPT: begin
        settle_o              = 1'b1;
        adapt_run_o.taps      = 1'b1;
        adapt_run_o.estimates = 1'b1;
        adapt_run_o.levels    = 1'b1;
      end
      SEQ_CW_LOCK: begin
        adapt_run_o   = '1;
        hunt_enable_o = 1'b1;
      end
      SEQ_DATA_VALID: begin
        adapt_run_o     = '1;
        hunt_enable_o   = 1'b1;
        output_enable_o = cfg_i.auto_mode;
      end
      default: begin
        cdr_enable_o = 1'b0;
      end
    endcase
  end

  // step rules in priority order
  logic      tracking;
  logic      enter;
  seq_step_e enter_step;

  assign tracking = (step_q == SEQ_EQ_ADAPT) || (step_q == SEQ_EST_ADAPT)
      || (step_q == SEQ_CW_LOCK) || (step_q == SEQ_DATA_VALID);

  always_comb begin
    enter           = 1'b0;
    enter_step      = step_q;
    restart         = 1'b0;
    cause_d         = cause_q;
    lock_timeouts_d = lock_timeouts_q;
    eye_restarted_d = eye_restarted_q;

    if (!cfg_i.auto_mode && (step_q != SEQ_IDLE)) begin
      enter      = 1'b1;
      enter_step = SEQ_IDLE;
    end else if (cfg_i.auto_mode && (step_q == SEQ_IDLE)) begin
      enter      = 1'b1;
      enter_step = SEQ_CDR_ACQUIRE;
    end else if (tracking && signal_low_i) begin
      enter      = 1'b1;
      enter_step = SEQ_CDR_ACQUIRE;
      restart    = 1'b1;
      cause_d    = CAUSE_LOS;
    end else if (tracking && !phase_lock_i) begin
      enter      = 1'b1;
      enter_step = SEQ_CDR_ACQUIRE;
      restart    = 1'b1;
      cause_d    = CAUSE_PHASE_LOSS;
    end else if (auto_eye_arm && eye_seen_q && !eye_lock_i) begin
      // the equalizer step is repeated once per attempt, a second eye loss reloads the start set
      enter           = 1'b1;
      enter_step      = eye_restarted_q ? SEQ_CDR_ACQUIRE : SEQ_EQ_ADAPT;
      restart         = 1'b1;
      cause_d         = CAUSE_EYE_LOSS;
      eye_restarted_d = 1'b1;
    end else if ((step_q == SEQ_DATA_VALID) && !cw_locked_i) begin
      enter      = 1'b1;
      enter_step = SEQ_CW_LOCK;
      restart    = 1'b1;
      cause_d    = CAUSE_CW_LOSS;
    end else if (timer_q != '0) begin
      unique case (step_q)
        SEQ_CDR_ACQUIRE: begin
          if (phase_lock_i && !signal_low_i) begin
            enter      = 1'b1;
            enter_step = SEQ_EQ_ADAPT;
          end else if (cdr_timeout_reached) begin
            enter      = 1'b1;
            enter_step = SEQ_CDR_ACQUIRE;
            restart    = 1'b1;
            cause_d    = CAUSE_CDR_TIMEOUT;
          end
        end
        SEQ_EQ_ADAPT: begin
          if (eq_dwell_reached) begin
            enter      = 1'b1;
            enter_step = SEQ_EST_ADAPT;
          end
        end
        SEQ_EST_ADAPT: begin
          if (est_dwell_reached && (eye_lock_i || !cfg_i.eye_gate)) begin
            enter      = 1'b1;
            enter_step = SEQ_CW_LOCK;
          end else if (est_timeout_reached) begin
            enter      = 1'b1;
            enter_step = SEQ_CDR_ACQUIRE;
            restart    = 1'b1;
            cause_d    = CAUSE_EST_TIMEOUT;
          end
        end
        SEQ_CW_LOCK: begin
          if (cw_locked_i) begin
            enter      = 1'b1;
            enter_step = SEQ_DATA_VALID;
          end else if (lock_timeout_reached) begin
            enter   = 1'b1;
            restart = 1'b1;
            if ({1'b0, lock_timeouts_q} + 5'd1 >= {1'b0, cfg_i.lock_limit}) begin
              enter_step = SEQ_CDR_ACQUIRE;
              cause_d    = CAUSE_LOCK_LIMIT;
            end else begin
              enter_step = SEQ_CW_LOCK;
              cause_d = CAUSE_LOCK_TIMEOUT;
              lock_timeouts_d = (lock_timeouts_q == LockTimeoutsMax) ? lock_timeouts_q
                                                                     : lock_timeouts_q + 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end

    // entry effects
    step_d       = step_q;
    timer_d      = (timer_q == TimerMax) ? timer_q : timer_q + 1'b1;
    cdr_entry_d  = 1'b0;
    lock_entry_d = 1'b0;
    if (enter) begin
      step_d  = enter_step;
      timer_d = '0;
      unique case (enter_step)
        SEQ_IDLE, SEQ_CDR_ACQUIRE, SEQ_DATA_VALID: begin
          lock_timeouts_d = '0;
          eye_restarted_d = 1'b0;
        end
        default: begin
        end
      endcase
      cdr_entry_d  = (enter_step == SEQ_CDR_ACQUIRE);
      lock_entry_d = (enter_step == SEQ_CW_LOCK);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q          <= SEQ_IDLE;
      timer_q         <= '0;
      lock_timeouts_q <= '0;
      eye_seen_q      <= 1'b0;
      eye_restarted_q <= 1'b0;
      cdr_entry_q     <= 1'b0;
      lock_entry_q    <= 1'b0;
      cause_q         <= CAUSE_NONE;
    end else begin
      step_q          <= step_d;
      timer_q         <= timer_d;
      lock_timeouts_q <= lock_timeouts_d;
      eye_seen_q      <= auto_eye_arm && (eye_seen_q || eye_lock_i);
      eye_restarted_q <= eye_restarted_d;
      cdr_entry_q     <= cdr_entry_d;
      lock_entry_q    <= lock_entry_d;
      cause_q         <= cause_d;
    end
  end

  // restart counters, one per cause
  logic [SeqCauses-1:0][SeqCountWidth-1:0] restarts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarts_q <= '0;
    end else if (restart) begin
      for (int cause = 0; cause < SeqCauses; cause++) begin
        if ((32'(cause_d) == cause + 1) && (restarts_q[cause] != CountMax)) begin
          restarts_q[cause] <= restarts_q[cause] + 1'b1;
        end
      end
    end
  end

  assign step_o          = step_q;
  assign cause_o         = cause_q;
  assign lock_timeouts_o = lock_timeouts_q;
  assign eye_armed_o     = auto_eye_arm;
  assign restarts_o      = restarts_q;

  // invariants
  `AVR_ASSERT(
      a_step_known_value,
      step_q inside {SEQ_IDLE, SEQ_CDR_ACQUIRE, SEQ_EQ_ADAPT, SEQ_EST_ADAPT, SEQ_CW_LOCK, SEQ_DATA_VALID})
  `AVR_ASSERT(a_cdr_pulse_at_entry, cdr_entry_q |-> (step_q == SEQ_CDR_ACQUIRE) && (timer_q == '0))
  `AVR_ASSERT(a_lock_pulse_at_entry, lock_entry_q |-> (step_q == SEQ_CW_LOCK) && (timer_q == '0))
  `AVR_ASSERT(a_settle_only_adapting,
              settle_o |-> (step_q == SEQ_EQ_ADAPT) || (step_q == SEQ_EST_ADAPT))
  `AVR_ASSERT(a_output_only_when_valid,
              (step_q != SEQ_IDLE) && output_enable_o |-> step_q == SEQ_DATA_VALID)
  `AVR_ASSERT(a_valid_step_has_lock, (step_q == SEQ_DATA_VALID) && (timer_q != '0) |-> $past
                                     (cw_locked_i))
  `AVR_ASSERT(a_forward_one_step, (step_q != $past(step_q)) && ($past(step_q)
                                  != SEQ_IDLE) && (step_q > $past(step_q)
                                  ) |-> step_q == seq_step_e'($past(step_q) + 1'b1))
  `AVR_ASSERT(a_valid_entered_from_lock, (step_q == SEQ_DATA_VALID) && ($past(step_q)
                                         != step_q) |-> $past(step_q) == SEQ_CW_LOCK && $past
                                         (cw_locked_i))
  `AVR_ASSERT(a_restart_has_cause, restart |-> cause_d != CAUSE_NONE)
  `AVR_ASSERT(a_lock_timeouts_step, (lock_timeouts_q == $past(lock_timeouts_q)
              ) || (lock_timeouts_q == '0) || (lock_timeouts_q == $past(lock_timeouts_q) + 1'b1))
  `AVR_ASSERT_KNOWN(a_step_known, step_q)
`ifndef SYNTHESIS
  // a step whose timeout or dwell is reached ends at the next edge
  logic [SeqTimerWidth-1:0] rule_cdr_limit;
  logic [SeqTimerWidth-1:0] rule_eq_limit;
  logic [SeqTimerWidth-1:0] rule_est_limit;
  logic [SeqTimerWidth-1:0] rule_dwell_limit;
  logic [SeqTimerWidth-1:0] rule_lock_limit;
  logic                     rule_limit_reached;

  assign rule_cdr_limit = {cfg_i.cdr_timeout, 4'd0};
  assign rule_eq_limit = {cfg_i.eq_dwell, 4'd0};
  assign rule_est_limit = {cfg_i.est_timeout, 4'd0};
  assign rule_dwell_limit = {cfg_i.est_dwell, 4'd0};
  assign rule_lock_limit = {cfg_i.lock_timeout, 4'd0};

  always_comb begin
    unique case (step_q)
      SEQ_CDR_ACQUIRE:
      rule_limit_reached = (cfg_i.cdr_timeout != '0) && (timer_q >= rule_cdr_limit);
      SEQ_EQ_ADAPT: rule_limit_reached = timer_q >= rule_eq_limit;
      SEQ_EST_ADAPT: begin
        rule_limit_reached = ((cfg_i.est_timeout != '0) && (timer_q >= rule_est_limit))
            || (!cfg_i.eye_gate && (timer_q >= rule_dwell_limit));
      end
      SEQ_CW_LOCK: rule_limit_reached = (cfg_i.lock_timeout != '0) && (timer_q >= rule_lock_limit);
      default: rule_limit_reached = 1'b0;
    endcase
  end

  `AVR_ASSERT(a_limit_ends_step, (timer_q != '0) && rule_limit_reached |=> (timer_q == '0))

  // restart counters count their own cause and saturate
  for (genvar cause = 0; cause < SeqCauses; cause++) begin : g_count_check
    `AVR_ASSERT(a_count_saturates,
                (restarts_q[cause] == CountMax) |=> (restarts_q[cause] == CountMax))
    `AVR_ASSERT(a_count_by_cause,
                !(restart && (32'(cause_d) == cause + 1)) |=> $stable(restarts_q[cause]))
    `AVR_ASSERT(a_count_increments,
                restart && (32'(cause_d) == cause + 1) && (restarts_q[cause]
                != CountMax) |=> (restarts_q[cause] == $past(
                    restarts_q[cause]
                ) + 1'b1))
  end
`endif

  `AVR_COVER(c_lock_limit, restart && (cause_d == CAUSE_LOCK_LIMIT))
  `AVR_COVER(c_cw_loss, restart && (cause_d == CAUSE_CW_LOSS))
  `AVR_COVER(c_los, restart && (cause_d == CAUSE_LOS))
  `AVR_COVER(c_phase_loss, restart && (cause_d == CAUSE_PHASE_LOSS))
  `AVR_COVER(c_eye_loss_to_eq,
             restart && (cause_d == CAUSE_EYE_LOSS) && (enter_step == SEQ_EQ_ADAPT))
  `AVR_COVER(c_eye_loss_to_cdr,
             restart && (cause_d == CAUSE_EYE_LOSS) && (enter_step == SEQ_CDR_ACQUIRE))
  `AVR_COVER(c_cdr_timeout, restart && (cause_d == CAUSE_CDR_TIMEOUT))
  `AVR_COVER(c_est_timeout, restart && (cause_d == CAUSE_EST_TIMEOUT))
  `AVR_COVER(c_lock_timeout, restart && (cause_d == CAUSE_LOCK_TIMEOUT))
  `AVR_COVER(c_enter_idle, enter && (enter_step == SEQ_IDLE))
  `AVR_COVER(c_enter_cdr_acquire, enter && (enter_step == SEQ_CDR_ACQUIRE))
  `AVR_COVER(c_enter_eq_adapt, enter && (enter_step == SEQ_EQ_ADAPT))
  `AVR_COVER(c_enter_est_adapt, enter && (enter_step == SEQ_EST_ADAPT))
  `AVR_COVER(c_enter_cw_lock, enter && (enter_step == SEQ_CW_LOCK))
  `AVR_COVER(c_enter_data_valid, enter && (enter_step == SEQ_DATA_VALID))

endmodule
