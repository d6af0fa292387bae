// Checks the reference model through its DPI-C imports against a direct convolution and product.
`include "bz_tb_util.svh"

module tb_bz_model_dpi;

  `include "bz_model_dpi.svh"

  localparam int LAYERS = 12;
  localparam longint IFMAP_ADDR = 64'h12_0000_0000;
  localparam longint WEIGHT_ADDR = 64'h23_0000_0020;
  localparam longint PARAM_ADDR = 64'h34_0000_0000;
  localparam longint OUT_ADDR = 64'h45_0000_0004;
  localparam int CNT_DRAM_RD = 1;
  localparam int CNT_MACS = 6;

  logic clk;
  int   errors = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_model_dpi", 100000)

  // DIRECT REFERENCE
  function automatic int requant(int acc, int bias, int mult, int shift);
    longint t;
    longint u;
    longint divisor;
    longint q;
    longint rem;
    t = longint'(int'(acc + bias));
    u = t * longint'(mult);
    divisor = longint'(1) << shift;
    q = u / divisor;
    rem = u % divisor;
    if (rem < 0) begin
      q -= 1;
      rem += divisor;
    end
    if (2 * rem > divisor || (2 * rem == divisor && q[0])) q += 1;
    if (q > 127) return 127;
    if (q < -128) return -128;
    return int'(q);
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // STIMULUS
  // Tensor addresses and no clamp; the caller fills in the rest
  function automatic void address_desc(output int unsigned desc[32]);
    foreach (desc[i]) desc[i] = 0;
    desc[8]  = 32'h7f80;
    desc[9]  = IFMAP_ADDR[31:0];
    desc[10] = WEIGHT_ADDR[31:0];
    desc[11] = PARAM_ADDR[31:0];
    desc[13] = OUT_ADDR[31:0];
    desc[14] = {8'h00, PARAM_ADDR[39:32], WEIGHT_ADDR[39:32], IFMAP_ADDR[39:32]};
    desc[15] = {24'h0, OUT_ADDR[39:32]};
  endfunction

  function automatic void random_bytes(ref byte values[]);
    foreach (values[i]) values[i] = byte'($urandom);
  endfunction

  function automatic void random_params(int m, ref int bias[], ref int mult[], ref int shift[]);
    bias  = new[m];
    mult  = new[m];
    shift = new[m];
    foreach (bias[i]) begin
      bias[i]  = int'($urandom_range(0, 40000)) - 20000;
      mult[i]  = int'($urandom_range(0, 65535));
      shift[i] = int'($urandom_range(10, 22));
    end
  endfunction

  // One 8-byte record per output channel
  function automatic void put_params(ref int bias[], ref int mult[], ref int shift[]);
    foreach (bias[mo]) begin
      longint record_addr;
      record_addr = PARAM_ADDR + longint'(8 * mo);
      for (int b = 0; b < 4; b++)
      bz_model_mem_write(record_addr + longint'(b), (bias[mo] >> (8 * b)) & 255);
      bz_model_mem_write(record_addr + 4, mult[mo] & 255);
      bz_model_mem_write(record_addr + 5, mult[mo] >> 8);
      bz_model_mem_write(record_addr + 6, shift[mo]);
    end
  endfunction

  // Compares one output byte of channel mo, zero at or above M
  function automatic void check_output(string where, int got, int mo, int acc, ref int bias[],
                                       ref int mult[], ref int shift[]);
    int expected;
    expected = mo < bias.size() ? requant(acc, bias[mo], mult[mo], shift[mo]) & 255 : 0;
    `BZ_CHECK(got == expected, $sformatf("%s is %0d, expected %0d", where, got, expected))
  endfunction

  // ONE LAYER
  task automatic run_layer(int index);
    int c, m, h, w, k, u, pad, e, f, c4, m4, p4, ce, p, groups, block_words;
    int status;
    int unsigned desc[32];
    int unsigned record[8];
    longint unsigned counts[10];
    longint unsigned dram_before;
    longint unsigned macs;
    byte ifmap[];
    byte weight[];
    int bias[], mult[], shift[];

    c   = $urandom_range(1, 13);
    m   = $urandom_range(1, 13);
    k   = $urandom_range(1, 4);
    u   = $urandom_range(1, 2);
    pad = k > 1 ? $urandom_range(0, 1) : 0;
    h   = $urandom_range(k, 9);
    w   = $urandom_range(k, 9);
    e   = (h + 2 * pad - k) / u + 1;
    f   = (w + 2 * pad - k) / u + 1;
    c4  = ceil_div(c, 4);
    m4  = ceil_div(m, 4);

    // Map
    address_desc(desc);
    desc[16] = 4 * w;
    desc[17] = 4 * w * h;
    desc[19] = 4 * f;
    desc[20] = 4 * f * e;
    status   = bz_model_map_conv(c, m, h, w, k, k, u, pad, pad, pad, pad, 0, desc);
    `BZ_CHECK(status == 0, $sformatf("layer %0d: mapper refused", index))
    `BZ_CHECK(bz_model_check_desc(desc) == 0, $sformatf("layer %0d: mapped folding illegal", index))
    p4 = int'(desc[6][2:0]);
    ce = int'(desc[6][7:4]);
    p = 4 * p4;
    groups = c4 / ce;
    block_words = ceil_div(p * k * ce * 4, 32);

    // Tensors
    ifmap = new[c * h * w];
    weight = new[m * c * k * k];
    random_bytes(ifmap);
    random_bytes(weight);
    random_params(m, bias, mult, shift);

    // Memory image
    bz_model_reset();
    for (int ci = 0; ci < c; ci++)
      for (int y = 0; y < h; y++)
        for (int x = 0; x < w; x++) begin
          int offset;
          offset = (ci / 4) * 4 * w * h + y * 4 * w + 4 * x + ci % 4;
          bz_model_mem_write(IFMAP_ADDR + longint'(offset), int'(ifmap[(ci*h+y)*w+x]));
        end
    for (int mo = 0; mo < m; mo++)
      for (int ci = 0; ci < c; ci++)
        for (int r = 0; r < k; r++)
          for (int s = 0; s < k; s++) begin
            int block;
            int offset;
            block = ((mo / p) * groups + (ci / 4) / ce) * k + r;
            offset = 32 * block_words * block +
                ((((mo % p) / 4 * k + s) * ce + (ci / 4) % ce) * 4 + ci % 4) * 4 + mo % 4;
            bz_model_mem_write(WEIGHT_ADDR + longint'(offset), int'(weight[((mo*c+ci)*k+r)*k+s]));
          end
    put_params(bias, mult, shift);

    // Run and record
    dram_before = bz_model_counter(CNT_DRAM_RD);
    bz_model_predict(desc, counts);
    status = bz_model_run_desc(desc, index, record);
    `BZ_CHECK(status == 0, $sformatf("layer %0d: status %0d", index, status))
    `BZ_CHECK(record[0] == 32'(index), $sformatf("layer %0d: record word 0 %h", index, record[0]))
    `BZ_CHECK(record[1] == 32'h1, $sformatf("layer %0d: record word 1 %h", index, record[1]))
    `BZ_CHECK(bz_model_counter(CNT_DRAM_RD) == dram_before + counts[CNT_DRAM_RD],
                  $sformatf("layer %0d: DRAM_RD does not accumulate the prediction", index))
    macs = 64'(16 * c4 * k * k * e * f * ceil_div(m4, p4) * p4);
    `BZ_CHECK(counts[CNT_MACS] == macs, $sformatf("layer %0d: MACS %0d, expected %0d", index,
                                                  counts[CNT_MACS], macs))

    // Outputs
    for (int mo = 0; mo < 4 * m4; mo++)
      for (int y = 0; y < e; y++)
        for (int x = 0; x < f; x++) begin
          int offset;
          int acc;
          offset = (mo / 4) * 4 * f * e + y * 4 * f + 4 * x + mo % 4;
          acc = 0;
          if (mo < m) begin
            for (int ci = 0; ci < c; ci++)
            for (int r = 0; r < k; r++)
            for (int s = 0; s < k; s++) begin
              int iy;
              int ix;
              iy = y * u + r - pad;
              ix = x * u + s - pad;
              if (iy >= 0 && iy < h && ix >= 0 && ix < w)
                acc += int'(ifmap[(ci*h+iy)*w+ix]) * int'(weight[((mo*c+ci)*k+r)*k+s]);
            end
            `BZ_CHECK(bz_model_acc(0, mo, y, x) == acc,
                          $sformatf("layer %0d: sum of m %0d y %0d x %0d is %0d, expected %0d",
                                    index, mo, y, x, bz_model_acc(0, mo, y, x), acc))
          end
          check_output($sformatf("layer %0d: output m %0d y %0d x %0d", index, mo, y, x),
                       bz_model_mem_read(OUT_ADDR + longint'(offset)), mo, acc, bias, mult, shift);
        end
  endtask

  // BATCHED FULLY CONNECTED LAYER
  // B products with their own weights, gapped position strides, unaligned
  // matrix strides and row and group strides that FC must not read.
  task automatic run_fc_layer(int index);
    int c, m, n, products, c4, m4, p4, ce, p, groups, block_words, stream;
    int if_batch, out_batch;
    int unsigned if_mat, weight_mat, out_mat;
    int status;
    int unsigned desc[32];
    int unsigned record[8];
    byte ifmap[];
    byte weight[];
    int bias[], mult[], shift[];

    c = $urandom_range(1, 40);
    m = $urandom_range(1, 30);
    n = $urandom_range(1, 6);
    products = $urandom_range(1, 3);
    stream = $urandom_range(0, 1);
    c4 = ceil_div(c, 4);
    m4 = ceil_div(m, 4);
    if_batch = 4 * c4 + 8;
    out_batch = 4 * m4 + 4;

    // Map
    address_desc(desc);
    desc[0] = 32'h03 | (32'(stream) << 21);
    desc[1] = {16'(m), 16'(c)};
    desc[2] = {16'd1, 16'd1};
    desc[4] = {5'd0, 3'd1, 4'd1, 4'd1, 16'(n)};
    desc[8] |= 32'(products - 1) << 16;
    desc[16] = 32'd100;
    desc[17] = 32'd300;
    desc[18] = 32'(if_batch);
    desc[19] = 32'd500;
    desc[20] = 32'd700;
    desc[21] = 32'(out_batch);
    status   = bz_model_map_desc(desc);
    `BZ_CHECK(status == 0, $sformatf("FC layer %0d: mapper refused", index))
    `BZ_CHECK(desc[0][21] || stream == 0, $sformatf("FC layer %0d: WSTREAM not kept", index))
    p4 = int'(desc[6][2:0]);
    ce = int'(desc[6][7:4]);
    p = 4 * p4;
    groups = c4 / ce;
    block_words = ceil_div(p * ce * 4, 32);
    if_mat = 32'(if_batch * n + 5);
    weight_mat = 32'(32 * block_words * ceil_div(m4, p4) * groups + 7);
    out_mat = 32'(out_batch * n + 3);
    desc[29] = if_mat;
    desc[30] = weight_mat;
    desc[31] = out_mat;
    `BZ_CHECK(bz_model_check_desc(desc) == 0, $sformatf("FC layer %0d: mapping illegal", index))

    // Tensors
    ifmap  = new[products * n * c];
    weight = new[products * m * c];
    random_bytes(ifmap);
    random_bytes(weight);
    random_params(m, bias, mult, shift);

    // Memory image
    bz_model_reset();
    for (int b = 0; b < products; b++) begin
      for (int pos = 0; pos < n; pos++)
      for (int ci = 0; ci < c; ci++) begin
        int offset;
        offset = pos * if_batch + ci;
        bz_model_mem_write(IFMAP_ADDR + longint'(b) * if_mat + longint'(offset),
                           int'(ifmap[(b*n+pos)*c+ci]));
      end
      for (int mo = 0; mo < m; mo++)
      for (int ci = 0; ci < c; ci++) begin
        int block;
        int offset;
        block = (mo / p) * groups + (ci / 4) / ce;
        offset = 32 * block_words * block + (((mo % p) / 4 * ce + (ci / 4) % ce) * 4 + ci % 4) *
              4 + mo % 4;
        bz_model_mem_write(WEIGHT_ADDR + longint'(b) * weight_mat + longint'(offset),
                           int'(weight[(b*m+mo)*c+ci]));
      end
    end
    put_params(bias, mult, shift);

    // Run
    status = bz_model_run_desc(desc, index, record);
    `BZ_CHECK(status == 0, $sformatf("FC layer %0d: status %0d", index, status))
    `BZ_CHECK(record[1] == 32'h3, $sformatf("FC layer %0d: record word 1 %h", index, record[1]))

    // Outputs
    for (int b = 0; b < products; b++)
      for (int pos = 0; pos < n; pos++)
        for (int mo = 0; mo < 4 * m4; mo++) begin
          int acc;
          int offset;
          offset = pos * out_batch + mo;
          acc = 0;
          if (mo < m) begin
            for (int ci = 0; ci < c; ci++)
            acc += int'(ifmap[(b*n+pos)*c+ci]) * int'(weight[(b*m+mo)*c+ci]);
            `BZ_CHECK(bz_model_acc(b * n + pos, mo, 0, 0) == acc,
                          $sformatf("FC layer %0d: sum of b %0d n %0d m %0d is %0d, expected %0d",
                                    index, b, pos, mo, bz_model_acc(b * n + pos, mo, 0, 0), acc))
          end
          check_output($sformatf("FC layer %0d: output b %0d n %0d m %0d", index, b, pos, mo),
                       bz_model_mem_read(OUT_ADDR + longint'(b) * out_mat + longint'(offset)), mo,
                       acc, bias, mult, shift);
        end
  endtask

  // ILLEGAL DESCRIPTOR
  task automatic run_illegal();
    int unsigned desc[32];
    int unsigned record[8];
    int status;
    foreach (desc[i]) desc[i] = 0;
    desc[0]  = 32'h0001_000f;
    desc[29] = 32'h1;
    `BZ_CHECK(bz_model_check_desc(desc) == 2, "fence with a reserved word passes the check")
    status = bz_model_run_desc(desc, 7, record);
    `BZ_CHECK(status == 1, "illegal fence did not report ILLEGAL")
    `BZ_CHECK(record[0] == 32'h0001_0007, $sformatf("illegal record word 0 %h", record[0]))
    `BZ_CHECK(record[1] == 32'h0000_020f, $sformatf("illegal record word 1 %h", record[1]))
  endtask

  // DESCRIPTOR MAPPER
  // The depthwise target layer, and the 7x7 stride-2 stem with 3x3 stride-2
  // pad-1 max pooling at a preset tile of four pooled rows.
  task automatic run_map_desc();
    int unsigned desc[32];
    foreach (desc[i]) desc[i] = 0;
    desc[0] = 32'h02;
    desc[1] = {16'd64, 16'd64};
    desc[2] = {16'd56, 16'd56};
    desc[4] = {5'd0, 3'd2, 4'd3, 4'd3, 16'd1};
    desc[5] = 32'h1111;
    desc[8] = 32'h7f80;
    `BZ_CHECK(bz_model_map_desc(desc) == 0, "depthwise layer not mapped")
    `BZ_CHECK(bz_model_check_desc(desc) == 0, "depthwise mapping illegal")
    `BZ_CHECK(desc[0][7:0] == 8'h02, "depthwise opcode not kept")
    `BZ_CHECK(desc[3] == {16'd28, 16'd28}, $sformatf("depthwise E and F %h", desc[3]))

    foreach (desc[i]) desc[i] = 0;
    desc[0] = 32'h01 | (32'h1 << 20);
    desc[1] = {16'd16, 16'd3};
    desc[2] = {16'd64, 16'd64};
    desc[4] = {5'd0, 3'd2, 4'd7, 4'd7, 16'd1};
    desc[5] = 32'h3333 | (32'h3 << 16) | (32'h2 << 20) | (32'h1 << 22);
    desc[7] = 4;
    desc[8] = 32'h7f80;
    `BZ_CHECK(bz_model_map_desc(desc) == 0, "pooled stem not mapped")
    `BZ_CHECK(bz_model_check_desc(desc) == 0, "pooled stem mapping illegal")
    `BZ_CHECK(desc[7][15:0] == 16'd4, $sformatf("preset tile_h not kept, %0d", desc[7][15:0]))
  endtask

  initial begin
    `BZ_SEED
    bz_model_config(16, 16, 32);
    for (int i = 0; i < LAYERS; i++) run_layer(i);
    for (int i = 0; i < LAYERS; i++) run_fc_layer(i);
    run_illegal();
    run_map_desc();
    `BZ_FINISH("tb_bz_model_dpi")
  end

endmodule
