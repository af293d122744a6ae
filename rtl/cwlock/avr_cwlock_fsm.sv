`include "avr_assert.svh"

module avr_cwlock_fsm
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               hunt_enable_i,
    input  logic                               hunt_restart_i,
    input  logic                               cycle_odd_i,
    input  logic                               zero_i,
    input  offset_t                            tested_offset_i,
    input  dec_flags_t [lane_count(BUILD)-1:0] result_i,
    output logic                               launch_o,
    output offset_t                            candidate_o,
    output offset_t                            offset_o,
    output epoch_t                             epoch_o,
    output logic                               moved_o,
    output logic                               locked_o,
    output cw_status_t                         status_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Lanes = lane_count(BUILD);
  localparam int unsigned ConfirmCodewords = 32;
  localparam int unsigned WindowCodewords = 64;
  localparam int unsigned LossThreshold = 8;
  localparam int unsigned ConfirmWidth = $clog2(ConfirmCodewords);
  localparam int unsigned SumWidth = $clog2(LossThreshold + 1);
  localparam int unsigned RunWidth = $clog2(WindowCodewords + 1);
  localparam int unsigned CountWidth = 16;

  typedef struct packed {
    cw_state_e                  state;
    logic [ConfirmWidth-1:0]    confirm;
    logic [WindowCodewords-1:0] window;
    logic [SumWidth-1:0]        window_sum;
    logic [RunWidth-1:0]        syndrome_run;
    logic                       loss;
  } lock_t;

  // one counted codeword applied to the lock counts
  function automatic lock_t apply_result(lock_t current, logic counted, logic uncorrectable,
                                         logic syndrome_zero);
    lock_t next;
    next = current;
    if (counted) begin
      case (current.state)
        CW_CONFIRM: begin
          if (uncorrectable) begin
            next = '0;
            next.state = CW_HUNT;
          end else if (current.confirm == ConfirmWidth'(ConfirmCodewords - 1)) begin
            next = '0;
            next.state = CW_LOCKED;
          end else begin
            next.confirm = current.confirm + 1'b1;
          end
        end
        CW_LOCKED: begin
          next.window = {current.window[WindowCodewords-2:0], uncorrectable};
          next.window_sum = current.window_sum + SumWidth'(uncorrectable)
              - SumWidth'(current.window[WindowCodewords-1]);
          next.syndrome_run = syndrome_zero ? '0 : current.syndrome_run + 1'b1;
          if (next.window_sum == SumWidth'(LossThreshold)
              || next.syndrome_run == RunWidth'(WindowCodewords)) begin
            next = '0;
            next.state = CW_HUNT;
            next.loss = 1'b1;
          end
        end
        default: ;
      endcase
    end
    return next;
  endfunction

  function automatic offset_t next_offset(offset_t offset);
    return (offset == offset_t'(PairSyms - 1)) ? '0 : offset + 1'b1;
  endfunction

  function automatic logic [CountWidth-1:0] saturating_increment(logic [CountWidth-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // state
  cw_state_e                       state_q;
  offset_t                         offset_q;
  epoch_t                          epoch_q;
  offset_t                         candidate_q;
  logic                            armed_q;
  logic                            moved_q;
  logic      [   ConfirmWidth-1:0] confirm_q;
  logic      [WindowCodewords-1:0] window_q;
  logic      [       SumWidth-1:0] window_sum_q;
  logic      [       RunWidth-1:0] syndrome_run_q;
  logic      [     CountWidth-1:0] move_count_q;
  logic      [     CountWidth-1:0] loss_count_q;

  // launch and hit
  logic                            pair_start;
  logic                            launch;
  logic                            hit;

  assign pair_start = (Syms == PairSyms) || (cycle_odd_i != (candidate_q >= offset_t'(CwSyms)));
  assign launch = armed_q && (state_q == CW_HUNT) && hunt_enable_i && !hunt_restart_i && pair_start;
  assign hit = zero_i && (state_q == CW_HUNT) && hunt_enable_i && !hunt_restart_i;

  // results in lane order
  lock_t counted;

  always_comb begin
    counted = '0;
    counted.state = state_q;
    counted.confirm = confirm_q;
    counted.window = window_q;
    counted.window_sum = window_sum_q;
    counted.syndrome_run = syndrome_run_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      counted = apply_result(
        counted,
        result_i[lane].valid && (result_i[lane].epoch == epoch_q),
        result_i[lane].uncorrectable,
        result_i[lane].syndrome_zero
      );
    end
  end

  // next state
  lock_t   lock_d;
  offset_t candidate_d;

  always_comb begin
    lock_d = counted;
    candidate_d = launch ? next_offset(candidate_q) : candidate_q;
    if (hunt_restart_i) begin
      lock_d = '0;
      lock_d.state = CW_HUNT;
      candidate_d = next_offset(offset_q);
    end else if (hit) begin
      lock_d = '0;
      lock_d.state = CW_CONFIRM;
    end else if (counted.state == CW_HUNT && state_q != CW_HUNT) begin
      candidate_d = next_offset(offset_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CW_HUNT;
      offset_q       <= '0;
      epoch_q        <= '0;
      candidate_q    <= '0;
      armed_q        <= 1'b0;
      moved_q        <= 1'b0;
      confirm_q      <= '0;
      window_q       <= '0;
      window_sum_q   <= '0;
      syndrome_run_q <= '0;
      move_count_q   <= '0;
      loss_count_q   <= '0;
    end else begin
      state_q        <= lock_d.state;
      candidate_q    <= candidate_d;
      armed_q        <= (state_q == CW_HUNT) && (lock_d.state == CW_HUNT) && !hunt_restart_i;
      moved_q        <= hit;
      confirm_q      <= lock_d.confirm;
      window_q       <= lock_d.window;
      window_sum_q   <= lock_d.window_sum;
      syndrome_run_q <= lock_d.syndrome_run;
      if (hit) begin
        offset_q     <= tested_offset_i;
        epoch_q      <= epoch_q + 1'b1;
        move_count_q <= saturating_increment(move_count_q);
      end
      if (lock_d.loss && !hunt_restart_i) begin
        loss_count_q <= saturating_increment(loss_count_q);
      end
    end
  end

  assign launch_o    = launch;
  assign candidate_o = candidate_q;
  assign offset_o    = offset_q;
  assign epoch_o     = epoch_q;
  assign moved_o     = moved_q;
  assign locked_o    = (state_q == CW_LOCKED);

  always_comb begin
    status_o               = '0;
    status_o.state         = state_q;
    status_o.offset        = offset_q;
    status_o.epoch         = epoch_q;
    status_o.move_count    = move_count_q;
    status_o.loss_count    = loss_count_q;
    status_o.candidate     = candidate_q;
    status_o.confirm_count = 8'(confirm_q);
    status_o.window_errors = 8'(window_sum_q);
    status_o.syndrome_run  = 8'(syndrome_run_q);
  end

  // state and count invariants
  `AVR_ASSERT(a_state_legal, state_q inside {CW_HUNT, CW_CONFIRM, CW_LOCKED})
  `AVR_ASSERT(a_hunt_exit, ($past(state_q)
                           == CW_HUNT) && (state_q != CW_HUNT) |-> state_q == CW_CONFIRM)
  `AVR_ASSERT(a_locked_entry, (state_q == CW_LOCKED) && ($past(state_q) != CW_LOCKED) |-> $past
                              (state_q) == CW_CONFIRM)
  `AVR_ASSERT(a_locked_exit, ($past(state_q)
                             == CW_LOCKED) && (state_q != CW_LOCKED) |-> state_q == CW_HUNT)
  `AVR_ASSERT(a_confirm_entry, (state_q == CW_CONFIRM) && ($past(state_q)
                               != CW_CONFIRM) |-> moved_q)
  `AVR_ASSERT(a_move_from_hunt, moved_q |-> ($past(state_q) == CW_HUNT) && (state_q == CW_CONFIRM))
  `AVR_ASSERT(a_offset_only_on_move, (offset_q != $past(offset_q)) |-> moved_q)
  `AVR_ASSERT(a_epoch_step, moved_q ? (epoch_q == epoch_t'($past(epoch_q)
              + 1'b1)) : (epoch_q == $past(epoch_q)))
  `AVR_ASSERT(a_move_spacing, moved_q |-> !$past(moved_q, 1) && !$past(moved_q, 2) && !$past
                              (moved_q, 3))
  `AVR_ASSERT(a_window_sum, window_sum_q == SumWidth'($countones(window_q)))
  `AVR_ASSERT(a_window_bound, window_sum_q < SumWidth'(LossThreshold))
  `AVR_ASSERT(a_run_bound, syndrome_run_q < RunWidth'(WindowCodewords))
  `AVR_ASSERT(a_counts_idle, (state_q != CW_LOCKED) |-> (window_q == '0) && (syndrome_run_q == '0))
  `AVR_ASSERT(a_confirm_idle, (state_q != CW_CONFIRM) |-> (confirm_q == '0))
  `AVR_ASSERT(a_offset_range, offset_q < offset_t'(PairSyms))
  `AVR_ASSERT(a_candidate_range, candidate_q < offset_t'(PairSyms))
  `AVR_ASSERT(a_tested_range, zero_i |-> tested_offset_i < offset_t'(PairSyms))
`ifndef SYNTHESIS
  // the lock rules applied to the first and the last lane in turn, with the counts written out
  // so that a changed parameter fails them
  logic        first_counted;
  logic        last_counted;
  logic [63:0] rule_window;
  logic [ 6:0] rule_run;
  logic        rule_lock;
  logic        rule_loss;

  assign first_counted = result_i[0].valid && (result_i[0].epoch == epoch_q);
  assign last_counted = (Lanes > 1) && result_i[Lanes-1].valid
      && (result_i[Lanes-1].epoch == epoch_q);

  assign rule_lock = first_counted && !result_i[0].uncorrectable
      ? (confirm_q == 5'd31) || (last_counted
      && !result_i[Lanes-1].uncorrectable && (confirm_q == 5'd30))
      : !first_counted && last_counted && !result_i[Lanes-1].uncorrectable
      && (confirm_q == 5'd31);

  always_comb begin
    rule_window = window_q;
    rule_run    = syndrome_run_q;
    rule_loss   = 1'b0;
    if (first_counted) begin
      rule_window = {rule_window[62:0], result_i[0].uncorrectable};
      rule_run = result_i[0].syndrome_zero ? '0 : rule_run + 1'b1;
      rule_loss = ($countones(rule_window) == 8) || (rule_run == 7'd64);
    end
    if (last_counted && !rule_loss) begin
      rule_window = {rule_window[62:0], result_i[Lanes-1].uncorrectable};
      rule_run = result_i[Lanes-1].syndrome_zero ? '0 : rule_run + 1'b1;
      rule_loss = ($countones(rule_window) == 8) || (rule_run == 7'd64);
    end
  end

  // lock after exactly 32 clean codewords, loss at 8 of the last 64 or 64 without a zero syndrome
  `AVR_ASSERT(a_lock_exactly_32,
              (state_q == CW_CONFIRM) && !hunt_restart_i |=> (state_q == CW_LOCKED) == $past
              (rule_lock))
  `AVR_ASSERT(a_loss_rule,
              (state_q == CW_LOCKED) && !hunt_restart_i |=> (state_q == CW_HUNT) == $past(rule_loss
                                                                                             ))
  `AVR_ASSERT(a_window_history,
              (state_q == CW_LOCKED) && !hunt_restart_i && !rule_loss |=> (window_q == $past
              (rule_window)) && (syndrome_run_q == $past(rule_run)))
`endif

  `AVR_ASSERT_KNOWN(a_result_known, result_i)
  `AVR_ASSERT_KNOWN(a_control_known, {hunt_enable_i, hunt_restart_i, zero_i})
  `AVR_COVER(c_lock, (state_q == CW_LOCKED) && ($past(state_q) == CW_CONFIRM))
  `AVR_COVER(c_confirm_fail, (state_q == CW_HUNT) && ($past(state_q) == CW_CONFIRM))
  `AVR_COVER(c_loss, loss_count_q != $past(loss_count_q))
  `AVR_COVER(c_restart_meets_hit, hunt_restart_i && zero_i && (state_q == CW_HUNT))
  `AVR_COVER(c_hit, hit)
  `AVR_COVER(c_confirm_uncorrectable,
             (state_q == CW_CONFIRM) && !hunt_restart_i && (counted.state == CW_HUNT))
  `AVR_COVER(c_restart_confirm, hunt_restart_i && (state_q == CW_CONFIRM))
  `AVR_COVER(c_restart_locked, hunt_restart_i && (state_q == CW_LOCKED))

  // each count grows by at most one per lane in a cycle, so the other count tells the loss rule
  `AVR_COVER(
      c_drop_window,
      (state_q == CW_LOCKED) && !hunt_restart_i && counted.loss && (syndrome_run_q < RunWidth'(WindowCodewords - Lanes)))
  `AVR_COVER(
      c_drop_syndrome_run,
      (state_q == CW_LOCKED) && !hunt_restart_i && counted.loss && (window_sum_q < SumWidth'(LossThreshold - Lanes)))

endmodule
