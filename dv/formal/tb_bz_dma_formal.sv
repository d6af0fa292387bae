// Runs the DMA formal harness with random short runs so that its sequence properties are checked.
`include "bz_tb_util.svh"

module tb_bz_dma_formal
  import bz_pkg::*;
  import bz_glb_pkg::*;
;

  localparam int RUNS = 3000;
  localparam int STALLS = 8;
  localparam int DONE_BY = 44;
  localparam int RUN_CYCLES = DONE_BY + 4;
  localparam int CYCLES = RUNS * RUN_CYCLES;
  localparam int PAGE_BEAT_W = 7;

  logic                        clk;
  logic                        rst_n = 1'b0;
  logic                        flush;
  logic                        awready;
  logic                        wready;
  axi_resp_e                   bresp;
  logic                        bvalid;
  logic                        arready;
  logic                        rid_tensor;
  logic                        rmark;
  axi_resp_e                   rresp;
  logic                        rvalid;
  logic                        desc_valid;
  logic      [ AXI_ADDR_W-1:0] desc_addr;
  logic                        load_valid;
  logic                        load_long;
  logic      [PAGE_BEAT_W-1:0] load_beat;
  glb_addr_t                   load_glb;
  logic                        store_valid;
  logic                        store_long;
  logic      [PAGE_BEAT_W-1:0] store_beat;
  glb_addr_t                   store_glb;
  logic                        glb_load_ready;
  logic                        glb_store_ready;
  logic                        glb_store_rvalid;
  logic                        glb_store_rmark;
  logic                        pick_beat;
  logic                        pick_word;
  int                          errors;
  int                          beats_written;
  int                          words_sent;
  int                          read_errors;
  int                          write_errors;
  int                          stall_odds;
  int                          longest_run;
  int                          full_budget_runs;
  int                          held_beats;
  int                          held_words;
  int                          carried_beats;

  bz_dma_formal #(
      .LOADS  (2),
      .STORES (2),
      .DESCS  (1),
      .STALLS (STALLS),
      .DONE_BY(DONE_BY)
  ) u_harness (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_flush           (flush),
      .i_axi_awready     (awready),
      .i_axi_wready      (wready),
      .i_axi_bresp       (bresp),
      .i_axi_bvalid      (bvalid),
      .i_axi_arready     (arready),
      .i_axi_rid_tensor  (rid_tensor),
      .i_axi_rmark       (rmark),
      .i_axi_rresp       (rresp),
      .i_axi_rvalid      (rvalid),
      .i_desc_req_valid  (desc_valid),
      .i_desc_req_addr   (desc_addr),
      .i_load_valid      (load_valid),
      .i_load_long       (load_long),
      .i_load_beat       (load_beat),
      .i_load_glb        (load_glb),
      .i_store_valid     (store_valid),
      .i_store_long      (store_long),
      .i_store_beat      (store_beat),
      .i_store_glb       (store_glb),
      .i_glb_load_ready  (glb_load_ready),
      .i_glb_store_ready (glb_store_ready),
      .i_glb_store_rvalid(glb_store_rvalid),
      .i_glb_store_rmark (glb_store_rmark),
      .i_pick_beat       (pick_beat),
      .i_pick_word       (pick_word)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_dma_formal", CYCLES + 100)

  // MARKS
  // A beat carries the mark exactly when the harness picks it, and a
  // refused beat is never picked, so its held mark stays zero.
  assign rmark           = u_harness.beat_pick;
  assign glb_store_rmark = u_harness.word_return;

  function automatic axi_resp_e random_resp();
    return ($urandom_range(19) == 0) ?
        (($urandom_range(1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : AXI_RESP_OKAY;
  endfunction

  // STIMULUS
  // Inputs change after the falling edge, from the harness state of the
  // cycle, so that every rule of the harness holds.
  always @(negedge clk) begin
    logic free;
    logic spare;
    logic open_tensor;
    logic open_desc;
    logic write_ready;
    logic flush_nxt;

    // Flush, free at first and then within the wait after an error report
    if (u_harness.free) begin
      flush_nxt = $urandom_range(9) == 0;
    end else if (u_harness.err_pending_r) begin
      flush_nxt = 32'(u_harness.err_wait_r) >= 8 || $urandom_range(3) == 0;
    end else begin
      flush_nxt = 1'b0;
    end
    flush <= flush_nxt;

    free        = u_harness.free;
    spare       = 32'(u_harness.stalls_r) < STALLS;
    open_tensor = u_harness.tensor_open;
    open_desc   = u_harness.desc_open;
    write_ready = u_harness.aw_open_r != '0 && u_harness.w_open_r != '0;

    // Commands, each run's two loads and two stores on their own halves of
    // the page and of the GLB
    if (!(u_harness.load_refused_r && !flush_nxt)) begin
      load_valid <= free && 32'(u_harness.loads_r) < 2 && $urandom_range(2) == 0;
      load_long  <= 1'($urandom_range(1));
      load_beat  <= PAGE_BEAT_W'(64 * int'(u_harness.loads_r) + $urandom_range(62));
      load_glb   <= glb_addr_t'(64 * int'(u_harness.loads_r) + $urandom_range(62));
    end
    if (!(u_harness.store_refused_r && !flush_nxt)) begin
      store_valid <= free && 32'(u_harness.stores_r) < 2 && $urandom_range(2) == 0;
      store_long  <= 1'($urandom_range(1));
      store_beat  <= PAGE_BEAT_W'(64 * int'(u_harness.stores_r) + $urandom_range(62));
      store_glb   <= glb_addr_t'(256 + 64 * int'(u_harness.stores_r) + $urandom_range(62));
    end
    if (!u_harness.desc_refused_r) begin
      desc_valid <= free && u_harness.descs_r == '0 && $urandom_range(3) == 0;
      desc_addr  <= AXI_ADDR_W'({33'($urandom_range(255)), 7'b0});
    end

    // Read channel
    if (!u_harness.r_refused_r) begin
      rvalid <= (open_tensor || open_desc) && !(spare && $urandom_range(stall_odds) == 0);
      rid_tensor <= open_tensor && (!open_desc || $urandom_range(1) == 0);
      rresp <= random_resp();
    end
    pick_beat <= !u_harness.r_refused_r && $urandom_range(1) == 0;

    // Write channel
    if (!u_harness.b_refused_r) begin
      bvalid <= write_ready && !(spare && $urandom_range(stall_odds) == 0);
      bresp  <= random_resp();
    end

    // Readies and GLB returns, held back at random until the budget is spent
    arready          <= !(spare && $urandom_range(stall_odds) == 0);
    awready          <= !(spare && $urandom_range(stall_odds) == 0);
    wready           <= !(spare && $urandom_range(stall_odds) == 0);
    glb_load_ready   <= !(spare && $urandom_range(stall_odds) == 0);
    glb_store_ready  <= !(spare && $urandom_range(stall_odds) == 0);
    glb_store_rvalid <= u_harness.glb_due != '0 && !(spare && $urandom_range(stall_odds) == 0);
    pick_word        <= $urandom_range(1) == 0;
  end

  // RUNS
  initial begin
    `BZ_SEED
    {flush, awready, wready, bvalid, arready, rid_tensor, rvalid, desc_valid, load_valid,
     store_valid, glb_load_ready, glb_store_ready, glb_store_rvalid, pick_beat, pick_word} = '0;
    {load_long, load_beat, load_glb, store_long, store_beat, store_glb, desc_addr} = '0;
    bresp = AXI_RESP_OKAY;
    rresp = AXI_RESP_OKAY;
    errors = 0;
    beats_written = 0;
    words_sent = 0;
    read_errors = 0;
    write_errors = 0;
    longest_run = 0;
    full_budget_runs = 0;
    held_beats = 0;
    held_words = 0;
    carried_beats = 0;
    for (int run = 0; run < RUNS; run++) begin
      // Dense stalls spend the budget early and sparse ones spread it out
      stall_odds = $urandom_range(4);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      repeat (RUN_CYCLES - 1) @(posedge clk);
    end
    $display("tracked beats written %0d, tracked words sent %0d, read errors %0d, write errors %0d",
             beats_written, words_sent, read_errors, write_errors);
    $display("runs that spent the stall budget %0d, longest run ended by cycle %0d",
             full_budget_runs, longest_run);
    $display("tracked beats after a held GLB ready %0d, tracked words after a held WREADY %0d",
             held_beats, held_words);
    $display("strobed W beats held across a flush %0d", carried_beats);
    `BZ_CHECK(beats_written > RUNS / 4, "too few tracked beats written")
    `BZ_CHECK(words_sent > RUNS / 4, "too few tracked words sent")
    `BZ_CHECK(read_errors > 50 && write_errors > 50, "too few error responses")
    `BZ_CHECK(full_budget_runs > RUNS / 4, "too few runs spent the stall budget")
    `BZ_CHECK(held_beats > 50 && held_words > 50, "too few tracked transfers under backpressure")
    `BZ_FINISH("tb_bz_dma_formal")
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.clear_n) begin
      beats_written <= beats_written + int'(u_harness.beat_write);
      words_sent    <= words_sent + int'(u_harness.word_send);
      read_errors   <= read_errors + int'(u_harness.r_err);
      write_errors  <= write_errors + int'(u_harness.b_err);
      held_beats    <= held_beats + int'(u_harness.beat_write && u_harness.glb_load_refused_r);
      held_words    <= held_words + int'(u_harness.word_send && u_harness.w_refused_r);
    end
    if (rst_n && u_harness.w_hs && u_harness.w_carried_r && u_harness.axi_wstrb != '0) begin
      carried_beats <= carried_beats + 1;
    end
    if (rst_n && !u_harness.ended && int'(u_harness.cycle_r) + 1 > longest_run) begin
      longest_run <= int'(u_harness.cycle_r) + 1;
    end
    if (rst_n && int'(u_harness.cycle_r) == DONE_BY && 32'(u_harness.stalls_r) == STALLS) begin
      full_budget_runs <= full_budget_runs + 1;
    end
  end

endmodule
