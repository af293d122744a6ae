module avr_chase_match
  import avr_pkg::*;
(
    input  gf_t               syndrome1_i,
    input  gf_t               syndrome1_square_i,
    input  gf_t               determinant_i,
    output logic [CwBits-1:0] match_o
);

  // with S1 = 0 the locator has no roots to find, either no error or a failure
  logic syndrome1_nonzero;

  assign syndrome1_nonzero = |syndrome1_i;

  // S1 X^2 + S1^2 X + D = 0 at X = alpha^(159-b)
  for (genvar b = 0; b < CwBits; b++) begin : g_position
    gf_t square_term;
    gf_t linear_term;

    avr_gf_const_mult #(
        .Factor(avr_bch_pkg::PositionAlphaSquare[b])
    ) u_square_term (
        .value_i  (syndrome1_i),
        .product_o(square_term)
    );

    avr_gf_const_mult #(
        .Factor(avr_bch_pkg::PositionAlpha[b])
    ) u_linear_term (
        .value_i  (syndrome1_square_i),
        .product_o(linear_term)
    );

    assign match_o[b] = syndrome1_nonzero && ((square_term ^ linear_term) == determinant_i);
  end

endmodule
