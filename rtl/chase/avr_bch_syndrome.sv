module avr_bch_syndrome
  import avr_pkg::*;
#(
    parameter int unsigned FirstBit = 0,
    parameter int unsigned NumBits  = CwBits
) (
    input  logic [NumBits-1:0] bits_i,
    output gf_t                syndrome1_o,
    output gf_t                syndrome3_o
);

  typedef logic [GfWidth-1:0][NumBits-1:0] mask_t;

  // bit k of a syndrome is the parity of the received bits whose contribution has bit k set
  function automatic mask_t contribution_masks(input logic cube);
    mask_t masks;
    gf_t   value;
    masks = '0;
    for (int b = 0; b < NumBits; b++) begin
      value = cube ? avr_bch_pkg::PositionAlphaCube[FirstBit+b]
                   : avr_bch_pkg::PositionAlpha[FirstBit+b];
      for (int k = 0; k < GfWidth; k++) begin
        masks[k][b] = value[k];
      end
    end
    return masks;
  endfunction

  localparam mask_t Syndrome1Masks = contribution_masks(1'b0);
  localparam mask_t Syndrome3Masks = contribution_masks(1'b1);

  for (genvar k = 0; k < GfWidth; k++) begin : g_bit
    assign syndrome1_o[k] = ^(bits_i & Syndrome1Masks[k]);
    assign syndrome3_o[k] = ^(bits_i & Syndrome3Masks[k]);
  end

  if (NumBits == 0 || FirstBit + NumBits > CwBits) begin : g_range_check
    $error("syndrome span outside the codeword");
  end

endmodule
