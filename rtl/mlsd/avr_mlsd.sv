`include "avr_assert.svh"

module avr_mlsd
  import avr_pkg::*;
  import avr_mlsd_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                clk_i,
    // the assertions sample the reset in their disable condition, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sample_t  [syms_per_word(BUILD)-1:0] eq_i,
    // only the expected values are read, the slicer thresholds are for the equalizer
    /* verilator lint_off UNUSEDSIGNAL */
    input  target_t                             target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [          ShiftWidth-1:0] rel_shift_i,
    output det_sym_t [syms_per_word(BUILD)-1:0] det_o
);

  localparam int unsigned Blocks = det_block_count(BUILD);
  localparam int unsigned OutStage = MlsdLatency - 1;
  localparam int unsigned ShiftStages = Pairs + 1;

  // samples, skewed by pair
  sample_t [Blocks-1:0][Pairs-1:0][1:0] sample;

  avr_mlsd_skew #(
      .BUILD(BUILD)
  ) u_skew (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .eq_i    (eq_i),
      .sample_o(sample)
  );

  // entry-cycle configuration travels with the word
  near_table_t                 expected;
  near_table_t [    Pairs-1:1] expected_q;
  near_table_t [    Pairs-1:0] expected_pipe;
  shift_t      [ShiftStages:1] shift_q;
  logic        [ OutStage-1:0] valid_q;

  always_comb begin
    for (int cur = 0; cur < States; cur++) begin
      for (int prev = 0; prev < States; prev++) begin
        expected[cur][prev] = near_expected(target_i.expected[cur][prev]);
      end
    end
  end

  assign expected_pipe = {expected_q, expected};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      shift_q <= '0;
      valid_q <= '0;
    end else begin
      expected_q <= expected_pipe[Pairs-2:0];
      shift_q <= {shift_q[ShiftStages-1:1], rel_shift_i};
      valid_q <= {valid_q[OutStage-2:0], 1'b1};
    end
  end

  // blocks
  for (genvar block = 0; block < Blocks; block++) begin : g_block
    avr_mlsd_block u_block (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .sample_i     (sample[block]),
        .expected_i   (expected_pipe),
        .merge_shift_i(shift_q[Pairs:1]),
        .stage_shift_i(shift_q[Pairs+1:2]),
        .valid_i      (valid_q[OutStage-1]),
        .det_o        (det_o[block*BlockSyms+:BlockSyms])
    );
  end

  if (MlsdLatency != Pairs + 3) begin : g_latency_check
    $error("detector pipeline does not match its latency budget");
  end

  `AVR_ASSERT_KNOWN(a_det_known, det_o)
  `AVR_ASSERT(a_invalid_word_zero, $past(!valid_q[OutStage-1]) |-> (det_o == '0))

endmodule
