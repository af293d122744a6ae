module avr_chase_lrb_merge #(
    parameter int unsigned Depth     = 3,
    parameter int unsigned RelBits   = 5,
    parameter int unsigned IndexBits = 8
) (
    input  logic [Depth-1:0][  RelBits-1:0] left_rel_i,
    input  logic [Depth-1:0][IndexBits-1:0] left_index_i,
    input  logic [Depth-1:0][  RelBits-1:0] right_rel_i,
    input  logic [Depth-1:0][IndexBits-1:0] right_index_i,
    output logic [Depth-1:0][  RelBits-1:0] rel_o,
    output logic [Depth-1:0][IndexBits-1:0] index_o
);

  localparam int unsigned RankBits = $clog2(2 * Depth);

  // both lists are sorted and every left index is below every right index, so a
  // left entry goes first among equal reliabilities
  logic [Depth-1:0][RankBits-1:0] left_rank;
  logic [Depth-1:0][RankBits-1:0] right_rank;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      left_rank[i] = RankBits'(i);
      for (int j = 0; j < Depth; j++) begin
        left_rank[i] += RankBits'(right_rel_i[j] < left_rel_i[i]);
      end
    end

    for (int j = 0; j < Depth; j++) begin
      right_rank[j] = RankBits'(j);
      for (int i = 0; i < Depth; i++) begin
        right_rank[j] += RankBits'(left_rel_i[i] <= right_rel_i[j]);
      end
    end
  end

  // keep ranks 0 to Depth-1
  always_comb begin
    rel_o   = '0;
    index_o = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      for (int i = 0; i < Depth; i++) begin
        if (left_rank[i] == RankBits'(slot)) begin
          rel_o[slot] |= left_rel_i[i];
          index_o[slot] |= left_index_i[i];
        end
      end
      for (int j = 0; j < Depth; j++) begin
        if (right_rank[j] == RankBits'(slot)) begin
          rel_o[slot] |= right_rel_i[j];
          index_o[slot] |= right_index_i[j];
        end
      end
    end
  end

endmodule
