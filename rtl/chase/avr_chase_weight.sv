module avr_chase_weight
  import avr_pkg::*;
#(
    parameter int unsigned TestBits    = 3,
    parameter int unsigned Pattern     = 0,
    parameter int unsigned WeightWidth = 7,

    localparam int unsigned IndexWidth = $clog2(CwBits)
) (
    input  logic          [   TestBits-1:0][IndexWidth-1:0] lrb_index_i,
    input  rel_t          [   TestBits-1:0]                 lrb_rel_i,
    input  logic                                            first_valid_i,
    input  logic          [ IndexWidth-1:0]                 first_index_i,
    input  rel_t                                            first_rel_i,
    input  logic                                            second_valid_i,
    input  logic          [ IndexWidth-1:0]                 second_index_i,
    input  rel_t                                            second_rel_i,
    output logic          [WeightWidth-1:0]                 weight_o,
    output change_count_t                                   change_count_o
);

  // an error found on a flipped bit flips it back, so neither side counts
  logic [TestBits-1:0] flip_cancelled;
  logic                first_on_flip;
  logic                second_on_flip;

  always_comb begin
    first_on_flip  = 1'b0;
    second_on_flip = 1'b0;
    for (int j = 0; j < TestBits; j++) begin
      logic first_hit;
      logic second_hit;
      first_hit         = Pattern[j] && first_valid_i && (first_index_i == lrb_index_i[j]);
      second_hit        = Pattern[j] && second_valid_i && (second_index_i == lrb_index_i[j]);
      flip_cancelled[j] = first_hit || second_hit;
      first_on_flip     = first_on_flip || first_hit;
      second_on_flip    = second_on_flip || second_hit;
    end
  end

  // sum and count over the bits that differ from the hard decision
  always_comb begin
    weight_o       = '0;
    change_count_o = '0;
    for (int j = 0; j < TestBits; j++) begin
      if (Pattern[j] && !flip_cancelled[j]) begin
        weight_o += WeightWidth'(lrb_rel_i[j]);
        change_count_o += change_count_t'(1);
      end
    end
    if (first_valid_i && !first_on_flip) begin
      weight_o += WeightWidth'(first_rel_i);
      change_count_o += change_count_t'(1);
    end
    if (second_valid_i && !second_on_flip) begin
      weight_o += WeightWidth'(second_rel_i);
      change_count_o += change_count_t'(1);
    end
  end

endmodule
