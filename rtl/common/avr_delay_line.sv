`include "avr_assert.svh"

module avr_delay_line #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (Depth == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_regs
    logic [Depth-1:0][Width-1:0] stage_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= data_i;
        for (int i = 1; i < Depth; i++) begin
          stage_q[i] <= stage_q[i-1];
        end
      end
    end

    assign data_o = stage_q[Depth-1];

    // every word moves one stage per cycle, so it leaves Depth cycles after it entered
    `AVR_ASSERT(a_word_enters, $past(rst_ni) |-> stage_q[0] == $past(data_i))
    for (genvar stage = 1; stage < Depth; stage++) begin : g_stage_check
      `AVR_ASSERT(a_word_moves, $past(rst_ni) |-> stage_q[stage] == $past(stage_q[stage-1]))
    end
  end

endmodule
