// Hsiao SECDED decoder that corrects one inverted bit and flags two.
module bz_secded_dec
  import bz_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic [CHECK_W-1:0] o_syndrome,
    output logic               o_corrected,
    output logic               o_uncorrectable
);

  localparam secded_matrix_t MATRIX = secded_matrix(DATA_W);

  logic [CHECK_W-1:0] data_check;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_hit;  // syndrome equals the column of a data bit
  logic               check_hit;  // syndrome has weight one

  // SYNDROME
  bz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_parity (
      .i_data (i_data),
      .o_check(data_check)
  );

  assign syndrome = data_check ^ i_check;

  // COLUMN MATCH
  always_comb begin
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      data_hit[data_bit] = syndrome == MATRIX[data_bit][CHECK_W-1:0];
    end
  end

  // Written out, because read_slang in Yosys does not take $onehot.
  assign check_hit = |syndrome && (syndrome & (syndrome - 1'b1)) == '0;

  // OUTPUTS
  // A nonzero syndrome that matches no column is uncorrectable, odd weights
  // included, which a decoder using only the syndrome's parity would take as
  // corrected.
  assign o_data = i_data ^ data_hit;
  assign o_syndrome = syndrome;
  assign o_corrected = |data_hit || check_hit;
  assign o_uncorrectable = |syndrome && !o_corrected;

endmodule
