// =============================================================================
// dtm_secded_dec.sv : Hsiao SECDED (72,64) decoder and corrector
// =============================================================================

module dtm_secded_dec #(
    localparam int unsigned DataW  = 64,
    localparam int unsigned CheckW = 8,
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input  logic [ CodeW-1:0] code,
    output logic [ DataW-1:0] data,
    output logic [CheckW-1:0] syndrome,
    output logic              sbe,
    output logic              dbe
);

  // Code word is {check, data}

  // ---------------------------------------------------------------------------
  // Data columns of the parity-check matrix
  // ---------------------------------------------------------------------------

  function automatic logic [DataW-1:0][CheckW-1:0] data_columns();
    logic [DataW-1:0][CheckW-1:0] columns;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      columns[bit_index] = dtm_pkg::secded_column(bit_index);
    end
    return columns;
  endfunction

  localparam logic [DataW-1:0][CheckW-1:0] Column = data_columns();

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------

  logic [CheckW-1:0] recomputed;

  dtm_secded_enc u_enc (
      .data (code[DataW-1:0]),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ code[CodeW-1:DataW];

  // ---------------------------------------------------------------------------
  // Correction and classification
  // ---------------------------------------------------------------------------

  logic [DataW-1:0] flip;
  logic             check_hit;
  logic             odd_weight;

`ifdef VERILATOR
  // Simulation looks the flipped bit up by syndrome instead of comparing the
  // syndrome with all 64 columns, which was the largest part of the
  // full-build simulation after the enqueue match. Synthesis reads the
  // compares. Both forms are proven equal by make sim-forms.
  typedef logic [DataW-1:0] flip_table_t[2**CheckW];

  function automatic flip_table_t flip_table();
    flip_table_t             table_rows;
    logic        [DataW-1:0] row;
    for (int unsigned value = 0; value < 2 ** CheckW; value++) begin
      for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
        row[bit_index] = (CheckW'(value) == Column[bit_index]);
      end
      table_rows[value] = row;
    end
    return table_rows;
  endfunction

  localparam flip_table_t FlipOf = flip_table();

  assign flip = FlipOf[syndrome];
`else
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      flip[bit_index] = (syndrome == Column[bit_index]);
    end
  end
`endif

  assign check_hit  = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign odd_weight = ^syndrome;
  assign data       = code[DataW-1:0] ^ flip;
  assign sbe        = (flip != '0) || check_hit;

  // Odd syndromes that match no column (weight 7, unused weight 3 and 5) come
  // from three or more flipped bits and are reported as uncorrectable.
  assign dbe        = (syndrome != '0) && !sbe;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  always_comb begin
    a_flip_onehot :
    assert ($onehot0(flip))
    else $error("syndrome matches two data columns");
    a_sbe_odd :
    assert (!sbe || odd_weight)
    else $error("correctable syndrome with even weight");
  end
`endif

endmodule
