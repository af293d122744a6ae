`include "avr_assert.svh"

module avr_mon_prbs
  import avr_pkg::*;
  import avr_mon_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic      [lane_count(BUILD)-1:0][CwDataBits-1:0] payload_i,
    input  logic      [lane_count(BUILD)-1:0]                 valid_i,
    input  prbs_sel_e                                         sel_i,
    input  logic                                              invert_i,
    input  logic                                              resync_i,
    input  logic                                              clear_i,
    output logic                                              locked_o,
    output count_t                                            errors_o,
    output count_t                                            bits_o
);

  localparam int unsigned Lanes = lane_count(BUILD);
  localparam int unsigned CheckBits = Lanes * LaneWordBits;
  localparam int unsigned ErrorWidth = $clog2(CheckBits + 1);
  localparam int unsigned ExtendedBits = PrbsStateBits + LaneWordBits;
  localparam prbs_rows_t Rows7 = prbs_rows(PRBS_7);
  localparam prbs_rows_t Rows15 = prbs_rows(PRBS_15);
  localparam prbs_rows_t Rows31 = prbs_rows(PRBS_31);

  typedef logic [LaneWordBits-1:0] lane_word_t;
  typedef logic [PrbsRunWidth-1:0] run_t;

  // input register, the payload word of port cycle k is checked in cycle k+1
  lane_word_t [Lanes-1:0] word_q;
  logic       [Lanes-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      taken_q <= '0;
    end else begin
      word_q  <= payload_i;
      taken_q <= valid_i;
    end
  end

  // received bits before each lane word, oldest in bit 0
  prbs_state_t             history_q;
  prbs_state_t [Lanes-1:0] prior;
  prbs_state_t             history_d;

  always_comb begin
    prbs_state_t newest;
    newest = history_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      prior[lane] = newest;
      if (taken_q[lane]) begin
        newest = word_q[lane][LaneWordBits-1-:PrbsStateBits];
      end
    end
    history_d = newest;
  end

  // seed mode: every bit predicted from the received bits before it
  lane_word_t [Lanes-1:0] seed_error;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [ExtendedBits-1:0] extended;
      extended = {word_q[lane], prior[lane]};
      for (int n = 0; n < LaneWordBits; n++) begin
        logic [2:0] taps;
        taps[0] = extended[PrbsStateBits+n-6] ^ extended[PrbsStateBits+n-7];
        taps[1] = extended[PrbsStateBits+n-14] ^ extended[PrbsStateBits+n-15];
        taps[2] = extended[PrbsStateBits+n-28] ^ extended[PrbsStateBits+n-31];
        unique case (sel_i)
          PRBS_7:  seed_error[lane][n] = extended[PrbsStateBits+n] ^ taps[0] ^ invert_i;
          PRBS_15: seed_error[lane][n] = extended[PrbsStateBits+n] ^ taps[1] ^ invert_i;
          default: seed_error[lane][n] = extended[PrbsStateBits+n] ^ taps[2] ^ invert_i;
        endcase
      end
    end
  end

  // locked mode: the expected stream of the cycle from the generator state
  prbs_state_t                 generator_q;
  logic        [CheckBits-1:0] expected;

  always_comb begin
    for (int n = 0; n < CheckBits; n++) begin
      unique case (sel_i)
        PRBS_7:  expected[n] = ^(Rows7[n] & generator_q);
        PRBS_15: expected[n] = ^(Rows15[n] & generator_q);
        default: expected[n] = ^(Rows31[n] & generator_q);
      endcase
    end
  end

  // each taken lane word takes the next 144 expected bits
  typedef logic [$clog2(Lanes+1)-1:0] slot_t;

  lane_word_t [Lanes-1:0] lock_error;
  slot_t                  words_taken;

  always_comb begin
    slot_t slot;
    slot = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lock_error[lane] = '0;
      for (int candidate = 0; candidate < Lanes; candidate++) begin
        if (taken_q[lane] && (slot == slot_t'(candidate))) begin
          lock_error[lane] = word_q[lane] ^ expected[candidate*LaneWordBits+:LaneWordBits]
              ^ {LaneWordBits{invert_i}};
        end
      end
      slot = slot + slot_t'(taken_q[lane]);
    end
    words_taken = slot;
  end

  prbs_state_t generator_run;

  always_comb begin
    generator_run = generator_q;
    for (int count = 1; count <= Lanes; count++) begin
      if (words_taken == slot_t'(count)) begin
        generator_run = expected[count*LaneWordBits-1-:PrbsStateBits];
      end
    end
  end

  // runs of clean and bad lane words in stream order
  logic locked_q;
  run_t clean_run_q;
  run_t bad_run_q;
  run_t clean_run;
  run_t bad_run;

  always_comb begin
    clean_run = clean_run_q;
    bad_run   = bad_run_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PrbsGroups-1:0] dirty;
      logic                  bad;
      for (int g = 0; g < PrbsGroups; g++) begin
        dirty[g] = |lock_error[lane][g*GroupBits+:GroupBits];
      end
      bad = ($countones(dirty) >= PrbsBadGroups);
      if (taken_q[lane]) begin
        clean_run = (seed_error[lane] != '0) ? '0
                  : (clean_run == run_t'(PrbsLockWords)) ? clean_run : clean_run + 1'b1;
        bad_run = !bad ? '0 : (bad_run == run_t'(PrbsUnlockWords)) ? bad_run : bad_run + 1'b1;
      end
    end
  end

  // mode
  logic locked_d;
  prbs_state_t generator_d;
  run_t clean_run_d;
  run_t bad_run_d;

  always_comb begin
    locked_d    = locked_q;
    generator_d = generator_q;
    clean_run_d = '0;
    bad_run_d   = '0;
    if (resync_i || (sel_i == PRBS_IDLE)) begin
      locked_d = 1'b0;
    end else if (locked_q) begin
      if (bad_run >= run_t'(PrbsUnlockWords)) begin
        locked_d = 1'b0;
      end else begin
        generator_d = generator_run;
        bad_run_d   = bad_run;
      end
    end else if (clean_run >= run_t'(PrbsLockWords)) begin
      locked_d    = 1'b1;
      generator_d = history_d ^ {PrbsStateBits{invert_i}};
    end else begin
      clean_run_d = clean_run;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q    <= 1'b0;
      history_q   <= '0;
      generator_q <= '0;
      clean_run_q <= '0;
      bad_run_q   <= '0;
    end else begin
      locked_q    <= locked_d;
      history_q   <= history_d;
      generator_q <= generator_d;
      clean_run_q <= clean_run_d;
      bad_run_q   <= bad_run_d;
    end
  end

  // the idle selection stops counting in the cycle it is first seen
  logic checking;

  assign checking = locked_q && (sel_i != PRBS_IDLE);
  assign locked_o = checking;

  // counts of the lane words checked while locked
  logic [ CheckBits-1:0] counted_error;
  logic [ErrorWidth-1:0] error_count;
  logic [ErrorWidth-1:0] checked;
  logic [ErrorWidth-1:0] checked_late;

  assign counted_error = checking ? lock_error : '0;

  avr_mon_popcount #(
      .Width(CheckBits)
  ) u_popcount (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (counted_error),
      .count_o(error_count)
  );

  assign checked = checking ? ErrorWidth'(words_taken * LaneWordBits) : '0;

  avr_delay_line #(
      .Width(ErrorWidth),
      .Depth(PopcountLatency)
  ) u_checked_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(checked),
      .data_o(checked_late)
  );

  avr_mon_counter #(
      .IncWidth(ErrorWidth)
  ) u_errors (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (error_count),
      .count_o(errors_o)
  );

  avr_mon_counter #(
      .IncWidth(ErrorWidth)
  ) u_bits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (checked_late),
      .count_o(bits_o)
  );

  logic lock_now;
  logic unlock_now;

  assign lock_now   = !locked_q && locked_d;
  assign unlock_now = locked_q && !locked_d;

  `AVR_ASSERT(a_idle_never_locks, (sel_i == PRBS_IDLE) |=> !locked_q)
  `AVR_ASSERT(a_resync_unlocks, resync_i |=> !locked_q)
  `AVR_ASSERT(a_lock_needs_clean_words, lock_now |-> (clean_run >= run_t'(PrbsLockWords)))
  `AVR_ASSERT(
      a_unlock_has_cause,
      unlock_now |-> resync_i || (sel_i == PRBS_IDLE) || (bad_run >= run_t'(PrbsUnlockWords)))
  `AVR_ASSERT(a_runs_bounded,
              (clean_run_q <= run_t'(PrbsLockWords)) && (bad_run_q <= run_t'(PrbsUnlockWords)))
  `AVR_COVER(c_lock, lock_now)
  `AVR_COVER(c_lock_prbs7, lock_now && (sel_i == PRBS_7))
  `AVR_COVER(c_lock_prbs15, lock_now && (sel_i == PRBS_15))
  `AVR_COVER(c_lock_prbs31, lock_now && (sel_i == PRBS_31))
  `AVR_COVER(c_unlock_by_errors, unlock_now && !resync_i && (sel_i != PRBS_IDLE))

endmodule
