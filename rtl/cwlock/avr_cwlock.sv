`include "avr_assert.svh"

module avr_cwlock
  import avr_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  bit_pair_t  [syms_per_word(BUILD)-1:0] bits_i,
    input  dec_cfg_t                              cfg_i,
    input  logic                                  chase_mode_i,
    input  dec_flags_t [   lane_count(BUILD)-1:0] result_i,
    output codeword_t  [   lane_count(BUILD)-1:0] cw_o,
    output offset_t                               pair_offset_o,
    output logic                                  locked_o,
    output epoch_t                                epoch_o,
    output cw_status_t                            status_o
);

  localparam int unsigned Lanes = lane_count(BUILD);
  localparam int unsigned BitsLatency = det_latency(BUILD) + DemapLatency;

  // word parity, used by the small build
  logic cycle_odd_q;
  logic word_parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_odd_q <= 1'b0;
    end else begin
      cycle_odd_q <= !cycle_odd_q;
    end
  end

  // The aligner and hunt slots are written for an even delay from the ADC word to
  // bits_i, so the parity is inverted when that delay is odd.
  assign word_parity = cycle_odd_q ^ BitsLatency[0];

  // lock state machine
  logic    launch;
  offset_t candidate;
  logic    zero;
  offset_t tested_offset;
  offset_t offset;
  epoch_t  epoch;
  logic    moved;

  avr_cwlock_fsm #(
      .BUILD(BUILD)
  ) u_fsm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hunt_enable_i  (cfg_i.hunt_enable),
      .hunt_restart_i (cfg_i.hunt_restart),
      .cycle_odd_i    (word_parity),
      .zero_i         (zero),
      .tested_offset_i(tested_offset),
      .result_i       (result_i),
      .launch_o       (launch),
      .candidate_o    (candidate),
      .offset_o       (offset),
      .epoch_o        (epoch),
      .moved_o        (moved),
      .locked_o       (locked_o),
      .status_o       (status_o)
  );

  // hunt
  avr_cwlock_hunt #(
      .BUILD(BUILD)
  ) u_hunt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bits_i         (bits_i),
      .launch_i       (launch),
      .candidate_i    (candidate),
      .zero_o         (zero),
      .tested_offset_o(tested_offset)
  );

  // pair aligner
  avr_cwlock_align #(
      .BUILD(BUILD)
  ) u_align (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bits_i      (bits_i),
      .offset_i    (offset),
      .epoch_i     (epoch),
      .moved_i     (moved),
      .chase_mode_i(chase_mode_i),
      .cycle_odd_i (word_parity),
      .cw_o        (cw_o)
  );

  assign pair_offset_o = offset;
  assign epoch_o       = epoch;

`ifndef SYNTHESIS
  // A result may match the current epoch only if its codeword left the aligner
  // in that epoch with no move since. The flags follow each codeword through
  // the decoder latency.
  logic [       Lanes-1:0]            sent_current;
  logic [ChaseLatency-1:0][Lanes-1:0] current_q;
  logic [ChaseLatency-1:0][Lanes-1:0] sent_valid_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      sent_current[lane] = cw_o[lane].valid && (cw_o[lane].epoch == epoch);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q    <= '0;
      sent_valid_q <= '0;
    end else begin
      current_q[0] <= sent_current;
      for (int lane = 0; lane < Lanes; lane++) begin
        sent_valid_q[0][lane] <= cw_o[lane].valid;
      end
      for (int k = 1; k < ChaseLatency; k++) begin
        current_q[k]    <= current_q[k-1] & {Lanes{!moved}};
        sent_valid_q[k] <= sent_valid_q[k-1];
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_epoch_check
    `AVR_ASSERT(a_epoch_no_alias,
                result_i[lane].valid && (result_i[lane].epoch == epoch)
                                  |-> current_q[ChaseLatency-1][lane] && !moved)
    `AVR_ASSERT(a_result_timing, result_i[lane].valid == sent_valid_q[ChaseLatency-1][lane])
  end
`endif

  `AVR_ASSERT_KNOWN(a_cfg_known, {cfg_i.hunt_enable, cfg_i.hunt_restart, chase_mode_i})
  `AVR_ASSERT_KNOWN(a_status_known, {status_o, locked_o})
  `AVR_ASSERT(a_locked_status, locked_o == (status_o.state == CW_LOCKED))

endmodule
