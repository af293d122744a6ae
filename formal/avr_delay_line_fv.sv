module avr_delay_line_fv #(
    parameter int unsigned Width = 3,
    parameter int unsigned Depth = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] data_i,
    input logic             tag_i
);

  logic [Width-1:0] data_o;

  avr_delay_line #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(data_i),
      .data_o(data_o)
  );

`ifdef FORMAL
  localparam int unsigned AgeWidth = $clog2(Depth + 2) + 1;
  localparam logic [AgeWidth-1:0] Done = AgeWidth'(Depth + 1);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // one word, picked by the solver, is followed through the line
  logic [   Width-1:0] tag_q;
  logic [AgeWidth-1:0] age_q;
  logic                tagged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q    <= '0;
      age_q    <= '0;
      tagged_q <= 1'b0;
    end else if (!tagged_q) begin
      if (tag_i) begin
        tag_q    <= data_i;
        age_q    <= AgeWidth'(1);
        tagged_q <= 1'b1;
      end
    end else if (age_q != Done) begin
      age_q <= age_q + 1'b1;
    end
  end

  // cycles since the reset, saturating
  logic [AgeWidth-1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (filled_q != Done) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  // the tagged word leaves exactly Depth cycles after it entered
  always_comb begin
    if (rst_ni && (Depth == 0) && tag_i && !tagged_q) begin
      f_word_in_place : assert (data_o == data_i);
    end
    if (rst_ni && (Depth != 0) && tagged_q && (age_q == AgeWidth'(Depth))) begin
      f_word_in_order : assert (data_o == tag_q);
    end
    if (rst_ni && (filled_q < AgeWidth'(Depth))) begin
      f_reset_words : assert (data_o == '0);
    end
  end

  always_comb begin
    c_word_out : cover (rst_ni && tagged_q && (age_q == AgeWidth'(Depth)) && (tag_q != '0));
  end
`endif

endmodule
