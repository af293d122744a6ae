module avr_syn_mlsd_stage
  import avr_pkg::*;
  import avr_mlsd_pkg::*;
#(
    parameter int unsigned Pair = 11
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  shift_t                           rel_shift_i,
    input  merge_t  [States-1:0][States-1:0] merge_i,
    input  metric_t [States-1:0]             pm_i,
    input  surv_t   [States-1:0]             surv_i,
    output metric_t [States-1:0]             pm_o,
    output surv_t   [States-1:0]             surv_o
);

  // launch flops in place of the pair unit and the previous stage
  shift_t                           rel_shift_q;
  merge_t  [States-1:0][States-1:0] merge_q;
  metric_t [States-1:0]             pm_q;
  surv_t   [States-1:0]             surv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_shift_q <= '0;
      merge_q     <= '0;
      pm_q        <= '0;
      surv_q      <= '0;
    end else begin
      rel_shift_q <= rel_shift_i;
      merge_q     <= merge_i;
      pm_q        <= pm_i;
      surv_q      <= surv_i;
    end
  end

  avr_mlsd_stage #(
      .Pair(Pair)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rel_shift_i(rel_shift_q),
      .merge_i    (merge_q),
      .pm_i       (pm_q),
      .surv_i     (surv_q),
      .pm_o       (pm_o),
      .surv_o     (surv_o)
  );

endmodule
