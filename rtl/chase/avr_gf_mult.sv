module avr_gf_mult
  import avr_pkg::*;
(
    input  gf_t multiplicand_i,
    input  gf_t multiplier_i,
    output gf_t product_o
);

  localparam gf_t Reduction = avr_bch_pkg::FieldPoly[GfWidth-1:0];

  function automatic gf_t times_alpha(input gf_t value);
    return {value[GfWidth-2:0], 1'b0} ^ (Reduction & {GfWidth{value[GfWidth-1]}});
  endfunction

  // sum of multiplicand times alpha^i over the multiplier bits
  always_comb begin
    gf_t partial;
    partial   = multiplicand_i;
    product_o = '0;
    for (int i = 0; i < GfWidth; i++) begin
      product_o ^= partial & {GfWidth{multiplier_i[i]}};
      partial = times_alpha(partial);
    end
  end

  if (avr_bch_pkg::FieldPoly[GfWidth] != 1'b1) begin : g_poly_check
    $error("field polynomial is not of degree GfWidth");
  end

endmodule
