// Gate-level shell of bz_pe that checks every output for unknown bits once reset has been applied.
module bz_pe
  import bz_pkg::*;
  import bz_noc_pkg::*;
#(
    localparam int EV_MACS_W = 4,
    localparam int EV_RF_W = 7,
    localparam int EV_ARRAY_W = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [ ROW_IDX_W-1:0] i_row,
    input  logic         [ COL_IDX_W-1:0] i_col,
    input  logic                          i_cfg_valid,
    output logic                          o_cfg_ready,
    input  bz_pe_cfg_t                    i_cfg,
    input  logic                          i_if_valid,
    output logic                          o_if_ready,
    input  ifmap_half_t                   i_if_data,
    input  logic                          i_fcfg_valid,
    output logic                          o_fcfg_ready,
    input  bz_pe_fcfg_t                   i_fcfg,
    input  logic                          i_flt_valid,
    output logic                          o_flt_ready,
    input  filter_beat_t                  i_flt_data,
    input  logic                          i_ps_valid,
    output logic                          o_ps_ready,
    input  lane_word_t                    i_ps_data,
    output logic                          o_ps_valid,
    input  logic                          i_ps_ready,
    output lane_word_t                    o_ps_data,
    input  logic                          i_flush,
    output logic                          o_idle,
    output logic         [ EV_MACS_W-1:0] o_ev_macs,
    output logic         [   EV_RF_W-1:0] o_ev_rf_bytes,
    output logic         [EV_ARRAY_W-1:0] o_ev_array_bytes,
    output logic                          o_ev_stall
);

  bz_pe_netlist u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_row           (i_row),
      .i_col           (i_col),
      .i_cfg_valid     (i_cfg_valid),
      .o_cfg_ready     (o_cfg_ready),
      .i_cfg           (i_cfg),
      .i_if_valid      (i_if_valid),
      .o_if_ready      (o_if_ready),
      .i_if_data       (i_if_data),
      .i_fcfg_valid    (i_fcfg_valid),
      .o_fcfg_ready    (o_fcfg_ready),
      .i_fcfg          (i_fcfg),
      .i_flt_valid     (i_flt_valid),
      .o_flt_ready     (o_flt_ready),
      .i_flt_data      (i_flt_data),
      .i_ps_valid      (i_ps_valid),
      .o_ps_ready      (o_ps_ready),
      .i_ps_data       (i_ps_data),
      .o_ps_valid      (o_ps_valid),
      .i_ps_ready      (i_ps_ready),
      .o_ps_data       (o_ps_data),
      .i_flush         (i_flush),
      .o_idle          (o_idle),
      .o_ev_macs       (o_ev_macs),
      .o_ev_rf_bytes   (o_ev_rf_bytes),
      .o_ev_array_bytes(o_ev_array_bytes),
      .o_ev_stall      (o_ev_stall)
  );

  // HELD ACCUMULATORS
  // The adder of the accumulate stage masks acc_r on the first product of a
  // group, but its gates pass an unknown acc_r bit through the mask. The
  // accumulator flops are forced to seeded random bits until the first
  // accumulate edge, when each of them is written. A design that used acc_r
  // before that write would show wrong sums. +gls_strict leaves them at X.
  localparam int HELD_BITS = LANES * PSUM_W;

  logic [HELD_BITS-1:0] held_start;
  logic held;
  int held_seed;
  time held_until;

  // The force and release lists are written by make gls from the netlist.
  task hold_accumulators();
    `include "gls_hold.svh"
  endtask

  task release_accumulators();
    `include "gls_release.svh"
  endtask

  initial begin
    held = !$test$plusargs("gls_strict");
    held_until = 0;
    if (!$value$plusargs("gls_seed=%d", held_seed)) held_seed = 1;
    for (int i = 0; i < HELD_BITS / 32; i++) begin
      held_start[i*32+:32] = $random(held_seed);
    end
    if (held) begin
      hold_accumulators();
      do @(negedge clk); while (u_netlist.\u_mac.product_valid_r !== 1'b1);
      @(negedge clk);
      release_accumulators();
      held_until = $time;
    end
  end

  // KNOWN OUTPUTS
  // The handshakes, o_idle and the event outputs must be known at every
  // edge, and o_ps_data whenever o_ps_valid is high. The testbench's compares
  // of chain words and event totals do not fail on unknown bits.
  logic control_unknown;
  logic data_unknown;

  assign control_unknown = $isunknown(
      o_cfg_ready
  ) || $isunknown(
      o_if_ready
  ) || $isunknown(
      o_fcfg_ready
  ) || $isunknown(
      o_flt_ready
  ) || $isunknown(
      o_ps_ready
  ) || $isunknown(
      o_ps_valid
  ) || $isunknown(
      o_idle
  ) || $isunknown(
      o_ev_macs
  ) || $isunknown(
      o_ev_rf_bytes
  ) || $isunknown(
      o_ev_array_bytes
  ) || $isunknown(
      o_ev_stall
  );

  assign data_unknown = o_ps_valid === 1'b1 && $isunknown(o_ps_data);

  bz_gls_check #(
      .UNIT("bz_pe")
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_control_unknown(control_unknown),
      .i_data_valid     (o_ps_valid),
      .i_data_unknown   (data_unknown)
  );

  always @(posedge clk) begin
    if (u_check.reset_seen && (control_unknown || data_unknown)) begin
      $display("  readies cfg %b if %b fcfg %b flt %b ps %b, o_ps_valid %b, o_idle %b",
               o_cfg_ready, o_if_ready, o_fcfg_ready, o_flt_ready, o_ps_ready, o_ps_valid, o_idle);
      $display("  events %b %b %b %b, o_ps_data %h", o_ev_macs, o_ev_rf_bytes, o_ev_array_bytes,
               o_ev_stall, o_ps_data);
    end
  end

  final begin
    if (held) begin
      $display("gate level: accumulators held at random bits until %0t", held_until);
    end else begin
      $display("gate level: accumulators left at X");
    end
  end

endmodule
