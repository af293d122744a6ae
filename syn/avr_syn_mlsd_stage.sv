module avr_syn_mlsd_stage
  import avr_pkg::*;
  import avr_mlsd_pkg::*;
#(
    parameter int unsigned Pair = 11
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  shift_t               rel_shift_i,
    input  merge_t               merge_i    [States][   States],
    input  metric_t [States-1:0] pm_i,
    input  pam4_t                sym_i      [States][BlockSyms],
    input  rel_t                 rel_i      [States][BlockSyms][2],
    output metric_t [States-1:0] pm_o,
    output pam4_t                sym_o      [States][BlockSyms],
    output rel_t                 rel_o      [States][BlockSyms][2]
);

  // launch flops in place of the pair unit and the previous stage
  shift_t               rel_shift_q;
  merge_t               merge_q     [States][   States];
  metric_t [States-1:0] pm_q;
  pam4_t                sym_q       [States][BlockSyms];
  rel_t                 rel_q       [States][BlockSyms] [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_shift_q <= '0;
      merge_q     <= '{default: '0};
      pm_q        <= '0;
      sym_q       <= '{default: '0};
      rel_q       <= '{default: '0};
    end else begin
      rel_shift_q <= rel_shift_i;
      merge_q     <= merge_i;
      pm_q        <= pm_i;
      sym_q       <= sym_i;
      rel_q       <= rel_i;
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
      .sym_i      (sym_q),
      .rel_i      (rel_q),
      .pm_o       (pm_o),
      .sym_o      (sym_o),
      .rel_o      (rel_o)
  );

endmodule
