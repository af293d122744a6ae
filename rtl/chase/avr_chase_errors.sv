module avr_chase_errors
  import avr_pkg::*;
#(
    localparam int unsigned IndexWidth = $clog2(CwBits)
) (
    input  logic [    CwBits-1:0]               match_i,
    input  logic [    CwBits-1:0][RelWidth-1:0] rel_i,
    output logic                                first_valid_o,
    output logic [IndexWidth-1:0]               first_index_o,
    output rel_t                                first_rel_o,
    output logic                                second_valid_o,
    output logic [IndexWidth-1:0]               second_index_o,
    output rel_t                                second_rel_o
);

  typedef logic [IndexWidth-1:0][CwBits-1:0] index_masks_t;

  function automatic index_masks_t index_masks();
    index_masks_t masks;
    for (int k = 0; k < IndexWidth; k++) begin
      for (int b = 0; b < CwBits; b++) begin
        masks[k][b] = b[k];
      end
    end
    return masks;
  endfunction

  localparam index_masks_t IndexMasks = index_masks();

  // prefix or in log depth
  for (genvar step = 0; step <= IndexWidth; step++) begin : g_prefix
    logic [CwBits-1:0] covered;

    if (step == 0) begin : g_first
      assign covered = match_i;
    end else begin : g_next
      assign covered = g_prefix[step-1].covered | (g_prefix[step-1].covered << (1 << (step - 1)));
    end
  end

  // the locator is a quadratic, so the lowest match and the rest are the two roots
  logic [CwBits-1:0] first;
  logic [CwBits-1:0] second;

  assign first  = match_i & ~(g_prefix[IndexWidth].covered << 1);
  assign second = match_i & ~first;

  // one-hot to index and reliability
  logic [RelWidth-1:0][CwBits-1:0] rel_planes;

  always_comb begin
    for (int k = 0; k < RelWidth; k++) begin
      for (int b = 0; b < CwBits; b++) begin
        rel_planes[k][b] = rel_i[b][k];
      end
    end
  end

  for (genvar k = 0; k < IndexWidth; k++) begin : g_index_bit
    assign first_index_o[k]  = |(first & IndexMasks[k]);
    assign second_index_o[k] = |(second & IndexMasks[k]);
  end

  for (genvar k = 0; k < RelWidth; k++) begin : g_rel_bit
    assign first_rel_o[k]  = |(first & rel_planes[k]);
    assign second_rel_o[k] = |(second & rel_planes[k]);
  end

  assign first_valid_o  = |first;
  assign second_valid_o = |second;

endmodule
