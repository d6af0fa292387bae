// Ring builder, scoreboard and counter checks shared by the top-level tests.
class bz_tb_top_base;

  localparam longint unsigned RING_ADDR = 64'h80_0000_0000;
  localparam longint unsigned RECORD_ADDR = 64'h80_0001_0000;
  localparam longint unsigned TENSOR_ADDR = 64'h12_3400_0000;
  localparam int PAGE_BYTES = 4096;
  localparam int GUARD_BYTES = 64;  // compared around every output tensor
  localparam int POLL_CYCLES = 64;
  localparam int MAX_REPORTED = 10;
  localparam longint unsigned QUIET_CYCLES = 200_000;


  // TEST STATE
  int errors = 0;
  string test_name;
  longint unsigned watchdog_cycles;
  int array_rows;
  int array_cols;
  int glb_banks;
  int ppu_lanes;
  virtual bz_tb_top_if vif;
  bz_tb_axi_store store;
  bz_tb_apb_port apb;
  logic [APB_DATA_W-1:0] first_read;
  longint unsigned next_tensor = TENSOR_ADDR;
  bit dense = 1'b0;  // no gaps between rows and groups
  int ring_log2;
  int ring_tail;  // descriptors written since the ring was programmed
  bz_tb_layer queued[$];  // written, record not yet checked
  int progress_head;
  longint unsigned progress_beats;
  longint unsigned progress_cycle;
  int counted_descriptors;  // put into the ring since the counters were cleared
  longint unsigned counted_desc_beats;  // descriptor R beats when they were cleared

  // Unit tensors: ones for inputs and weights, and parameters that pass
  // acc + unit_bias through requantization unchanged
  bit unit_fill = 1'b0;
  int unit_bias = 0;
  int fold_preset[4];  // p4, ce, rows, cols for folding mode 6, zero keeps a field

  // Layout overrides: row strides in bytes and the byte offsets of the next
  // tensors from their guard area, zero or empty for random ones
  int if_row_stride_preset = 0;
  int out_row_stride_preset = 0;
  int base_offsets[$];

  // REGISTER ACCESS
  task reg_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, bit expect_error = 1'b0,
                 logic [APB_STRB_W-1:0] strb = '1);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    bit aborted;
    apb.access(1'b1, addr, data, strb, unused, slverr, aborted);
    `BZ_CHECK(!aborted && slverr == expect_error, $sformatf(
                                                      "write %h to %h: PSLVERR %0d, expected %0d",
                                                      data, addr, slverr, expect_error))
  endtask

  task reg_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                input bit expect_error = 1'b0);
    bit slverr;
    bit aborted;
    apb.access(1'b0, addr, '0, '0, data, slverr, aborted);
    `BZ_CHECK(!aborted && slverr == expect_error,
              $sformatf("read of %h: PSLVERR %0d, expected %0d", addr, slverr, expect_error))
  endtask

  task reg_expect(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] expected, string what);
    logic [APB_DATA_W-1:0] data;
    reg_read(addr, data);
    `BZ_CHECK(data == expected, $sformatf("%s: register %h reads %h, expected %h", what, addr,
                                          data, expected))
  endtask

  // RESET
  task reset_block(int cycles);
    @(negedge vif.clk);
    vif.rst_n_nxt = 1'b0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n_nxt = 1'b1;
  endtask

  // MEMORY IMAGES
  // Inputs go to both the AXI memory and the model image. Output areas are
  // filled with the same random bytes in both, so untouched bytes compare equal.
  function void put_byte(longint unsigned addr, int value);
    store.write_byte(addr, 8'(value));
    bz_model_mem_write(longint'(addr), value & 255);
  endfunction

  function void put_word(longint unsigned addr, int unsigned value);
    for (int i = 0; i < 4; i++) put_byte(addr + longint'(i), int'(value[8*i+:8]));
  endfunction

  function longint unsigned allocate(longint unsigned bytes);
    longint unsigned addr;
    addr = next_tensor + longint'(GUARD_BYTES) + longint'(4 * $urandom_range(0, 7));
    if (base_offsets.size() > 0)
      addr = next_tensor + longint'(GUARD_BYTES + base_offsets.pop_front());
    next_tensor = ((addr + bytes + longint'(GUARD_BYTES) + PAGE_BYTES - 1) / PAGE_BYTES + 1) *
        PAGE_BYTES;
    return addr;
  endfunction

  // LAYER BUILDER
  // Maps a layer with the model's mapper, optionally bends the folding toward
  // a case that the mapper would not pick, writes random tensors in the
  // layouts of the specification and leaves the output area filled with the
  // same random bytes in both images. An ifmap address of zero allocates a
  // new ifmap.
  function bz_tb_layer make_layer(string name, shape_t shape, int unsigned flags, int fold_mode,
                                  longint unsigned ifmap_addr = 0, int if_row_stride = 0,
                                  int if_group_stride = 0, int glb_start = 0,
                                  int unsigned clamp = 0);
    bz_tb_layer layer;
    desc_t desc;
    desc_t mapped;
    int c4, m4, e, f, out_e, out_f, p4, ce, blocks, block_words, status, kernel;
    int out_row_stride, out_group_stride;
    longint unsigned weight_addr, param_addr, resid_addr, out_addr, out_bytes;
    bit fresh_ifmap, depthwise, nibbles, pooled;

    if (shape.w4) flags |= FLAG_W4;
    if (shape.residual) flags |= FLAG_RESIDUAL;
    fresh_ifmap = ifmap_addr == 0;
    depthwise = shape.opcode == OP_DWCONV;
    nibbles = (flags & FLAG_W4) != 0;
    pooled = shape.pool_window != 0;
    layer = new();
    layer.name = name;
    c4 = ceil_div(shape.c, 4);
    m4 = ceil_div(shape.m, 4);
    e = (shape.h + shape.pad_top + shape.pad_bottom - shape.r) / shape.u + 1;
    f = (shape.w + shape.pad_left + shape.pad_right - shape.s) / shape.u + 1;
    out_e = pooled ? pooled_size(e, shape) : e;
    out_f = pooled ? pooled_size(f, shape) : f;

    // Strides, sometimes with gaps between rows and groups
    if (fresh_ifmap) begin
      if_row_stride = 4 * shape.w +
          (!dense && $urandom_range(0, 2) == 0 ? 4 * $urandom_range(1, 9) : 0);
      if_group_stride = if_row_stride * shape.h + (dense ? 0 : 32 * $urandom_range(0, 1));
    end
    out_row_stride = 4 * out_f +
        (!dense && $urandom_range(0, 2) == 0 ? 4 * $urandom_range(1, 9) : 0);
    if (fresh_ifmap && if_row_stride_preset != 0) begin
      if_row_stride   = if_row_stride_preset;
      if_group_stride = if_row_stride * shape.h;
    end
    if (out_row_stride_preset != 0) out_row_stride = out_row_stride_preset;
    out_group_stride = out_row_stride * out_e + (dense ? 0 : 32 * $urandom_range(0, 1));

    foreach (desc[i]) desc[i] = 0;
    desc[W_OPCODE] = (depthwise ? OP_DWCONV : OP_CONV) | flags | (pooled ? FLAG_POOL : 0);
    if (pooled)
      desc[W_PADS] = {
        8'h00,
        1'(shape.pool_avg),
        1'(shape.pool_pad),
        2'(shape.pool_stride),
        4'(shape.pool_window),
        16'h0000
      };
    desc[W_TILE] = shape.tile_h;
    if (clamp != 0) desc[W_CLAMP] = clamp;
    else desc[W_CLAMP] = $urandom_range(0, 3) == 0 ? CLAMP_RELU : CLAMP_NONE;
    desc[W_IF_ROW_STRIDE] = if_row_stride;
    desc[W_IF_GROUP_STRIDE] = if_group_stride;
    desc[W_OUT_ROW_STRIDE] = out_row_stride;
    desc[W_OUT_GROUP_STRIDE] = out_group_stride;
    desc[W_CHANNELS] = {16'(shape.m), 16'(shape.c)};
    desc[W_IMAGE] = {16'(shape.w), 16'(shape.h)};
    desc[W_KERNEL] = {5'h00, 3'(shape.u), 4'(shape.s), 4'(shape.r), 16'd1};
    desc[W_PADS] |= {
      16'h0000, 4'(shape.pad_right), 4'(shape.pad_left), 4'(shape.pad_bottom), 4'(shape.pad_top)
    };
    status = bz_model_map_desc(desc);
    `BZ_CHECK(status == 0, $sformatf("%s: the mapper finds no folding", name))
    `BZ_CHECK(field(desc[W_OPCODE], 0, 8) == desc_opcode(shape), $sformatf(
              "%s: the mapper returns opcode %0d", name, field(desc[W_OPCODE], 0, 8)))

    // Folding
    mapped = desc;
    if (fold_mode != 0 && !pooled) begin
      bend_folding(desc, fold_mode, glb_start);
      if (bz_model_check_desc(desc) != 0) begin
        $display("%s: folding mode %0d refused by the legality check, mapper folding kept", name,
                 fold_mode);
        desc = mapped;
      end
    end else if (glb_start != 0 && !pooled) begin
      if (!place_regions(desc, glb_banks, glb_start) || bz_model_check_desc(desc) != 0)
        desc = mapped;
    end

    // Tensor addresses
    p4 = int'(field(desc[W_FOLD], 0, 3));
    ce = int'(field(desc[W_FOLD], 4, 4));
    blocks = ceil_div(m4, p4);
    block_words = weight_block_words(desc);
    out_bytes = longint'(m4) * longint'(out_group_stride);
    if (fresh_ifmap) ifmap_addr = allocate(longint'(c4) * longint'(if_group_stride));
    layer.weight_bytes = longint'(32 * block_words * blocks * pairs_of(desc));
    weight_addr = allocate(layer.weight_bytes);
    param_addr = allocate(longint'(32 * m4));
    resid_addr = (flags & FLAG_RESIDUAL) != 0 ? allocate(out_bytes) : 0;
    out_addr = allocate(out_bytes);
    desc[W_IFMAP_ADDR] = ifmap_addr[31:0];
    desc[W_WEIGHT_ADDR] = weight_addr[31:0];
    desc[W_PARAM_ADDR] = param_addr[31:0];
    desc[W_RESID_ADDR] = resid_addr[31:0];
    desc[W_OUT_ADDR] = out_addr[31:0];
    desc[W_ADDR_HI] = {resid_addr[39:32], param_addr[39:32], weight_addr[39:32], ifmap_addr[39:32]};
    desc[W_OUT_ADDR_HI] = {24'h0, out_addr[39:32]};
    `BZ_CHECK(bz_model_check_desc(desc) == 0, $sformatf(
              "%s: descriptor illegal (detail %0d)", name, bz_model_check_desc(desc)))

    // Ifmap, zero in channels from C up
    if (fresh_ifmap) begin
      for (int g = 0; g < c4; g++)
      for (int y = 0; y < shape.h; y++)
      for (int x = 0; x < if_row_stride / 4; x++)
      for (int k = 0; k < 4; k++) begin
        longint unsigned addr;
        addr = ifmap_addr + longint'(g * if_group_stride + y * if_row_stride + 4 * x + k);
        put_byte(addr, (x < shape.w && 4 * g + k < shape.c) ? (unit_fill ? 1 : int'($urandom)) : 0);
      end
    end

    // Weights
    if (depthwise) put_depthwise_weights(shape, weight_addr, block_words);
    else put_weights(shape, weight_addr, p4, ce, block_words, nibbles);

    // Parameters; the shift keeps typical sums inside the INT8 range
    kernel = (depthwise ? 1 : shape.c) * shape.r * shape.s;
    if (unit_fill) put_unit_parameters(param_addr, m4);
    else
      for (int m = 0; m < 4 * m4; m++) begin
        int shift;
        shift = 20 + $clog2(kernel) / 2 + $urandom_range(0, 2) - (nibbles ? 4 : 0);
        put_word(param_addr + longint'(8 * m), $urandom_range(0, 8191) - 4096);
        put_word(param_addr + longint'(8 * m + 4), {
                 8'h00, 8'(shift), 16'($urandom_range(8192, 65535))});
      end

    // Residual tensor, random bytes over its whole span
    if (resid_addr != 0)
      for (longint unsigned addr = resid_addr; addr < resid_addr + out_bytes; addr++)
      put_byte(addr, int'($urandom));

    // Output area and its surroundings
    layer.span_low  = out_addr - longint'(GUARD_BYTES);
    layer.span_high = out_addr + out_bytes + longint'(GUARD_BYTES);
    for (longint unsigned addr = layer.span_low; addr < layer.span_high; addr++)
    put_byte(addr, int'($urandom));

    layer.desc = desc;
    layer.out_addr = out_addr;
    layer.out_row_stride = out_row_stride;
    layer.out_group_stride = out_group_stride;
    layer.m4 = m4;
    layer.e = out_e;
    layer.f = out_f;
    layer.has_output = 1'b1;
    layer.weight_addr = weight_addr;
    return layer;
  endfunction

  function bz_tb_layer make_conv(string name, shape_t shape, int unsigned flags, int fold_mode,
                                 longint unsigned ifmap_addr = 0, int if_row_stride = 0,
                                 int if_group_stride = 0, int glb_start = 0);
    return make_layer(name, shape, flags, fold_mode, ifmap_addr, if_row_stride, if_group_stride,
                      glb_start);
  endfunction

  function int unsigned desc_opcode(shape_t shape);
    return shape.opcode == OP_DWCONV ? OP_DWCONV : OP_CONV;
  endfunction

  // Ones of a unit FC position: channels below C less (product + position)
  // mod 4 when C is above 4, so the sums tell positions apart
  function int unit_channels(int c, int product, int position);
    return c > 4 ? c - (product + position) % 4 : c;
  endfunction

  // Bias unit_bias, multiplier 1 and shift 0 for every channel
  function void put_unit_parameters(longint unsigned param_addr, int m4);
    for (int m = 0; m < 4 * m4; m++) begin
      put_word(param_addr + longint'(8 * m), unit_bias);
      put_word(param_addr + longint'(8 * m + 4), 32'h0000_0001);
    end
  endfunction

  // Pooled size of one convolution output dimension
  function int pooled_size(int size, shape_t shape);
    return (size + 2 * shape.pool_pad - shape.pool_window) / shape.pool_stride + 1;
  endfunction

  // Blocks (b, g, r) of p output channels, ce entries and one filter row.
  // With 4-bit weights channels 2h and 2h + 1 of an entry share a byte, the
  // lower channel in the low nibble.
  function void put_weights(shape_t shape, longint unsigned weight_addr, int p4, int ce,
                            int block_words, bit nibbles);
    int blocks, groups;
    blocks = ceil_div(ceil_div(shape.m, 4), p4);
    groups = ceil_div(shape.c, 4) / ce;
    for (int b = 0; b < blocks; b++)
    for (int g = 0; g < groups; g++)
    for (int r = 0; r < shape.r; r++) begin
      longint unsigned block_addr;
      block_addr = weight_addr + longint'(32 * block_words * ((b * groups + g) * shape.r + r));
      for (int i = 0; i < 32 * block_words; i++) put_byte(block_addr + longint'(i), 0);
      for (int q = 0; q < p4; q++)
      for (int s = 0; s < shape.s; s++)
      for (int k = 0; k < ce; k++)
      for (int l = 0; l < 4; l++) begin
        int m;
        int c;
        m = b * 4 * p4 + 4 * q + l;
        c = 4 * (g * ce + k);
        if (m >= shape.m) continue;
        if (nibbles) begin
          for (int h = 0; h < 2; h++) begin
            int low;
            int high;
            low  = c + 2 * h < shape.c ? (unit_fill ? 1 : $urandom_range(0, 15)) : 0;
            high = c + 2 * h + 1 < shape.c ? (unit_fill ? 1 : $urandom_range(0, 15)) : 0;
            put_byte(block_addr + longint'(((((q * shape.s + s) * ce + k) * 2 + h) * 4) + l),
                     16 * high + low);
          end
        end else begin
          for (int ch = 0; ch < 4; ch++)
          if (c + ch < shape.c)
            put_byte(block_addr + longint'(((((q * shape.s + s) * ce + k) * 4 + ch) * 4) + l),
                     unit_fill ? 1 : int'($urandom));
        end
      end
    end
  endfunction

  // Depthwise blocks (b, r): channel 4b + l, tap s at byte 4s + l
  function void put_depthwise_weights(shape_t shape, longint unsigned weight_addr, int block_words);
    for (int b = 0; b < ceil_div(shape.c, 4); b++)
    for (int r = 0; r < shape.r; r++) begin
      longint unsigned block_addr;
      block_addr = weight_addr + longint'(32 * block_words * (b * shape.r + r));
      for (int i = 0; i < 32 * block_words; i++) put_byte(block_addr + longint'(i), 0);
      for (int s = 0; s < shape.s; s++)
      for (int l = 0; l < 4; l++)
      if (4 * b + l < shape.c)
        put_byte(block_addr + longint'(4 * s + l), unit_fill ? 1 : int'($urandom));
    end
  endfunction

  // Folding changes that the mapper does not choose by itself:
  //   1: at least two vertical passes
  //   2: at least two horizontal passes
  //   3: a horizontal pass that wraps over two output-channel blocks
  //   4: at least two output-row tiles
  //   5: every column, so a pass holds as many jobs as it can
  //   6: the non-zero fields of fold_preset
  function void bend_folding(inout desc_t desc, input int mode, input int glb_start);
    int c4, m4, r, e, p4, ce, rows, cols, tile_h, pairs, jobs, last;
    c4 = ceil_div(int'(field(desc[W_CHANNELS], 0, 16)), 4);
    m4 = ceil_div(int'(field(desc[W_CHANNELS], 16, 16)), 4);
    r = int'(field(desc[W_KERNEL], 16, 4));
    e = int'(field(desc[W_OUTPUT], 0, 16));
    p4 = int'(field(desc[W_FOLD], 0, 3));
    ce = int'(field(desc[W_FOLD], 4, 4));
    rows = int'(field(desc[W_FOLD], 8, 5));
    cols = int'(field(desc[W_FOLD], 16, 5));
    tile_h = int'(field(desc[W_TILE], 0, 16));
    case (mode)
      1: begin
        ce = 1;
        pairs = is_depthwise(desc) ? r : c4 * r;
        rows = pairs > 1 ? ceil_div(pairs, 2) : 1;
        if (rows > array_rows) rows = array_rows;
      end
      2: begin
        jobs = min_int(tile_h, e) * ceil_div(m4, p4);
        if (jobs > 1) cols = min_int(cols, ceil_div(jobs, 2));
      end
      3: begin
        p4   = 1;
        last = e - tile_h * (ceil_div(e, tile_h) - 1);
        for (int candidate = min_int(array_cols, last + 1); candidate >= 2; candidate--) begin
          desc_t trial;
          trial = desc;
          trial[W_FOLD] = with_field(with_field(trial[W_FOLD], 0, 3, 1), 16, 5, candidate);
          if (passes_of(trial).wrap) begin
            cols = candidate;
            break;
          end
        end
      end
      4: begin
        tile_h = ceil_div(e, 2);
        last = e - tile_h * (ceil_div(e, tile_h) - 1);
        cols = min_int(cols, last + 1);
        desc[W_TILE] = with_field(desc[W_TILE], 0, 16, tile_h);
      end
      5: cols = min_int(array_cols, min_int(tile_h, e) * ceil_div(m4, p4));
      6: begin
        if (fold_preset[0] != 0) p4 = fold_preset[0];
        if (fold_preset[1] != 0) ce = fold_preset[1];
        if (fold_preset[2] != 0) rows = fold_preset[2];
        if (fold_preset[3] != 0) cols = fold_preset[3];
      end
      default: ;
    endcase
    desc[W_FOLD] = with_field(desc[W_FOLD], 0, 3, p4);
    desc[W_FOLD] = with_field(desc[W_FOLD], 4, 4, ce);
    desc[W_FOLD] = with_field(desc[W_FOLD], 8, 5, rows);
    desc[W_FOLD] = with_field(desc[W_FOLD], 16, 5, cols);
    void'(place_regions(desc, glb_banks, glb_start));
  endfunction

  // RING BUILDER
  task ring_program(int log2);
    ring_log2 = log2;
    ring_tail = 0;
    reg_write(REG_RING_BASE_LO, RING_ADDR[31:0]);
    reg_write(REG_RING_BASE_HI, {24'h0, RING_ADDR[39:32]});
    reg_write(REG_RING_SIZE, log2);
    reg_write(REG_REC_BASE_LO, RECORD_ADDR[31:0]);
    reg_write(REG_REC_BASE_HI, {24'h0, RECORD_ADDR[39:32]});
    reg_write(REG_IRQ_ENABLE, 32'h7);
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_CNT_CLEAR));
    bz_model_counter_clear();
    counted_descriptors = 0;
    counted_desc_beats  = vif.desc_beats;
  endtask

  function int ring_slots();
    return 1 << ring_log2;
  endfunction

  // Writes the descriptor into the next slot and runs the model on it, so
  // the model sees layers in ring order.
  task ring_put(bz_tb_layer layer);
    longint unsigned slot_addr;
    layer.slot  = ring_tail % ring_slots();
    layer.order = ring_tail;
    slot_addr   = RING_ADDR + longint'(128 * layer.slot);
    for (int i = 0; i < DESC_WORDS; i++)
      store.write_word(slot_addr + longint'(4 * i), layer.desc[i]);
    for (int i = 0; i < RECORD_WORDS; i++)
      store.write_word(RECORD_ADDR + longint'(32 * layer.slot + 4 * i), $urandom);
    layer.status = bz_model_run_desc(layer.desc, layer.slot, layer.record);
    counted_descriptors++;
    if (layer.has_output)
      `BZ_CHECK(layer.status == 0, $sformatf(
                "%s: the model does not run it (status %0d)", layer.name, layer.status))
    queued.push_back(layer);
    ring_tail++;
  endtask

  task doorbell();
    reg_write(REG_RING_TAIL, ring_tail % ring_slots());
  endtask

  function bz_tb_layer make_fence(bit with_irq);
    bz_tb_layer layer;
    layer = new();
    layer.name = "fence";
    foreach (layer.desc[i]) layer.desc[i] = 0;
    layer.desc[0] = OP_FENCE | (with_irq ? FLAG_IRQ : 0);
    layer.has_output = 1'b0;
    return layer;
  endfunction

  // PROGRESS
  // A run that moves neither an AXI beat nor the ring head for QUIET_CYCLES
  // has hung, and the test fails there instead of at the watchdog.
  function void progress_restart();
    progress_head  = -1;
    progress_cycle = vif.cycle;
  endfunction

  function bit hung(int head);
    longint unsigned beats;
    beats = store.r_beats + store.w_beats;
    if (head != progress_head || beats != progress_beats) begin
      progress_head  = head;
      progress_beats = beats;
      progress_cycle = vif.cycle;
    end
    return vif.cycle - progress_cycle > QUIET_CYCLES;
  endfunction

  // Waits until RING_HEAD reaches a slot, polling, and reports a halt.
  task wait_head(int slot, longint unsigned limit, output bit halted);
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] status;
    longint unsigned start;
    start  = vif.cycle;
    halted = 1'b0;
    progress_restart();
    forever begin
      reg_read(REG_RING_HEAD, head);
      if (int'(head) == slot) break;
      reg_read(REG_STATUS, status);
      if (status[STATUS_HALTED]) begin
        halted = 1'b1;
        break;
      end
      if (hung(int'(head))) begin
        `BZ_CHECK(0, $sformatf("head stays at %0d, expected %0d, and no AXI beat for %0d cycles",
                               head, slot, QUIET_CYCLES))
        break;
      end
      if (vif.cycle - start > limit) begin
        `BZ_CHECK(0, $sformatf("head stays at %0d, expected %0d after %0d cycles", head, slot,
                               limit))
        break;
      end
      repeat (POLL_CYCLES) @(posedge vif.clk);
    end
  endtask

  // Waits for room for one more descriptor in the ring.
  task wait_room(longint unsigned limit);
    logic [APB_DATA_W-1:0] head;
    longint unsigned start;
    start = vif.cycle;
    progress_restart();
    forever begin
      reg_read(REG_RING_HEAD, head);
      check_completed(int'(head));
      if ((ring_tail - int'(head)) % ring_slots() < ring_slots() - 1) break;
      if (hung(int'(head))) begin
        `BZ_CHECK(0, $sformatf("ring never drains, no AXI beat for %0d cycles", QUIET_CYCLES))
        break;
      end
      if (vif.cycle - start > limit) begin
        `BZ_CHECK(0, "ring never drains")
        break;
      end
      repeat (POLL_CYCLES) @(posedge vif.clk);
    end
  endtask

  // SCOREBOARD
  function void check_record(bz_tb_layer layer);
    int unsigned word[RECORD_WORDS];
    for (int i = 0; i < RECORD_WORDS; i++)
    word[i] = store.read_word(RECORD_ADDR + longint'(32 * layer.slot + 4 * i));
    for (int i = 0; i < RECORD_WORDS; i++) begin
      if (i == 4 || i == 5) continue;
      if ((i == 2 || i == 3) && layer.error_high != 0) continue;
      `BZ_CHECK(word[i] == layer.record[i], $sformatf(
                "%s: record word %0d is %h, expected %h", layer.name, i, word[i], layer.record[i]))
    end
    `BZ_CHECK(word[4] != 0 || word[5] != 0, $sformatf("%s: record cycles zero", layer.name))
    if (layer.error_high != 0) begin
      longint unsigned addr;
      addr = {24'h0, word[3][7:0], word[2]};
      `BZ_CHECK(addr >= layer.error_low && addr < layer.error_high,
                $sformatf("%s: record address %h outside the error range %h to %h", layer.name,
                          addr, layer.error_low, layer.error_high))
    end
    $display("%s: slot %0d, status %0d, detail %0d, %0d cycles", layer.name, layer.slot, field(
             word[0], 16, 8), field(word[1], 8, 8), {word[5], word[4]});
    if (layer.fc && layer.status == 0) show_estimate(layer, {word[5], word[4]}, "record");
  endfunction

  // The mapper's time estimate of an FC layer against a measured time. In a
  // batch the record's time also holds the wait behind earlier layers.
  function void show_estimate(bz_tb_layer layer, longint unsigned cycles, string what);
    longint unsigned estimate;
    estimate = bz_model_cycles(layer.desc);
    $display("%s: mapper's estimate %0d cycles, %s %0d cycles, estimate over %s %0.3f", layer.name,
             estimate, what, cycles, what, cycles > 0 ? real'(estimate) / real'(cycles) : 0.0);
  endfunction

  function string position(bz_tb_layer layer, longint unsigned addr);
    longint offset;
    int group, row, column, channel, rest;
    offset = longint'(addr) - longint'(layer.out_addr);
    if (offset < 0) return $sformatf("%0d bytes below the tensor", -offset);
    if (layer.fc) return fc_position(layer, offset);
    group = int'(offset / layer.out_group_stride);
    rest = int'(offset % layer.out_group_stride);
    row = rest / layer.out_row_stride;
    rest = rest % layer.out_row_stride;
    column = rest / 4;
    channel = 4 * group + rest % 4;
    if (group >= layer.m4 || row >= layer.e || column >= layer.f)
      return $sformatf("outside the tensor at offset %0d", offset);
    return $sformatf("group %0d row %0d column %0d channel %0d", group, row, column, channel);
  endfunction

  // Product, position and channel of an FC output byte
  function string fc_position(bz_tb_layer layer, longint offset);
    int product, row, rest;
    product = int'(offset / longint'(layer.out_mat_stride));
    rest = int'(offset % longint'(layer.out_mat_stride));
    row = rest / layer.out_row_stride;
    rest = rest % layer.out_row_stride;
    if (product >= layer.e || row >= layer.f || rest >= 4 * layer.m4)
      return $sformatf("outside the tensor at offset %0d", offset);
    return $sformatf("product %0d position %0d channel %0d", product, row, rest);
  endfunction

  function void check_output(bz_tb_layer layer);
    int mismatches;
    mismatches = 0;
    for (longint unsigned addr = layer.span_low; addr < layer.span_high; addr++) begin
      int got;
      int expected;
      got = int'(store.read_byte(addr));
      expected = bz_model_mem_read(longint'(addr));
      if (got != expected) begin
        if (mismatches < MAX_REPORTED)
          $display(
              "FAIL %s: byte %h (%s) is %02h, expected %02h",
              layer.name,
              addr,
              position(
                  layer, addr
              ),
              got,
              expected
          );
        mismatches++;
      end
    end
    `BZ_CHECK(mismatches == 0, $sformatf("%s: %0d output bytes differ", layer.name, mismatches))
    $display("%s: %0d bytes compared", layer.name, layer.span_high - layer.span_low);
  endfunction

  // Checks the layers behind the head before their record slots are reused.
  function void check_completed(int head);
    int done;
    done = ring_tail - (ring_tail - head) % ring_slots();
    while (queued.size() > 0 && queued[0].order < done) begin
      bz_tb_layer layer;
      layer = queued.pop_front();
      check_record(layer);
      if (layer.has_output && layer.status == 0) check_output(layer);
    end
  endfunction

  // Checks every queued record and output, oldest first.
  function void check_queued();
    while (queued.size() > 0) begin
      bz_tb_layer layer;
      layer = queued.pop_front();
      check_record(layer);
      if (layer.has_output && layer.status == 0) check_output(layer);
    end
  endfunction

  task expect_irq(int bits, string what);
    logic [APB_DATA_W-1:0] status;
    `BZ_CHECK(vif.irq, $sformatf("%s: o_irq low", what))
    reg_read(REG_IRQ_STATUS, status);
    `BZ_CHECK(status == 32'(bits), $sformatf("%s: IRQ_STATUS %h, expected %h", what, status, bits))
    reg_write(REG_IRQ_STATUS, status);
    @(posedge vif.clk);
    @(posedge vif.clk);
    `BZ_CHECK(!vif.irq, $sformatf("%s: o_irq high after the clearing write", what))
  endtask

  // Runs everything queued and waits for it.
  task run_queued(longint unsigned limit, string what);
    bit halted;
    doorbell();
    wait_head(ring_tail % ring_slots(), limit, halted);
    `BZ_CHECK(!halted, $sformatf("%s: engine halted", what))
    check_queued();
    check_counters(what);
    counters_clear();
  endtask

  // COUNTERS
  // The hardware and model counters are cleared together at a quiescent
  // point and compared at the next one, so every layer in between is
  // covered. Stall counters and CYCLES are only reported.
  task counters_clear();
    logic [APB_DATA_W-1:0] ctrl;
    reg_read(REG_CTRL, ctrl);
    reg_write(REG_CTRL, ctrl | (32'h1 << CTRL_CNT_CLEAR));
    bz_model_counter_clear();
    counted_descriptors = 0;
    counted_desc_beats  = vif.desc_beats;
  endtask

  task read_counter(int index, output longint unsigned value);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * index), low);
    reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * index + 4), high);
    value = {high, low};
  endtask

  // Compares DRAM_RD, DRAM_WR, GLB, ARRAY, RF and MACS with the expected
  // counts. A descriptor that is dropped after a halt and fetched again is
  // read twice, so where refetches are allowed the descriptor part of
  // DRAM_RD is taken from the descriptor beats seen on R instead.
  task check_counts(string what, longint unsigned expected[NUM_COUNTERS], bit refetch = 1'b0);
    longint unsigned value[NUM_COUNTERS];
    longint unsigned beats;
    string line;
    beats = vif.desc_beats - counted_desc_beats;
    if (refetch) begin
      `BZ_CHECK(beats >= 4 * longint'(counted_descriptors),
                $sformatf("%s: %0d descriptor beats for %0d descriptors", what, beats,
                          counted_descriptors))
      expected[CNT_DRAM_RD] += 32 * beats;
      expected[CNT_DRAM_RD] -= 128 * longint'(counted_descriptors);
    end else begin
      `BZ_CHECK(beats == 4 * longint'(counted_descriptors), $sformatf(
                "%s: %0d descriptor beats for %0d descriptors", what, beats, counted_descriptors))
    end
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(i, value[i]);
    for (int i = CNT_DRAM_RD; i <= CNT_MACS; i++)
      `BZ_CHECK(value[i] == expected[i], $sformatf(
                "%s: counter %s is %0d, model %0d", what, COUNTER_NAMES[i], value[i], expected[i]))
    line = $sformatf("%s counters:", what);
    for (int i = 0; i < NUM_COUNTERS; i++)
      line = {line, $sformatf(" %s %0d", COUNTER_NAMES[i], value[i])};
    $display("%s", line);
  endtask

  task check_counters(string what, bit refetch = 1'b0);
    longint unsigned expected[NUM_COUNTERS];
    for (int i = 0; i < NUM_COUNTERS; i++) expected[i] = bz_model_counter(i);
    check_counts(what, expected, refetch);
  endtask

  // MEASURED RUNS
  // Runs one layer alone and returns the cycles from the first descriptor
  // ARVALID to o_irq and the R beats in between.
  task run_measured(bz_tb_layer layer, output longint unsigned cycles,
                    output longint unsigned r_beats);
    ring_put(layer);
    vif.desc_fetch_cycle = 0;
    vif.irq_cycle = 0;
    vif.measured_r_beats = 0;
    vif.measure = 1'b1;
    doorbell();
    progress_restart();
    while (vif.irq_cycle == 0) begin
      repeat (POLL_CYCLES) @(posedge vif.clk);
      if (hung(0)) begin
        `BZ_CHECK(0, $sformatf("%s: no interrupt and no AXI beat for %0d cycles", layer.name,
                               QUIET_CYCLES))
        break;
      end
    end
    vif.measure = 1'b0;
    expect_irq(32'h1 << IRQ_DONE, layer.name);
    check_queued();
    check_counters(layer.name);
    cycles  = vif.irq_cycle > vif.desc_fetch_cycle ? vif.irq_cycle - vif.desc_fetch_cycle : 0;
    r_beats = vif.measured_r_beats;
    `BZ_CHECK(cycles > 0, $sformatf("%s: no interrupt, so nothing is measured", layer.name))
  endtask

  // SHAPE FILE
  // Reads the "key": value lines of a case list written by the model's
  // generator. A shape ends at its closing brace, and keys that are not
  // shape fields are skipped.
  task read_shapes(string path, int unsigned opcode, output shape_t shapes[$]);
    int fd;
    string line;
    shape_t shape;
    fd = $fopen(path, "r");
    `BZ_CHECK(fd != 0, $sformatf("cannot open %s", path))
    if (fd == 0) return;
    shape = blank_shape(opcode);
    while ($fgets(
        line, fd
    ) > 0) begin
      string key;
      int value;
      if ($sscanf(line, " \"%s %d", key, value) != 2) begin
        if (line.len() > 0 && has_brace(line) && shape.c != 0) begin
          shapes.push_back(shape);
          shape = blank_shape(opcode);
        end
        continue;
      end
      case (key)
        "c\":": shape.c = value;
        "m\":": shape.m = value;
        "h\":": shape.h = value;
        "w\":": shape.w = value;
        "r\":": shape.r = value;
        "s\":": shape.s = value;
        "u\":": shape.u = value;
        "pad_top\":": shape.pad_top = value;
        "pad_bottom\":": shape.pad_bottom = value;
        "pad_left\":": shape.pad_left = value;
        "pad_right\":": shape.pad_right = value;
        "pool_window\":": shape.pool_window = value;
        "pool_stride\":": shape.pool_stride = value;
        "pool_pad\":": shape.pool_pad = value;
        "pool_avg\":": shape.pool_avg = value;
        "depthwise\":": if (value != 0) shape.opcode = OP_DWCONV;
        "w4\":": shape.w4 = value != 0;
        "residual\":": shape.residual = value != 0;
        "n\":": shape.n = value;
        "batch\":": shape.batch = value;
        "wstream\":": shape.wstream = value != 0;
        "tile_w\":": shape.tile_w = value;
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // Reads a case file of the model, twenty shapes unless told otherwise
  task read_cases(string default_path, int unsigned opcode, output shape_t shapes[$]);
    string path;
    if (!$value$plusargs("cases=%s", path)) path = default_path;
    read_shapes(path, opcode, shapes);
    `BZ_CHECK(shapes.size() == 20, $sformatf("%0d shapes in %s, expected 20", shapes.size(), path))
  endtask

  function bit has_brace(string line);
    for (int i = 0; i < line.len(); i++) if (line[i] == "}") return 1'b1;
    return 1'b0;
  endfunction

  function shape_t blank_shape(int unsigned opcode);
    shape_t shape;
    shape = '{default: 0};
    shape.u = 1;
    shape.n = 1;
    shape.batch = 1;
    shape.opcode = opcode;
    return shape;
  endfunction

  function shape_t conv_shape(int c, int m, int h, int w, int k, int u, int pad);
    shape_t shape;
    shape = blank_shape(OP_CONV);
    shape.c = c;
    shape.m = m;
    shape.h = h;
    shape.w = w;
    shape.r = k;
    shape.s = k;
    shape.u = u;
    shape.pad_top = pad;
    shape.pad_bottom = pad;
    shape.pad_left = pad;
    shape.pad_right = pad;
    return shape;
  endfunction

  function shape_t shape_of(int c, int m, int h, int w, int r, int s, int u, int pad_top,
                            int pad_bottom, int pad_left, int pad_right);
    shape_t shape;
    shape = conv_shape(c, m, h, w, r, u, pad_top);
    shape.s = s;
    shape.pad_bottom = pad_bottom;
    shape.pad_left = pad_left;
    shape.pad_right = pad_right;
    return shape;
  endfunction

  function shape_t depthwise_shape(int c, int h, int w, int k, int u, int pad);
    shape_t shape;
    shape = conv_shape(c, c, h, w, k, u, pad);
    shape.opcode = OP_DWCONV;
    return shape;
  endfunction

  function shape_t with_pool(shape_t shape, int window, int stride, int pad, bit average);
    shape_t pooled;
    pooled = shape;
    pooled.pool_window = window;
    pooled.pool_stride = stride;
    pooled.pool_pad = pad;
    pooled.pool_avg = int'(average);
    return pooled;
  endfunction

  // REGISTER ACCESS AFTER RESET
  // The read is queued while reset is low, so its setup phase falls in the
  // first cycle with rst_n high.
  task reset_with_access(int cycles, string what);
    @(negedge vif.clk);
    vif.rst_n_nxt = 1'b0;
    repeat (cycles) @(negedge vif.clk);
    fork
      reg_read(REG_ID, first_read);
    join_none
    @(negedge vif.clk);
    vif.rst_n_nxt = 1'b1;
    wait fork;
    `BZ_CHECK(vif.first_setup_seen, $sformatf("%s: no APB setup phase in the first cycle", what))
    `BZ_CHECK(first_read == BZ_ID_VALUE, $sformatf("%s: ID reads %h in the first cycle", what,
                                                   first_read))
  endtask

  // RUN
  function new(virtual bz_tb_top_if top_if, bz_tb_axi_store axi_store, bz_tb_apb_port apb_port,
               int rows, int cols, int banks, int lanes);
    vif = top_if;
    store = axi_store;
    apb = apb_port;
    array_rows = rows;
    array_cols = cols;
    glb_banks = banks;
    ppu_lanes = lanes;
  endfunction

  task run(string name, longint unsigned watchdog);
    test_name = name;
    watchdog_cycles = watchdog;
    bz_model_reset();
    bz_model_config(array_rows, array_cols, glb_banks);
    store.set_traffic(8, 8, 10, 10, 1'b1);
    $display("%s on a %0dx%0d array with %0d banks", test_name, array_rows, array_cols, glb_banks);

    reset_block(4);
    run_test(test_name);
  endtask

  // Tests are dispatched by overriding this task.
  virtual task run_test(string name);
    `BZ_CHECK(0, $sformatf("unknown test %s", name))
  endtask

endclass
