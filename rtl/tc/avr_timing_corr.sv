`include "avr_assert.svh"

module avr_timing_corr
  import avr_pkg::*;
  import avr_tc_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    dp_rst_ni,
    input  sample_t      [syms_per_word(BUILD)-1:0] eq_i,
    // only the decisions of the slicer word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slice_t       [syms_per_word(BUILD)-1:0] slice_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slice_error_t [syms_per_word(BUILD)-1:0] error_i,
    input  reg_req_t                                reg_req_i,
    output reg_rsp_t                                reg_rsp_o,
    output sample_t      [syms_per_word(BUILD)-1:0] eq_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);
  localparam int unsigned Blocks = Syms / BlockSyms;
  localparam int unsigned Stages = TimingCorrLatency - 1;
  localparam int unsigned SumWidth = TauWidth + ScaledWidth;
  localparam int unsigned OutWidth = SumWidth + 1;
  localparam int signed SampleMax = 2 ** (SampleWidth - 1) - 1;
  localparam int signed SampleMin = -(2 ** (SampleWidth - 1));

  // registers
  tc_cfg_t cfg;

  avr_tc_regs u_regs (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_o (reg_rsp_o),
      .cfg_o (cfg)
  );

  // sample words in flight, stage s holds the word that entered s+1 cycles ago
  sample_t [Stages-1:0][Syms-1:0] eq_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      eq_q <= '0;
    end else begin
      eq_q[0] <= eq_i;
      for (int s = 1; s < Stages; s++) begin
        eq_q[s] <= eq_q[s-1];
      end
    end
  end

  // derivative and gain
  scaled_t [Syms-1:0] scaled;
  scaled_t [Syms-1:0] scaled_q;

  avr_tc_slope #(
      .Syms(Syms)
  ) u_slope (
      .clk_i   (clk_i),
      .rst_ni  (dp_rst_ni),
      .prev_i  (eq_q[1]),
      .cur_i   (eq_q[0]),
      .next_i  (eq_i),
      .gain_i  (cfg.gain),
      .scaled_o(scaled)
  );

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      scaled_q <= '0;
    end else begin
      scaled_q <= scaled;
    end
  end

  // block phase from the slicer error
  pam4_t [  Syms-1:0] dec_q;
  tau_t  [Blocks-1:0] tau;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      dec_q <= '0;
    end else begin
      for (int i = 0; i < Syms; i++) begin
        dec_q[i] <= slice_i[i].dec;
      end
    end
  end

  avr_tc_phase #(
      .BUILD(BUILD)
  ) u_phase (
      .clk_i  (clk_i),
      .rst_ni (dp_rst_ni),
      .dec_i  (dec_q),
      .error_i(error_i),
      .tau_o  (tau)
  );

  // The enable is delayed to the word that the gain of the same cycle reached, so one
  // write of TC_CFG changes both fields from the same word on.
  logic [1:0] enable_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      enable_q <= '0;
    end else begin
      enable_q <= {enable_q[0], cfg.enable};
    end
  end

  // first-order correction
  sample_t [Syms-1:0] out_d;
  sample_t [Syms-1:0] out_q;

  always_comb begin
    for (int i = 0; i < Syms; i++) begin
      logic signed [SumWidth-1:0] product;
      logic signed [OutWidth-1:0] corrected;

      product = SumWidth'(tau[i/BlockSyms]) * SumWidth'(scaled_q[i]);
      corrected = OutWidth'(eq_q[Stages-1][i])
          + ((OutWidth'(product) + OutWidth'(2 ** (CorrShift - 1))) >>> CorrShift);
      if (!enable_q[1]) begin
        out_d[i] = eq_q[Stages-1][i];
      end else if (corrected > OutWidth'(SampleMax)) begin
        out_d[i] = sample_t'(SampleMax);
      end else if (corrected < OutWidth'(SampleMin)) begin
        out_d[i] = sample_t'(SampleMin);
      end else begin
        out_d[i] = sample_t'(corrected);
      end
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_d;
    end
  end

  assign eq_o = out_q;

  `AVR_ASSERT_KNOWN(a_eq_known, eq_o, clk_i, dp_rst_ni)
`ifndef SYNTHESIS
  // the bypass check looks back over the whole pipeline, so it waits until every stage holds
  // a word taken after the data-path reset
  logic filled;

  avr_delay_line #(
      .Width(1),
      .Depth(TimingCorrLatency)
  ) u_filled (
      .clk_i (clk_i),
      .rst_ni(dp_rst_ni),
      .data_i(1'b1),
      .data_o(filled)
  );

  `AVR_ASSERT(a_bypass_exact, filled && !$past(enable_q[1]) |-> (eq_o == $past(eq_i,
                                                                               TimingCorrLatency)),
              clk_i, dp_rst_ni)
`endif

endmodule
