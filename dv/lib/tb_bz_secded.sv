// Exhaustive single and double inversions of bz_secded codewords against the bench's own Hsiao matrix.
`include "bz_tb_util.svh"

module tb_bz_secded #(
    parameter int DATA_W  = 64,
    parameter int CHECK_W = 8    // Hsiao's count for DATA_W, given by the test line
);

  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int RANDOM_WORDS = 16;
  localparam int TRIPLES_PER_WORD = 48;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_in_data;
  logic [CHECK_W-1:0] dec_in_check;
  logic [ DATA_W-1:0] dec_data;
  logic [CHECK_W-1:0] dec_syndrome;
  logic               dec_corrected;
  logic               dec_uncorrectable;

  bz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (enc_data),
      .o_check(enc_check)
  );

  bz_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data         (dec_in_data),
      .i_check        (dec_in_check),
      .o_data         (dec_data),
      .o_syndrome     (dec_syndrome),
      .o_corrected    (dec_corrected),
      .o_uncorrectable(dec_uncorrectable)
  );

  // REFERENCE MATRIX
  // Built from the rule of the package comment with the bench's own code:
  // candidates sorted by weight and value, and each data bit takes the first
  // candidate of the lowest weight left whose rows are least loaded.
  int                 errors;
  logic [CHECK_W-1:0] column  [ CODE_W];  // by codeword position, data bits first
  int                 row_load[CHECK_W];

  function automatic int ones(int unsigned value);
    int count = 0;
    for (int unsigned rest = value; rest != 0; rest >>= 1) count += int'(rest & 1);
    return count;
  endfunction

  function automatic int model_check_width(int data_w);
    int total = 0;
    for (int check_w = 1; check_w < 16; check_w++) begin
      total = 0;
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if (ones(value) >= 3 && ones(value) % 2 == 1) total++;
      end
      if (total >= data_w) return check_w;
    end
    return -1;
  endfunction

  task automatic build_matrix();
    int unsigned candidates[$];
    int pick;
    int pick_load;
    int load;

    for (int weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CHECK_W); value++) begin
        if (ones(value) == weight) candidates.push_back(value);
      end
    end

    foreach (row_load[row]) row_load[row] = 0;
    for (int position = 0; position < DATA_W; position++) begin
      pick = -1;
      pick_load = 0;
      foreach (candidates[index]) begin
        if (pick >= 0 && ones(candidates[index]) > ones(candidates[pick])) break;
        load = 0;
        for (int row = 0; row < CHECK_W; row++) begin
          if (candidates[index][row]) load += row_load[row];
        end
        if (pick < 0 || load < pick_load) begin
          pick = index;
          pick_load = load;
        end
      end
      `BZ_CHECK(pick >= 0, "no column left for a data bit")
      column[position] = CHECK_W'(candidates[pick]);
      for (int row = 0; row < CHECK_W; row++) row_load[row] += int'(column[position][row]);
      candidates.delete(pick);
    end

    for (int row = 0; row < CHECK_W; row++) column[DATA_W+row] = CHECK_W'(1) << row;
  endtask

  // Hsiao's conditions on the bench's own matrix
  task automatic check_matrix();
    int lightest;
    int heaviest;

    for (int first = 0; first < CODE_W; first++) begin
      `BZ_CHECK(ones(32'(column[first])) % 2 == 1, $sformatf("column %0d of even weight", first))
      if (first < DATA_W) begin
        `BZ_CHECK(ones(32'(column[first])) >= 3, $sformatf("data column %0d below weight 3", first))
      end
      for (int second = first + 1; second < CODE_W; second++) begin
        `BZ_CHECK(column[first] != column[second], $sformatf(
                  "columns %0d and %0d equal", first, second))
      end
    end

    lightest = row_load[0];
    heaviest = row_load[0];
    foreach (row_load[row]) begin
      lightest = row_load[row] < lightest ? row_load[row] : lightest;
      heaviest = row_load[row] > heaviest ? row_load[row] : heaviest;
    end
    $display("data ones per check row from %0d to %0d", lightest, heaviest);
    `BZ_CHECK(heaviest - lightest <= 1, "row weights differ by more than one")
  endtask

  // Parity row by row, each over the data bits whose column has that row
  function automatic logic [CHECK_W-1:0] model_check(logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] check;
    for (int row = 0; row < CHECK_W; row++) begin
      check[row] = 1'b0;
      for (int position = 0; position < DATA_W; position++) begin
        if (column[position][row]) check[row] = check[row] ^ data[position];
      end
    end
    return check;
  endfunction

  function automatic int column_position(logic [CHECK_W-1:0] syndrome);
    for (int position = 0; position < CODE_W; position++) begin
      if (column[position] == syndrome) return position;
    end
    return -1;
  endfunction

  // STIMULUS
  logic [DATA_W-1:0] words[$];
  int clean_runs;
  int single_runs;
  int double_runs;
  int triple_runs;
  int triple_columns;
  int width;

  // Decodes a received word and compares the outputs. Data is compared only
  // where the decoder is expected to return a codeword's data.
  task automatic decode(input string what, input logic [CODE_W-1:0] received,
                        input logic [CHECK_W-1:0] syndrome, input logic corrected,
                        input logic uncorrectable, input logic check_data,
                        input logic [DATA_W-1:0] data);
    logic ok;

    dec_in_data  = received[DATA_W-1:0];
    dec_in_check = received[CODE_W-1:DATA_W];
    #1;
    ok = dec_syndrome == syndrome && dec_corrected == corrected &&
        dec_uncorrectable == uncorrectable && (!check_data || dec_data == data);
    `BZ_CHECK(ok, $sformatf("%s: got %h %h %b %b, expected %h %h %b %b", what, dec_data,
                            dec_syndrome, dec_corrected, dec_uncorrectable, data, syndrome,
                            corrected, uncorrectable))
  endtask

  task automatic run_word(input logic [DATA_W-1:0] data);
    logic  [CHECK_W-1:0] check;
    logic  [ CODE_W-1:0] codeword;
    logic  [ CODE_W-1:0] received;
    logic  [CHECK_W-1:0] syndrome;
    logic  [ DATA_W-1:0] repaired;
    string               what;
    string               what_triple;
    int                  first;
    int                  second;
    int                  third;
    int                  hit;

    check = model_check(data);
    enc_data = data;
    #1;
    what = $sformatf("data %h", data);
    `BZ_CHECK(enc_check == check, $sformatf("%s: check %h, expected %h", what, enc_check, check))
    codeword = {check, data};

    // Clean word
    decode({what, " clean"}, codeword, '0, 1'b0, 1'b0, 1'b1, data);
    clean_runs++;

    // Every single inversion
    for (first = 0; first < CODE_W; first++) begin
      received = codeword ^ (CODE_W'(1) << first);
      decode($sformatf("%s bit %0d", what, first), received, column[first], 1'b1, 1'b0, 1'b1, data);
      single_runs++;
    end

    // Every double inversion
    for (first = 0; first < CODE_W; first++) begin
      for (second = first + 1; second < CODE_W; second++) begin
        received = codeword ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second);
        syndrome = column[first] ^ column[second];
        decode($sformatf("%s bits %0d, %0d", what, first, second), received, syndrome, 1'b0, 1'b1,
               1'b0, data);
        double_runs++;
      end
    end

    // Random triple inversions
    // They reach odd syndromes that match no column. One that matches a
    // column is decoded as a single inversion of that position.
    for (int trial = 0; trial < TRIPLES_PER_WORD; trial++) begin
      first  = $urandom_range(0, CODE_W - 1);
      second = $urandom_range(0, CODE_W - 1);
      third  = $urandom_range(0, CODE_W - 1);
      if (first == second || first == third || second == third) continue;

      received = codeword ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second) ^ (CODE_W'(1) << third);
      syndrome = column[first] ^ column[second] ^ column[third];
      hit = column_position(syndrome);
      what_triple = $sformatf("%s bits %0d, %0d, %0d", what, first, second, third);
      if (hit >= 0) begin
        repaired = received[DATA_W-1:0];
        if (hit < DATA_W) repaired[hit] = !repaired[hit];
        decode(what_triple, received, syndrome, 1'b1, 1'b0, 1'b1, repaired);
        triple_columns++;
      end else begin
        decode(what_triple, received, syndrome, 1'b0, 1'b1, 1'b0, data);
      end
      triple_runs++;
    end
  endtask

  initial begin
    `BZ_SEED
    errors = 0;
    clean_runs = 0;
    single_runs = 0;
    double_runs = 0;
    triple_runs = 0;
    triple_columns = 0;
    enc_data = '0;
    dec_in_data = '0;
    dec_in_check = '0;

    width = model_check_width(DATA_W);
    `BZ_CHECK(width == CHECK_W, $sformatf(
              "Hsiao needs %0d check bits, the test line gives %0d", width, CHECK_W))
    build_matrix();
    check_matrix();

    // Data words
    words.push_back('0);
    words.push_back('1);
    for (int position = 0; position < DATA_W; position++) begin
      words.push_back(DATA_W'(1) << position);
    end
    for (int index = 0; index < RANDOM_WORDS; index++) begin
      logic [DATA_W-1:0] data;
      for (int part = 0; part < DATA_W; part += 32) data[part+:32] = $urandom;
      words.push_back(data);
    end

    foreach (words[index]) run_word(words[index]);

    $display("%0d words, %0d clean, %0d single, %0d double and %0d triple decodes", words.size(),
             clean_runs, single_runs, double_runs, triple_runs);
    $display("%0d triple syndromes on a column", triple_columns);
    `BZ_CHECK(clean_runs == words.size(), "clean decodes missing")
    `BZ_CHECK(single_runs == words.size() * CODE_W, "single decodes missing")
    `BZ_CHECK(double_runs == words.size() * CODE_W * (CODE_W - 1) / 2, "double decodes missing")
    `BZ_CHECK(triple_runs > words.size() * TRIPLES_PER_WORD / 2, "too few triple decodes")
    `BZ_CHECK(triple_columns > 0 && triple_columns < triple_runs,
              "triple decodes do not reach both kinds of syndrome")
    `BZ_FINISH("tb_bz_secded")
  end

endmodule
