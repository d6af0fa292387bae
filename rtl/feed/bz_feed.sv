// Feeder that streams filter and ifmap passes from the global buffer onto the NoC.
module bz_feed
  import bz_pkg::*;
  import bz_glb_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 i_filter_cmd_valid,
    output logic                                 o_filter_cmd_ready,
    input  bz_filter_cmd_t                       i_filter_cmd,
    input  logic                                 i_ifmap_cmd_valid,
    output logic                                 o_ifmap_cmd_ready,
    input  bz_ifmap_cmd_t                        i_ifmap_cmd,
    output logic                                 o_glb_if_valid,
    input  logic                                 i_glb_if_ready,
    output bz_glb_req_t                          o_glb_if_req,
    input  logic                                 i_glb_if_rvalid,
    input  glb_word_t                            i_glb_if_rdata,
    output logic                                 o_glb_flt_valid,
    input  logic                                 i_glb_flt_ready,
    output bz_glb_req_t                          o_glb_flt_req,
    input  logic                                 i_glb_flt_rvalid,
    input  glb_word_t                            i_glb_flt_rdata,
    output logic                                 o_filter_valid,
    input  logic                                 i_filter_ready,
    output bz_filter_word_t                      o_filter,
    output logic                                 o_ifmap_valid,
    input  logic                                 i_ifmap_ready,
    output bz_ifmap_word_t                       o_ifmap,
    output logic                                 o_filter_pass_read,
    input  logic            [ GLB_MAX_BANKS-1:0] i_ring_full,
    output logic                                 o_ring_read_valid,
    output logic            [GLB_BANK_IDX_W-1:0] o_ring_read_slot,
    input  logic                                 i_flush,
    output logic                                 o_idle
);

  logic filter_idle;
  logic ifmap_idle;

  // FILTER STREAM
  bz_feed_filter u_filter (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_flush          (i_flush),
      .i_cmd_valid      (i_filter_cmd_valid),
      .o_cmd_ready      (o_filter_cmd_ready),
      .i_cmd            (i_filter_cmd),
      .o_glb_valid      (o_glb_flt_valid),
      .i_glb_ready      (i_glb_flt_ready),
      .o_glb_req        (o_glb_flt_req),
      .i_glb_rvalid     (i_glb_flt_rvalid),
      .i_glb_rdata      (i_glb_flt_rdata),
      .o_word_valid     (o_filter_valid),
      .i_word_ready     (i_filter_ready),
      .o_word           (o_filter),
      .o_pass_read      (o_filter_pass_read),
      .i_ring_full      (i_ring_full),
      .o_ring_read_valid(o_ring_read_valid),
      .o_ring_read_slot (o_ring_read_slot),
      .o_idle           (filter_idle)
  );

  // IFMAP STREAM
  bz_feed_ifmap u_ifmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flush     (i_flush),
      .i_cmd_valid (i_ifmap_cmd_valid),
      .o_cmd_ready (o_ifmap_cmd_ready),
      .i_cmd       (i_ifmap_cmd),
      .o_glb_valid (o_glb_if_valid),
      .i_glb_ready (i_glb_if_ready),
      .o_glb_req   (o_glb_if_req),
      .i_glb_rvalid(i_glb_if_rvalid),
      .i_glb_rdata (i_glb_if_rdata),
      .o_word_valid(o_ifmap_valid),
      .i_word_ready(i_ifmap_ready),
      .o_word      (o_ifmap),
      .o_idle      (ifmap_idle)
  );

  assign o_idle = filter_idle && ifmap_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_idle_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) i_flush |=> o_idle || i_flush);
`endif

endmodule
