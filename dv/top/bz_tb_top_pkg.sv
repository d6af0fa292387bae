// Descriptor helpers, memory and APB handles and the test classes of the top-level testbench.
`include "bz_tb_util.svh"
// The package holds several classes, and testbench addresses are 64-bit
// integers mixed with 32-bit offsets.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */

package bz_tb_top_pkg;

  import bz_pkg::*;
  import bz_csr_pkg::*;

  `include "bz_model_dpi.svh"

  localparam int DESC_WORDS = 32;
  localparam int RECORD_WORDS = 8;
  localparam int BANK_WORDS = 256;

  // DESCRIPTOR WORDS
  localparam int W_OPCODE = 0;
  localparam int W_CHANNELS = 1;
  localparam int W_IMAGE = 2;
  localparam int W_OUTPUT = 3;
  localparam int W_KERNEL = 4;
  localparam int W_PADS = 5;
  localparam int W_FOLD = 6;
  localparam int W_TILE = 7;
  localparam int W_CLAMP = 8;
  localparam int W_IFMAP_ADDR = 9;
  localparam int W_WEIGHT_ADDR = 10;
  localparam int W_PARAM_ADDR = 11;
  localparam int W_RESID_ADDR = 12;
  localparam int W_OUT_ADDR = 13;
  localparam int W_ADDR_HI = 14;
  localparam int W_OUT_ADDR_HI = 15;
  localparam int W_IF_ROW_STRIDE = 16;
  localparam int W_IF_GROUP_STRIDE = 17;
  localparam int W_IF_BATCH_STRIDE = 18;
  localparam int W_OUT_ROW_STRIDE = 19;
  localparam int W_OUT_GROUP_STRIDE = 20;
  localparam int W_OUT_BATCH_STRIDE = 21;
  localparam int W_REGION = 22;
  localparam int W_IF_MAT_STRIDE = 29;
  localparam int W_WEIGHT_MAT_STRIDE = 30;
  localparam int W_OUT_MAT_STRIDE = 31;

  // Region slots from word 22 on
  localparam int RG_IFMAP = 0;
  localparam int RG_WEIGHT = 1;
  localparam int RG_PSUM0 = 2;
  localparam int RG_PSUM1 = 3;
  localparam int RG_PARAM = 4;
  localparam int RG_RESID = 5;
  localparam int RG_OUT = 6;
  localparam int REGIONS = 7;

  localparam int unsigned OP_CONV = 32'h01;
  localparam int unsigned OP_DWCONV = 32'h02;
  localparam int unsigned OP_FC = 32'h03;
  localparam int unsigned OP_FENCE = 32'h0f;

  localparam int unsigned FLAG_IRQ = 32'h1 << 16;
  localparam int unsigned FLAG_BARRIER = 32'h1 << 17;
  localparam int unsigned FLAG_W4 = 32'h1 << 18;
  localparam int unsigned FLAG_RESIDUAL = 32'h1 << 19;
  localparam int unsigned FLAG_POOL = 32'h1 << 20;
  localparam int unsigned FLAG_WSTREAM = 32'h1 << 21;

  // Clamp words
  localparam int unsigned CLAMP_NONE = 32'h0000_7f80;
  localparam int unsigned CLAMP_RELU = 32'h0000_7f00;
  localparam int unsigned CLAMP_RELU6 = 32'h0000_6000;  // 6.0 is 96

  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
      "CYCLES",
      "DRAM_RD",
      "DRAM_WR",
      "GLB",
      "ARRAY",
      "RF",
      "MACS",
      "STALL_AXI",
      "STALL_GLB",
      "STALL_PE"
  };

  typedef int unsigned desc_t[DESC_WORDS];
  typedef int unsigned record_t[RECORD_WORDS];

  typedef struct {
    int          c;
    int          m;
    int          h;
    int          w;
    int          r;
    int          s;
    int          u;
    int          pad_top;
    int          pad_bottom;
    int          pad_left;
    int          pad_right;
    int unsigned opcode;       // OP_CONV, OP_DWCONV or OP_FC
    int          pool_window;  // zero without pooling
    int          pool_stride;
    int          pool_pad;
    int          pool_avg;
    int          tile_h;       // zero for the mapper's choice
    bit          w4;
    bit          residual;
    int          n;            // FC positions
    int          batch;        // FC products
    bit          wstream;      // FC weights streamed whatever the mapper prefers
    int          tile_w;       // FC width tile, zero for the mapper's choice
  } shape_t;

  // Shape of the passes of one folding
  typedef struct {
    int vertical;    // vertical passes
    int horizontal;  // horizontal passes of the first tile
    bit wrap;        // a horizontal pass holds two output-channel blocks
    int tiles;
  } passes_t;


  // Folding of an FC layer. In a preset, zero keeps the mapper's choice.
  typedef struct {
    int p4;
    int ce;
    int rows;
    int cols;
    int tile_w;
    int slots;   // weight ring slots, zero without WSTREAM
  } fc_fold_t;

  // Passes of an FC folding
  typedef struct {
    int pairs;
    int blocks;
    int block_words;
    int vertical;
    int horizontal;
    int width_tiles;
    int pass_words;   // the largest pass, min(cols, MB) min(rows, P) Bw
    int slots;
  } fc_passes_t;

  // Folding cases hit by a list of layers
  typedef struct {
    int layers;
    int vertical;
    int horizontal;
    int wraps;
    int tiled;
    int odd_channels;
  } cover_t;

  typedef struct {
    int layers;
    int vertical;
    int horizontal;
    int width_tiles;
    int streamed;
    int batched;
    int nibbles;
    int odd_channels;
  } fc_cover_t;


  // AXI MEMORY CONTENTS AND KNOBS
  // Shared between the memory model and the test classes.
  class bz_tb_axi_store;
    localparam int LINE_BYTES = AXI_DATA_W / 8;
    localparam int LINE_SHIFT = $clog2(LINE_BYTES);

    typedef struct {
      longint unsigned low;
      longint unsigned high;  // exclusive
      logic [AXI_RESP_W-1:0] resp;
      bit on_write;
    } error_range_t;

    logic [AXI_DATA_W-1:0] lines[longint unsigned];
    error_range_t error_ranges[$];

    int read_latency = 4;  // AR handshake to first R beat
    int write_latency = 4;  // last W beat to B
    int ar_stall_pct = 0;
    int aw_stall_pct = 0;
    int w_stall_pct = 0;
    int r_gap_pct = 0;
    bit r_interleave = 1'b0;  // switch between ready bursts of different IDs on any beat

    int reads_outstanding = 0;
    int writes_outstanding = 0;
    longint unsigned r_beats = 0;
    longint unsigned w_beats = 0;
    int errors_returned = 0;

    function void write_byte(longint unsigned addr, byte unsigned value);
      longint unsigned key;
      logic [AXI_DATA_W-1:0] line;
      key = addr >> LINE_SHIFT;
      line = lines.exists(key) ? lines[key] : '0;
      line[8*int'(addr%LINE_BYTES)+:8] = value;
      lines[key] = line;
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      longint unsigned key;
      key = addr >> LINE_SHIFT;
      if (!lines.exists(key)) return 8'h00;
      return lines[key][8*int'(addr%LINE_BYTES)+:8];
    endfunction

    function void write_word(longint unsigned addr, int unsigned value);
      for (int i = 0; i < 4; i++) write_byte(addr + longint'(i), value[8*i+:8]);
    endfunction

    function int unsigned read_word(longint unsigned addr);
      int unsigned value;
      for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + longint'(i));
      return value;
    endfunction

    function logic [AXI_DATA_W-1:0] read_line(longint unsigned key);
      return lines.exists(key) ? lines[key] : '0;
    endfunction

    function void write_line(longint unsigned key, logic [AXI_DATA_W-1:0] data,
                             logic [AXI_STRB_W-1:0] strb);
      logic [AXI_DATA_W-1:0] line;
      line = read_line(key);
      for (int b = 0; b < AXI_STRB_W; b++) if (strb[b]) line[8*b+:8] = data[8*b+:8];
      lines[key] = line;
    endfunction

    function void add_error(longint unsigned low, longint unsigned high,
                            logic [AXI_RESP_W-1:0] resp, bit on_write);
      error_range_t range;
      range.low = low;
      range.high = high;
      range.resp = resp;
      range.on_write = on_write;
      error_ranges.push_back(range);
    endfunction

    function void clear_errors();
      error_ranges.delete();
    endfunction

    function void set_traffic(int read_lat, int write_lat, int stall_pct, int gap_pct,
                              bit interleave);
      read_latency = read_lat;
      write_latency = write_lat;
      ar_stall_pct = stall_pct;
      aw_stall_pct = stall_pct;
      w_stall_pct = stall_pct;
      r_gap_pct = gap_pct;
      r_interleave = interleave;
    endfunction

    // Response of a burst that touches an error range
    function logic [AXI_RESP_W-1:0] response_of(longint unsigned addr, int len, bit on_write);
      longint unsigned last;
      last = ((addr >> LINE_SHIFT) + longint'(len) + 1) << LINE_SHIFT;
      foreach (error_ranges[i])
      if (error_ranges[i].on_write == on_write && addr < error_ranges[i].high &&
            error_ranges[i].low < last)
        return error_ranges[i].resp;
      return AXI_RESP_W'(0);
    endfunction
  endclass

  // APB REQUESTS
  // The APB master module takes requests from here in order and posts results.
  class bz_tb_apb_port;
    typedef struct {
      bit                    write;
      logic [APB_ADDR_W-1:0] addr;
      logic [APB_DATA_W-1:0] wdata;
      logic [APB_STRB_W-1:0] strb;
    } request_t;

    typedef struct {
      logic [APB_DATA_W-1:0] rdata;
      bit                    slverr;
      bit                    aborted;
    } result_t;

    request_t            requests     [$];
    result_t             results[int];
    int                  submitted         = 0;
    int                  completed         = 0;
    int                  hangs             = 0;
    virtual bz_tb_top_if vif;

    task access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                 input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb,
                 output logic [APB_DATA_W-1:0] rdata, output bit slverr, output bit aborted);
      request_t request;
      int ticket;
      request.write = write;
      request.addr = addr;
      request.wdata = wdata;
      request.strb = strb;
      ticket = submitted++;
      requests.push_back(request);
      while (completed <= ticket) @(posedge vif.clk);
      rdata   = results[ticket].rdata;
      slverr  = results[ticket].slverr;
      aborted = results[ticket].aborted;
      results.delete(ticket);
    endtask

    function void post(logic [APB_DATA_W-1:0] rdata, bit slverr, bit aborted);
      void'(requests.pop_front());
      results[completed] = '{rdata: rdata, slverr: slverr, aborted: aborted};
      completed++;
    endfunction
  endclass

  class bz_tb_layer;
    string           name;
    desc_t           desc;
    record_t         record;  // expected
    int              slot;
    int              order;  // descriptors put before it since the ring was programmed
    int              status;  // expected record status
    longint unsigned out_addr;
    longint unsigned span_low;  // bytes compared after completion
    longint unsigned span_high;
    int              out_row_stride;
    int              out_group_stride;
    int              m4;
    int              e;
    int              f;
    bit              fc;
    longint unsigned out_mat_stride;  // FC products, with out_row_stride between positions
    bit              has_output;
    longint unsigned weight_addr;
    longint unsigned weight_bytes;
    longint unsigned error_low;  // record address expected in this range, when not zero
    longint unsigned error_high;
  endclass

  // FIELDS
  function automatic int unsigned field(int unsigned word, int lsb, int width);
    return (word >> lsb) & ((32'h1 << width) - 1);
  endfunction

  function automatic int unsigned with_field(int unsigned word, int lsb, int width,
                                             int unsigned value);
    int unsigned mask;
    mask = ((32'h1 << width) - 1) << lsb;
    return (word & ~mask) | ((value << lsb) & mask);
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic int region_base(input desc_t desc, int region);
    return int'(field(desc[W_REGION+region], 0, 16));
  endfunction

  function automatic int region_size(input desc_t desc, int region);
    return int'(field(desc[W_REGION+region], 16, 16));
  endfunction

  // WEIGHT BLOCKS
  function automatic bit is_depthwise(input desc_t desc);
    return field(desc[W_OPCODE], 0, 8) == OP_DWCONV;
  endfunction

  // Bw, the block size in 32-byte words
  function automatic int weight_block_words(input desc_t desc);
    int p4, s, ce;
    p4 = int'(field(desc[W_FOLD], 0, 3));
    s  = int'(field(desc[W_KERNEL], 20, 4));
    ce = int'(field(desc[W_FOLD], 4, 4));
    if (is_depthwise(desc)) return ceil_div(4 * s, 32);
    if ((desc[W_OPCODE] & FLAG_W4) != 0) return ceil_div(4 * p4 * s * ce * 2, 32);
    return ceil_div(4 * p4 * s * ce * 4, 32);
  endfunction

  // P, the pairs of a layer: channel group pairs by filter rows
  function automatic int pairs_of(input desc_t desc);
    int c4, ce, r;
    c4 = ceil_div(int'(field(desc[W_CHANNELS], 0, 16)), 4);
    ce = int'(field(desc[W_FOLD], 4, 4));
    r  = int'(field(desc[W_KERNEL], 16, 4));
    return is_depthwise(desc) ? r : (c4 / ce) * r;
  endfunction

  // PASSES
  // Convolution rows of output-row tile k. With POOL a tile of tile_h pooled
  // rows covers the convolution rows of its windows, clipped to the image.
  function automatic int tile_rows(input desc_t desc, int k);
    int e, tile_h, window, stride, pad, first, last, pooled;
    e = int'(field(desc[W_OUTPUT], 0, 16));
    tile_h = int'(field(desc[W_TILE], 0, 16));
    if ((desc[W_OPCODE] & FLAG_POOL) == 0) return min_int(tile_h, e - k * tile_h);
    window = int'(field(desc[W_PADS], 16, 4));
    stride = int'(field(desc[W_PADS], 20, 2));
    pad = int'(field(desc[W_PADS], 22, 1));
    pooled = (e + 2 * pad - window) / stride + 1;
    first = k * tile_h * stride - pad;
    last = (min_int(k * tile_h + tile_h, pooled) - 1) * stride - pad + window - 1;
    return min_int(last, e - 1) - (first < 0 ? 0 : first) + 1;
  endfunction

  function automatic int tile_count(input desc_t desc);
    int e, tile_h, window, stride, pad;
    e = int'(field(desc[W_OUTPUT], 0, 16));
    tile_h = int'(field(desc[W_TILE], 0, 16));
    if ((desc[W_OPCODE] & FLAG_POOL) == 0) return ceil_div(e, tile_h);
    window = int'(field(desc[W_PADS], 16, 4));
    stride = int'(field(desc[W_PADS], 20, 2));
    pad = int'(field(desc[W_PADS], 22, 1));
    return ceil_div((e + 2 * pad - window) / stride + 1, tile_h);
  endfunction

  function automatic passes_t passes_of(input desc_t desc);
    /* verilator no_inline_task */
    passes_t result;
    int m4, p4, rows, cols, blocks;
    m4 = ceil_div(int'(field(desc[W_CHANNELS], 16, 16)), 4);
    p4 = int'(field(desc[W_FOLD], 0, 3));
    rows = int'(field(desc[W_FOLD], 8, 5));
    cols = int'(field(desc[W_FOLD], 16, 5));
    blocks = ceil_div(m4, p4);
    result.vertical = ceil_div(pairs_of(desc), rows);
    result.horizontal = ceil_div(tile_rows(desc, 0) * blocks, cols);
    result.tiles = tile_count(desc);
    result.wrap = 1'b0;
    for (int k = 0; k < result.tiles; k++) begin
      int height;
      height = tile_rows(desc, k);
      for (int j0 = 0; j0 < height * blocks; j0 += cols) begin
        int j1;
        j1 = min_int(height * blocks, j0 + cols) - 1;
        if (j1 / height != j0 / height) result.wrap = 1'b1;
      end
    end
    return result;
  endfunction

  // GLB REGIONS
  // Places regions of the given sizes, weights first and psum last, from a
  // given word. Double ifmap and output buffers on bank boundaries are tried
  // first. A weight ring always starts on a bank boundary.
  function automatic bit place_sizes(inout desc_t desc, input int size[REGIONS], input int banks,
                                     input int start, input bit ring);
    /* verilator no_inline_task */
    int placement[REGIONS];
    placement = '{RG_WEIGHT, RG_PARAM, RG_IFMAP, RG_OUT, RG_RESID, RG_PSUM0, RG_PSUM1};
    for (int attempt = 0; attempt < 4; attempt++) begin
      int copies;
      bit aligned;
      int next;
      bit fits;
      copies = attempt < 2 ? 2 : 1;
      aligned = attempt % 2 == 0;
      next = start;
      fits = 1'b1;
      for (int n = 0; n < REGIONS; n++) begin
        int region;
        int words;
        region = placement[n];
        words  = size[region];
        if (region == RG_IFMAP || region == RG_OUT) words *= copies;
        if (words == 0) begin
          desc[W_REGION+region] = 0;
          continue;
        end
        if (aligned || (ring && region == RG_WEIGHT))
          next = ceil_div(next, BANK_WORDS) * BANK_WORDS;
        if (next + words > banks * BANK_WORDS) fits = 1'b0;
        desc[W_REGION+region] = {16'(words), 16'(next)};
        next += words;
      end
      if (fits) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Minimum sizes of a convolution's regions. With POOL the ifmap tile and
  // the output tile buffer cover the convolution rows of tile_h pooled rows.
  function automatic void conv_region_sizes(input desc_t desc, output int size[REGIONS]);
    /* verilator no_inline_task */
    int c4, m4, h, w, f, r, u, pad_left, p4, cols, tile_h, tile_w, crows, opitch, vertical;
    bit pooled;
    c4 = ceil_div(int'(field(desc[W_CHANNELS], 0, 16)), 4);
    m4 = ceil_div(int'(field(desc[W_CHANNELS], 16, 16)), 4);
    h = int'(field(desc[W_IMAGE], 0, 16));
    w = int'(field(desc[W_IMAGE], 16, 16));
    f = int'(field(desc[W_OUTPUT], 16, 16));
    r = int'(field(desc[W_KERNEL], 16, 4));
    u = int'(field(desc[W_KERNEL], 24, 3));
    pad_left = int'(field(desc[W_PADS], 8, 4));
    p4 = int'(field(desc[W_FOLD], 0, 3));
    cols = int'(field(desc[W_FOLD], 16, 5));
    tile_h = int'(field(desc[W_TILE], 0, 16));
    tile_w = int'(field(desc[W_TILE], 16, 16));
    pooled = (desc[W_OPCODE] & FLAG_POOL) != 0;
    crows = pooled ?
        (tile_h - 1) * int'(field(desc[W_PADS], 20, 2)) + int'(field(desc[W_PADS], 16, 4)) : tile_h;
    opitch = ceil_div(f, 8);
    vertical = ceil_div(pairs_of(desc), int'(field(desc[W_FOLD], 8, 5)));

    size[RG_IFMAP] = c4 * min_int(h, (crows - 1) * u + r) * ceil_div(pad_left + w, 8);
    size[RG_WEIGHT] = ceil_div(m4, p4) * pairs_of(desc) * weight_block_words(desc);
    size[RG_PSUM0] = vertical > 1 ? cols * ceil_div(tile_w * p4, 2) : 0;
    size[RG_PSUM1] = size[RG_PSUM0];
    size[RG_PARAM] = m4;
    size[RG_OUT] = m4 * tile_h * opitch;
    if (pooled) begin
      int fp, window, stride, pad;
      window = int'(field(desc[W_PADS], 16, 4));
      stride = int'(field(desc[W_PADS], 20, 2));
      pad = int'(field(desc[W_PADS], 22, 1));
      fp = (f + 2 * pad - window) / stride + 1;
      size[RG_OUT] = m4 * (crows * opitch + tile_h * ceil_div(fp, 8));
    end
    size[RG_RESID] = (desc[W_OPCODE] & FLAG_RESIDUAL) != 0 ? m4 * tile_h * opitch : 0;
  endfunction

  function automatic bit place_regions(inout desc_t desc, input int banks, input int start);
    /* verilator no_inline_task */
    int size[REGIONS];
    conv_region_sizes(desc, size);
    return place_sizes(desc, size, banks, start, 1'b0);
  endfunction

  // FC LAYERS
  function automatic fc_passes_t fc_passes_of(input desc_t desc);
    fc_passes_t result;
    int m4, n, p4, rows, cols, tile_w;
    m4 = ceil_div(int'(field(desc[W_CHANNELS], 16, 16)), 4);
    n = int'(field(desc[W_KERNEL], 0, 16));
    p4 = int'(field(desc[W_FOLD], 0, 3));
    rows = int'(field(desc[W_FOLD], 8, 5));
    cols = int'(field(desc[W_FOLD], 16, 5));
    tile_w = int'(field(desc[W_TILE], 16, 16));
    result.pairs = pairs_of(desc);
    result.blocks = ceil_div(m4, p4);
    result.block_words = weight_block_words(desc);
    result.vertical = ceil_div(result.pairs, rows);
    result.horizontal = ceil_div(result.blocks, cols);
    result.width_tiles = ceil_div(n, tile_w);
    result.pass_words = min_int(cols, result.blocks) * min_int(rows, result.pairs) *
        result.block_words;
    result.slots = (desc[W_OPCODE] & FLAG_WSTREAM) != 0 ?
        region_size(desc, RG_WEIGHT) / BANK_WORDS : 0;
    return result;
  endfunction

  // Minimum sizes of an FC layer's regions: positions of ceil(C4 / 8) and
  // ceil(M4 / 8) words, and the weights resident or as a ring of slots.
  function automatic void fc_region_sizes(input desc_t desc, input int slots,
                                          output int size[REGIONS]);
    /* verilator no_inline_task */
    fc_passes_t passes;
    int c4, m4, p4, cols, tile_w;
    passes = fc_passes_of(desc);
    c4 = ceil_div(int'(field(desc[W_CHANNELS], 0, 16)), 4);
    m4 = ceil_div(int'(field(desc[W_CHANNELS], 16, 16)), 4);
    p4 = int'(field(desc[W_FOLD], 0, 3));
    cols = int'(field(desc[W_FOLD], 16, 5));
    tile_w = int'(field(desc[W_TILE], 16, 16));
    size[RG_IFMAP] = tile_w * ceil_div(c4, 8);
    size[RG_WEIGHT] = slots > 0 ? slots * BANK_WORDS : passes.blocks * passes.pairs *
        passes.block_words;
    size[RG_PSUM0] = passes.vertical > 1 ? cols * ceil_div(tile_w * p4, 2) : 0;
    size[RG_PSUM1] = size[RG_PSUM0];
    size[RG_PARAM] = m4;
    size[RG_OUT] = tile_w * ceil_div(m4, 8);
    size[RG_RESID] = (desc[W_OPCODE] & FLAG_RESIDUAL) != 0 ? size[RG_OUT] : 0;
  endfunction

  function automatic bit place_fc_regions(inout desc_t desc, input int banks, input int start,
                                          input int slots);
    /* verilator no_inline_task */
    int size[REGIONS];
    if (slots > 0) desc[W_OPCODE] |= FLAG_WSTREAM;
    else desc[W_OPCODE] &= ~FLAG_WSTREAM;
    fc_region_sizes(desc, slots, size);
    return place_sizes(desc, size, banks, start, slots > 0);
  endfunction

  function automatic bit regions_overlap(input desc_t desc, int base, int size);
    /* verilator no_inline_task */
    for (int region = 0; region < REGIONS; region++) begin
      int low;
      int words;
      low   = region_base(desc, region);
      words = region_size(desc, region);
      if (words > 0 && low < base + size && base < low + words) return 1'b1;
    end
    return 1'b0;
  endfunction

  `include "bz_tb_top_base.svh"
  `include "bz_tb_top_fc.svh"
  `include "bz_tb_top_env.svh"
  `include "bz_tb_top_err.svh"
  `include "bz_tb_top_random.svh"
  `include "bz_tb_top_field.svh"
  `include "bz_tb_top_dma.svh"
  `include "bz_tb_top_soak.svh"
  `include "bz_tb_top_abort.svh"
  `include "bz_tb_top_lock.svh"
  `include "bz_tb_top_woven.svh"

endpackage
