`include "avr_assert.svh"

module avr_mon_fec
  import avr_pkg::*;
  import avr_mon_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  change_count_t change_count_i,
    input  logic          valid_i,
    input  logic          corrected_i,
    input  logic          uncorrectable_i,
    input  logic          clear_i,
    output fec_counts_t   counts_o
);

  // payload event of port cycle k reaches the counters at edge k+4
  localparam int unsigned EventDelay = 3;

  typedef struct packed {
    logic          valid;
    logic          corrected;
    logic          uncorrectable;
    change_count_t changes;
  } fec_event_t;

  // the decoder's count enters the output register with the flags
  change_count_t changes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changes_q <= '0;
    end else begin
      changes_q <= change_count_i;
    end
  end

  fec_event_t event_now;
  fec_event_t event_late;

  always_comb begin
    event_now.valid         = valid_i;
    event_now.corrected     = corrected_i;
    event_now.uncorrectable = uncorrectable_i;
    event_now.changes       = valid_i ? changes_q : '0;
  end

  avr_delay_line #(
      .Width($bits(fec_event_t)),
      .Depth(EventDelay)
  ) u_event_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(event_now),
      .data_o(event_late)
  );

  // live counters
  avr_mon_counter #(
      .IncWidth(1)
  ) u_codewords (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (event_late.valid),
      .count_o(counts_o.codewords)
  );

  avr_mon_counter #(
      .IncWidth(1)
  ) u_corrected (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (event_late.corrected),
      .count_o(counts_o.corrected)
  );

  avr_mon_counter #(
      .IncWidth(1)
  ) u_uncorrectable (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (event_late.uncorrectable),
      .count_o(counts_o.uncorrectable)
  );

  avr_mon_counter #(
      .IncWidth(ChangeCountWidth)
  ) u_bits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (event_late.changes),
      .count_o(counts_o.bits)
  );

  `AVR_ASSERT(a_flags_need_valid, (corrected_i || uncorrectable_i) |-> valid_i)
  `AVR_ASSERT(a_flags_exclusive, !(corrected_i && uncorrectable_i))
  `AVR_ASSERT(a_changes_mean_corrected, valid_i |-> ((changes_q != '0) == corrected_i))
  `AVR_ASSERT(a_changes_bound, changes_q <= change_count_t'(MaxChanges))

endmodule
