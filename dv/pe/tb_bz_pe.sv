`include "bz_tb_util.svh"
`include "bz_pe_tb_drive.svh"

module tb_bz_pe;

  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_pe_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_PASSES = 2000;

  int row;
  bit head_row;

  logic clk;
  logic rst_n;
  logic flush;

  logic cfg_valid;
  logic cfg_ready;
  bz_pe_cfg_t cfg_data;
  logic if_valid;
  logic if_ready;
  ifmap_half_t if_data;
  logic fcfg_valid;
  logic fcfg_ready;
  bz_pe_fcfg_t fcfg_data;
  logic flt_valid;
  logic flt_ready;
  filter_beat_t flt_data;
  logic ps_in_valid;
  logic ps_in_ready;
  lane_word_t ps_in_data;
  logic ps_out_valid;
  logic ps_out_ready;
  lane_word_t ps_out_data;
  logic idle;
  logic [3:0] ev_macs;
  logic [6:0] ev_rf_bytes;
  logic [5:0] ev_array_bytes;
  logic ev_stall;

  bz_pe u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_row           (ROW_IDX_W'(row)),
      .i_col           (COL_IDX_W'(3)),
      .i_cfg_valid     (cfg_valid),
      .o_cfg_ready     (cfg_ready),
      .i_cfg           (cfg_data),
      .i_if_valid      (if_valid),
      .o_if_ready      (if_ready),
      .i_if_data       (if_data),
      .i_fcfg_valid    (fcfg_valid),
      .o_fcfg_ready    (fcfg_ready),
      .i_fcfg          (fcfg_data),
      .i_flt_valid     (flt_valid),
      .o_flt_ready     (flt_ready),
      .i_flt_data      (flt_data),
      .i_ps_valid      (ps_in_valid),
      .o_ps_ready      (ps_in_ready),
      .i_ps_data       (ps_in_data),
      .o_ps_valid      (ps_out_valid),
      .i_ps_ready      (ps_out_ready),
      .o_ps_data       (ps_out_data),
      .i_flush         (flush),
      .o_idle          (idle),
      .o_ev_macs       (ev_macs),
      .o_ev_rf_bytes   (ev_rf_bytes),
      .o_ev_array_bytes(ev_array_bytes),
      .o_ev_stall      (ev_stall)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_pe", WATCHDOG_CYCLES)

  // TEST STATE
  int errors;
  // Icarus Verilog keeps class handles only in fixed arrays, and a handle is
  // copied out of the array before a member is read.
  bz_pe_pass passes[MAX_PASSES];
  int pass_count;
  bz_pe_pass list[MAX_PASSES];  // the next list, built before load
  int list_size;
  lane_word_t expected[$];
  int expected_pass[$];
  int out_cycle[$];
  int gap_percent;
  int stall_percent;
  int hold_percent;
  int hold_left;
  logic restart;  // clears the drivers before a new list
  logic drop;  // drivers hold nothing while the PE is flushed or reset
  int cycle;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // CONFIGURATION DRIVERS
  int cfg_sent;
  int fcfg_sent;

  `BZ_PE_CFG_DRIVER(cfg_valid, cfg_ready, cfg_data, cfg_sent, cfg)
  `BZ_PE_CFG_DRIVER(fcfg_valid, fcfg_ready, fcfg_data, fcfg_sent, fcfg)

  // STREAM DRIVERS
  // Halves and filter beats of a pass follow its configuration, as they do on
  // the row bus.
  int if_pass;
  int if_half;
  int flt_pass;
  int flt_beat;
  int in_pass;
  int in_word;

  `BZ_PE_STREAM_DRIVER(if_valid, if_ready, if_data, if_pass, if_half, halves, p.active,
                       cfg_sent > pass_index, half)
  `BZ_PE_STREAM_DRIVER(flt_valid, flt_ready, flt_data, flt_pass, flt_beat, beats, p.active,
                       fcfg_sent > pass_index, beat)
  `BZ_PE_STREAM_DRIVER(ps_in_valid, ps_in_ready, ps_in_data, in_pass, in_word, chain_words,
                       p.takes_input(head_row), 1'b1, psum_in)

  // CHAIN OUTPUT MONITOR
  int out_count;
  int ready_low;  // cycles of the current list with i_ps_ready low
  int checked;  // over every list of the run

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n || restart) begin
        out_count <= 0;
        ready_low <= 0;
      end else if (ps_out_valid && ps_out_ready && !drop) begin
        if (out_count >= expected.size()) begin
          `BZ_CHECK(0, $sformatf("chain word %h beyond the %0d expected", ps_out_data,
                                 expected.size()))
        end else begin
          `BZ_CHECK(ps_out_data == expected[out_count], $sformatf(
                    "chain word %0d of pass %0d is %h, expected %h",
                    out_count,
                    expected_pass[out_count],
                    ps_out_data,
                    expected[out_count]
                    ))
          out_cycle.push_back(cycle);
          checked++;
        end
        out_count <= out_count + 1;
      end
      if (rst_n && !restart && !ps_out_ready) ready_low <= ready_low + 1;
      // Long holds fill the psum scratchpad behind a stalled chain.
      if (hold_left > 0) begin
        hold_left--;
        ps_out_ready <= 1'b0;
      end else if (chance(hold_percent)) begin
        hold_left = $urandom_range(10, 80);
        ps_out_ready <= 1'b0;
      end else begin
        ps_out_ready <= !chance(stall_percent);
      end
    end
  end

  // EVENT TOTALS
  longint macs_seen;
  longint rf_seen;
  longint array_seen;
  longint stall_seen;
  longint macs_model;
  longint rf_model;
  longint array_model;

  initial begin
    forever begin
      @(posedge clk);
      if (restart) begin
        macs_seen  <= 0;
        rf_seen    <= 0;
        array_seen <= 0;
        stall_seen <= 0;
      end else begin
        macs_seen  <= macs_seen + longint'(ev_macs);
        rf_seen    <= rf_seen + longint'(ev_rf_bytes);
        array_seen <= array_seen + longint'(ev_array_bytes);
        stall_seen <= stall_seen + longint'(ev_stall);
      end
    end
  end

  // RESET BEHAVIOUR
  // No port may accept a transfer while the PE is in reset.
  logic in_reset_r;

  initial begin
    forever begin
      @(posedge clk);
      in_reset_r <= !rst_n;
      if (!rst_n && in_reset_r) begin
        `BZ_CHECK(!cfg_ready && !fcfg_ready && !if_ready && !flt_ready && !ps_in_ready,
                  "a ready is high during reset")
        `BZ_CHECK(!ps_out_valid, "chain output valid during reset")
      end
    end
  end

  // LIST CONTROL
  function automatic void add_pass(bz_pe_pass p);
    if (list_size == MAX_PASSES) $fatal(1, "more than %0d passes in a list", MAX_PASSES);
    list[list_size] = p;
    list_size++;
  endfunction

  task automatic load();
    @(negedge clk);
    restart = 1'b1;
    for (int i = 0; i < list_size; i++) passes[i] = list[i];
    pass_count = list_size;
    expected.delete();
    expected_pass.delete();
    out_cycle.delete();
    macs_model = 0;
    rf_model = 0;
    array_model = 0;
    for (int i = 0; i < pass_count; i++) begin
      bz_pe_pass p;
      p = passes[i];
      if (p.sends_words()) begin
        for (int w = 0; w < p.chain_words(); w++) begin
          expected.push_back(p.expected(w));
          expected_pass.push_back(i);
        end
      end
      if (p.active) begin
        macs_model += longint'(p.f) * p.pixel_cycles() * ((p.w4 && !p.depthwise) ? 8 : 4);
        rf_model += longint'(p.f) * p.pixel_cycles() *
            ((p.depthwise ? 4 : (p.w4 ? 2 : 1)) + 4) + 8 * p.beats() + 4 * p.kept_entries() +
            32 * p.chain_words();
        array_model += 8 * p.beats() + 16 * p.halves() + (p.takes_input(
            head_row
        ) ? 16 * p.chain_words() : 0);
      end
    end
    @(negedge clk);
    restart = 1'b0;
    drop = 1'b0;
  endtask

  task automatic wait_done(input int limit, input string what);
    int waited;
    waited = 0;
    while (!(out_count == expected.size() && idle && !cfg_valid && !fcfg_valid &&
             if_pass >= pass_count && flt_pass >= pass_count && in_pass >= pass_count))
    begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        `BZ_CHECK(0, $sformatf("%s: %0d of %0d chain words after %0d cycles", what, out_count,
                               expected.size(), limit))
        return;
      end
    end
    // events are registered
    repeat (2) @(negedge clk);
  endtask

  task automatic check_events(input string what);
    `BZ_CHECK(macs_seen == macs_model, $sformatf("%s: %0d MACs counted, model %0d", what,
                                                 macs_seen, macs_model))
    `BZ_CHECK(rf_seen == rf_model, $sformatf("%s: %0d RF bytes counted, model %0d", what, rf_seen,
                                             rf_model))
    `BZ_CHECK(array_seen == array_model, $sformatf("%s: %0d array bytes counted, model %0d", what,
                                                   array_seen, array_model))
  endtask

  function automatic bz_pe_pass random_pass(int max_f);
    bz_pe_pass p;
    p = new();
    p.shape(max_f);
    p.pick_role(head_row);
    p.fill(head_row);
    return p;
  endfunction

  function automatic bz_pe_pass directed_pass(bit depthwise, bit w4, int p4, int ce, int s, int u,
                                              int f);
    bz_pe_pass p;
    p = new();
    p.set_shape(depthwise, w4, p4, ce, s, u, f);
    p.fill(head_row);
    return p;
  endfunction

  // QUIET INPUTS
  // Cancel a hold drawn during the list before as well, because it would
  // otherwise keep i_ps_ready low at the start of a rate list.
  task automatic quiet_inputs();
    gap_percent   = 0;
    stall_percent = 0;
    hold_percent  = 0;
    hold_left     = 0;
  endtask

  // TESTS
  task automatic run_random(int count, int max_f);
    list_size = 0;
    for (int i = 0; i < count; i++) begin
      add_pass(random_pass(chance(10) ? 5 * max_f : max_f));
    end
    load();
    wait_done(2_000_000, "random list");
    check_events("random list");
    cover_shapes();
  endtask

  // Every kind of pass that the loops treat differently must appear in a
  // random list.
  task automatic cover_shapes();
    int depthwise = 0;
    int w4 = 0;
    int whole = 0;
    int skip_ahead = 0;
    int straddle = 0;
    int wide = 0;
    int through = 0;
    int idle_passes = 0;
    int input_sums = 0;
    for (int i = 0; i < pass_count; i++) begin
      bz_pe_pass p;
      p = passes[i];
      if (p.active) begin
        if (p.depthwise) depthwise++;
        if (p.w4) w4++;
        if (p.words > 8) whole++;
        if (p.u > p.s) skip_ahead++;
        if (p.ce % 4 != 0 && 4 % p.ce != 0) straddle++;
        if (p.ce == 8) wide++;
        if (p.takes_input(head_row)) input_sums++;
      end else if (p.through) begin
        through++;
      end else begin
        idle_passes++;
      end
    end
    $display("passes: %0d depthwise, %0d 4-bit, %0d whole-scratchpad, %0d with U > S,", depthwise,
             w4, whole, skip_ahead);
    $display("  %0d with ce 3 to 7, %0d with ce 8, %0d adding chain input, %0d through, %0d idle",
             straddle, wide, input_sums, through, idle_passes);
    `BZ_CHECK(
        depthwise > 0 && w4 > 0 && whole > 0 && skip_ahead > 0 && straddle > 0 && wide > 0 && input_sums > 0 && idle_passes > 0 && (head_row || through > 0),
        "a kind of pass is missing from the random list")
  endtask

  // Flush or reset lands at a random point of a list, and a clean list
  // follows right after.
  task automatic run_interrupted(int rounds);
    for (int round = 0; round < rounds; round++) begin
      bit use_reset;
      list_size = 0;
      for (int i = 0; i < 6; i++) add_pass(random_pass(10));
      load();
      repeat ($urandom_range(5, 600)) @(negedge clk);
      use_reset = round % 2 == 1;
      drop = 1'b1;
      if (use_reset) rst_n = 1'b0;
      else flush = 1'b1;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
      flush = 1'b0;
      @(negedge clk);
      `BZ_CHECK(idle, $sformatf("not idle right after %s", use_reset ? "reset" : "flush"))
      list_size = 0;
      for (int i = 0; i < 5; i++) add_pass(random_pass(8));
      load();
      wait_done(100_000, "list after interruption");
      check_events("list after interruption");
    end
  endtask

  // With every input always present and no backpressure, chain words of a
  // pass are exactly S ce K cycles apart, across pass boundaries too.
  task automatic run_rate();
    int group_cycles;
    int gaps;
    quiet_inputs();
    list_size = 0;
    add_pass(directed_pass(0, 0, 4, 1, 3, 1, 40));
    add_pass(directed_pass(0, 0, 4, 1, 3, 1, 30));
    add_pass(directed_pass(0, 1, 2, 2, 3, 1, 30));
    add_pass(directed_pass(0, 0, 2, 8, 1, 1, 24));
    add_pass(directed_pass(0, 0, 1, 1, 1, 1, 40));
    add_pass(directed_pass(1, 0, 1, 1, 3, 2, 40));
    add_pass(directed_pass(1, 0, 1, 1, 1, 1, 60));
    add_pass(directed_pass(0, 1, 4, 1, 5, 1, 20));
    load();
    wait_done(100_000, "rate list");
    check_events("rate list");
    `BZ_CHECK(ready_low == 0, $sformatf("rate list: i_ps_ready low for %0d cycles", ready_low))
    gaps = 0;
    for (int w = 1; w < out_cycle.size(); w++) begin
      bz_pe_pass p;
      p = passes[expected_pass[w]];
      group_cycles = p.s * p.ce * p.k_steps();
      if (out_cycle[w] - out_cycle[w-1] != group_cycles) begin
        gaps++;
        `BZ_CHECK(0, $sformatf(
                         "chain word %0d of pass %0d came %0d cycles after the last, expected %0d",
                         w, expected_pass[w], out_cycle[w] - out_cycle[w-1], group_cycles))
      end
    end
    $display("rate at row %0d: %0d chain words, %0d off-rate gaps", row, out_cycle.size(), gaps);
  endtask

  // Corner shapes of the convolution modes, with random gaps and stalls: the
  // 11x11 stride-4 row of a 227-wide image (npos 227, not a multiple of the
  // stride), 10 and 11 taps that leave no room for a lookahead block, woven
  // groups at the scratchpad limits and 4-bit weights filling the block.
  task automatic run_shapes();
    list_size = 0;
    add_pass(directed_pass(0, 0, 2, 1, 11, 4, 55));
    add_pass(directed_pass(0, 1, 4, 1, 11, 4, 55));
    add_pass(directed_pass(1, 0, 1, 1, 11, 4, 55));
    add_pass(directed_pass(0, 0, 1, 1, 10, 3, 20));
    add_pass(directed_pass(0, 0, 2, 2, 7, 2, 30));
    add_pass(directed_pass(0, 1, 4, 2, 7, 1, 16));
    add_pass(directed_pass(0, 0, 4, 8, 1, 1, 24));
    add_pass(directed_pass(0, 1, 4, 8, 2, 1, 20));
    add_pass(directed_pass(0, 0, 4, 4, 1, 1, 33));
    add_pass(directed_pass(1, 0, 1, 1, 3, 2, 28));
    load();
    wait_done(400_000, "shape list");
    check_events("shape list");
  endtask

  // Fully connected passes (S = U = 1, f = npos = Nt) with every p4 and ce,
  // INT8 and 4-bit weights. The first list runs with gaps and stalls, the
  // second with every input present, where each position must take exactly
  // T = p4 ce K cycles and chain words leave every ce K cycles.
  task automatic run_fc();
    int ces[4] = '{1, 2, 4, 8};
    int gaps;
    int bubbles;
    int words;
    list_size = 0;
    for (int i = 0; i < 48; i++) begin
      int ce;
      ce = (i % 2 == 0) ? 8 : ces[$urandom_range(3)];
      add_pass(directed_pass(
               0, 1'($urandom_range(1)), $urandom_range(MAX_P4, 1), ce, 1, 1, $urandom_range(40, 1)
               ));
    end
    load();
    wait_done(400_000, "fc list");
    check_events("fc list");

    quiet_inputs();
    list_size = 0;
    for (int p4 = 1; p4 <= MAX_P4; p4++) begin
      add_pass(directed_pass(0, 0, p4, 8, 1, 1, 16));
      add_pass(directed_pass(0, 1, p4, 8, 1, 1, 16));
    end
    add_pass(directed_pass(0, 0, 2, 4, 1, 1, 9));
    add_pass(directed_pass(0, 1, 3, 2, 1, 1, 7));
    add_pass(directed_pass(0, 0, 4, 1, 1, 1, 1));
    load();
    wait_done(100_000, "fc rate list");
    check_events("fc rate list");
    `BZ_CHECK(ready_low == 0, $sformatf("fc rate list: i_ps_ready low for %0d cycles", ready_low))
    // A block above 256 bytes loads only after the pass before it has read
    // its weights, so a pass change next to one may take a few cycles more.
    gaps = 0;
    bubbles = 0;
    for (int w = 1; w < out_cycle.size(); w++) begin
      bz_pe_pass p;
      bz_pe_pass previous;
      p = passes[expected_pass[w]];
      previous = passes[expected_pass[w-1]];
      if (out_cycle[w] - out_cycle[w-1] != p.ce * p.k_steps()) begin
        if (expected_pass[w] != expected_pass[w-1] && (p.words > 8 || previous.words > 8)) begin
          bubbles += out_cycle[w] - out_cycle[w-1] - p.ce * p.k_steps();
        end else begin
          gaps++;
          `BZ_CHECK(0, $sformatf(
                    "chain word %0d of pass %0d came %0d cycles after the last, expected %0d",
                    w,
                    expected_pass[w],
                    out_cycle[w] - out_cycle[w-1],
                    p.ce * p.k_steps()
                    ))
        end
      end
    end
    words = 0;
    for (int i = 0; i < pass_count; i++) begin
      bz_pe_pass p;
      int first;
      int last;
      p = passes[i];
      first = out_cycle[words];
      last = out_cycle[words+p.chain_words()-1];
      `BZ_CHECK(last - first + p.ce * p.k_steps() == p.f * p.pixel_cycles(), $sformatf(
                "fc pass %0d took %0d cycles for %0d positions of T = %0d",
                i,
                last - first + p.ce * p.k_steps(),
                p.f,
                p.pixel_cycles()
                ))
      words += p.chain_words();
    end
    $display(
        "fc rate at row %0d: %0d chain words, %0d off-rate gaps, %0d cycles at changes to or from blocks above 256 bytes",
        row, out_cycle.size(), gaps, bubbles);
  endtask

  // Shapes that the interface's scratchpad rule admits although a half can
  // straddle two positions (ce of 3, 5 or 7 with S ce above 13). Each list
  // must finish like any other.
  task automatic run_straddle();
    int shapes[3][2] = '{'{3, 5}, '{5, 3}, '{7, 2}};
    quiet_inputs();
    foreach (shapes[i]) begin
      list_size = 0;
      add_pass(directed_pass(0, 0, 1, shapes[i][0], shapes[i][1], 1, 6));
      load();
      wait_done(20_000, $sformatf("ce %0d with S %0d", shapes[i][0], shapes[i][1]));
      drop  = 1'b1;
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end
  endtask

  initial begin
    string mode;
    int count;
    `BZ_SEED
    errors = 0;
    checked = 0;
    pass_count = 0;
    list_size = 0;
    cycle = 0;
    in_reset_r = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    drop = 1'b0;
    restart = 1'b0;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("row=%d", row)) row = 0;
    head_row = row == 0;
    if (!$value$plusargs("passes=%d", count)) count = 200;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 30;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 30;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 2;
    hold_left = 0;
    $display("mode %s, row %0d, gaps %0d%%, stalls %0d%%", mode, row, gap_percent, stall_percent);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Icarus Verilog compares a string wrongly in a case statement.
    if (mode == "random") begin
      run_random(count, 12);
    end else if (mode == "interrupt") begin
      run_interrupted(count);
    end else if (mode == "straddle") begin
      run_straddle();
    end else if (mode == "shapes") begin
      run_shapes();
    end else if (mode == "fc") begin
      run_fc();
    end else if (mode == "rate") begin
      run_rate();
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      row = 7;
      head_row = 1'b0;
      rst_n = 1'b1;
      run_rate();
    end else begin
      `BZ_CHECK(0, $sformatf("unknown mode %s", mode))
    end

    $display("%0d chain words checked, %0d MACs in the last list, %0d stall cycles", checked,
             macs_seen, stall_seen);
    `BZ_FINISH("tb_bz_pe")
  end

endmodule
