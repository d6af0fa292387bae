// Formal harness of the SECDED codec on one codeword with up to two inverted positions.
module bz_secded_formal
  import bz_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = secded_check_width(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W,
    localparam int POS_W   = $clog2(CODE_W)
) (
    input logic [DATA_W-1:0] i_data,
    input logic [POS_W-1:0] i_first,  // inverted positions, data bits first
    input logic [POS_W-1:0] i_second,
    input logic [CODE_W-1:0] i_received,  // any word, decoded on its own
    input logic [POS_W-1:0] i_probe  // position inverted to look for a codeword
);

  // ENCODE
  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] codeword;

  bz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check)
  );

  assign codeword = {check, i_data};

  // INVERSIONS
  logic [CODE_W-1:0] first_mask;
  logic [CODE_W-1:0] second_mask;
  logic [CODE_W-1:0] single_word;
  logic [CODE_W-1:0] double_word;

  assign first_mask  = CODE_W'(1) << i_first;
  assign second_mask = CODE_W'(1) << i_second;
  assign single_word = codeword ^ first_mask;
  assign double_word = codeword ^ first_mask ^ second_mask;

  // DECODE
  logic [ DATA_W-1:0] clean_data;
  logic [CHECK_W-1:0] clean_syndrome;
  logic               clean_corrected;
  logic               clean_uncorrectable;
  logic [ DATA_W-1:0] single_data;
  logic [CHECK_W-1:0] single_syndrome;
  logic               single_corrected;
  logic               single_uncorrectable;
  logic [ DATA_W-1:0] double_data;
  logic [CHECK_W-1:0] double_syndrome;
  logic               double_corrected;
  logic               double_uncorrectable;

  bz_secded_dec #(
      .DATA_W(DATA_W)
  ) u_clean (
      .i_data         (codeword[DATA_W-1:0]),
      .i_check        (codeword[CODE_W-1:DATA_W]),
      .o_data         (clean_data),
      .o_syndrome     (clean_syndrome),
      .o_corrected    (clean_corrected),
      .o_uncorrectable(clean_uncorrectable)
  );

  bz_secded_dec #(
      .DATA_W(DATA_W)
  ) u_single (
      .i_data         (single_word[DATA_W-1:0]),
      .i_check        (single_word[CODE_W-1:DATA_W]),
      .o_data         (single_data),
      .o_syndrome     (single_syndrome),
      .o_corrected    (single_corrected),
      .o_uncorrectable(single_uncorrectable)
  );

  bz_secded_dec #(
      .DATA_W(DATA_W)
  ) u_double (
      .i_data         (double_word[DATA_W-1:0]),
      .i_check        (double_word[CODE_W-1:DATA_W]),
      .o_data         (double_data),
      .o_syndrome     (double_syndrome),
      .o_corrected    (double_corrected),
      .o_uncorrectable(double_uncorrectable)
  );

  // ANY RECEIVED WORD
  // The received word is judged against the encoder's code alone: clean
  // means a codeword, corrected means a codeword at distance one with that
  // codeword's data, and uncorrectable means no codeword within distance
  // one, which the free probe position checks for every neighbour.
  logic [ DATA_W-1:0] any_data;
  logic [CHECK_W-1:0] any_syndrome;
  logic               any_corrected;
  logic               any_uncorrectable;
  logic [CHECK_W-1:0] received_check;
  logic [CHECK_W-1:0] repaired_check;
  logic [CHECK_W-1:0] probe_check;
  logic [ CODE_W-1:0] repair;
  logic [ CODE_W-1:0] probe_word;

  bz_secded_dec #(
      .DATA_W(DATA_W)
  ) u_any (
      .i_data         (i_received[DATA_W-1:0]),
      .i_check        (i_received[CODE_W-1:DATA_W]),
      .o_data         (any_data),
      .o_syndrome     (any_syndrome),
      .o_corrected    (any_corrected),
      .o_uncorrectable(any_uncorrectable)
  );

  bz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_received_enc (
      .i_data (i_received[DATA_W-1:0]),
      .o_check(received_check)
  );

  bz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_repaired_enc (
      .i_data (any_data),
      .o_check(repaired_check)
  );

  bz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_probe_enc (
      .i_data (probe_word[DATA_W-1:0]),
      .o_check(probe_check)
  );

  assign repair = {repaired_check, any_data} ^ i_received;
  assign probe_word = i_received ^ (CODE_W'(1) << i_probe);

  logic unused_double;

  assign unused_double = ^{double_data, double_syndrome};

  // FORMAL PROPERTIES
  logic first_in_data;
  logic second_in_data;

  assign first_in_data  = 32'(i_first) < DATA_W;
  assign second_in_data = 32'(i_second) < DATA_W;

  always_comb begin
    assume (32'(i_first) < CODE_W);
    assume (32'(i_second) < CODE_W);
    assume (i_first != i_second);
    assume (32'(i_probe) < CODE_W);

    assert (clean_data == i_data);
    assert (clean_syndrome == '0);
    assert (!clean_corrected);
    assert (!clean_uncorrectable);

    assert (single_data == i_data);
    assert (single_corrected);
    assert (!single_uncorrectable);

    assert (double_uncorrectable);
    assert (!double_corrected);

    assert (!(any_corrected && any_uncorrectable));
    if (!any_corrected && !any_uncorrectable) begin
      assert (received_check == i_received[CODE_W-1:DATA_W]);
      assert (any_data == i_received[DATA_W-1:0]);
      assert (any_syndrome == '0);
    end
    if (any_corrected) begin
      assert (repair != '0 && (repair & (repair - 1'b1)) == '0);
    end
    if (any_uncorrectable) begin
      assert (received_check != i_received[CODE_W-1:DATA_W]);
      assert (probe_check != probe_word[CODE_W-1:DATA_W]);
    end

    cover (single_corrected && first_in_data);
    cover (single_corrected && !first_in_data);
    cover (double_uncorrectable && first_in_data && second_in_data);
    cover (double_uncorrectable && first_in_data && !second_in_data);
    cover (double_uncorrectable && !first_in_data && !second_in_data);
    cover (any_uncorrectable && ^any_syndrome);  // odd syndrome that is no column
  end

endmodule
