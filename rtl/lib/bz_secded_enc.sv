// Hsiao SECDED encoder that forms the check bits of one data word.
module bz_secded_enc
  import bz_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam secded_matrix_t MATRIX = secded_matrix(DATA_W);

  // PARITY
  always_comb begin
    o_check = '0;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      if (i_data[data_bit]) o_check ^= MATRIX[data_bit][CHECK_W-1:0];
    end
  end

  // ELABORATION CHECK
  if (DATA_W < 1 || DATA_W > $bits(secded_matrix_t) / $bits(secded_column_t)) begin : gen_bad_width
    $error("bz_secded_enc: DATA_W is outside the range of secded_matrix_t");
  end

endmodule
