`include "avr_assert.svh"

module avr_mon_disagree
  import avr_pkg::*;
  import avr_mon_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // only the decided levels are compared, the error positions and reliabilities are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_t   [syms_per_word(BUILD)-1:0] slice_i,
    input  det_sym_t [syms_per_word(BUILD)-1:0] det_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                clear_i,
    output count_t                              disagree_o,
    output count_t                              compared_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned SumWidth = $clog2(Syms + 1);
  localparam int unsigned SliceDelay = slice_delay(BUILD);
  localparam int unsigned CompareStart = compare_start(BUILD);
  localparam int unsigned StartWidth = $clog2(CompareStart + 1);

  // slicer decisions delayed to the detector word
  pam4_t [Syms-1:0] slice_dec;
  pam4_t [Syms-1:0] slice_late;
  pam4_t [SliceShift-1:0] tail_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      slice_dec[i] = slice_i[i].dec;
    end
  end

  avr_delay_line #(
      .Width($bits(slice_dec)),
      .Depth(SliceDelay)
  ) u_slice_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(slice_dec),
      .data_o(slice_late)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= slice_late[Syms-1-:SliceShift];
    end
  end

  // detector words before the first one of taken ADC words are skipped
  logic [StartWidth-1:0] start_q;
  logic                  compare;

  assign compare = (start_q == StartWidth'(CompareStart));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (!compare) begin
      start_q <= start_q + 1'b1;
    end
  end

  // stage 1: both words of the same symbols
  pam4_t [Syms-1:0] det_q;
  pam4_t [Syms-1:0] slice_q;
  logic             compare_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_q     <= '0;
      slice_q   <= '0;
      compare_q <= 1'b0;
    end else begin
      for (int i = 0; i < Syms; i++) begin
        det_q[i] <= det_i[i].sym;
      end
      slice_q   <= {slice_late[Syms-SliceShift-1:0], tail_q};
      compare_q <= compare;
    end
  end

  // stages 2 and 3: popcount of the differing positions
  logic [Syms-1:0] differ;
  logic [SumWidth-1:0] differ_count;
  logic compared_late;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      differ[i] = compare_q && (det_q[i] != slice_q[i]);
    end
  end

  avr_mon_popcount #(
      .Width(Syms)
  ) u_popcount (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (differ),
      .count_o(differ_count)
  );

  avr_delay_line #(
      .Width(1),
      .Depth(PopcountLatency)
  ) u_compare_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(compare_q),
      .data_o(compared_late)
  );

  // live counters
  avr_mon_counter #(
      .IncWidth(SumWidth)
  ) u_disagree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (differ_count),
      .count_o(disagree_o)
  );

  avr_mon_counter #(
      .IncWidth(SumWidth)
  ) u_compared (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .inc_i  (compared_late ? SumWidth'(Syms) : '0),
      .count_o(compared_o)
  );

  `AVR_ASSERT(a_differ_needs_compare, !compare_q |-> (differ == '0))
  `AVR_ASSERT(a_compare_stays, compare |=> compare)
  `AVR_COVER(c_disagreement, differ != '0)

endmodule
