module avr_gf_square
  import avr_pkg::*;
(
    input  gf_t value_i,
    output gf_t square_o
);

  typedef logic [GfWidth-1:0][GfWidth-1:0] matrix_t;

  localparam gf_t Reduction = avr_bch_pkg::FieldPoly[GfWidth-1:0];

  // squaring is linear, bit i of the value contributes alpha^2i
  function automatic matrix_t square_rows();
    matrix_t rows;
    gf_t     column;
    rows   = '0;
    column = gf_t'(1);
    for (int i = 0; i < GfWidth; i++) begin
      for (int k = 0; k < GfWidth; k++) begin
        rows[k][i] = column[k];
      end
      for (int step = 0; step < 2; step++) begin
        column = {column[GfWidth-2:0], 1'b0} ^ (Reduction & {GfWidth{column[GfWidth-1]}});
      end
    end
    return rows;
  endfunction

  localparam matrix_t Rows = square_rows();

  for (genvar k = 0; k < GfWidth; k++) begin : g_bit
    assign square_o[k] = ^(value_i & Rows[k]);
  end

endmodule
