// Ring builder, scoreboard and tests of the top-level testbench.
class bz_tb_top_env;

  localparam longint unsigned RING_ADDR = 64'h80_0000_0000;
  localparam longint unsigned RECORD_ADDR = 64'h80_0001_0000;
  localparam longint unsigned TENSOR_ADDR = 64'h12_3400_0000;
  localparam int PAGE_BYTES = 4096;
  localparam int GUARD_BYTES = 64;  // compared around every output tensor
  localparam int POLL_CYCLES = 64;
  localparam int MAX_REPORTED = 10;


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
    next_tensor = ((addr + bytes + longint'(GUARD_BYTES) + PAGE_BYTES - 1) / PAGE_BYTES + 1) *
        PAGE_BYTES;
    return addr;
  endfunction

  // LAYER BUILDER
  // Maps a convolution with the model's mapper, optionally bends the folding
  // toward a case that the mapper would not pick, writes random tensors and
  // runs the model on its image. An ifmap address of zero allocates a new one.
  function bz_tb_layer make_conv(string name, shape_t shape, int unsigned flags, int fold_mode,
                                 longint unsigned ifmap_addr = 0, int if_row_stride = 0,
                                 int if_group_stride = 0, int glb_start = 0);
    bz_tb_layer layer;
    desc_t desc;
    desc_t mapped;
    int c4, m4, e, f, p4, ce, blocks, groups, block_words, status, kernel;
    int out_row_stride, out_group_stride;
    longint unsigned weight_addr, param_addr, out_addr;
    bit fresh_ifmap;

    fresh_ifmap = ifmap_addr == 0;
    layer = new();
    layer.name = name;
    c4 = ceil_div(shape.c, 4);
    m4 = ceil_div(shape.m, 4);
    e = (shape.h + shape.pad_top + shape.pad_bottom - shape.r) / shape.u + 1;
    f = (shape.w + shape.pad_left + shape.pad_right - shape.s) / shape.u + 1;

    // Strides, sometimes with gaps between rows and groups
    if (fresh_ifmap) begin
      if_row_stride = 4 * shape.w +
          (!dense && $urandom_range(0, 2) == 0 ? 4 * $urandom_range(1, 9) : 0);
      if_group_stride = if_row_stride * shape.h + (dense ? 0 : 32 * $urandom_range(0, 1));
    end
    out_row_stride   = 4 * f + (!dense && $urandom_range(0, 2) == 0 ? 4 * $urandom_range(1, 9) : 0);
    out_group_stride = out_row_stride * e + (dense ? 0 : 32 * $urandom_range(0, 1));

    foreach (desc[i]) desc[i] = 0;
    desc[W_CLAMP] = $urandom_range(0, 3) == 0 ? 32'h0000_7f00 : 32'h0000_7f80;
    desc[W_IF_ROW_STRIDE] = if_row_stride;
    desc[W_IF_GROUP_STRIDE] = if_group_stride;
    desc[W_OUT_ROW_STRIDE] = out_row_stride;
    desc[W_OUT_GROUP_STRIDE] = out_group_stride;
    status = bz_model_map_conv(
        shape.c,
        shape.m,
        shape.h,
        shape.w,
        shape.r,
        shape.s,
        shape.u,
        shape.pad_top,
        shape.pad_bottom,
        shape.pad_left,
        shape.pad_right,
        int'(flags),
        desc
    );
    `BZ_CHECK(status == 0, $sformatf("%s: the mapper finds no folding", name))

    // Folding
    mapped = desc;
    if (fold_mode != 0) begin
      bend_folding(desc, fold_mode, glb_start);
      if (bz_model_check_desc(desc) != 0) begin
        $display("%s: folding mode %0d refused by the legality check, mapper folding kept", name,
                 fold_mode);
        desc = mapped;
      end
    end else if (glb_start != 0) begin
      if (!place_regions(desc, glb_banks, glb_start) || bz_model_check_desc(desc) != 0)
        desc = mapped;
    end

    // Tensor addresses
    p4 = int'(field(desc[W_FOLD], 0, 3));
    ce = int'(field(desc[W_FOLD], 4, 4));
    blocks = ceil_div(m4, p4);
    groups = c4 / ce;
    block_words = ceil_div(16 * p4 * shape.s * ce, 32);
    if (fresh_ifmap) ifmap_addr = allocate(longint'(c4) * longint'(if_group_stride));
    weight_addr = allocate(longint'(32 * block_words * blocks * groups * shape.r));
    param_addr = allocate(longint'(32 * m4));
    out_addr = allocate(longint'(m4) * longint'(out_group_stride));
    desc[W_IFMAP_ADDR] = ifmap_addr[31:0];
    desc[W_WEIGHT_ADDR] = weight_addr[31:0];
    desc[W_PARAM_ADDR] = param_addr[31:0];
    desc[W_OUT_ADDR] = out_addr[31:0];
    desc[W_ADDR_HI] = {8'h00, param_addr[39:32], weight_addr[39:32], ifmap_addr[39:32]};
    desc[W_OUT_ADDR_HI] = {24'h0, out_addr[39:32]};
    `BZ_CHECK(bz_model_check_desc(desc) == 0, $sformatf("%s: descriptor illegal", name))

    // Ifmap, zero in channels from C up
    if (fresh_ifmap) begin
      for (int g = 0; g < c4; g++)
      for (int y = 0; y < shape.h; y++)
      for (int x = 0; x < if_row_stride / 4; x++)
      for (int k = 0; k < 4; k++) begin
        longint unsigned addr;
        addr = ifmap_addr + longint'(g * if_group_stride + y * if_row_stride + 4 * x + k);
        put_byte(addr, (x < shape.w && 4 * g + k < shape.c) ? int'($urandom) : 0);
      end
    end

    // Weight blocks (b, g, r), zero past the channels and the block end
    for (int b = 0; b < blocks; b++)
    for (int g = 0; g < groups; g++)
    for (int r = 0; r < shape.r; r++) begin
      longint unsigned block_addr;
      block_addr = weight_addr + longint'(32 * block_words * ((b * groups + g) * shape.r + r));
      for (int i = 0; i < 32 * block_words; i++) put_byte(block_addr + longint'(i), 0);
      for (int q = 0; q < p4; q++)
      for (int s = 0; s < shape.s; s++)
      for (int k = 0; k < ce; k++)
      for (int ch = 0; ch < 4; ch++)
      for (int l = 0; l < 4; l++) begin
        int m;
        int c;
        m = b * 4 * p4 + 4 * q + l;
        c = 4 * (g * ce + k) + ch;
        if (m < shape.m && c < shape.c)
          put_byte(block_addr + longint'(((((q * shape.s + s) * ce + k) * 4 + ch) * 4) + l),
                   int'($urandom));
      end
    end

    // Parameters; the shift keeps typical sums inside the INT8 range
    kernel = shape.c * shape.r * shape.s;
    for (int m = 0; m < 4 * m4; m++) begin
      int shift;
      shift = 20 + $clog2(kernel) / 2 + $urandom_range(0, 2);
      put_word(param_addr + longint'(8 * m), $urandom_range(0, 8191) - 4096);
      put_word(param_addr + longint'(8 * m + 4), {8'h00, 8'(shift), 16'($urandom_range(8192, 65535))
               });
    end

    // Output area and its surroundings
    layer.span_low  = out_addr - longint'(GUARD_BYTES);
    layer.span_high = out_addr + longint'(m4) * longint'(out_group_stride) + longint'(GUARD_BYTES);
    for (longint unsigned addr = layer.span_low; addr < layer.span_high; addr++)
    put_byte(addr, int'($urandom));

    layer.desc = desc;
    layer.out_addr = out_addr;
    layer.out_row_stride = out_row_stride;
    layer.out_group_stride = out_group_stride;
    layer.m4 = m4;
    layer.e = e;
    layer.f = f;
    layer.has_output = 1'b1;
    layer.weight_addr = weight_addr;
    layer.weight_bytes = longint'(32 * block_words * blocks * groups * shape.r);
    return layer;
  endfunction

  // Folding changes that the mapper does not choose by itself:
  //   1: at least two vertical passes
  //   2: at least two horizontal passes
  //   3: a horizontal pass that wraps over two output-channel blocks
  //   4: at least two output-row tiles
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
        pairs = c4 * r;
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
    reg_write(REG_CTRL, 32'h1 << CTRL_ENABLE);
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
    layer.desc[0] = 32'h0f | (with_irq ? FLAG_IRQ : 0);
    layer.has_output = 1'b0;
    return layer;
  endfunction

  // Waits until RING_HEAD reaches a slot, polling, and reports a halt.
  task wait_head(int slot, longint unsigned limit, output bit halted);
    logic [APB_DATA_W-1:0] head;
    logic [APB_DATA_W-1:0] status;
    longint unsigned start;
    start  = vif.cycle;
    halted = 1'b0;
    forever begin
      reg_read(REG_RING_HEAD, head);
      if (int'(head) == slot) break;
      reg_read(REG_STATUS, status);
      if (status[STATUS_HALTED]) begin
        halted = 1'b1;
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
    forever begin
      reg_read(REG_RING_HEAD, head);
      check_completed(int'(head));
      if ((ring_tail - int'(head)) % ring_slots() < ring_slots() - 1) break;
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
  endfunction

  function string position(bz_tb_layer layer, longint unsigned addr);
    longint offset;
    int group, row, column, channel, rest;
    offset = longint'(addr) - longint'(layer.out_addr);
    if (offset < 0) return $sformatf("%0d bytes below the tensor", -offset);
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
  endtask

  // Counters against the model's prediction since the last clear
  task check_counters(string what);
    int checked[3];
    checked = '{CNT_DRAM_RD, CNT_DRAM_WR, CNT_MACS};
    for (int n = 0; n < 3; n++) begin
      int index;
      logic [APB_DATA_W-1:0] low;
      logic [APB_DATA_W-1:0] high;
      longint unsigned expected;
      index = checked[n];
      reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * index), low);
      reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * index + 4), high);
      expected = bz_model_counter(index);
      `BZ_CHECK({high, low} == expected, $sformatf(
                "%s: counter %0d is %0d, model %0d", what, index, {high, low}, expected))
    end
  endtask

  // SHAPE FILE
  // Reads the "key": value lines of the case list written by the model's generator.
  task read_shapes(string path, output shape_t shapes[$]);
    int fd;
    string line;
    shape_t shape;
    fd = $fopen(path, "r");
    `BZ_CHECK(fd != 0, $sformatf("cannot open %s", path))
    if (fd == 0) return;
    shape   = '{default: 0};
    shape.u = 1;
    while ($fgets(
        line, fd
    ) > 0) begin
      string key;
      int value;
      if ($sscanf(line, " \"%s %d", key, value) != 2) continue;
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
        "pad_right\":": begin
          shape.pad_right = value;
          shapes.push_back(shape);
          shape   = '{default: 0};
          shape.u = 1;
        end
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  function shape_t conv_shape(int c, int m, int h, int w, int k, int u, int pad);
    shape_t shape;
    shape = '{
        c: c,
        m: m,
        h: h,
        w: w,
        r: k,
        s: k,
        u: u,
        pad_top: pad,
        pad_bottom: pad,
        pad_left: pad,
        pad_right: pad
    };
    return shape;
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

  // TOP_REGS
  task test_regs();
    logic [APB_DATA_W-1:0] data;
    logic [APB_ADDR_W-1:0] read_only[$];
    logic [APB_ADDR_W-1:0] unlisted[$];
    logic [APB_DATA_W-1:0] config_value;

    reset_with_access(3, "top_regs");
    config_value = {8'(ppu_lanes), 8'(glb_banks), 8'(array_cols), 8'(array_rows)};

    // Reset values
    reg_expect(REG_ID, BZ_ID_VALUE, "reset");
    reg_expect(REG_CONFIG, config_value, "reset");
    reg_expect(REG_CTRL, 0, "reset");
    reg_expect(REG_STATUS, 0, "reset");
    reg_expect(REG_RING_BASE_LO, 0, "reset");
    reg_expect(REG_RING_BASE_HI, 0, "reset");
    reg_expect(REG_RING_SIZE, 1, "reset");
    reg_expect(REG_RING_TAIL, 0, "reset");
    reg_expect(REG_RING_HEAD, 0, "reset");
    reg_expect(REG_REC_BASE_LO, 0, "reset");
    reg_expect(REG_REC_BASE_HI, 0, "reset");
    reg_expect(REG_IRQ_STATUS, 0, "reset");
    reg_expect(REG_IRQ_ENABLE, 0, "reset");
    reg_expect(REG_ERR_INFO, 0, "reset");
    reg_expect(REG_ERR_INDEX, 0, "reset");
    reg_expect(REG_ERR_ADDR_LO, 0, "reset");
    reg_expect(REG_ERR_ADDR_HI, 0, "reset");
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      reg_expect(REG_COUNTER_BASE + APB_ADDR_W'(8 * i), 0, $sformatf("reset CNT_LO[%0d]", i));
      reg_expect(REG_COUNTER_BASE + APB_ADDR_W'(8 * i + 4), 0, $sformatf("reset CNT_HI[%0d]", i));
    end
    `BZ_CHECK(!vif.irq, "o_irq high after reset")

    // Read-write fields and unused bits
    reg_write(REG_RING_BASE_LO, '1);
    reg_expect(REG_RING_BASE_LO, 32'hffff_ff80, "RING_BASE_LO");
    reg_write(REG_RING_BASE_HI, '1);
    reg_expect(REG_RING_BASE_HI, 32'hff, "RING_BASE_HI");
    reg_write(REG_REC_BASE_LO, '1);
    reg_expect(REG_REC_BASE_LO, 32'hffff_ffe0, "REC_BASE_LO");
    reg_write(REG_REC_BASE_HI, 32'h1234_5678);
    reg_expect(REG_REC_BASE_HI, 32'h78, "REC_BASE_HI");
    reg_write(REG_IRQ_ENABLE, '1);
    reg_expect(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE");
    reg_write(REG_IRQ_ENABLE, 0);
    reg_write(REG_RING_SIZE, 0);
    reg_expect(REG_RING_SIZE, 1, "RING_SIZE below the range");
    reg_write(REG_RING_SIZE, 31);
    reg_expect(REG_RING_SIZE, 15, "RING_SIZE above the range");
    reg_write(REG_RING_SIZE, 32'hffff_ffe7);
    reg_expect(REG_RING_SIZE, 7, "RING_SIZE unused bits");
    reg_write(REG_RING_TAIL, 32'hffff_1234);
    reg_expect(REG_RING_TAIL, 32'h1234, "RING_TAIL");

    // With head equal to tail, ENABLE starts no fetch
    reg_write(REG_RING_TAIL, 0);
    reg_write(REG_CTRL, 32'h1 << CTRL_ENABLE);
    reg_expect(REG_CTRL, 32'h1, "CTRL.ENABLE");
    reg_write(REG_CTRL, 0);
    reg_expect(REG_CTRL, 0, "CTRL cleared");

    // A ring base or size write clears head and tail
    reg_write(REG_RING_TAIL, 3);
    reg_write(REG_RING_BASE_LO, 32'h0000_1000);
    reg_expect(REG_RING_TAIL, 0, "tail after a ring base write");
    reg_write(REG_RING_TAIL, 2);
    reg_write(REG_RING_SIZE, 4);
    reg_expect(REG_RING_TAIL, 0, "tail after a ring size write");
    reg_expect(REG_RING_HEAD, 0, "head after a ring size write");

    // Partial strobes change nothing
    reg_write(REG_RING_BASE_LO, 32'h0000_2000);
    reg_write(REG_RING_BASE_LO, 32'h0000_4000, 1'b1, 4'b0111);
    reg_write(REG_RING_BASE_LO, 32'h0000_4000, 1'b1, 4'b0000);
    reg_expect(REG_RING_BASE_LO, 32'h0000_2000, "RING_BASE_LO after partial strobes");
    reg_write(REG_IRQ_ENABLE, 32'h7, 1'b1, 4'b1110);
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a partial strobe");

    // Read-only registers
    read_only = '{
        REG_ID,
        REG_CONFIG,
        REG_STATUS,
        REG_RING_HEAD,
        REG_ERR_INFO,
        REG_ERR_INDEX,
        REG_ERR_ADDR_LO,
        REG_ERR_ADDR_HI,
        REG_COUNTER_BASE,
        12'h14c
    };
    foreach (read_only[i]) reg_write(read_only[i], '1, 1'b1);
    reg_expect(REG_ID, BZ_ID_VALUE, "ID after a write");
    reg_expect(REG_CONFIG, config_value, "CONFIG after a write");
    reg_expect(REG_STATUS, 0, "STATUS after a write");
    reg_expect(REG_RING_HEAD, 0, "RING_HEAD after a write");
    reg_expect(REG_ERR_INFO, 0, "ERR_INFO after a write");
    reg_expect(REG_COUNTER_BASE, 0, "CNT_LO[0] after a write");

    // Addresses that are not listed
    unlisted = '{12'h02c, 12'h038, 12'h03c, 12'h050, 12'h0fc, 12'h150, 12'h800, 12'hffc};
    foreach (unlisted[i]) begin
      reg_read(unlisted[i], data, 1'b1);
      reg_write(unlisted[i], '1, 1'b1);
    end

    // Abort while idle, W1C and the interrupt mask
    reg_write(REG_CTRL, 32'h1 << CTRL_ABORT);
    repeat (4) @(posedge vif.clk);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ABORT_DONE, "ABORT_DONE after an idle abort");
    reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, "HALTED after an idle abort");
    reg_expect(REG_CTRL, 0, "CTRL.ABORT reads zero");
    `BZ_CHECK(!vif.irq, "o_irq high with IRQ_ENABLE zero")
    reg_write(REG_IRQ_ENABLE, 32'h3);
    repeat (2) @(posedge vif.clk);
    `BZ_CHECK(!vif.irq, "o_irq high with ABORT_DONE masked")
    reg_write(REG_IRQ_ENABLE, 32'h7);
    repeat (2) @(posedge vif.clk);
    `BZ_CHECK(vif.irq, "o_irq low with ABORT_DONE enabled")
    reg_write(REG_IRQ_STATUS, 32'h3);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ABORT_DONE, "W1C of other bits");
    expect_irq(32'h1 << IRQ_ABORT_DONE, "idle abort");
    reg_write(REG_CTRL, 32'h1 << CTRL_RESUME);
    repeat (4) @(posedge vif.clk);
    reg_expect(REG_STATUS, 0, "STATUS after RESUME");
    reg_write(REG_CTRL, 32'h1 << CTRL_RESUME);
    reg_expect(REG_STATUS, 0, "RESUME while not halted");
    reg_write(REG_CTRL, 32'h1 << CTRL_CNT_CLEAR);
    reg_expect(REG_CTRL, 0, "CTRL.CNT_CLEAR reads zero");

    // Another reset, then the registers are back at their reset values
    reset_with_access(2, "second reset");
    reg_expect(REG_RING_BASE_LO, 0, "RING_BASE_LO after reset");
    reg_expect(REG_RING_SIZE, 1, "RING_SIZE after reset");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  endtask

  // TOP_CONV_ONE
  task test_conv_one();
    bz_tb_layer layer;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    bit halted;

    ring_program(2);
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_CNT_CLEAR));
    bz_model_counter_clear();
    layer = make_conv("conv_one", conv_shape(8, 8, 8, 8, 3, 1, 1), FLAG_IRQ, 0);
    ring_put(layer);
    doorbell();

    // Ring registers are locked while busy
    reg_read(REG_STATUS, status);
    `BZ_CHECK(status[STATUS_BUSY], "STATUS.BUSY clear after the doorbell")
    if (status[STATUS_BUSY]) begin
      reg_write(REG_RING_BASE_LO, 32'h0000_8000, 1'b1);
      reg_write(REG_RING_SIZE, 5, 1'b1);
      reg_write(REG_REC_BASE_LO, 32'h0000_8000, 1'b1);
      reg_expect(REG_RING_SIZE, 2, "RING_SIZE after a write while busy");
    end

    wait_head(1, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "conv_one: engine halted")
    expect_irq(32'h1 << IRQ_DONE, "conv_one");
    reg_expect(REG_STATUS, 0, "STATUS after the layer");
    check_queued();
    check_counters("conv_one");
    reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * CNT_CYCLES), low);
    reg_read(REG_COUNTER_BASE + APB_ADDR_W'(8 * CNT_CYCLES + 4), high);
    `BZ_CHECK({high, low} > 0, "CYCLES counter zero after a layer")
  endtask

  // TOP_CONV_SHAPES
  task test_conv_shapes();
    shape_t shapes[$];
    string path;
    int vertical = 0;
    int horizontal = 0;
    int wraps = 0;
    int odd_channels = 0;
    int tiled = 0;
    int index = 0;

    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/conv_shapes.json";
    read_shapes(path, shapes);
    `BZ_CHECK(shapes.size() == 20, $sformatf("%0d shapes in %s, expected 20", shapes.size(), path))
    ring_program(3);

    while (index < shapes.size()) begin
      int batch;
      batch = $urandom_range(1, 4);
      store.set_traffic($urandom_range(1, 60), $urandom_range(1, 60), $urandom_range(0, 25),
                        $urandom_range(0, 25), 1'($urandom_range(0, 1)));
      for (int k = 0; k < batch && index < shapes.size(); k++) begin
        bz_tb_layer layer;
        passes_t passes;
        bit last;
        last = k == batch - 1 || index == shapes.size() - 1;
        layer =
            make_conv($sformatf("shape %0d", index), shapes[index], last ? FLAG_IRQ : 0, index % 5);
        passes = passes_of(layer.desc);
        $display(
            "shape %0d: C %0d M %0d H %0d W %0d R %0d S %0d, p4 %0d ce %0d rows %0d cols %0d tile_h %0d, passes %0d x %0d%s",
            index, shapes[index].c, shapes[index].m, shapes[index].h, shapes[index].w,
            shapes[index].r, shapes[index].s, field(layer.desc[W_FOLD], 0, 3), field(
            layer.desc[W_FOLD], 4, 4), field(layer.desc[W_FOLD], 8, 5), field(
            layer.desc[W_FOLD], 16, 5), field(layer.desc[W_TILE], 0, 16), passes.vertical,
            passes.horizontal, passes.wrap ? ", wraps" : "");
        vertical += int'(passes.vertical > 1);
        horizontal += int'(passes.horizontal > 1);
        wraps += int'(passes.wrap);
        tiled += int'(passes.tiles > 1);
        odd_channels += int'(shapes[index].c % 4 != 0 || shapes[index].m % 4 != 0);
        ring_put(layer);
        index++;
      end
      run_queued(watchdog_cycles, "conv_shapes");
      expect_irq(32'h1 << IRQ_DONE, "conv_shapes batch");
    end

    $display(
        "cover: %0d with several vertical passes, %0d several horizontal, %0d wrapping, %0d tiled, %0d odd channel counts",
        vertical, horizontal, wraps, tiled, odd_channels);
    `BZ_CHECK(vertical > 0 && horizontal > 0 && wraps > 0 && tiled > 0 && odd_channels > 0,
              "a folding cover point of top_conv_shapes was not hit")
  endtask

  // TOP_CONV_B2B
  task test_conv_b2b();
    bz_tb_layer first;
    bz_tb_layer second;
    bz_tb_layer dependent;
    bz_tb_layer others[$];
    bit halted;
    int out_base;
    int out_size;

    ring_program(2);
    first = make_conv("b2b first", conv_shape(8, 12, 10, 10, 3, 1, 1), 0, 0);
    out_base = region_base(first.desc, RG_OUT);
    out_size = region_size(first.desc, RG_OUT);
    second = make_conv("b2b second", conv_shape(12, 8, 9, 11, 3, 1, 1), 0, 0, 0, 0, 0, out_base);
    `BZ_CHECK(regions_overlap(second.desc, out_base, out_size),
                  "b2b: second layer's GLB regions miss the first layer's output region")
    dependent = make_conv(
        "b2b dependent",
        conv_shape(
            12, 8, first.e, first.f, 3, 1, 1
        ),
        FLAG_BARRIER,
        0,
        first.out_addr,
        first.out_row_stride,
        first.out_group_stride
    );

    // Three layers fill the ring, then more wrap around it
    ring_put(first);
    ring_put(second);
    ring_put(dependent);
    doorbell();
    others.push_back(make_fence(1'b1));
    others.push_back(make_conv("b2b fourth", conv_shape(4, 4, 6, 6, 1, 1, 0), 0, 2));
    others.push_back(make_conv("b2b fifth", conv_shape(6, 7, 7, 5, 2, 1, 0), 0, 0));
    others.push_back(make_conv("b2b sixth", conv_shape(16, 8, 6, 6, 3, 1, 1), FLAG_IRQ, 1));
    foreach (others[i]) begin
      wait_room(watchdog_cycles);
      ring_put(others[i]);
      doorbell();
    end
    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    `BZ_CHECK(!halted, "b2b: engine halted")
    check_queued();
    `BZ_CHECK(vif.irq, "b2b: o_irq low at the end")
    reg_write(REG_IRQ_STATUS, '1);
  endtask

  // TOP_RESET
  task test_reset();
    bz_tb_layer layer;
    bz_tb_layer busy[$];
    longint unsigned start;
    bit hit;
    bit halted;

    store.set_traffic(40, 80, 10, 10, 1'b1);
    ring_program(2);
    busy.push_back(make_conv("reset first", conv_shape(16, 16, 14, 14, 3, 1, 1), 0, 0));
    busy.push_back(make_conv("reset second", conv_shape(16, 16, 14, 14, 3, 1, 1), 0, 0));
    foreach (busy[i]) ring_put(busy[i]);
    doorbell();

    // Reset once reads and writes are both outstanding
    start = vif.cycle;
    hit   = 1'b0;
    while (vif.cycle - start < watchdog_cycles / 2) begin
      @(negedge vif.clk);
      if (store.reads_outstanding > 0 && store.writes_outstanding > 0) begin
        hit = 1'b1;
        break;
      end
    end
    `BZ_CHECK(hit, "reads and writes never outstanding together before the reset")
    $display("reset at cycle %0d with %0d reads and %0d writes outstanding", vif.cycle,
             store.reads_outstanding, store.writes_outstanding);
    reset_with_access(5, "reset in traffic");
    queued.delete();
    `BZ_CHECK(store.reads_outstanding == 0 && store.writes_outstanding == 0,
              "memory model kept transactions over reset")
    reg_expect(REG_STATUS, 0, "STATUS after reset in traffic");
    reg_expect(REG_RING_HEAD, 0, "RING_HEAD after reset in traffic");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset in traffic");
    begin
      longint unsigned address_cycles;
      address_cycles = vif.address_cycles;
      repeat (100) @(posedge vif.clk);
      `BZ_CHECK(vif.address_cycles == address_cycles,
                "AXI traffic started after reset without ENABLE")
    end

    // A clean layer
    store.set_traffic(10, 10, 10, 10, 1'b1);
    ring_program(2);
    layer = make_conv("after reset", conv_shape(8, 12, 9, 9, 3, 1, 1), FLAG_IRQ, 0);
    ring_put(layer);
    doorbell();
    wait_head(1, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "after reset: engine halted")
    expect_irq(32'h1 << IRQ_DONE, "after reset");
    check_queued();
  endtask

  // TOP_ILLEGAL
  // One descriptor per legality rule, each broken from a legal mapped layer.
  task test_illegal();
    bz_tb_layer first;
    bz_tb_layer final_layer;
    bz_tb_layer base;
    bz_tb_layer bad[$];
    bit halted;

    ring_program(4);
    first = make_conv("before", conv_shape(8, 8, 6, 6, 3, 1, 1), 0, 0);
    base = make_conv("base", conv_shape(32, 8, 6, 6, 3, 1, 1), 0, 0);
    final_layer = make_conv("after", conv_shape(8, 4, 7, 7, 3, 1, 1), FLAG_IRQ, 0);

    for (int rule = 1; rule <= 8; rule++) begin
      bz_tb_layer layer;
      int detail;
      layer = new();
      layer.name = $sformatf("illegal rule %0d", rule);
      layer.desc = base.desc;
      layer.has_output = 1'b0;
      case (rule)
        1: layer.desc[W_OPCODE] = with_field(layer.desc[W_OPCODE], 0, 8, 32'h05);
        2: layer.desc[W_KERNEL] |= 32'h1 << 31;
        3: layer.desc[W_OPCODE] |= FLAG_POOL;
        4: layer.desc[W_OUTPUT] += 1;
        5: layer.desc[W_FOLD] = with_field(layer.desc[W_FOLD], 0, 3, 5);
        6: layer.desc[W_FOLD] = with_field(layer.desc[W_FOLD], 4, 4, 8);
        7:
        layer.desc[W_REGION+RG_OUT] =
            with_field(layer.desc[W_REGION+RG_OUT], 0, 16, glb_banks * BANK_WORDS - 1);
        8:
        layer.desc[W_REGION+RG_OUT] =
            with_field(layer.desc[W_REGION+RG_OUT], 0, 16, region_base(layer.desc, RG_WEIGHT));
        default: ;
      endcase
      detail = bz_model_check_desc(layer.desc);
      `BZ_CHECK(detail == rule, $sformatf("%s: model reports detail %0d", layer.name, detail))
      bad.push_back(layer);
    end

    ring_put(first);
    foreach (bad[i]) ring_put(bad[i]);
    ring_put(final_layer);
    doorbell();

    foreach (bad[i]) begin
      wait_head((bad[i].slot + 1) % ring_slots(), watchdog_cycles, halted);
      repeat (4) @(posedge vif.clk);
      reg_expect(REG_RING_HEAD, (bad[i].slot + 1) % ring_slots(), {bad[i].name, " head"});
      reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, {bad[i].name, " STATUS"});
      reg_expect(REG_ERR_INFO, {14'h0, 2'b00, 8'(i + 1), 8'h01}, {bad[i].name, " ERR_INFO"});
      reg_expect(REG_ERR_INDEX, bad[i].slot, {bad[i].name, " ERR_INDEX"});
      check_completed((bad[i].slot + 1) % ring_slots());
      expect_irq(32'h1 << IRQ_ERROR, bad[i].name);
      reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    end

    wait_head(ring_tail % ring_slots(), watchdog_cycles, halted);
    `BZ_CHECK(!halted, "illegal: engine halted after the last RESUME")
    expect_irq(32'h1 << IRQ_DONE, "layer after the illegal descriptors");
    check_queued();
  endtask

  // TOP_CONV_PERF
  task test_conv_perf();
    bz_tb_layer layer;
    longint unsigned cycles;
    longint unsigned macs;
    real fraction;

    dense = 1'b1;
    store.set_traffic(200, 200, 10, 0, 1'b1);
    ring_program(1);
    layer = make_conv("perf", conv_shape(64, 64, 28, 28, 3, 1, 1), FLAG_IRQ, 0);
    $display("perf folding: p4 %0d ce %0d rows %0d cols %0d tile_h %0d", field(layer.desc[W_FOLD],
                                                                               0, 3), field(
             layer.desc[W_FOLD], 4, 4), field(layer.desc[W_FOLD], 8, 5), field(
             layer.desc[W_FOLD], 16, 5), field(layer.desc[W_TILE], 0, 16));
    ring_put(layer);
    vif.desc_fetch_cycle = 0;
    vif.irq_cycle = 0;
    vif.measure = 1'b1;
    doorbell();
    wait (vif.irq_cycle != 0);
    vif.measure = 1'b0;
    expect_irq(32'h1 << IRQ_DONE, "perf");
    check_queued();

    cycles = vif.irq_cycle - vif.desc_fetch_cycle;
    macs = 64 * 64 * 9 * 28 * 28;
    fraction = real'(macs) / (real'(cycles) * 1024.0);
    $display(
        "perf: %0d cycles from descriptor fetch to interrupt, %0.1f%% of 1,024 MACs per cycle (target 85%%)",
        cycles, 100.0 * fraction);
  endtask

  // TOP_AXI_ERROR
  // SLVERR on every weight read of the middle layer. Its read address is the
  // DMA's choice, so the record address is only checked against the range.
  task test_axi_error();
    bz_tb_layer first;
    bz_tb_layer failing;
    bz_tb_layer next;
    bit halted;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    longint unsigned addr;

    ring_program(2);
    first = make_conv("error first", conv_shape(8, 8, 8, 8, 3, 1, 1), 0, 0);
    failing = make_conv("error failing", conv_shape(8, 12, 9, 9, 3, 1, 1), 0, 0);
    next = make_conv("error next", conv_shape(12, 8, 7, 7, 3, 1, 1), FLAG_IRQ, 0);
    store.add_error(failing.weight_addr, failing.weight_addr + failing.weight_bytes,
                    AXI_RESP_SLVERR, 1'b0);
    ring_put(first);
    ring_put(failing);
    ring_put(next);

    // The failing layer's record carries the error and no output is compared
    failing.has_output = 1'b0;
    failing.record[0]  = {6'h0, AXI_RESP_SLVERR, 8'h02, 16'(failing.slot)};
    failing.record[1]  = 32'h0000_0001;
    failing.error_low  = failing.weight_addr;
    failing.error_high = failing.weight_addr + failing.weight_bytes;
    doorbell();

    wait_head(2, watchdog_cycles, halted);
    repeat (8) @(posedge vif.clk);
    reg_expect(REG_RING_HEAD, 2, "head after the read error");
    reg_expect(REG_STATUS, 32'h1 << STATUS_HALTED, "STATUS after the read error");
    reg_expect(REG_ERR_INFO, {14'h0, AXI_RESP_SLVERR, 8'h00, 8'h02},
               "ERR_INFO after the read error");
    reg_expect(REG_ERR_INDEX, 1, "ERR_INDEX after the read error");
    reg_read(REG_ERR_ADDR_LO, low);
    reg_read(REG_ERR_ADDR_HI, high);
    addr = {high, low};
    `BZ_CHECK(addr >= failing.error_low && addr < failing.error_high,
              $sformatf("ERR_ADDR %h outside the error range", addr))
    check_completed(2);
    expect_irq(32'h1 << IRQ_ERROR, "read error");

    // The next layer runs as on a fresh block
    store.clear_errors();
    reg_write(REG_CTRL, (32'h1 << CTRL_ENABLE) | (32'h1 << CTRL_RESUME));
    wait_head(3, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "read error: engine halted after RESUME")
    expect_irq(32'h1 << IRQ_DONE, "layer after the read error");
    check_queued();
  endtask

  // TOP_SMOKE
  task test_smoke();
    bz_tb_layer layer;
    bit halted;

    ring_program(1);
    layer = make_conv("smoke", conv_shape(6, 8, 8, 7, 3, 1, 1), FLAG_IRQ, 0);
    ring_put(layer);
    doorbell();
    wait_head(1, watchdog_cycles, halted);
    `BZ_CHECK(!halted, "smoke: engine halted")
    expect_irq(32'h1 << IRQ_DONE, "smoke");
    check_queued();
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

  // Tests of derived environments are dispatched by overriding this task.
  virtual task run_test(string name);
    case (name)
      "top_regs": test_regs();
      "top_conv_one": test_conv_one();
      "top_conv_shapes": test_conv_shapes();
      "top_conv_b2b": test_conv_b2b();
      "top_reset": test_reset();
      "top_illegal": test_illegal();
      "top_conv_perf": test_conv_perf();
      "top_smoke": test_smoke();
      "top_axi_error": test_axi_error();
      default: `BZ_CHECK(0, $sformatf("unknown test %s", name))
    endcase
  endtask

endclass
