// Multicast test of the filter and ifmap buses through bz_noc and the row stages.
`include "bz_tb_util.svh"

// Helpers take whole ints and structs and use only some of their bits. The
// PE stand-ins update their own bookkeeping at once inside clocked processes.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module tb_bz_noc_mcast
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_noc_tb_pkg::*;
  import bz_seq_pkg::*;
  import bz_glb_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16
);

  localparam int PES = ARRAY_ROWS * ARRAY_COLS;
  localparam int RANDOM_PASSES = 40;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RATE_WORDS = 256;
  localparam int BEATS = GLB_WORD_W / $bits(filter_beat_t);
  localparam int HALVES = 2;
  localparam int PE_IDX_W = $clog2(PES);

  typedef struct packed {
    logic [31:0] pass;
    logic [63:0] data;
  } flt_item_t;

  typedef struct packed {
    logic [31:0] pass;
    ifmap_half_t data;
  } if_item_t;

  logic clk;
  logic rst_n;
  logic flush;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_noc_mcast", WATCHDOG_CYCLES)

  // DUT

  logic                             feed_flt_valid;
  logic                             feed_flt_ready;
  bz_filter_word_t                  feed_flt;
  logic                             feed_if_valid;
  logic                             feed_if_ready;
  bz_ifmap_word_t                   feed_if;

  logic            [ARRAY_ROWS-1:0] row_flt_valid;
  logic            [ARRAY_ROWS-1:0] row_flt_ready;
  bz_filter_word_t                  row_flt;
  logic            [ARRAY_ROWS-1:0] row_if_valid;
  logic            [ARRAY_ROWS-1:0] row_if_ready;
  bz_ifmap_word_t                   row_if;

  logic            [ARRAY_COLS-1:0] unused_col_psum_valid;
  lane_word_t      [ARRAY_COLS-1:0] unused_col_psum;
  logic            [ARRAY_COLS-1:0] unused_col_out_ready;
  logic                             unused_psum_cmd_ready;
  logic                             unused_prd_valid;
  bz_glb_req_t                      unused_prd_req;
  logic                             unused_pwr_valid;
  bz_glb_req_t                      unused_pwr_req;
  logic                             unused_ppu_valid;
  bz_psum_word_t                    unused_ppu;
  logic                             noc_idle;

  bz_noc #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_noc (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_filter_valid    (feed_flt_valid),
      .o_filter_ready    (feed_flt_ready),
      .i_filter          (feed_flt),
      .i_ifmap_valid     (feed_if_valid),
      .o_ifmap_ready     (feed_if_ready),
      .i_ifmap           (feed_if),
      .o_row_filter_valid(row_flt_valid),
      .i_row_filter_ready(row_flt_ready),
      .o_row_filter      (row_flt),
      .o_row_ifmap_valid (row_if_valid),
      .i_row_ifmap_ready (row_if_ready),
      .o_row_ifmap       (row_if),
      .o_col_psum_valid  (unused_col_psum_valid),
      .i_col_psum_ready  ('0),
      .o_col_psum        (unused_col_psum),
      .i_col_out_valid   ('0),
      .o_col_out_ready   (unused_col_out_ready),
      .i_col_out         ('0),
      .i_psum_cmd_valid  (1'b0),
      .o_psum_cmd_ready  (unused_psum_cmd_ready),
      .i_psum_cmd        ('0),
      .o_glb_prd_valid   (unused_prd_valid),
      .i_glb_prd_ready   (1'b0),
      .o_glb_prd_req     (unused_prd_req),
      .i_glb_prd_rvalid  (1'b0),
      .i_glb_prd_rdata   ('0),
      .o_glb_pwr_valid   (unused_pwr_valid),
      .i_glb_pwr_ready   (1'b0),
      .o_glb_pwr_req     (unused_pwr_req),
      .o_ppu_valid       (unused_ppu_valid),
      .i_ppu_ready       (1'b0),
      .o_ppu             (unused_ppu),
      .i_ppu_hold        ('0),
      .i_flush           (flush),
      .o_idle            (noc_idle)
  );

  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] cfg_valid;
  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] cfg_ready;
  bz_pe_cfg_t   [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] cfg;
  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] if_valid;
  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] if_ready;
  ifmap_half_t  [ARRAY_ROWS-1:0]                 if_data;
  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] fcfg_valid;
  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] fcfg_ready;
  bz_pe_fcfg_t  [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] fcfg;
  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] flt_valid;
  logic         [ARRAY_ROWS-1:0][ARRAY_COLS-1:0] flt_ready;
  filter_beat_t [ARRAY_ROWS-1:0]                 flt_data;
  logic         [ARRAY_ROWS-1:0]                 row_idle;
  logic         [ARRAY_ROWS-1:0]                 took_word_r;

  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : gen_row
    bz_noc_row #(
        .ARRAY_COLS(ARRAY_COLS)
    ) u_row (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_row          (ROW_IDX_W'(row)),
        .i_ifmap_valid  (row_if_valid[row]),
        .o_ifmap_ready  (row_if_ready[row]),
        .i_ifmap        (row_if),
        .i_filter_valid (row_flt_valid[row]),
        .o_filter_ready (row_flt_ready[row]),
        .i_filter       (row_flt),
        .o_pe_cfg_valid (cfg_valid[row]),
        .i_pe_cfg_ready (cfg_ready[row]),
        .o_pe_cfg       (cfg[row]),
        .o_pe_if_valid  (if_valid[row]),
        .i_pe_if_ready  (if_ready[row]),
        .o_pe_if_data   (if_data[row]),
        .o_pe_fcfg_valid(fcfg_valid[row]),
        .i_pe_fcfg_ready(fcfg_ready[row]),
        .o_pe_fcfg      (fcfg[row]),
        .o_pe_flt_valid (flt_valid[row]),
        .i_pe_flt_ready (flt_ready[row]),
        .o_pe_flt_data  (flt_data[row]),
        .i_flush        (flush),
        .o_idle         (row_idle[row])
    );
  end

  // Multicast words that some target rows take while others are still full
  int partial_takes;

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if ((row_if_valid & row_if_ready) != '0 && (row_if_valid & ~row_if_ready) != '0)
        partial_takes++;
    end
  end

  // A word taken by a row stage must keep it busy in the next cycle.
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        if ((row_if_valid[row] && row_if_ready[row]) || (row_flt_valid[row] && row_flt_ready[row]))
          took_word_r[row] <= 1'b1;
        else took_word_r[row] <= 1'b0;
        if (took_word_r[row] && row_idle[row]) begin
          `BZ_CHECK(0, $sformatf("row stage %0d idle with a word just taken", row))
        end
      end
    end else begin
      took_word_r <= '0;
    end
  end

  // PE STAND-INS

  // Each PE port is a small queue that drains at a random rate set by the
  // test, and its ready is registered from the occupancy after this cycle,
  // as in bz_pe. A high ready therefore stays high until a transfer.
  localparam int PORTS = 4;
  localparam int PORT_CFG = 0;
  localparam int PORT_IF = 1;
  localparam int PORT_FCFG = 2;
  localparam int PORT_FLT = 3;
  localparam int CAPACITY[PORTS] = '{2, 4, 2, 4};

  int ready_percent;
  int occupancy[PORTS][PES];

  function automatic bit port_step(int port, int pe, bit accept);
    int level;
    level = occupancy[port][pe] + (accept ? 1 : 0);
    if (occupancy[port][pe] > 0 && $urandom_range(99) < ready_percent) level--;
    occupancy[port][pe] = level;
    return level < CAPACITY[port];
  endfunction

  always @(posedge clk) begin
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        int pe;
        pe = row * ARRAY_COLS + col;
        if (!rst_n || flush) begin
          for (int port = 0; port < PORTS; port++) occupancy[port][pe] = 0;
          cfg_ready[row][col]  <= 1'b0;
          if_ready[row][col]   <= 1'b0;
          fcfg_ready[row][col] <= 1'b0;
          flt_ready[row][col]  <= 1'b0;
        end else begin
          cfg_ready[row][col] <= port_step(
              PORT_CFG, pe, cfg_valid[row][col] && cfg_ready[row][col]
          );
          if_ready[row][col] <= port_step(PORT_IF, pe, if_valid[row][col] && if_ready[row][col]);
          fcfg_ready[row][col] <= port_step(
              PORT_FCFG, pe, fcfg_valid[row][col] && fcfg_ready[row][col]
          );
          flt_ready[row][col] <= port_step(
              PORT_FLT, pe, flt_valid[row][col] && flt_ready[row][col]
          );
        end
      end
    end
  end

  // SCOREBOARD

  bz_pe_cfg_t  exp_cfg   [PES] [$];
  bz_pe_fcfg_t exp_fcfg  [PES] [$];
  if_item_t    exp_if    [PES] [$];
  flt_item_t   exp_flt   [PES] [$];
  int          cfg_seen  [PES];
  int          fcfg_seen [PES];
  longint      if_halves;
  longint      flt_beats;

  function automatic void clear_scoreboard();
    for (int pe = 0; pe < PES; pe++) begin
      exp_cfg[pe].delete();
      exp_fcfg[pe].delete();
      exp_if[pe].delete();
      exp_flt[pe].delete();
      cfg_seen[pe]  = 0;
      fcfg_seen[pe] = 0;
    end
  endfunction

  function automatic int pending_items();
    int total;
    total = 0;
    for (int pe = 0; pe < PES; pe++) begin
      total += exp_cfg[pe].size() + exp_fcfg[pe].size() + exp_if[pe].size() + exp_flt[pe].size();
    end
    return total;
  endfunction

  function automatic void take_cfg(int row, int col, bz_pe_cfg_t got);
    logic [PE_IDX_W-1:0] pe;
    pe = PE_IDX_W'(row * ARRAY_COLS + col);
    if (exp_cfg[pe].size() == 0) begin
      `BZ_CHECK(0, $sformatf("PE (%0d,%0d) got an unexpected configuration", row, col))
      return;
    end
    `BZ_CHECK(got == exp_cfg[pe][0], $sformatf(
              "PE (%0d,%0d) configuration %h, expected %h", row, col, got, exp_cfg[pe][0]))
    void'(exp_cfg[pe].pop_front());
    cfg_seen[pe]++;
  endfunction

  function automatic void take_fcfg(int row, int col, bz_pe_fcfg_t got);
    logic [PE_IDX_W-1:0] pe;
    pe = PE_IDX_W'(row * ARRAY_COLS + col);
    if (exp_fcfg[pe].size() == 0) begin
      `BZ_CHECK(0, $sformatf("PE (%0d,%0d) got an unexpected filter configuration", row, col))
      return;
    end
    `BZ_CHECK(got == exp_fcfg[pe][0], $sformatf(
              "PE (%0d,%0d) filter configuration %h, expected %h", row, col, got, exp_fcfg[pe][0]))
    void'(exp_fcfg[pe].pop_front());
    fcfg_seen[pe]++;
  endfunction

  function automatic void take_if(int row, int col, ifmap_half_t got);
    logic [PE_IDX_W-1:0] pe;
    pe = PE_IDX_W'(row * ARRAY_COLS + col);
    if_halves++;
    if (exp_if[pe].size() == 0) begin
      `BZ_CHECK(0, $sformatf("PE (%0d,%0d) got an unexpected ifmap half %h", row, col, got))
      return;
    end
    `BZ_CHECK(got == exp_if[pe][0].data, $sformatf(
              "PE (%0d,%0d) ifmap half %h, expected %h", row, col, got, exp_if[pe][0].data))
    `BZ_CHECK(int'(exp_if[pe][0].pass) == cfg_seen[pe] - 1, $sformatf(
              "PE (%0d,%0d) ifmap half of pass %0d after %0d configurations",
              row,
              col,
              exp_if[pe][0].pass,
              cfg_seen[pe]
              ))
    void'(exp_if[pe].pop_front());
  endfunction

  function automatic void take_flt(int row, int col, filter_beat_t got);
    logic [PE_IDX_W-1:0] pe;
    pe = PE_IDX_W'(row * ARRAY_COLS + col);
    flt_beats++;
    if (exp_flt[pe].size() == 0) begin
      `BZ_CHECK(0, $sformatf("PE (%0d,%0d) got an unexpected filter beat %h", row, col, got))
      return;
    end
    `BZ_CHECK(got == exp_flt[pe][0].data, $sformatf(
              "PE (%0d,%0d) filter beat %h, expected %h", row, col, got, exp_flt[pe][0].data))
    `BZ_CHECK(int'(exp_flt[pe][0].pass) == fcfg_seen[pe] - 1, $sformatf(
              "PE (%0d,%0d) filter beat of pass %0d after %0d configurations",
              row,
              col,
              exp_flt[pe][0].pass,
              fcfg_seen[pe]
              ))
    void'(exp_flt[pe].pop_front());
  endfunction

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        for (int col = 0; col < ARRAY_COLS; col++) begin
          if (cfg_valid[row][col] && cfg_ready[row][col]) take_cfg(row, col, cfg[row][col]);
          if (fcfg_valid[row][col] && fcfg_ready[row][col]) take_fcfg(row, col, fcfg[row][col]);
          if (if_valid[row][col] && if_ready[row][col]) take_if(row, col, if_data[row]);
          if (flt_valid[row][col] && flt_ready[row][col]) take_flt(row, col, flt_data[row]);
        end
      end
    end
  end

  // FEEDER

  bz_filter_word_t flt_stream      [$];
  bz_ifmap_word_t  if_stream       [$];
  int              feed_percent;
  longint          cycle;
  longint          flt_data_words;
  longint          flt_first_cycle;
  longint          flt_last_cycle;
  longint          if_data_words;
  longint          if_first_cycle;
  longint          if_last_cycle;

  // Rate counters restart whenever the sequence moves to a new phase.
  int              phase;
  int              counted_phase;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    counted_phase <= phase;
    if (phase != counted_phase) begin
      flt_data_words <= 0;
      if_data_words  <= 0;
    end else begin
      if (feed_flt_valid && feed_flt_ready && feed_flt.kind == NOC_DATA) begin
        if (flt_data_words == 0) flt_first_cycle <= cycle;
        flt_last_cycle <= cycle;
        flt_data_words <= flt_data_words + 1;
      end
      if (feed_if_valid && feed_if_ready && feed_if.kind == NOC_DATA) begin
        if (if_data_words == 0) if_first_cycle <= cycle;
        if_last_cycle <= cycle;
        if_data_words <= if_data_words + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      feed_flt_valid <= 1'b0;
      feed_if_valid  <= 1'b0;
    end else begin
      if (feed_flt_valid && feed_flt_ready) begin
        feed_flt_valid <= 1'b0;
      end
      if ((!feed_flt_valid || feed_flt_ready) && flt_stream.size() != 0 && $urandom_range(
              99
          ) < feed_percent) begin
        feed_flt       <= flt_stream.pop_front();
        feed_flt_valid <= 1'b1;
      end

      if (feed_if_valid && feed_if_ready) begin
        feed_if_valid <= 1'b0;
      end
      if ((!feed_if_valid || feed_if_ready) && if_stream.size() != 0 && $urandom_range(
              99
          ) < feed_percent) begin
        feed_if       <= if_stream.pop_front();
        feed_if_valid <= 1'b1;
      end
    end
  end

  // PASS GENERATION

  // The expected receivers below follow the addressing rules directly, one PE
  // at a time, with a multiply for e * U + r.

  int pass_count;




  // Queues one ifmap data word and the halves that every matching PE expects.
  function automatic void send_ifmap(bz_pass_cfg_t pass, bz_rows_cfg_t rows_cfg,
                                     bz_col_cfg_t cols_cfg[MAX_COLS], int pass_index, int row_tag,
                                     int col_grp, int col_row);
    glb_word_t data;
    bit        dw;
    data = random_word();
    dw   = pass.mode == PE_MODE_DW;
    if_stream.push_back(ifmap_word(NOC_DATA, CFG_PASS, row_tag, col_grp, col_row, data));
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        int id_row;
        int id_grp;
        bit hit;
        id_row = int'(cols_cfg[col].e) * int'(pass.u) + int'(rows_cfg[row].r);
        id_grp = dw ? int'(cols_cfg[col].dg) : 0;
        hit = row < int'(pass.rows) && col < int'(pass.cols) && id_row == col_row
            && id_grp == col_grp && (dw || int'(rows_cfg[row].g) == row_tag);
        if (hit) begin
          for (int half = 0; half < HALVES; half++) begin
            exp_if[row*ARRAY_COLS+col].push_back(
                {32'(pass_index), data[half*$bits(ifmap_half_t)+:$bits(ifmap_half_t)]});
          end
        end
      end
    end
  endfunction

  function automatic void send_filter(bz_filter_cfg_t fcfg_word, int pass_index, int row_tag,
                                      int col_tag);
    glb_word_t data;
    data = random_word();
    flt_stream.push_back(filter_word(NOC_DATA, row_tag, col_tag, data));
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        if (row == row_tag && fcfg_word.rows[row] && fcfg_word.cols[col]
            && int'(fcfg_word.mb[col]) == col_tag) begin
          for (int beat = 0; beat < BEATS; beat++) begin
            exp_flt[row*ARRAY_COLS+col].push_back({32'(pass_index), data[beat*64+:64]});
          end
        end
      end
    end
  endfunction

  // Queues the configuration words and marker of one pass and the
  // configurations every PE expects at the marker.
  function automatic void send_config(bz_pass_cfg_t pass, bz_rows_cfg_t rows_cfg,
                                      bz_col_cfg_t cols_cfg[MAX_COLS], bz_filter_cfg_t fcfg_word);
    bz_cols_half_t lo;
    bz_cols_half_t hi;
    for (int col = 0; col < MAX_COLS / 2; col++) begin
      lo[col] = cols_cfg[col];
      hi[col] = cols_cfg[col+MAX_COLS/2];
    end
    if_stream.push_back(ifmap_word(NOC_CFG, CFG_PASS, 0, 0, 0, GLB_WORD_W'(pass)));
    if_stream.push_back(ifmap_word(NOC_CFG, CFG_ROWS, 0, 0, 0, GLB_WORD_W'(rows_cfg)));
    if_stream.push_back(ifmap_word(NOC_CFG, CFG_COLS_LO, 0, 0, 0, GLB_WORD_W'(lo)));
    if_stream.push_back(ifmap_word(NOC_CFG, CFG_COLS_HI, 0, 0, 0, GLB_WORD_W'(hi)));
    if_stream.push_back(ifmap_word(NOC_MARK, CFG_PASS, 0, 0, 0, random_word()));
    flt_stream.push_back(filter_word(NOC_CFG, 0, 0, GLB_WORD_W'(fcfg_word)));
    flt_stream.push_back(filter_word(NOC_MARK, 0, 0, random_word()));

    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        bz_pe_cfg_t  pe_cfg;
        bz_pe_fcfg_t pe_fcfg;
        bit          col_used;
        col_used       = col < int'(pass.cols);
        pe_cfg.pass    = pass;
        pe_cfg.active  = col_used && row < int'(pass.rows);
        pe_cfg.through = col_used && row >= int'(pass.rows);
        pe_cfg.tail    = col_used && row == int'(pass.rows) - 1;
        exp_cfg[row*ARRAY_COLS+col].push_back(pe_cfg);
        pe_fcfg.active = fcfg_word.rows[row] && fcfg_word.cols[col];
        pe_fcfg.words  = fcfg_word.words;
        exp_fcfg[row*ARRAY_COLS+col].push_back(pe_fcfg);
      end
    end
  endfunction

  function automatic bz_pass_cfg_t random_pass(bit depthwise);
    bz_pass_cfg_t pass;
    pass      = bz_pass_cfg_t'({$urandom(), $urandom()});
    pass.mode = depthwise ? PE_MODE_DW : PE_MODE_CONV;
    pass.u    = STRIDE_W'($urandom_range(1, MAX_STRIDE));
    pass.rows = ROW_CNT_W'($urandom_range(1, ARRAY_ROWS));
    pass.cols = COL_CNT_W'($urandom_range(1, ARRAY_COLS));
    return pass;
  endfunction

  // One random pass: configuration, then data words in block order for every
  // (group, column ID) that some PE needs, with a few words that no PE needs.
  function automatic void random_pass_traffic();
    bz_pass_cfg_t   pass;
    bz_rows_cfg_t   rows_cfg;
    bz_col_cfg_t    cols_cfg   [MAX_COLS];
    bz_filter_cfg_t fcfg_word;
    int             tag_row    [       $];
    int             tag_grp    [       $];
    int             tag_id     [       $];
    int             blocks;
    int             blocks_flt;
    bit             dw;
    int             block_tag  [       2];

    dw   = $urandom_range(2) == 0;
    pass = random_pass(dw);
    for (int row = 0; row < MAX_ROWS; row++) begin
      rows_cfg[row].g = GROUP_W'($urandom_range(3));
      rows_cfg[row].r = KERNEL_W'($urandom_range(3));
    end
    for (int col = 0; col < MAX_COLS; col++) begin
      cols_cfg[col].e  = IMG_W'($urandom_range(5));
      cols_cfg[col].dg = GROUP_W'($urandom_range(2));
      cols_cfg[col].mb = MBLK_W'($urandom_range(2));
    end

    fcfg_word = '0;
    fcfg_word.words = WBLK_WORDS_W'($urandom_range(1, 16));
    for (int row = 0; row < MAX_ROWS; row++) begin
      fcfg_word.rows[row] = ($urandom_range(7) == 0) ? 1'($urandom()) : row < int'(pass.rows);
    end
    for (int col = 0; col < MAX_COLS; col++) begin
      fcfg_word.cols[col] = ($urandom_range(7) == 0) ? 1'($urandom()) : col < int'(pass.cols);
      fcfg_word.mb[col]   = cols_cfg[col].mb;
    end

    send_config(pass, rows_cfg, cols_cfg, fcfg_word);

    // Column tags that some PE holds
    for (int row = 0; row < int'(pass.rows); row++) begin
      for (int col = 0; col < int'(pass.cols); col++) begin
        int tag_r;
        int tag_g;
        int tag_h;
        bit known;
        tag_r = dw ? int'($urandom_range(3)) : int'(rows_cfg[row].g);
        tag_g = dw ? int'(cols_cfg[col].dg) : 0;
        tag_h = int'(cols_cfg[col].e) * int'(pass.u) + int'(rows_cfg[row].r);
        known = 0;
        for (int tag = 0; tag < tag_id.size(); tag++) begin
          if (tag_grp[tag] == tag_g && tag_id[tag] == tag_h && (dw || tag_row[tag] == tag_r)) begin
            known = 1;
          end
        end
        if (!known) begin
          tag_row.push_back(tag_r);
          tag_grp.push_back(tag_g);
          tag_id.push_back(tag_h);
        end
      end
    end

    blocks = $urandom_range(1, 3);
    for (int block = 0; block < blocks; block++) begin
      for (int tag = 0; tag < tag_id.size(); tag++) begin
        send_ifmap(pass, rows_cfg, cols_cfg, pass_count, tag_row[tag], tag_grp[tag], tag_id[tag]);
      end
      for (int extra = 0; extra < 2; extra++) begin
        send_ifmap(pass, rows_cfg, cols_cfg, pass_count, $urandom_range(4), $urandom_range(3),
                   $urandom_range(24));
      end
    end

    block_tag[0] = 0;
    block_tag[1] = $urandom_range(1, 3);
    blocks_flt   = $urandom_range(1, 3);
    for (int word = 0; word < blocks_flt; word++) begin
      for (int block = 0; block < 2; block++) begin
        for (int row = 0; row < MAX_ROWS; row++) begin
          if (row < ARRAY_ROWS || $urandom_range(3) == 0) begin
            send_filter(fcfg_word, pass_count, row, block_tag[block]);
          end
        end
      end
    end

    pass_count++;
  endfunction

  // SEQUENCE

  task automatic wait_drained(string what);
    int waited;
    waited = 0;
    while ((flt_stream.size() != 0 || if_stream.size() != 0 || feed_flt_valid || feed_if_valid
            || pending_items() != 0) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    `BZ_CHECK(pending_items() == 0, $sformatf("%s: %0d deliveries missing", what, pending_items()))
    `BZ_CHECK(noc_idle, $sformatf("%s: bz_noc not idle when drained", what))
    `BZ_CHECK(row_idle == '1, $sformatf("%s: row stages not idle when drained", what))
  endtask

  task automatic reset_counters();
    phase++;
    repeat (2) @(posedge clk);
  endtask

  // Drops everything in flight with a flush, or with a reset when asked.
  task automatic interrupt(bit use_reset);
    @(posedge clk);
    if (use_reset) rst_n <= 1'b0;
    else flush <= 1'b1;
    repeat (use_reset ? 3 : 1) @(posedge clk);
    rst_n <= 1'b1;
    flush <= 1'b0;
    flt_stream.delete();
    if_stream.delete();
    clear_scoreboard();
    pass_count = 0;
    @(posedge clk);
    `BZ_CHECK(noc_idle, $sformatf("bz_noc not idle after a %s", use_reset ? "reset" : "flush"))
    `BZ_CHECK(row_idle == '1, $sformatf("row stages not idle after a %s",
                                        use_reset ? "reset" : "flush"))
  endtask

  // Filter words rotating over four rows into PEs that are always ready.
  task automatic filter_rate();
    bz_pass_cfg_t   pass;
    bz_rows_cfg_t   rows_cfg;
    bz_col_cfg_t    cols_cfg  [MAX_COLS];
    bz_filter_cfg_t fcfg_word;
    real            rate;
    int             rotation;

    reset_counters();
    rotation = ARRAY_ROWS < 4 ? ARRAY_ROWS : 4;
    pass = random_pass(0);
    rows_cfg = '0;
    for (int col = 0; col < MAX_COLS; col++) cols_cfg[col] = '0;
    fcfg_word = '0;
    fcfg_word.rows = '1;
    fcfg_word.cols = '1;
    fcfg_word.words = 5'd16;
    send_config(pass, rows_cfg, cols_cfg, fcfg_word);
    for (int word = 0; word < RATE_WORDS; word++) begin
      send_filter(fcfg_word, pass_count, word % rotation, 0);
    end
    pass_count++;
    wait_drained("filter rate");
    rate = real'(flt_data_words) / real'(flt_last_cycle - flt_first_cycle + 1);
    $display("filter bus: %0d words in %0d cycles, %.3f words per cycle over %0d rows",
             flt_data_words, flt_last_cycle - flt_first_cycle + 1, rate, rotation);
    `BZ_CHECK(flt_data_words == longint'(RATE_WORDS), "filter rate: words lost")
    if (rotation >= 4) begin
      `BZ_CHECK(rate >= 0.98, $sformatf("filter bus rate %.3f below one word per cycle", rate))
    end
  endtask

  // Fully connected filter order: every column holds its own output-channel
  // block, and the words go word k outermost, then block, then row, so each
  // word reaches one PE and consecutive words go to different rows.
  task automatic filter_rate_fc();
    bz_pass_cfg_t   pass;
    bz_rows_cfg_t   rows_cfg;
    bz_col_cfg_t    cols_cfg  [MAX_COLS];
    bz_filter_cfg_t fcfg_word;
    real            rate;
    int             words;

    reset_counters();
    pass = random_pass(0);
    pass.rows = ROW_CNT_W'(ARRAY_ROWS);
    pass.cols = COL_CNT_W'(ARRAY_COLS);
    rows_cfg = '0;
    fcfg_word = '0;
    fcfg_word.rows = '1;
    fcfg_word.words = 5'd16;
    for (int col = 0; col < MAX_COLS; col++) begin
      cols_cfg[col] = '0;
      cols_cfg[col].mb = MBLK_W'(col);
      fcfg_word.mb[col] = MBLK_W'(col);
      fcfg_word.cols[col] = col < ARRAY_COLS;
    end
    send_config(pass, rows_cfg, cols_cfg, fcfg_word);
    words = 0;
    for (int word = 0; word < 4; word++) begin
      for (int block = 0; block < ARRAY_COLS; block++) begin
        for (int row = 0; row < ARRAY_ROWS; row++) begin
          send_filter(fcfg_word, pass_count, row, block);
          words++;
        end
      end
    end
    pass_count++;
    wait_drained("fc filter rate");
    rate = real'(flt_data_words) / real'(flt_last_cycle - flt_first_cycle + 1);
    $display(
        "fc filter bus: %0d words in %0d cycles, %.3f words per cycle over %0d rows and %0d blocks",
        flt_data_words, flt_last_cycle - flt_first_cycle + 1, rate, ARRAY_ROWS, ARRAY_COLS);
    `BZ_CHECK(flt_data_words == longint'(words), "fc filter rate: words lost")
    if (ARRAY_ROWS >= 4) begin
      `BZ_CHECK(rate >= 0.98, $sformatf("fc filter bus rate %.3f below one word per cycle", rate))
    end
  endtask

  // Ifmap words alternating over two rows, each for one PE that is always ready.
  task automatic ifmap_rate();
    bz_pass_cfg_t   pass;
    bz_rows_cfg_t   rows_cfg;
    bz_col_cfg_t    cols_cfg  [MAX_COLS];
    bz_filter_cfg_t fcfg_word;
    real            rate;

    reset_counters();
    pass = random_pass(0);
    pass.u = 3'd1;
    pass.rows = ROW_CNT_W'(ARRAY_ROWS);
    pass.cols = COL_CNT_W'(ARRAY_COLS);
    for (int row = 0; row < MAX_ROWS; row++) begin
      rows_cfg[row].g = GROUP_W'(row);
      rows_cfg[row].r = '0;
    end
    for (int col = 0; col < MAX_COLS; col++) begin
      cols_cfg[col]   = '0;
      cols_cfg[col].e = IMG_W'(col);
    end
    fcfg_word = '0;
    send_config(pass, rows_cfg, cols_cfg, fcfg_word);
    for (int word = 0; word < RATE_WORDS; word++) begin
      send_ifmap(pass, rows_cfg, cols_cfg, pass_count, word % 2, 0, $urandom_range(ARRAY_COLS - 1));
    end
    pass_count++;
    wait_drained("ifmap rate");
    rate = real'(if_data_words) / real'(if_last_cycle - if_first_cycle + 1);
    $display("ifmap bus: %0d words in %0d cycles, %.3f words per cycle over two rows",
             if_data_words, if_last_cycle - if_first_cycle + 1, rate);
    `BZ_CHECK(if_data_words == longint'(RATE_WORDS), "ifmap rate: words lost")
    `BZ_CHECK(rate >= 0.98, $sformatf("ifmap bus rate %.3f below one word per cycle", rate))
  endtask

  // A depthwise pass as the depthwise target runs it: stride 2, filter rows
  // 0 to 2 on three array rows, five output rows per channel group along the
  // columns, and every group's eleven padded rows sent word by word in feeder
  // order. Each row stage matches five of every eleven rows, which take two
  // cycles each, so the bus holds one word per cycle only if a row stage
  // sees no more than one word that none of its PEs takes per group.
  task automatic ifmap_rate_dw();
    bz_pass_cfg_t   pass;
    bz_rows_cfg_t   rows_cfg;
    bz_col_cfg_t    cols_cfg  [MAX_COLS];
    bz_filter_cfg_t fcfg_word;
    real            rate;
    int             cols;
    int             groups;
    int             words;

    reset_counters();
    cols = (ARRAY_COLS < 15) ? ARRAY_COLS : 15;
    groups = (cols + 4) / 5;
    pass = random_pass(1);
    pass.u = 3'd2;
    pass.rows = ROW_CNT_W'((ARRAY_ROWS < 3) ? ARRAY_ROWS : 3);
    pass.cols = COL_CNT_W'(cols);
    for (int row = 0; row < MAX_ROWS; row++) begin
      rows_cfg[row].g = '0;
      rows_cfg[row].r = KERNEL_W'(row % 3);
    end
    for (int col = 0; col < MAX_COLS; col++) begin
      cols_cfg[col]    = '0;
      cols_cfg[col].dg = GROUP_W'(col / 5);
      cols_cfg[col].e  = IMG_W'(col % 5);
    end
    fcfg_word = '0;
    send_config(pass, rows_cfg, cols_cfg, fcfg_word);
    words = 0;
    for (int k = 0; k < 8; k++) begin
      for (int g = 0; g < groups; g++) begin
        int last_e = (g * 5 + 4 < cols) ? 4 : (cols - 1) % 5;
        for (int h = 0; h <= last_e * 2 + 2; h++) begin
          send_ifmap(pass, rows_cfg, cols_cfg, pass_count, g, g, h);
          words++;
        end
      end
    end
    pass_count++;
    wait_drained("depthwise ifmap rate");
    rate = real'(if_data_words) / real'(if_last_cycle - if_first_cycle + 1);
    $display("depthwise ifmap bus: %0d words in %0d cycles, %.3f words per cycle", if_data_words,
             if_last_cycle - if_first_cycle + 1, rate);
    `BZ_CHECK(if_data_words == longint'(words), "depthwise ifmap rate: words lost")
    if (ARRAY_ROWS >= 3 && ARRAY_COLS >= 5) begin
      `BZ_CHECK(rate >= 0.98, $sformatf("depthwise ifmap bus rate %.3f below one word per cycle",
                                        rate))
    end
  endtask

  initial begin
    `BZ_SEED
    errors        = 0;
    cycle         = 0;
    if_halves     = 0;
    flt_beats     = 0;
    pass_count    = 0;
    phase         = 0;
    ready_percent = 60;
    feed_percent  = 100;
    rst_n         = 1'b0;
    flush         = 1'b0;
    clear_scoreboard();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // RANDOM PASSES UNDER BACKPRESSURE
    for (int pass = 0; pass < RANDOM_PASSES; pass++) begin
      random_pass_traffic();
      if (pass % 4 == 3) begin
        ready_percent = $urandom_range(20, 100);
        feed_percent  = $urandom_range(30, 100);
        wait_drained($sformatf("random passes to %0d", pass));
      end
    end
    $display("random passes: %0d ifmap halves and %0d filter beats delivered", if_halves,
             flt_beats);
    $display("ifmap words taken by some rows ahead of others: %0d cycles", partial_takes);
    `BZ_CHECK(ARRAY_ROWS == 1 || partial_takes > 0, "no multicast word was taken row by row")

    // FLUSH AND RESET IN MID-TRAFFIC
    ready_percent = 50;
    feed_percent  = 100;
    for (int trial = 0; trial < 6; trial++) begin
      random_pass_traffic();
      random_pass_traffic();
      repeat ($urandom_range(5, 60)) @(posedge clk);
      interrupt(trial % 2 == 1);
      random_pass_traffic();
      wait_drained($sformatf("pass after interruption %0d", trial));
    end

    // THROUGHPUT
    ready_percent = 100;
    feed_percent  = 100;
    repeat (4) @(posedge clk);
    filter_rate();
    filter_rate_fc();
    ifmap_rate();
    ifmap_rate_dw();

    `BZ_FINISH("tb_bz_noc_mcast")
  end

endmodule
