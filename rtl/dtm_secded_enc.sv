// =============================================================================
// dtm_secded_enc.sv : Hsiao SECDED (72,64) check-bit encoder
// =============================================================================

module dtm_secded_enc #(
    localparam int unsigned DataW  = 64,
    localparam int unsigned CheckW = 8
) (
    input  logic [ DataW-1:0] data,
    output logic [CheckW-1:0] check
);

  // ---------------------------------------------------------------------------
  // Parity-check matrix
  // ---------------------------------------------------------------------------
  // Hsiao code. Data bits 0 to 55 take the 56 weight-3 columns in increasing
  // order, data bits 56 to 63 take 8'h1F rotated left by 0 to 7, and check bit
  // i has column 1 << i. Every check bit then covers 26 data bits. The decoder
  // takes its columns from the same package function.

  function automatic logic [CheckW-1:0][DataW-1:0] row_masks();
    logic [CheckW-1:0][DataW-1:0] masks;
    logic [CheckW-1:0]            vector;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      vector = dtm_pkg::secded_column(bit_index);
      for (int unsigned row = 0; row < CheckW; row++) begin
        masks[row][bit_index] = vector[row];
      end
    end
    return masks;
  endfunction

  localparam logic [CheckW-1:0][DataW-1:0] RowMask = row_masks();

  // ---------------------------------------------------------------------------
  // Check bits
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int unsigned row = 0; row < CheckW; row++) begin
      check[row] = ^(data & RowMask[row]);
    end
  end

endmodule
