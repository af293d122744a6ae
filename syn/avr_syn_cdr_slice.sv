module avr_syn_cdr_slice
  import avr_pkg::*;
#(
    parameter build_e      BUILD = BUILD_LARGE,
    parameter int unsigned Kept  = 20
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    dp_rst_ni,
    input  logic                    enable_i,
    input  logic                    restart_i,
    input  logic                    eye_arm_i,
    input  logic                    settle_i,
    input  logic                    step_up_i,
    input  logic                    step_down_i,
    input  slice_t       [Kept-1:0] slice_i,
    input  slice_error_t [Kept-1:0] error_i,
    input  sample_t      [Kept-1:0] eye_sample_i,
    input  target_t                 target_i,
    input  reg_req_t                reg_req_i,
    output reg_rsp_t                reg_rsp_o,
    output code_t                   code_o,
    output logic                    loop_closed_o,
    output logic                    phase_lock_o,
    output logic                    eye_lock_o
);

  localparam int unsigned Syms = syms_per_word(BUILD);

  // Symbol k of the word carries kept symbol k mod Kept, so synthesis merges the
  // repeated per-symbol logic and the repeated subtrees of the sums. Kept must not
  // be a power of two, or the two halves of a tree node would be the same signal
  // and the adder would fold.
  slice_t       [Syms-1:0] slice;
  slice_error_t [Syms-1:0] error;
  sample_t      [Syms-1:0] eye_sample;

  always_comb begin
    for (int k = 0; k < Syms; k++) begin
      slice[k]      = slice_i[k%Kept];
      error[k]      = error_i[k%Kept];
      eye_sample[k] = eye_sample_i[k%Kept];
    end
  end

  avr_cdr #(
      .BUILD(BUILD)
  ) u_cdr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dp_rst_ni    (dp_rst_ni),
      .enable_i     (enable_i),
      .restart_i    (restart_i),
      .eye_arm_i    (eye_arm_i),
      .settle_i     (settle_i),
      .step_up_i    (step_up_i),
      .step_down_i  (step_down_i),
      .slice_i      (slice),
      .error_i      (error),
      .eye_sample_i (eye_sample),
      .target_i     (target_i),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .code_o       (code_o),
      .loop_closed_o(loop_closed_o),
      .phase_lock_o (phase_lock_o),
      .eye_lock_o   (eye_lock_o)
  );

  if ((Kept & (Kept - 1)) == 0 || Kept > Syms) begin : g_kept_check
    $error("Kept must be at most the word and not a power of two");
  end

endmodule
