`include "avr_assert.svh"

module avr_cdr_rotation
  import avr_cdr_pkg::*;
#(
    parameter int unsigned PdSumWidth = 10,
    parameter int unsigned MagWidth   = 17,
    parameter int unsigned CountWidth = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         restart_i,
    input  logic                         settle_i,
    input  logic signed [PdSumWidth-1:0] pd_sum_i,
    input  logic        [  MagWidth-1:0] mag_i,
    input  logic        [           2:0] half_log2_i,
    input  logic        [           1:0] fast_log2_i,
    input  logic        [           2:0] rotation_log2_i,
    input  logic                         fd_enable_i,
    input  cdr_dead_t                    fast_dead_i,
    input  cdr_dead_t                    rotation_dead_i,
    output logic                         step_up_o,
    output logic                         step_down_o,
    output logic                         rotation_o,
    output logic                         decided_o,
    output logic        [CountWidth-1:0] count_o,
    output logic signed [          31:0] sum_o
);

  localparam int unsigned MaxHalfLog2 = 4;
  localparam int unsigned CycleWidth = 4;
  localparam int unsigned VoteSumWidth = 14;
  localparam int unsigned MagSumWidth = 21;
  localparam int unsigned PairWidth = 15;
  localparam int unsigned ChangeWidth = 22;
  localparam int unsigned ProductWidth = PairWidth + ChangeWidth;
  localparam int unsigned TermWidth = 28;
  localparam int unsigned FastSumWidth = 31;
  localparam int unsigned SpanSumWidth = 35;
  localparam int unsigned FastCountWidth = 3;
  localparam int unsigned SpanCountWidth = 7;
  localparam int unsigned MantissaWidth = 8;
  localparam int unsigned MaxExponent = 31;
  localparam int unsigned DeadWidth = MantissaWidth + MaxExponent;
  localparam int unsigned TestWidth = DeadWidth + 2;
  localparam int unsigned RegisterWidth = 32;

  typedef logic [CycleWidth-1:0] cycle_t;
  typedef logic signed [VoteSumWidth-1:0] vote_sum_t;
  typedef logic [MagSumWidth-1:0] mag_sum_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [ChangeWidth-1:0] change_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [FastSumWidth-1:0] fast_sum_t;
  typedef logic signed [SpanSumWidth-1:0] span_sum_t;
  typedef logic [FastCountWidth:0] fast_count_t;
  typedef logic [SpanCountWidth:0] span_count_t;
  typedef logic [DeadWidth-1:0] dead_t;
  typedef logic signed [TestWidth-1:0] test_t;

  localparam product_t TermLimit = product_t'((64'sd1 <<< (TermWidth - 1)) - 1);
  localparam span_sum_t SumLimit = span_sum_t'((64'sd1 <<< (RegisterWidth - 1)) - 1);

  // half-window sums, the previous half-window and the product pipeline
  cycle_t                         cycle_q;
  vote_sum_t                      votes_q;
  mag_sum_t                       mag_q;
  vote_sum_t                      last_votes_q;
  mag_sum_t                       last_mag_q;
  logic                           last_valid_q;
  pair_t                          pair_q;
  change_t                        change_q;
  logic                           pair_ready_q;
  term_t                          term_q;
  logic                           term_ready_q;

  // spans and decisions
  fast_sum_t                      fast_sum_q;
  logic      [FastCountWidth-1:0] fast_count_q;
  span_sum_t                      span_sum_q;
  logic      [SpanCountWidth-1:0] span_count_q;
  logic                           rotation_q;
  logic                           decided_q;
  logic                           void_q;
  logic                           span_stepped_q;
  logic                           step_up_q;
  logic                           step_down_q;

  // half-window end
  logic      [               2:0] half_log2;
  cycle_t                         half_last;
  logic                           half_end;
  vote_sum_t                      votes_total;
  mag_sum_t                       mag_total;

  assign half_log2 = (half_log2_i > 3'(MaxHalfLog2)) ? 3'(MaxHalfLog2) : half_log2_i;
  assign half_last = cycle_t'((5'd1 << half_log2) - 5'd1);
  assign half_end = cycle_q >= half_last;
  assign votes_total = votes_q + vote_sum_t'(pd_sum_i);
  assign mag_total = mag_q + mag_sum_t'(mag_i);

  // product of the half-window pair, the multiplier alone between registers
  product_t product;
  term_t    term;

  assign product = pair_q * change_q;

  always_comb begin
    if (product > TermLimit) begin
      term = term_t'(TermLimit);
    end else if (product < -TermLimit) begin
      term = term_t'(-TermLimit);
    end else begin
      term = term_t'(product);
    end
  end

  // span sums including the product of this cycle
  fast_sum_t   fast_sum_total;
  fast_count_t fast_count_total;
  span_sum_t   span_sum_total;
  span_count_t span_count_total;
  logic        fast_end;
  logic        span_end;

  assign fast_sum_total = fast_sum_q + fast_sum_t'(term_q);
  assign fast_count_total = fast_count_t'(fast_count_q) + 1'b1;
  assign span_sum_total = span_sum_q + span_sum_t'(term_q);
  assign span_count_total = span_count_t'(span_count_q) + 1'b1;
  assign fast_end = fast_count_total >= (fast_count_t'(1) << fast_log2_i);
  assign span_end = span_count_total >= (span_count_t'(1) << rotation_log2_i);

  // sums outside their dead zones
  dead_t fast_dead;
  dead_t rotation_dead;
  logic  fast_beyond;
  logic  rotation_beyond;

  assign fast_dead = dead_t'(fast_dead_i.mantissa) << fast_dead_i.exponent;
  assign rotation_dead = dead_t'(rotation_dead_i.mantissa) << rotation_dead_i.exponent;
  assign fast_beyond = (test_t'(fast_sum_total) > test_t'(fast_dead))
      || (test_t'(fast_sum_total) < -test_t'(fast_dead));
  assign rotation_beyond = (test_t'(span_sum_total) > test_t'(rotation_dead))
      || (test_t'(span_sum_total) < -test_t'(rotation_dead));

  // frequency step of a fast span end
  logic fast_step;
  logic step_next;

  // a span decides nothing after a clear or once settle_i was seen in it
  logic void_total;

  assign void_total = void_q || settle_i;

  // a rotation span that confirms Rt steps by its own sign when no fast span stepped in it
  logic fast_taken;
  logic span_step;
  logic step_sign;

  assign fast_step = fd_enable_i && rotation_q && fast_beyond;
  assign fast_taken = fast_end && fast_step;
  assign span_step = span_end && !void_total && fd_enable_i && rotation_q && rotation_beyond
      && !span_stepped_q && !fast_taken;
  assign step_sign = fast_taken ? fast_sum_total[FastSumWidth-1] : span_sum_total[SpanSumWidth-1];
  assign step_next = !clear_i && term_ready_q && (fast_taken || span_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q      <= '0;
      votes_q      <= '0;
      mag_q        <= '0;
      last_votes_q <= '0;
      last_mag_q   <= '0;
      last_valid_q <= 1'b0;
      pair_q       <= '0;
      change_q     <= '0;
      pair_ready_q <= 1'b0;
      term_q       <= '0;
      term_ready_q <= 1'b0;
    end else if (clear_i) begin
      cycle_q      <= '0;
      votes_q      <= '0;
      mag_q        <= '0;
      last_votes_q <= '0;
      last_mag_q   <= '0;
      last_valid_q <= 1'b0;
      pair_q       <= '0;
      change_q     <= '0;
      pair_ready_q <= 1'b0;
      term_q       <= '0;
      term_ready_q <= 1'b0;
    end else begin
      if (!half_end) begin
        cycle_q      <= cycle_q + 1'b1;
        votes_q      <= votes_total;
        mag_q        <= mag_total;
        pair_ready_q <= 1'b0;
      end else begin
        pair_q       <= pair_t'(last_votes_q) + pair_t'(votes_total);
        change_q     <= change_t'(mag_total) - change_t'(last_mag_q);
        pair_ready_q <= last_valid_q;
        last_votes_q <= votes_total;
        last_mag_q   <= mag_total;
        last_valid_q <= 1'b1;
        cycle_q      <= '0;
        votes_q      <= '0;
        mag_q        <= '0;
      end
      if (pair_ready_q) begin
        term_q <= term;
      end
      term_ready_q <= pair_ready_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_sum_q     <= '0;
      fast_count_q   <= '0;
      span_sum_q     <= '0;
      span_count_q   <= '0;
      rotation_q     <= 1'b0;
      decided_q      <= 1'b0;
      void_q         <= 1'b1;
      span_stepped_q <= 1'b0;
      step_up_q      <= 1'b0;
      step_down_q    <= 1'b0;
    end else if (clear_i) begin
      fast_sum_q     <= '0;
      fast_count_q   <= '0;
      span_sum_q     <= '0;
      span_count_q   <= '0;
      rotation_q     <= 1'b0;
      decided_q      <= 1'b0;
      void_q         <= 1'b1;
      span_stepped_q <= 1'b0;
      step_up_q      <= 1'b0;
      step_down_q    <= 1'b0;
    end else if (!term_ready_q) begin
      void_q      <= void_total;
      step_up_q   <= 1'b0;
      step_down_q <= 1'b0;
    end else begin
      step_up_q   <= (fast_taken || span_step) && !step_sign;
      step_down_q <= (fast_taken || span_step) && step_sign;
      if (fast_end) begin
        fast_sum_q   <= '0;
        fast_count_q <= '0;
      end else begin
        fast_sum_q   <= fast_sum_total;
        fast_count_q <= fast_count_total[FastCountWidth-1:0];
      end
      if (span_end) begin
        if (!void_total) begin
          rotation_q <= rotation_beyond;
          decided_q  <= 1'b1;
        end
        void_q         <= 1'b0;
        span_stepped_q <= 1'b0;
        span_sum_q     <= '0;
        span_count_q   <= '0;
      end else begin
        void_q         <= void_total;
        span_stepped_q <= span_stepped_q || fast_taken;
        span_sum_q     <= span_sum_total;
        span_count_q   <= span_count_total[SpanCountWidth-1:0];
      end
    end
  end

  // sum of the last span, kept through clears
  logic signed [RegisterWidth-1:0] sum_q;
  logic signed [RegisterWidth-1:0] sum_clamped;

  always_comb begin
    if (span_sum_total > SumLimit) begin
      sum_clamped = RegisterWidth'(SumLimit);
    end else if (span_sum_total < -SumLimit) begin
      sum_clamped = RegisterWidth'(-SumLimit);
    end else begin
      sum_clamped = RegisterWidth'(span_sum_total);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (!clear_i && term_ready_q && span_end) begin
      sum_q <= sum_clamped;
    end
  end

  // steps made since the data-path reset or a restart
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (restart_i) begin
      count_q <= '0;
    end else if (step_next && (count_q != '1)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign step_up_o   = step_up_q;
  assign step_down_o = step_down_q;
  assign rotation_o  = rotation_q;
  assign decided_o   = decided_q;
  assign count_o     = count_q;
  assign sum_o       = sum_q;

  `AVR_ASSERT_KNOWN(a_flags_known, {step_up_q, step_down_q, rotation_q, decided_q})
  `AVR_ASSERT(a_one_direction, !(step_up_q && step_down_q))
  `AVR_ASSERT(a_step_needs_rotation, (step_up_q || step_down_q) |-> $past(rotation_q && fd_enable_i
                                                                             ))
  `AVR_ASSERT(a_rotation_decided, rotation_q |-> decided_q)
  `AVR_ASSERT(a_void_span_keeps_flags, $past(!clear_i && term_ready_q && span_end && void_total)
                                       |-> $stable(rotation_q) && $stable(decided_q))
  `AVR_ASSERT(a_pair_flag_apart, pair_ready_q && (half_log2 != '0) |=> !pair_ready_q)
  `AVR_ASSERT(a_term_flag_apart, term_ready_q && $past(half_log2 != '0) |=> !term_ready_q)
  `AVR_COVER(c_span_step, !clear_i && term_ready_q && span_step)
  `AVR_COVER(c_step_up, step_up_q)
  `AVR_COVER(c_step_down, step_down_q)
  `AVR_COVER(c_first_span_end, !clear_i && term_ready_q && span_end && !decided_q && void_q)
  `AVR_COVER(c_settle_voids_span, !clear_i && term_ready_q && span_end && decided_q && void_total)
  `AVR_COVER(c_rotation_set,
             !clear_i && term_ready_q && span_end && !void_total && !rotation_q && rotation_beyond)
  `AVR_COVER(c_rotation_cleared,
             !clear_i && term_ready_q && span_end && !void_total && rotation_q && !rotation_beyond)
  `AVR_COVER(c_fast_span_dead, !clear_i && term_ready_q && fast_end && rotation_q && !fast_beyond)

endmodule
