// PE array with its row stages, vertical psum chains and event counters.
module bz_arr
  import bz_pkg::*;
  import bz_noc_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic            [ARRAY_ROWS-1:0] i_row_filter_valid,
    output logic            [ARRAY_ROWS-1:0] o_row_filter_ready,
    input  bz_filter_word_t                  i_row_filter,

    input  logic           [ARRAY_ROWS-1:0] i_row_ifmap_valid,
    output logic           [ARRAY_ROWS-1:0] o_row_ifmap_ready,
    input  bz_ifmap_word_t                  i_row_ifmap,

    input  logic       [ARRAY_COLS-1:0] i_col_psum_valid,
    output logic       [ARRAY_COLS-1:0] o_col_psum_ready,
    input  lane_word_t [ARRAY_COLS-1:0] i_col_psum,

    output logic       [ARRAY_COLS-1:0] o_col_out_valid,
    input  logic       [ARRAY_COLS-1:0] i_col_out_ready,
    output lane_word_t [ARRAY_COLS-1:0] o_col_out,

    input  logic          i_flush,
    output logic          o_idle,
    output bz_count_inc_t o_count
);

  localparam int PES = ARRAY_ROWS * ARRAY_COLS;
  localparam int EV_MACS_W = 4;
  localparam int EV_RF_W = 7;
  localparam int EV_ARRAY_W = 6;
  localparam int CHAIN_WORD_BYTES = LANE_WORD_W / 8;

  // CHAINS AND EVENTS
  logic       [  ARRAY_ROWS:0][ARRAY_COLS-1:0] chain_valid;
  logic       [  ARRAY_ROWS:0][ARRAY_COLS-1:0] chain_ready;
  lane_word_t [  ARRAY_ROWS:0][ARRAY_COLS-1:0] chain_data;

  logic       [       PES-1:0][ EV_MACS_W-1:0] ev_macs;
  logic       [       PES-1:0][   EV_RF_W-1:0] ev_rf_bytes;
  logic       [       PES-1:0][EV_ARRAY_W-1:0] ev_array_bytes;
  logic       [       PES-1:0]                 ev_stall;
  logic       [       PES-1:0]                 pe_idle;
  logic       [ARRAY_ROWS-1:0]                 row_idle;

  assign chain_valid[0]          = i_col_psum_valid;
  assign chain_data[0]           = i_col_psum;
  assign o_col_psum_ready        = chain_ready[0];
  assign o_col_out_valid         = chain_valid[ARRAY_ROWS];
  assign o_col_out               = chain_data[ARRAY_ROWS];
  assign chain_ready[ARRAY_ROWS] = i_col_out_ready;

  // ROW FLUSH
  // The port is registered once per row, so each copy drives one row stage
  // and the PEs of its row and the port reaches no synchronous clear. Keep
  // the copies apart in synthesis, which would otherwise merge them.
  logic [ARRAY_ROWS-1:0] row_flush_r;

  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : gen_row_flush
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_flush_r[row] <= 1'b0;
      end else begin
        row_flush_r[row] <= i_flush;
      end
    end
  end

  // ROWS
  for (genvar row = 0; row < ARRAY_ROWS; row++) begin : gen_row
    logic         [ARRAY_COLS-1:0] cfg_valid;
    logic         [ARRAY_COLS-1:0] cfg_ready;
    bz_pe_cfg_t   [ARRAY_COLS-1:0] cfg;
    logic         [ARRAY_COLS-1:0] if_valid;
    logic         [ARRAY_COLS-1:0] if_ready;
    ifmap_half_t                   if_data;
    logic         [ARRAY_COLS-1:0] fcfg_valid;
    logic         [ARRAY_COLS-1:0] fcfg_ready;
    bz_pe_fcfg_t  [ARRAY_COLS-1:0] fcfg;
    logic         [ARRAY_COLS-1:0] flt_valid;
    logic         [ARRAY_COLS-1:0] flt_ready;
    filter_beat_t                  flt_data;

    bz_noc_row #(
        .ARRAY_COLS(ARRAY_COLS)
    ) u_noc_row (
        .clk            (clk),
        .rst_n          (rst_n),
        .i_row          (ROW_IDX_W'(row)),
        .i_ifmap_valid  (i_row_ifmap_valid[row]),
        .o_ifmap_ready  (o_row_ifmap_ready[row]),
        .i_ifmap        (i_row_ifmap),
        .i_filter_valid (i_row_filter_valid[row]),
        .o_filter_ready (o_row_filter_ready[row]),
        .i_filter       (i_row_filter),
        .o_pe_cfg_valid (cfg_valid),
        .i_pe_cfg_ready (cfg_ready),
        .o_pe_cfg       (cfg),
        .o_pe_if_valid  (if_valid),
        .i_pe_if_ready  (if_ready),
        .o_pe_if_data   (if_data),
        .o_pe_fcfg_valid(fcfg_valid),
        .i_pe_fcfg_ready(fcfg_ready),
        .o_pe_fcfg      (fcfg),
        .o_pe_flt_valid (flt_valid),
        .i_pe_flt_ready (flt_ready),
        .o_pe_flt_data  (flt_data),
        .i_flush        (row_flush_r[row]),
        .o_idle         (row_idle[row])
    );

    // PES
    for (genvar col = 0; col < ARRAY_COLS; col++) begin : gen_col
      localparam int PE = row * ARRAY_COLS + col;

      bz_pe u_pe (
          .clk             (clk),
          .rst_n           (rst_n),
          .i_row           (ROW_IDX_W'(row)),
          .i_col           (COL_IDX_W'(col)),
          .i_cfg_valid     (cfg_valid[col]),
          .o_cfg_ready     (cfg_ready[col]),
          .i_cfg           (cfg[col]),
          .i_if_valid      (if_valid[col]),
          .o_if_ready      (if_ready[col]),
          .i_if_data       (if_data),
          .i_fcfg_valid    (fcfg_valid[col]),
          .o_fcfg_ready    (fcfg_ready[col]),
          .i_fcfg          (fcfg[col]),
          .i_flt_valid     (flt_valid[col]),
          .o_flt_ready     (flt_ready[col]),
          .i_flt_data      (flt_data),
          .i_ps_valid      (chain_valid[row][col]),
          .o_ps_ready      (chain_ready[row][col]),
          .i_ps_data       (chain_data[row][col]),
          .o_ps_valid      (chain_valid[row+1][col]),
          .i_ps_ready      (chain_ready[row+1][col]),
          .o_ps_data       (chain_data[row+1][col]),
          .i_flush         (row_flush_r[row]),
          .o_idle          (pe_idle[PE]),
          .o_ev_macs       (ev_macs[PE]),
          .o_ev_rf_bytes   (ev_rf_bytes[PE]),
          .o_ev_array_bytes(ev_array_bytes[PE]),
          .o_ev_stall      (ev_stall[PE])
      );
    end
  end

  // COLUMN OUTPUT BYTES
  // Chain words leaving the array count as array traffic on top of the PE
  // events, so they join the tree as one more leaf.
  localparam int OUT_COUNT_W = $clog2(ARRAY_COLS + 1);

  logic [OUT_COUNT_W-1:0] out_words;
  logic [$bits(o_count.array)-1:0] out_bytes_r;

  always_comb begin
    out_words = '0;
    for (int col = 0; col < ARRAY_COLS; col++) begin
      out_words = out_words + OUT_COUNT_W'(o_col_out_valid[col] && i_col_out_ready[col]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_bytes_r <= '0;
    end else begin
      out_bytes_r <= $bits(out_bytes_r)'(out_words) * $bits(out_bytes_r)'(CHAIN_WORD_BYTES);
    end
  end

  // EVENT TREES
  logic [$bits(o_count.array)-1:0] pe_array_bytes;

  bz_arr_count #(
      .COUNT(PES),
      .IN_W (EV_MACS_W),
      .OUT_W($bits(o_count.macs))
  ) u_count_macs (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_value(ev_macs),
      .o_sum  (o_count.macs)
  );

  bz_arr_count #(
      .COUNT(PES),
      .IN_W (EV_RF_W),
      .OUT_W($bits(o_count.rf))
  ) u_count_rf (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_value(ev_rf_bytes),
      .o_sum  (o_count.rf)
  );

  bz_arr_count #(
      .COUNT(PES),
      .IN_W (EV_ARRAY_W),
      .OUT_W($bits(o_count.array))
  ) u_count_array (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_value(ev_array_bytes),
      .o_sum  (pe_array_bytes)
  );

  bz_arr_count #(
      .COUNT(PES),
      .IN_W (1),
      .OUT_W($bits(o_count.stall_pe))
  ) u_count_stall (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_value(ev_stall),
      .o_sum  (o_count.stall_pe)
  );

  // The column bytes reach the sum a few cycles ahead of the PE events of
  // the same cycle, which a counter that sums over a layer does not see.
  assign o_count.array     = pe_array_bytes + out_bytes_r;
  assign o_count.dram_rd   = '0;
  assign o_count.dram_wr   = '0;
  assign o_count.glb       = '0;
  assign o_count.stall_axi = 1'b0;
  assign o_count.stall_glb = '0;

  // IDLE
  // The idle of each PE and row stage is registered before the AND, and the
  // port is a flop, so no path runs from a PE across the array to the port.
  // The registered terms lag the array by a cycle, so the flop is also
  // cleared while an input valid is high in this or the last cycle. The row
  // flush empties the array at the next edge whatever it holds, which is the
  // second edge after the port's flush.
  logic [       PES-1:0] pe_idle_r;
  logic [ARRAY_ROWS-1:0] row_idle_r;
  logic                  work_in;
  logic                  work_in_r;
  logic                  flush_r;  // copy of the row flush
  logic                  cleared_r;  // row flush in the last cycle
  logic                  idle_nxt;
  logic                  idle_r;

  assign work_in = i_row_filter_valid != '0 || i_row_ifmap_valid != '0 || i_col_psum_valid != '0;
  assign idle_nxt = flush_r || (!work_in &&
      (cleared_r || (pe_idle_r == '1 && row_idle_r == '1 && !work_in_r)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pe_idle_r  <= '1;
      row_idle_r <= '1;
      work_in_r  <= 1'b0;
      flush_r    <= 1'b0;
      cleared_r  <= 1'b0;
      idle_r     <= 1'b1;
    end else begin
      pe_idle_r  <= pe_idle;
      row_idle_r <= row_idle;
      work_in_r  <= work_in;
      flush_r    <= i_flush;
      cleared_r  <= flush_r;
      idle_r     <= idle_nxt;
    end
  end

  assign o_idle = idle_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar col = 0; col < ARRAY_COLS; col++) begin : gen_col_check
    a_head_input_held :
    assert property (@(posedge clk) disable iff (!rst_n || i_flush)
        i_col_psum_valid[col] && !o_col_psum_ready[col]
        |=> i_col_psum_valid[col] && $stable(
        i_col_psum[col]
    ));

    // The tail word is dropped at the edge that ends a row flush cycle.
    a_tail_output_held :
    assert property (@(posedge clk) disable iff (!rst_n || i_flush || flush_r)
        o_col_out_valid[col] && !i_col_out_ready[col]
        |=> o_col_out_valid[col] && $stable(
        o_col_out[col]
    ));
  end

  // The flush rule of bz_cmd relies on the registered idle never being
  // ahead of the array.
  a_idle_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) o_idle |-> pe_idle == '1 && row_idle == '1);

  a_idle_after_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_idle == '1 && row_idle == '1 && !work_in ##1 !work_in |=> o_idle);

  a_idle_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) i_flush |=> ##1 o_idle);

  a_row_flush_set :
  assert property (@(posedge clk) disable iff (!rst_n) i_flush |=> row_flush_r == '1 && flush_r);

  a_row_flush_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !i_flush |=> row_flush_r == '0 && !flush_r);

  // Every sender was flushed at the edge that starts a row flush cycle and
  // offers from registers, so no word can arrive while the rows clear.
  a_no_word_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) flush_r |-> !work_in);
`endif

endmodule
