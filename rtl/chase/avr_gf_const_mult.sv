module avr_gf_const_mult
  import avr_pkg::*;
#(
    parameter gf_t Factor = gf_t'(1)
) (
    input  gf_t value_i,
    output gf_t product_o
);

  typedef logic [GfWidth-1:0][GfWidth-1:0] matrix_t;

  localparam gf_t Reduction = avr_bch_pkg::FieldPoly[GfWidth-1:0];

  // row k selects the value bits that reach product bit k
  function automatic matrix_t product_rows();
    matrix_t rows;
    gf_t     column;
    rows   = '0;
    column = Factor;
    for (int i = 0; i < GfWidth; i++) begin
      for (int k = 0; k < GfWidth; k++) begin
        rows[k][i] = column[k];
      end
      column = {column[GfWidth-2:0], 1'b0} ^ (Reduction & {GfWidth{column[GfWidth-1]}});
    end
    return rows;
  endfunction

  localparam matrix_t Rows = product_rows();

  for (genvar k = 0; k < GfWidth; k++) begin : g_bit
    assign product_o[k] = ^(value_i & Rows[k]);
  end

endmodule
