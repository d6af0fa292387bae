class bz_pe_pass;

  bit depthwise;
  bit w4;
  bit head_zero;
  bit active;
  bit through;
  int p4;
  int ce;
  int s;
  int u;
  int f;
  int npos;
  int words;
  logic [ROW_CNT_W-1:0] rows;
  logic [COL_CNT_W-1:0] cols;
  bit tail;

  int entry_base;  // row as sent, past npos * ce are filler
  int weight_base;  // words * 32 bytes as sent
  int psum_base;
  int expected_base;

  function int k_steps();
    if (depthwise) return 1;
    return w4 ? 2 : 4;
  endfunction

  // Cycles per output pixel.
  function int pixel_cycles();
    return p4 * s * ce * k_steps();
  endfunction

  function int kept_entries();
    return npos * ce;
  endfunction

  function int halves();
    return 2 * ((kept_entries() + 7) / 8);
  endfunction

  function int beats();
    return words * 4;
  endfunction

  function int chain_words();
    return f * p4;
  endfunction

  function bit takes_input(bit head_row);
    return through || (active && !(head_row && head_zero));
  endfunction

  function bit sends_words();
    return active || through;
  endfunction

  function bz_pe_cfg_t cfg();
    bz_pe_cfg_t c;
    c = '0;
    c.pass.mode = depthwise ? PE_MODE_DW : PE_MODE_CONV;
    c.pass.w4 = w4;
    c.pass.p4 = P4_W'(p4);
    c.pass.ce = CE_W'(ce);
    c.pass.s = KERNEL_W'(s);
    c.pass.u = STRIDE_W'(u);
    c.pass.f = IMG_W'(f);
    c.pass.npos = IMG_W'(npos);
    c.pass.rows = rows;
    c.pass.cols = cols;
    c.pass.head_zero = head_zero;
    c.pass.npos_ce = NPOS_CE_W'(npos * ce);
    c.pass.u_ce = U_CE_W'(u * ce);
    c.pass.s_ce = S_CE_W'(s * ce);
    c.pass.f_p4 = F_P4_W'(f * p4);
    c.active = active;
    c.through = through;
    c.tail = tail;
    return c;
  endfunction

  function bz_pe_fcfg_t fcfg();
    bz_pe_fcfg_t c;
    c.active = active;
    c.words  = WBLK_WORDS_W'(words);
    return c;
  endfunction

  function ifmap_half_t half(int index);
    ifmap_half_t h;
    for (int e = 0; e < 4; e++) begin
      h[e*32+:32] = pass_entries[entry_base+4*index+e];
    end
    return h;
  endfunction

  function filter_beat_t beat(int index);
    filter_beat_t b;
    for (int i = 0; i < 8; i++) begin
      b[i*8+:8] = pass_weights[weight_base+8*index+i];
    end
    return b;
  endfunction

  function lane_word_t psum_in(int index);
    return pass_psums[psum_base+index];
  endfunction

  function lane_word_t expected(int index);
    return pass_expected[expected_base+index];
  endfunction

  // REFERENCE
  function int signed activation(logic [31:0] entry, int channel);
    return int'($signed(entry[channel*8+:8]));
  endfunction

  function int signed weight(int index);
    logic [7:0] value;
    value = pass_weights[weight_base+index];
    return int'($signed(value));
  endfunction

  function int signed nibble(int index, bit high);
    logic [7:0] value;
    logic [3:0] n;
    value = pass_weights[weight_base+index];
    n = high ? value[7:4] : value[3:0];
    return int'($signed(n));
  endfunction

  // Weight bytes are addressed with the block layout of the interface, not
  // with the loop order of the RTL. The loop indices are declared ahead of
  // the loops, because Icarus Verilog 13 crashes on a method call inside a
  // loop that declares its own index.
  function void compute(bit head_row);
    lane_word_t word;
    lane_word_t chain;
    logic [31:0] sum;
    logic [31:0] entry;
    int x;
    int q;
    int l;
    int tap;
    int g;
    int c;
    expected_base = pass_expected.size();
    for (x = 0; x < f; x++) begin
      for (q = 0; q < p4; q++) begin
        for (l = 0; l < 4; l++) begin
          sum = 0;
          if (active) begin
            for (tap = 0; tap < s; tap++) begin
              for (g = 0; g < ce; g++) begin
                entry = pass_entries[entry_base+(x*u+tap)*ce+g];
                if (depthwise) begin
                  sum += activation(entry, l) * weight((tap * ce + g) * 4 + l);
                end else if (w4) begin
                  for (c = 0; c < 4; c++) begin
                    sum += activation(entry, c) *
                        nibble(((((q * s + tap) * ce + g) * 2 + c / 2) * 4) + l, c[0]);
                  end
                end else begin
                  for (c = 0; c < 4; c++) begin
                    sum += activation(entry, c) *
                        weight(((((q * s + tap) * ce + g) * 4 + c) * 4) + l);
                  end
                end
              end
            end
          end
          if (takes_input(head_row)) begin
            chain = psum_in(x * p4 + q);
            sum += chain[l*32+:32];
          end
          word[l*32+:32] = sum;
        end
        pass_expected.push_back(word);
      end
    end
  endfunction

  // RANDOM PASSES
  function int pick_ce();
    int r;
    r = $urandom_range(0, 99);
    if (r < 35) return 1;
    if (r < 60) return 2;
    if (r < 75) return 4;
    if (r < 85) return 8;
    return $urandom_range(3, 7);
  endfunction

  // Draws a shape that fits the scratchpads. Channel groups that do not
  // divide four also keep S * ce at 13 or less, because a half that
  // straddles a position otherwise cannot enter a FIFO that holds the rest
  // of the window.
  function void shape(int max_f);
    forever begin
      depthwise = $urandom_range(0, 4) == 0;
      ce = depthwise ? $urandom_range(1, 2) : pick_ce();
      s = $urandom_range(1, 11);
      u = $urandom_range(1, 4);
      p4 = depthwise ? 1 : $urandom_range(1, 4);
      w4 = depthwise ? 1'b0 : 1'($urandom_range(0, 1));
      if (ce * (s - 1) + 4 > 16 || s * ce > 16) continue;
      if ((ce % 4 != 0 && 4 % ce != 0) && s * ce > 13) continue;
      if (pixel_cycles() * 4 > 512) continue;
      break;
    end
    f = $urandom_range(1, max_f);
    npos = (f - 1) * u + s;
    words = (pixel_cycles() * 4 + 31) / 32;
  endfunction

  // Picks what the PE does in the pass. Only PEs below the head forward.
  function void pick_role(bit head_row);
    int kind;
    kind = $urandom_range(0, 99);
    active = kind < 75;
    through = !head_row && kind >= 75 && kind < 90;
    head_zero = 1'($urandom_range(0, 1));
    rows = ROW_CNT_W'($urandom_range(1, 16));
    cols = COL_CNT_W'($urandom_range(1, 16));
    tail = 1'($urandom_range(0, 1));
  endfunction

  function void set_shape(bit depthwise_pass, bit w4_pass, int p4_pass, int ce_pass, int taps,
                          int stride, int pixels);
    depthwise = depthwise_pass;
    w4 = w4_pass;
    p4 = p4_pass;
    ce = ce_pass;
    s = taps;
    u = stride;
    f = pixels;
    npos = (f - 1) * u + s;
    words = (pixel_cycles() * 4 + 31) / 32;
    active = 1'b1;
    through = 1'b0;
    head_zero = 1'b1;
    rows = 16;
    cols = 16;
    tail = 1'b0;
  endfunction

  function void fill(bit head_row);
    int i;
    entry_base = pass_entries.size();
    for (i = 0; i < 4 * halves(); i++) pass_entries.push_back($urandom);
    weight_base = pass_weights.size();
    for (i = 0; i < words * 32; i++) pass_weights.push_back(8'($urandom));
    psum_base = pass_psums.size();
    if (takes_input(head_row)) begin
      for (i = 0; i < chain_words(); i++) begin
        pass_psums.push_back({$urandom, $urandom, $urandom, $urandom});
      end
    end
    compute(head_row);
  endfunction

endclass
