// Unit test of one row stage against a model of its delivery rules.
`include "bz_tb_util.svh"

// The model, the PE stand-ins and the feeder keep their state in variables
// that the clocked process updates at once, and helpers use only some bits of
// the words they take.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module tb_bz_noc_row
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_noc_tb_pkg::*;
#(
    parameter int ARRAY_COLS = 16
);

  localparam int HALF_W = $bits(ifmap_half_t);
  localparam int BEAT_W = $bits(filter_beat_t);
  localparam int HALVES = GLB_WORD_W / HALF_W;
  localparam int BEATS = GLB_WORD_W / BEAT_W;
  localparam int HALF_COLS = MAX_COLS / 2;
  localparam int PORTS = 4;
  localparam int PORT_CFG = 0;
  localparam int PORT_IF = 1;
  localparam int PORT_FCFG = 2;
  localparam int PORT_FLT = 3;
  localparam int PROBE_W = PORTS * ARRAY_COLS;
  localparam int BUS_IFMAP = 0;
  localparam int BUS_FILTER = 1;
  localparam int RANDOM_PASSES = 96;
  localparam int INTERRUPTS = 16;
  localparam int RATE_WORDS = 64;
  localparam int MIXED_LIMIT = RATE_WORDS / 2 * (HALVES + 1) + 2;
  localparam int DRAIN_LIMIT = 60000;
  localparam int WATCHDOG_CYCLES = 2000000;

  typedef struct packed {
    logic [31:0]           pass;
    logic [GLB_WORD_W-1:0] value;
  } item_t;

  logic clk;
  logic rst_n;
  logic flush;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  `BZ_WATCHDOG("tb_bz_noc_row", WATCHDOG_CYCLES)

  // DUT

  logic            [ ROW_IDX_W-1:0]                 row_index;

  logic                                             if_valid_r;
  bz_ifmap_word_t                                   if_word_r;
  logic                                             if_ready;
  logic                                             flt_valid_r;
  bz_filter_word_t                                  flt_word_r;
  logic                                             flt_ready;

  // Probe masks flip the inputs between clock edges, see PROBE
  logic            [           1:0]                 probe_in;
  logic            [     PORTS-1:0][ARRAY_COLS-1:0] probe_ready;
  logic            [     PORTS-1:0][ARRAY_COLS-1:0] ready_r;
  logic            [     PORTS-1:0][ARRAY_COLS-1:0] pe_ready;
  logic            [     PORTS-1:0][ARRAY_COLS-1:0] pe_valid;

  logic            [ARRAY_COLS-1:0]                 cfg_valid;
  bz_pe_cfg_t      [ARRAY_COLS-1:0]                 pe_cfg;
  logic            [ARRAY_COLS-1:0]                 if_valid;
  ifmap_half_t                                      if_data;
  logic            [ARRAY_COLS-1:0]                 fcfg_valid;
  bz_pe_fcfg_t     [ARRAY_COLS-1:0]                 pe_fcfg;
  logic            [ARRAY_COLS-1:0]                 flt_valid;
  filter_beat_t                                     flt_data;
  logic                                             idle;

  assign pe_ready = ready_r ^ probe_ready;
  assign pe_valid = {flt_valid, fcfg_valid, if_valid, cfg_valid};

  bz_noc_row #(
      .ARRAY_COLS(ARRAY_COLS)
  ) u_row (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_row          (row_index),
      .i_ifmap_valid  (if_valid_r ^ probe_in[0]),
      .o_ifmap_ready  (if_ready),
      .i_ifmap        (if_word_r),
      .i_filter_valid (flt_valid_r ^ probe_in[1]),
      .o_filter_ready (flt_ready),
      .i_filter       (flt_word_r),
      .o_pe_cfg_valid (cfg_valid),
      .i_pe_cfg_ready (pe_ready[PORT_CFG]),
      .o_pe_cfg       (pe_cfg),
      .o_pe_if_valid  (if_valid),
      .i_pe_if_ready  (pe_ready[PORT_IF]),
      .o_pe_if_data   (if_data),
      .o_pe_fcfg_valid(fcfg_valid),
      .i_pe_fcfg_ready(pe_ready[PORT_FCFG]),
      .o_pe_fcfg      (pe_fcfg),
      .o_pe_flt_valid (flt_valid),
      .i_pe_flt_ready (pe_ready[PORT_FLT]),
      .o_pe_flt_data  (flt_data),
      .i_flush        (flush),
      .o_idle         (idle)
  );

  function automatic string port_name(int port);
    case (port)
      PORT_CFG:  return "ifmap configuration";
      PORT_IF:   return "ifmap half";
      PORT_FCFG: return "filter configuration";
      default:   return "filter beat";
    endcase
  endfunction

  function automatic logic [GLB_WORD_W-1:0] port_value(int port, int col);
    case (port)
      PORT_CFG:  return GLB_WORD_W'(pe_cfg[col]);
      PORT_IF:   return GLB_WORD_W'(if_data);
      PORT_FCFG: return GLB_WORD_W'(pe_fcfg[col]);
      default:   return GLB_WORD_W'(flt_data);
    endcase
  endfunction

  // REFERENCE MODEL
  // Each accepted word is applied in stream order. Markers queue a
  // configuration for every PE of the row, data words queue their halves or
  // beats for the PEs whose committed IDs match.

  bz_pass_cfg_t   pend_pass;
  bz_rows_cfg_t   pend_rows;
  bz_cols_half_t  pend_cols      [    2];
  bz_filter_cfg_t pend_fcfg;
  bz_pass_cfg_t   live_pass;
  bz_rows_cfg_t   live_rows;
  bz_cols_half_t  live_cols      [    2];
  bz_filter_cfg_t live_fcfg;
  int             marks          [    2];

  item_t          expected       [PORTS] [ARRAY_COLS] [$];
  int             configs_taken  [    2] [ARRAY_COLS];
  longint         delivered      [PORTS];
  longint         depthwise_hits;

  function automatic void model_clear();
    pend_pass = '0;
    pend_rows = '0;
    pend_fcfg = '0;
    live_pass = '0;
    live_rows = '0;
    live_fcfg = '0;
    for (int part = 0; part < 2; part++) begin
      pend_cols[part] = '0;
      live_cols[part] = '0;
      marks[part] = 0;
    end
    for (int col = 0; col < ARRAY_COLS; col++) begin
      for (int port = 0; port < PORTS; port++) expected[port][col].delete();
      configs_taken[BUS_IFMAP][col]  = 0;
      configs_taken[BUS_FILTER][col] = 0;
    end
  endfunction

  function automatic int pending_items();
    int total;
    total = 0;
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) total += expected[port][col].size();
    end
    return total;
  endfunction

  function automatic bz_col_cfg_t live_col(int col);
    return col < HALF_COLS ? live_cols[0][col] : live_cols[1][col-HALF_COLS];
  endfunction

  function automatic void model_ifmap(bz_ifmap_word_t word);
    int row;
    row = int'(row_index);
    case (word.kind)
      NOC_CFG: begin
        case (word.cfg)
          CFG_PASS: pend_pass = word.data[$bits(bz_pass_cfg_t)-1:0];
          CFG_ROWS: pend_rows = word.data[$bits(bz_rows_cfg_t)-1:0];
          CFG_COLS_LO: pend_cols[0] = word.data;
          default: pend_cols[1] = word.data;
        endcase
      end
      NOC_MARK: begin
        live_pass = pend_pass;
        live_rows = pend_rows;
        live_cols = pend_cols;
        for (int col = 0; col < ARRAY_COLS; col++) begin
          bz_pe_cfg_t cfg;
          bit         col_used;
          col_used    = col < int'(live_pass.cols);
          cfg.pass    = live_pass;
          cfg.active  = col_used && row < int'(live_pass.rows);
          cfg.through = col_used && row >= int'(live_pass.rows);
          cfg.tail    = col_used && row == int'(live_pass.rows) - 1;
          expected[PORT_CFG][col].push_back({32'(marks[BUS_IFMAP]), GLB_WORD_W'(cfg)});
        end
        marks[BUS_IFMAP]++;
      end
      NOC_DATA: begin
        bit dw;
        dw = live_pass.mode == PE_MODE_DW;
        for (int col = 0; col < ARRAY_COLS; col++) begin
          bz_col_cfg_t col_cfg;
          int          id_row;
          int          id_grp;
          bit          hit;
          col_cfg = live_col(col);
          id_row = int'(col_cfg.e) * int'(live_pass.u) + int'(live_rows[row].r);
          id_grp = dw ? int'(col_cfg.dg) : 0;
          hit = row < int'(live_pass.rows) && col < int'(live_pass.cols)
              && id_row == int'(word.col_row) && id_grp == int'(word.col_grp)
              && (dw || live_rows[row].g == word.row_tag);
          if (hit) begin
            if (dw) depthwise_hits++;
            for (int half = 0; half < HALVES; half++) begin
              expected[PORT_IF][col].push_back(
                  {32'(marks[BUS_IFMAP] - 1), GLB_WORD_W'(word.data[half*HALF_W+:HALF_W])});
            end
          end
        end
      end
      default: `BZ_CHECK(0, "bench sent an ifmap word of an undefined kind")
    endcase
  endfunction

  function automatic void model_filter(bz_filter_word_t word);
    int row;
    row = int'(row_index);
    case (word.kind)
      NOC_CFG: pend_fcfg = word.data[$bits(bz_filter_cfg_t)-1:0];
      NOC_MARK: begin
        live_fcfg = pend_fcfg;
        for (int col = 0; col < ARRAY_COLS; col++) begin
          bz_pe_fcfg_t fcfg;
          fcfg.active = live_fcfg.rows[row] && live_fcfg.cols[col];
          fcfg.words  = live_fcfg.words;
          expected[PORT_FCFG][col].push_back({32'(marks[BUS_FILTER]), GLB_WORD_W'(fcfg)});
        end
        marks[BUS_FILTER]++;
      end
      NOC_DATA: begin
        for (int col = 0; col < ARRAY_COLS; col++) begin
          if (live_fcfg.rows[row] && live_fcfg.cols[col] && live_fcfg.mb[col] == word.col_tag) begin
            for (int beat = 0; beat < BEATS; beat++) begin
              expected[PORT_FLT][col].push_back(
                  {32'(marks[BUS_FILTER] - 1), GLB_WORD_W'(word.data[beat*BEAT_W+:BEAT_W])});
            end
          end
        end
      end
      default: `BZ_CHECK(0, "bench sent a filter word of an undefined kind")
    endcase
  endfunction

  // A configuration must come in marker order and only after every half or
  // beat of the pass before it. Data must belong to the last configuration.
  function automatic void take(int port, int col);
    logic  [GLB_WORD_W-1:0] got;
    item_t                  head;
    int                     bus;
    bit                     is_cfg;
    got    = port_value(port, col);
    bus    = port / 2;
    is_cfg = port % 2 == 0;
    delivered[port]++;
    if (expected[port][col].size() == 0) begin
      `BZ_CHECK(0, $sformatf("PE %0d took an unexpected %s %h", col, port_name(port), got))
      return;
    end
    head = expected[port][col].pop_front();
    `BZ_CHECK(got == head.value, $sformatf(
              "PE %0d took %s %h, expected %h", col, port_name(port), got, head.value))
    if (is_cfg) begin
      `BZ_CHECK(int'(head.pass) == configs_taken[bus][col],
                $sformatf("PE %0d took %s of pass %0d after %0d", col, port_name(port), head.pass,
                          configs_taken[bus][col]))
      if (expected[port+1][col].size() != 0) begin
        `BZ_CHECK(int'(expected[port+1][col][0].pass) >= int'(head.pass),
                  $sformatf("PE %0d took %s of pass %0d with data of pass %0d still to come", col,
                            port_name(port), head.pass, expected[port+1][col][0].pass))
      end
      configs_taken[bus][col]++;
    end else begin
      `BZ_CHECK(int'(head.pass) == configs_taken[bus][col] - 1, $sformatf(
                "PE %0d took %s of pass %0d after %0d configurations",
                col,
                port_name(
                    port
                ),
                head.pass,
                configs_taken[bus][col]
                ))
    end
  endfunction

  // PE STAND-INS
  // Every PE port holds a credit count. Its ready is registered from the
  // count after the cycle's transfer, so a high ready means room for one
  // transfer. Credits return at a random rate per port, a port can stall for
  // a long stretch, and in full-rate phases every ready stays high.

  int credit                                   [PORTS][ARRAY_COLS];
  int capacity                                 [PORTS][ARRAY_COLS];
  int return_rate                              [PORTS][ARRAY_COLS];
  int stall_left                               [PORTS][ARRAY_COLS];
  int stall_chance;  // per ten thousand cycles
  bit all_ready;

  function automatic void new_pe_rates(int low, int high);
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        capacity[port][col]    = $urandom_range(1, 4);
        return_rate[port][col] = $urandom_range(low, high);
      end
    end
  endfunction

  function automatic void clear_stalls();
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) stall_left[port][col] = 0;
    end
  endfunction

  // STIMULUS
  // The generator keeps its own copy of the configuration that the row stage
  // will commit, so that it can tag words for chosen PEs. It holds back the
  // data of the last pass, so the configuration words of the next pass can
  // be placed among them.

  bz_ifmap_word_t  if_stream    [$];
  bz_filter_word_t flt_stream   [$];
  bz_ifmap_word_t  if_held      [$];
  bz_filter_word_t flt_held     [$];
  bz_pass_cfg_t    gen_pass;
  bz_rows_cfg_t    gen_rows;
  bz_cols_half_t   gen_cols     [2];
  bz_filter_cfg_t  gen_fcfg;
  bit              gen_fresh    [2];
  int              skip_percent;
  int              feed_percent;




  function automatic noc_cfg_e random_cfg_kind();
    return noc_cfg_e'($urandom_range(3));
  endfunction

  // Configuration and marker words carry random tags, which the row stage
  // must ignore.
  function automatic bz_ifmap_word_t ifmap_header(noc_kind_e kind, noc_cfg_e cfg_kind,
                                                  glb_word_t data);
    return
        ifmap_word(kind, cfg_kind, $urandom_range(7), $urandom_range(7), $urandom_range(63), data);
  endfunction

  function automatic bz_filter_word_t filter_header(noc_kind_e kind, glb_word_t data);
    return filter_word(kind, $urandom_range(15), $urandom_range(7), data);
  endfunction

  function automatic bz_ifmap_word_t junk_ifmap();
    return ifmap_word(
        noc_kind_e'($urandom_range(
            2
        )),
        random_cfg_kind(),
        $urandom_range(
            3
        ),
        $urandom_range(
            3
        ),
        $urandom_range(
            40
        ),
        random_word()
    );
  endfunction

  function automatic bz_filter_word_t junk_filter();
    return filter_word(noc_kind_e'($urandom_range(2)), int'(row_index), $urandom_range(3),
                       random_word());
  endfunction

  function automatic bz_col_cfg_t gen_col(int col);
    return col < HALF_COLS ? gen_cols[0][col] : gen_cols[1][col-HALF_COLS];
  endfunction

  function automatic void release_held();
    while (if_held.size() != 0) if_stream.push_back(if_held.pop_front());
    while (flt_held.size() != 0) flt_stream.push_back(flt_held.pop_front());
  endfunction

  // Drops the generated words that the feeder has not sent, as a flush of
  // the feeder does, and sends a whole configuration next.
  function automatic void generator_restart();
    if_stream.delete();
    flt_stream.delete();
    if_held.delete();
    flt_held.delete();
    gen_pass = '0;
    gen_rows = '0;
    gen_cols[0] = '0;
    gen_cols[1] = '0;
    gen_fcfg = '0;
    gen_fresh[BUS_IFMAP] = 1'b1;
    gen_fresh[BUS_FILTER] = 1'b1;
  endfunction

  // Queues the configuration words of a pass, the held data of the pass
  // before it and the marker. Away from a restart, a configuration word may
  // be left out (the pending value stays), the words may come in any order,
  // and some may come before the last held data words.
  function automatic void ifmap_header_words(bz_pass_cfg_t pass, bz_rows_cfg_t rows_cfg,
                                             bz_cols_half_t cols_cfg[2], bit shuffle);
    bz_ifmap_word_t header[$];
    int             split;
    if (!shuffle || $urandom_range(99) >= skip_percent) begin
      header.push_back(ifmap_header(NOC_CFG, CFG_PASS, GLB_WORD_W'(pass)));
      gen_pass = pass;
    end
    if (!shuffle || $urandom_range(99) >= skip_percent) begin
      header.push_back(ifmap_header(NOC_CFG, CFG_ROWS, GLB_WORD_W'(rows_cfg)));
      gen_rows = rows_cfg;
    end
    if (!shuffle || $urandom_range(99) >= skip_percent) begin
      header.push_back(ifmap_header(NOC_CFG, CFG_COLS_LO, GLB_WORD_W'(cols_cfg[0])));
      gen_cols[0] = cols_cfg[0];
    end
    if (!shuffle || $urandom_range(99) >= skip_percent) begin
      header.push_back(ifmap_header(NOC_CFG, CFG_COLS_HI, GLB_WORD_W'(cols_cfg[1])));
      gen_cols[1] = cols_cfg[1];
    end
    if (shuffle && $urandom_range(3) == 0) header.shuffle();
    split = if_held.size();
    if (shuffle && $urandom_range(3) == 0) split = $urandom_range(if_held.size());
    for (int index = 0; index < split; index++) if_stream.push_back(if_held.pop_front());
    while (header.size() != 0) if_stream.push_back(header.pop_front());
    while (if_held.size() != 0) if_stream.push_back(if_held.pop_front());
    if_stream.push_back(ifmap_header(NOC_MARK, random_cfg_kind(), random_word()));
    gen_fresh[BUS_IFMAP] = 1'b0;
  endfunction

  function automatic void filter_header_words(bz_filter_cfg_t fcfg, bit shuffle);
    bz_filter_word_t cfg_word;
    bit              send_cfg;
    int              split;
    send_cfg = !shuffle || $urandom_range(99) >= skip_percent;
    cfg_word = filter_header(NOC_CFG, GLB_WORD_W'(fcfg));
    if (send_cfg) gen_fcfg = fcfg;
    split = flt_held.size();
    if (shuffle && $urandom_range(3) == 0) split = $urandom_range(flt_held.size());
    for (int index = 0; index < split; index++) flt_stream.push_back(flt_held.pop_front());
    if (send_cfg) flt_stream.push_back(cfg_word);
    while (flt_held.size() != 0) flt_stream.push_back(flt_held.pop_front());
    flt_stream.push_back(filter_header(NOC_MARK, random_word()));
    gen_fresh[BUS_FILTER] = 1'b0;
  endfunction

  // Column IDs e U + r stay below 64, far inside the 12-bit padded row.
  function automatic void random_ifmap_pass(int max_words);
    bz_pass_cfg_t  pass;
    bz_rows_cfg_t  rows_cfg;
    bz_cols_half_t cols_cfg [2];
    glb_word_t     bits;
    bit            dw;
    int            row;
    int            words;

    bits      = random_word();
    pass      = bits[$bits(bz_pass_cfg_t)-1:0];
    dw        = $urandom_range(2) == 0;
    pass.mode = dw ? PE_MODE_DW : PE_MODE_CONV;
    pass.u    = STRIDE_W'($urandom_range(1, MAX_STRIDE));
    pass.rows = ROW_CNT_W'($urandom_range(1, MAX_ROWS));
    if ($urandom_range(1) == 0)
      pass.rows = ROW_CNT_W'($urandom_range(int'(row_index) + 1, MAX_ROWS));
    pass.cols = COL_CNT_W'($urandom_range(1, ARRAY_COLS));
    for (int index = 0; index < MAX_ROWS; index++) begin
      rows_cfg[index].g = GROUP_W'($urandom_range(3));
      rows_cfg[index].r = KERNEL_W'($urandom_range(MAX_KERNEL - 1));
    end
    for (int col = 0; col < MAX_COLS; col++) begin
      bz_col_cfg_t col_cfg;
      col_cfg.mb = MBLK_W'($urandom());
      col_cfg.dg = GROUP_W'($urandom_range(2));
      col_cfg.e  = IMG_W'($urandom_range(7));
      if (col < HALF_COLS) cols_cfg[0][col] = col_cfg;
      else cols_cfg[1][col-HALF_COLS] = col_cfg;
    end
    ifmap_header_words(pass, rows_cfg, cols_cfg, !gen_fresh[BUS_IFMAP]);

    // Data words for chosen PEs and near misses, judged by the model
    row   = int'(row_index);
    dw    = gen_pass.mode == PE_MODE_DW;
    words = $urandom_range(max_words);
    for (int word = 0; word < words; word++) begin
      bz_col_cfg_t col_cfg;
      int          choice;
      int          id_row;
      int          row_tag;
      int          col_grp;
      col_cfg = gen_col($urandom_range(ARRAY_COLS - 1));
      choice  = $urandom_range(9);
      id_row  = int'(col_cfg.e) * int'(gen_pass.u) + int'(gen_rows[row].r);
      row_tag = dw ? int'($urandom_range(3)) : int'(gen_rows[row].g);
      col_grp = dw ? int'(col_cfg.dg) : 0;
      case (choice)
        6: begin
          if (dw) col_grp = col_grp + 1;
          else row_tag = row_tag + 1;
        end
        7: col_grp = $urandom_range(1, 3);
        8: id_row = id_row + 1;
        9: begin
          row_tag = $urandom_range(4);
          col_grp = $urandom_range(3);
          id_row  = $urandom_range(63);
        end
        default: ;
      endcase
      if_held.push_back(ifmap_word(
                        NOC_DATA, random_cfg_kind(), row_tag, col_grp, id_row, random_word()));
    end
  endfunction

  function automatic void random_filter_pass(int max_words);
    bz_filter_cfg_t fcfg;
    int             words;
    fcfg = '0;
    fcfg.words = WBLK_WORDS_W'($urandom_range(1, 16));
    for (int index = 0; index < MAX_ROWS; index++) begin
      fcfg.rows[index] = 1'($urandom_range(1));
    end
    if ($urandom_range(3) != 0) fcfg.rows[row_index] = 1'b1;
    for (int col = 0; col < MAX_COLS; col++) begin
      fcfg.cols[col] = $urandom_range(3) != 0;
      fcfg.mb[col]   = MBLK_W'($urandom_range(3));
    end
    filter_header_words(fcfg, !gen_fresh[BUS_FILTER]);

    words = $urandom_range(max_words);
    for (int word = 0; word < words; word++) begin
      int col_tag;
      if ($urandom_range(3) != 0) col_tag = int'(gen_fcfg.mb[$urandom_range(ARRAY_COLS-1)]);
      else col_tag = $urandom_range(7);
      flt_held.push_back(filter_word(NOC_DATA, int'(row_index), col_tag, random_word()));
    end
  endfunction

  // CLOCKED BENCH
  // Interrupts, the feeder, the PE stand-ins and the scoreboard share one
  // process, so their order within a cycle is fixed. Every check reads the
  // values before the edge.

  int interrupt_left;  // cycles of flush or reset still to come
  bit interrupt_reset;
  bit prev_interrupt;
  bit prev_accept;
  logic [PORTS-1:0][ARRAY_COLS-1:0] prev_valid;
  logic [PORTS-1:0][ARRAY_COLS-1:0] prev_ready;
  logic [PORTS-1:0][ARRAY_COLS-1:0][GLB_WORD_W-1:0] prev_value;
  longint cycle;
  longint stability_checks;
  longint idle_busy_cycles;

  // Throughput measurement over a marked stretch of the run
  bit measure;
  longint first_accept;
  longint last_accept;
  longint accepts;
  longint first_take[2];
  longint last_take[2];
  longint take_cycles[2];

  function automatic void measure_clear();
    accepts = 0;
    for (int bus = 0; bus < 2; bus++) begin
      take_cycles[bus] = 0;
      first_take[bus]  = -1;
      last_take[bus]   = -1;
    end
    first_accept = -1;
    last_accept  = -1;
  endfunction

  always @(posedge clk) begin
    bit interrupted;
    bit next_interrupt;
    bit accept_if;
    bit accept_flt;

    interrupted = !rst_n || flush;
    next_interrupt = interrupt_left > 0;
    accept_if = if_valid_r && if_ready;
    accept_flt = flt_valid_r && flt_ready;

    // SCOREBOARD
    if (prev_interrupt) begin
      `BZ_CHECK(pe_valid == '0, "a PE valid is high right after a flush or reset")
      `BZ_CHECK(idle, "o_idle low right after a flush or reset")
      `BZ_CHECK(if_ready && flt_ready, "an input ready is low right after a flush or reset")
    end

    if (interrupted) begin
      model_clear();
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        for (int col = 0; col < ARRAY_COLS; col++) begin
          if (pe_valid[port][col] && ready_r[port][col]) take(port, col);
        end
      end

      // Offers stay until taken
      if (!prev_interrupt) begin
        for (int port = 0; port < PORTS; port++) begin
          for (int col = 0; col < ARRAY_COLS; col++) begin
            if (prev_valid[port][col] && !prev_ready[port][col]) begin
              string offer;
              offer = $sformatf("PE %0d %s", col, port_name(port));
              stability_checks++;
              `BZ_CHECK(pe_valid[port][col], {offer, " valid fell before the transfer"})
              `BZ_CHECK(port_value(port, col) == prev_value[port][col], {
                            offer, " changed before the transfer"})
            end
          end
        end
      end

      // A set of configurations and the halves or beats share one register
      `BZ_CHECK(!(cfg_valid != '0 && if_valid != '0),
                "ifmap configuration and ifmap half offered together")
      `BZ_CHECK(!(fcfg_valid != '0 && flt_valid != '0),
                "filter configuration and filter beat offered together")

      // Idle
      if (pe_valid != '0) begin
        idle_busy_cycles++;
        `BZ_CHECK(!idle, "o_idle high while a PE valid is high")
      end
      if (prev_accept) `BZ_CHECK(!idle, "o_idle high in the cycle after a word was taken")
      if (idle) begin
        `BZ_CHECK(pending_items() == 0, $sformatf("o_idle high with %0d deliveries still to come",
                                                  pending_items()))
      end

      if (accept_if) model_ifmap(if_word_r);
      if (accept_flt) model_filter(flt_word_r);

      if (measure) begin
        if (accept_if && if_word_r.kind == NOC_DATA
            || accept_flt && flt_word_r.kind == NOC_DATA) begin
          if (first_accept < 0) first_accept = cycle;
          last_accept = cycle;
          accepts++;
        end
        for (int bus = 0; bus < 2; bus++) begin
          if ((pe_valid[2*bus+1] & ready_r[2*bus+1]) != '0) begin
            if (first_take[bus] < 0) first_take[bus] = cycle;
            last_take[bus] = cycle;
            take_cycles[bus]++;
          end
        end
      end
    end

    prev_interrupt = interrupted;
    prev_accept = !interrupted && (accept_if || accept_flt);
    prev_valid = pe_valid;
    prev_ready = ready_r;
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) prev_value[port][col] = port_value(port, col);
    end
    cycle++;

    // INTERRUPTS
    if (next_interrupt) begin
      rst_n <= !interrupt_reset;
      flush <= interrupt_reset ? 1'b0 : 1'b1;
      interrupt_left--;
    end else begin
      rst_n <= 1'b1;
      flush <= 1'b0;
    end

    // FEEDER
    // Words offered during a flush or reset are junk and are dropped. The
    // first word of the new stream is offered in the first cycle after.
    if (next_interrupt) begin
      if_valid_r  <= 1'($urandom_range(1));
      if_word_r   <= junk_ifmap();
      flt_valid_r <= 1'($urandom_range(1));
      flt_word_r  <= junk_filter();
    end else begin
      if (interrupted || accept_if) if_valid_r <= 1'b0;
      if ((interrupted || !if_valid_r || accept_if) && if_stream.size() != 0
          && (interrupted || $urandom_range(
              99
          ) < feed_percent)) begin
        if_word_r  <= if_stream.pop_front();
        if_valid_r <= 1'b1;
      end
      if (interrupted || accept_flt) flt_valid_r <= 1'b0;
      if ((interrupted || !flt_valid_r || accept_flt) && flt_stream.size() != 0
          && (interrupted || $urandom_range(
              99
          ) < feed_percent)) begin
        flt_word_r  <= flt_stream.pop_front();
        flt_valid_r <= 1'b1;
      end
    end

    // PE STAND-INS
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        if (interrupted) begin
          credit[port][col] = $urandom_range(capacity[port][col]);
          stall_left[port][col] = 0;
        end else if (pe_valid[port][col] && ready_r[port][col]) begin
          credit[port][col]--;
        end
        if (stall_left[port][col] > 0) begin
          stall_left[port][col]--;
        end else if (all_ready) begin
          credit[port][col] = capacity[port][col];
        end else begin
          if (credit[port][col] < capacity[port][col] && $urandom_range(
                  99
              ) < return_rate[port][col])
            credit[port][col]++;
          if ($urandom_range(9999) < stall_chance) stall_left[port][col] = $urandom_range(20, 400);
        end
        ready_r[port][col] <= credit[port][col] > 0;
      end
    end
  end

  // PROBE
  // Between edges the PE readies and the input valids are flipped and the
  // outputs evaluated again. No PE valid or offered data, input ready or
  // o_idle may follow them within the cycle.

  logic   [PORTS-1:0][ARRAY_COLS-1:0]                 base_valid;
  logic   [PORTS-1:0][ARRAY_COLS-1:0][GLB_WORD_W-1:0] base_value;
  logic   [      1:0]                                 base_in_ready;
  logic                                               base_idle;
  longint                                             probes;

  initial begin
    probe_in    = '0;
    probe_ready = '0;
  end

  function automatic void probe_compare(int trial);
    bit valid_moved;
    bit value_moved;
    valid_moved = pe_valid != base_valid;
    value_moved = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) begin
        if (base_valid[port][col] && port_value(port, col) != base_value[port][col])
          value_moved = 1'b1;
      end
    end
    `BZ_CHECK(!valid_moved, $sformatf(
              "PE valids follow the PE readies or input valids (trial %0d): %h became %h",
              trial,
              base_valid,
              pe_valid
              ))
    `BZ_CHECK(!value_moved, $sformatf(
              "offered data follow the PE readies or input valids (trial %0d)", trial))
    `BZ_CHECK({flt_ready, if_ready} == base_in_ready, $sformatf(
              "input readies follow the PE readies or input valids (trial %0d)", trial))
    `BZ_CHECK(idle == base_idle, $sformatf(
              "o_idle follows the PE readies or input valids (trial %0d)", trial))
  endfunction

  always @(posedge clk) begin
    #1;
    base_valid = pe_valid;
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) base_value[port][col] = port_value(port, col);
    end
    base_in_ready = {flt_ready, if_ready};
    base_idle = idle;
    for (int trial = 0; trial < 3; trial++) begin
      if (trial == 0) begin
        probe_ready = '1;
        probe_in    = '1;
      end else begin
        probe_ready = PROBE_W'({$urandom(), $urandom()});
        probe_in    = 2'($urandom());
      end
      #1;
      if (rst_n && !flush) begin
        probes++;
        probe_compare(trial);
      end
    end
    probe_ready = '0;
    probe_in    = '0;
  end

  // SEQUENCE

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(string what);
    int waited;
    release_held();
    waited = 0;
    while ((if_stream.size() != 0 || flt_stream.size() != 0 || if_valid_r || flt_valid_r
            || pending_items() != 0 || interrupt_left != 0 || !rst_n || flush)
           && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(6);
    `BZ_CHECK(pending_items() == 0, $sformatf("%s: %0d deliveries missing", what, pending_items()))
    `BZ_CHECK(pe_valid == '0, $sformatf("%s: a PE valid is high when drained", what))
    `BZ_CHECK(idle, $sformatf("%s: o_idle low when drained", what))
  endtask

  // Flush or reset for a few cycles at a random point of the traffic, then
  // restart the stream with a whole configuration in the cycle after.
  // A flush clears the pending configuration, so the first pass after it
  // may leave configuration words out. After a reset it sends them all.
  task automatic interrupt(bit use_reset, int cycles);
    @(negedge clk);
    interrupt_reset = use_reset;
    interrupt_left  = cycles;
    generator_restart();
    if (!use_reset) begin
      gen_fresh[BUS_IFMAP] = 1'b0;
      gen_fresh[BUS_FILTER] = 1'b0;
      skip_percent = 50;
    end
    random_ifmap_pass(12);
    random_filter_pass(8);
    skip_percent = 17;
    release_held();
    while (interrupt_left != 0) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic set_full_rate();
    all_ready    = 1'b1;
    stall_chance = 0;
    feed_percent = 100;
    clear_stalls();
  endtask

  // An ifmap configuration where every used column in ID order e = col % 4
  // and the row is in use, so a word of col_row k reaches every fourth PE.
  task automatic rate_ifmap_config();
    bz_pass_cfg_t  pass;
    bz_rows_cfg_t  rows_cfg;
    bz_cols_half_t cols_cfg [2];
    glb_word_t     bits;
    bits      = random_word();
    pass      = bits[$bits(bz_pass_cfg_t)-1:0];
    pass.mode = PE_MODE_CONV;
    pass.u    = 3'd1;
    pass.rows = ROW_CNT_W'(MAX_ROWS);
    pass.cols = COL_CNT_W'(ARRAY_COLS);
    rows_cfg  = '0;
    for (int col = 0; col < MAX_COLS; col++) begin
      bz_col_cfg_t col_cfg;
      col_cfg    = '0;
      col_cfg.e  = IMG_W'(col % 4);
      col_cfg.mb = MBLK_W'(col % 4);
      if (col < HALF_COLS) cols_cfg[0][col] = col_cfg;
      else cols_cfg[1][col-HALF_COLS] = col_cfg;
    end
    ifmap_header_words(pass, rows_cfg, cols_cfg, 1'b0);
  endtask

  task automatic report_rate(string what, int bus, int items, int per_word);
    longint span;
    longint latency;
    span    = last_take[bus] - first_take[bus] + 1;
    latency = first_take[bus] - first_accept;
    $display("%s: %0d words, %0d transfer cycles in a span of %0d cycles, first after %0d", what,
             items, take_cycles[bus], span, latency);
    `BZ_CHECK(take_cycles[bus] == longint'(items * per_word),
              $sformatf("%s: %0d transfer cycles for %0d words", what, take_cycles[bus], items))
    `BZ_CHECK(span <= longint'(items * per_word),
              $sformatf("%s: %0d cycles for %0d words, the row stage allows %0d", what, span,
                        items, items * per_word))
    `BZ_CHECK(latency >= 1 && latency <= 2,
              $sformatf("%s: first transfer %0d cycles after the word was taken", what, latency))
  endtask

  // Full readiness: an ifmap word takes two cycles, a filter word four, and
  // a word that no PE takes one.
  task automatic throughput();
    bz_filter_cfg_t fcfg;
    longint         span;

    set_full_rate();
    drain("before the rate runs");

    rate_ifmap_config();
    drain("ifmap rate configuration");
    measure_clear();
    measure = 1'b1;
    for (int word = 0; word < RATE_WORDS; word++) begin
      if_stream.push_back(ifmap_word(NOC_DATA, CFG_PASS, 0, 0, word % 4, random_word()));
    end
    drain("ifmap rate");
    measure = 1'b0;
    report_rate("ifmap rate", BUS_IFMAP, RATE_WORDS, HALVES);

    measure_clear();
    measure = 1'b1;
    for (int word = 0; word < RATE_WORDS; word++) begin
      if_stream.push_back(ifmap_word(NOC_DATA, CFG_PASS, word % 2, 0, 40 + word % 8, random_word()
                          ));
    end
    drain("dropped ifmap rate");
    measure = 1'b0;
    span = last_accept - first_accept + 1;
    $display("dropped ifmap words: %0d taken in %0d cycles", accepts, span);
    `BZ_CHECK(accepts == longint'(RATE_WORDS) && take_cycles[BUS_IFMAP] == 0,
              "dropped ifmap rate: words lost or delivered")
    `BZ_CHECK(span <= longint'(RATE_WORDS) + 1,
              $sformatf("dropped ifmap rate: %0d cycles for %0d words", span, RATE_WORDS))

    // Alternating taken and dropped words, as a depthwise row stage sees them
    measure_clear();
    measure = 1'b1;
    for (int word = 0; word < RATE_WORDS; word++) begin
      int col_row;
      col_row = word % 2 == 0 ? word / 2 % 4 : 40;
      if_stream.push_back(ifmap_word(NOC_DATA, CFG_PASS, 0, 0, col_row, random_word()));
    end
    drain("mixed ifmap rate");
    measure = 1'b0;
    span = last_take[BUS_IFMAP] - first_accept + 1;
    $display("mixed ifmap words: %0d taken and %0d dropped in %0d cycles", RATE_WORDS / 2,
             RATE_WORDS / 2, span);
    `BZ_CHECK(take_cycles[BUS_IFMAP] == longint'(RATE_WORDS), "mixed ifmap rate: halves lost")
    `BZ_CHECK(span <= longint'(MIXED_LIMIT),
              $sformatf("mixed ifmap rate: %0d cycles for %0d taken and %0d dropped words", span,
                        RATE_WORDS / 2, RATE_WORDS / 2))

    fcfg = '0;
    fcfg.rows = '1;
    fcfg.cols = '1;
    fcfg.words = 5'd16;
    filter_header_words(fcfg, 1'b0);
    drain("filter rate configuration");
    measure_clear();
    measure = 1'b1;
    for (int word = 0; word < RATE_WORDS; word++) begin
      flt_stream.push_back(filter_word(NOC_DATA, int'(row_index), 0, random_word()));
    end
    drain("filter rate");
    measure = 1'b0;
    report_rate("filter rate", BUS_FILTER, RATE_WORDS, BEATS);
  endtask

  initial begin
    int row;
    `BZ_SEED
    if (!$value$plusargs("row=%d", row)) row = 0;
    row_index = ROW_IDX_W'(row);
    rst_n = 1'b0;
    flush = 1'b0;
    interrupt_reset = 1'b1;
    interrupt_left = 3;
    $display("row %0d of %0d columns", row, ARRAY_COLS);
    errors = 0;
    cycle = 0;
    probes = 0;
    stability_checks = 0;
    idle_busy_cycles = 0;
    measure = 1'b0;
    measure_clear();
    for (int port = 0; port < PORTS; port++) delivered[port] = 0;
    depthwise_hits = 0;
    prev_interrupt = 1'b0;
    prev_accept = 1'b0;
    all_ready = 1'b0;
    stall_chance = 0;
    feed_percent = 100;
    skip_percent = 17;
    if_valid_r = 1'b0;
    flt_valid_r = 1'b0;
    ready_r = '0;
    new_pe_rates(20, 100);
    clear_stalls();
    for (int port = 0; port < PORTS; port++) begin
      for (int col = 0; col < ARRAY_COLS; col++) credit[port][col] = 0;
    end
    model_clear();
    generator_restart();
    while (interrupt_left != 0 || !rst_n) @(negedge clk);

    // RANDOM PASSES UNDER BACKPRESSURE
    for (int pass = 0; pass < RANDOM_PASSES; pass++) begin
      if (pass % 8 == 0) begin
        all_ready    = $urandom_range(4) == 0;
        stall_chance = $urandom_range(3) == 0 ? 20 : 0;
        feed_percent = $urandom_range(30, 100);
        new_pe_rates(5, 100);
      end
      random_ifmap_pass(32);
      random_filter_pass(16);
      while (if_stream.size() > 40 || flt_stream.size() > 40) @(negedge clk);
      if (pass % 8 == 7) drain($sformatf("random passes to %0d", pass));
    end
    drain("random passes");

    // SINGLE PORTS STALLED
    for (int trial = 0; trial < 8; trial++) begin
      int port;
      int col;
      set_full_rate();
      all_ready = $urandom_range(1) == 1;
      if (!all_ready) new_pe_rates(50, 100);
      random_ifmap_pass(16);
      random_filter_pass(12);
      release_held();
      wait_cycles($urandom_range(0, 20));
      port = $urandom_range(PORTS - 1);
      col = $urandom_range(ARRAY_COLS - 1);
      credit[port][col] = 0;
      stall_left[port][col] = $urandom_range(200, 1000);
      random_ifmap_pass(16);
      random_filter_pass(12);
      drain($sformatf("stall of PE %0d %s", col, port_name(port)));
    end

    // FLUSH AND RESET IN MID-TRAFFIC
    for (int trial = 0; trial < INTERRUPTS; trial++) begin
      all_ready    = $urandom_range(3) == 0;
      stall_chance = 0;
      feed_percent = $urandom_range(50, 100);
      new_pe_rates(10, 100);
      random_ifmap_pass(24);
      random_filter_pass(16);
      random_ifmap_pass(24);
      random_filter_pass(16);
      release_held();
      wait_cycles($urandom_range(1, 120));
      interrupt(trial % 2 == 1, $urandom_range(1, 3));
      random_ifmap_pass(16);
      random_filter_pass(8);
      drain($sformatf("pass after interrupt %0d", trial));
    end

    // THROUGHPUT
    throughput();

    $display(
        "delivered: %0d ifmap configurations, %0d ifmap halves, %0d filter configurations, %0d filter beats",
        delivered[PORT_CFG], delivered[PORT_IF], delivered[PORT_FCFG], delivered[PORT_FLT]);
    $display("%0d probe evaluations, %0d held offers checked, %0d busy cycles", probes,
             stability_checks, idle_busy_cycles);
    $display("%0d depthwise ifmap words matched a PE", depthwise_hits);
    `BZ_CHECK(delivered[PORT_IF] > 1000 && delivered[PORT_FLT] > 1000 && depthwise_hits > 50,
              "too few deliveries for a meaningful run")
    `BZ_CHECK(stability_checks > 100, "no offer was ever held by a PE that was not ready")
    `BZ_FINISH("tb_bz_noc_row")
  end

endmodule
