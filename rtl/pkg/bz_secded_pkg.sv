// Hsiao SECDED check matrix, built at elaboration for a given data width.
package bz_secded_pkg;

  typedef logic [8:0] secded_column_t;  // check bits of one data bit, up to 9
  typedef secded_column_t [127:0] secded_matrix_t;  // one column per data bit, up to 128

  // Check bits r of Hsiao's count, the least with 2^(r-1) - r odd-weight
  // columns of weight three or more for the data bits.
  function automatic int secded_check_width(int data_w);
    int check_w;
    check_w = 2;
    while ((2 ** (check_w - 1)) - check_w < data_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  // COLUMN CONSTRUCTION
  // Check bit i has the weight-one column with bit i set. Data bits are taken
  // in order, and data bit j gets the unused column of the lowest odd weight
  // from three up whose set rows hold the fewest ones so far, the lowest
  // column value on a tie. The row weights then differ by at most one at 32
  // and 64 bits, so every parity tree has about the same depth.
  function automatic secded_matrix_t secded_matrix(int data_w);
    secded_matrix_t                                      matrix;
    logic           [   $bits(secded_column_t)-1:0][7:0] row_ones;
    logic           [2**$bits(secded_column_t)-1:0]      used;
    int                                                  check_w;
    int                                                  weight;
    int                                                  best;
    int                                                  best_load;
    int                                                  load;

    matrix   = '0;
    row_ones = '0;
    used     = '0;
    check_w  = secded_check_width(data_w);
    weight   = 3;

    for (int data_bit = 0; data_bit < data_w; data_bit++) begin
      best      = -1;
      best_load = 0;
      while (best < 0 && weight <= check_w) begin
        for (int value = 0; value < 2 ** check_w; value++) begin
          if ($countones(value) == weight && !used[value]) begin
            load = 0;
            for (int row = 0; row < check_w; row++) begin
              if (value[row]) load += int'(row_ones[row]);
            end
            if (best < 0 || load < best_load) begin
              best      = value;
              best_load = load;
            end
          end
        end
        if (best < 0) weight += 2;
      end

      if (best >= 0) begin
        used[best]       = 1'b1;
        matrix[data_bit] = secded_column_t'(best);
        for (int row = 0; row < check_w; row++) begin
          if (best[row]) row_ones[row] += 8'd1;
        end
      end
    end
    return matrix;
  endfunction

endpackage
