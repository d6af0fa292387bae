// Gate-level shell of bz_cmd that checks every output for unknown bits once reset has been applied.
module bz_cmd
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_csr_pkg::*;
  import bz_dma_pkg::*;
#(
    // The netlist is built for one size, and the testbench's rules use these.
    /* verilator lint_off UNUSEDPARAM */
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  bz_ctrl_t                        i_ctrl,
    output bz_cmd_status_t                  o_status,
    output logic                            o_desc_req_valid,
    input  logic                            i_desc_req_ready,
    output logic           [AXI_ADDR_W-1:0] o_desc_req_addr,
    input  logic                            i_desc_valid,
    input  bz_desc_t                        i_desc_data,
    input  axi_resp_e                       i_desc_resp,
    output logic                            o_rec_valid,
    input  logic                            i_rec_ready,
    output logic           [AXI_ADDR_W-1:0] o_rec_addr,
    output bz_record_t                      o_rec_data,
    input  logic                            i_rec_done,
    input  axi_resp_e                       i_rec_resp,
    output logic                            o_layer_valid,
    input  logic                            i_layer_ready,
    output bz_layer_t                       o_layer,
    input  logic                            i_layer_wr_done,
    input  layer_tag_t                      i_layer_wr_done_tag,
    input  logic                            i_dma_err_valid,
    input  bz_dma_err_t                     i_dma_err,
    output logic                            o_flush,
    output logic                            o_abort,
    input  logic           [           5:0] i_idle
);

  bz_cmd_netlist u_netlist (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_ctrl             (i_ctrl),
      .o_status           (o_status),
      .o_desc_req_valid   (o_desc_req_valid),
      .i_desc_req_ready   (i_desc_req_ready),
      .o_desc_req_addr    (o_desc_req_addr),
      .i_desc_valid       (i_desc_valid),
      .i_desc_data        (i_desc_data),
      .i_desc_resp        (i_desc_resp),
      .o_rec_valid        (o_rec_valid),
      .i_rec_ready        (i_rec_ready),
      .o_rec_addr         (o_rec_addr),
      .o_rec_data         (o_rec_data),
      .i_rec_done         (i_rec_done),
      .i_rec_resp         (i_rec_resp),
      .o_layer_valid      (o_layer_valid),
      .i_layer_ready      (i_layer_ready),
      .o_layer            (o_layer),
      .i_layer_wr_done    (i_layer_wr_done),
      .i_layer_wr_done_tag(i_layer_wr_done_tag),
      .i_dma_err_valid    (i_dma_err_valid),
      .i_dma_err          (i_dma_err),
      .o_flush            (o_flush),
      .o_abort            (o_abort),
      .i_idle             (i_idle)
  );

  // KNOWN OUTPUTS
  // The valids, o_flush, o_abort and the state and event fields of o_status must be
  // known at every edge. Each request's address and data must be known while
  // it is valid, and the error fields of o_status while err_valid is high.
  // The testbench's compares do not fail on unknown bits.
  logic control_unknown;
  logic data_valid;
  logic data_unknown;

  // Each field is tested alone, because Icarus Verilog reports unknown bits
  // in a concatenation that holds a packed structure.
  assign control_unknown = $isunknown(
      o_desc_req_valid
  ) || $isunknown(
      o_rec_valid
  ) || $isunknown(
      o_layer_valid
  ) || $isunknown(
      o_flush
  ) || $isunknown(
      o_abort
  ) || $isunknown(
      o_status.ring_head
  ) || $isunknown(
      o_status.busy
  ) || $isunknown(
      o_status.halted
  ) || $isunknown(
      o_status.aborting
  ) || $isunknown(
      o_status.ev_done
  ) || $isunknown(
      o_status.ev_error
  ) || $isunknown(
      o_status.ev_abort_done
  ) || $isunknown(
      o_status.err_valid
  );

  assign data_valid = o_desc_req_valid === 1'b1 || o_rec_valid === 1'b1 ||
      o_layer_valid === 1'b1 || o_status.err_valid === 1'b1;

  assign data_unknown = (o_desc_req_valid === 1'b1 && $isunknown(
      o_desc_req_addr
  )) || (o_rec_valid === 1'b1 && ($isunknown(
      o_rec_addr
  ) || $isunknown(
      o_rec_data
  ))) || (o_layer_valid === 1'b1 && $isunknown(
      o_layer
  )) || (o_status.err_valid === 1'b1 && ($isunknown(
      o_status.err_status
  ) || $isunknown(
      o_status.err_detail
  ) || $isunknown(
      o_status.err_resp
  ) || $isunknown(
      o_status.err_index
  ) || $isunknown(
      o_status.err_addr
  )));

  bz_gls_check #(
      .UNIT("bz_cmd")
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_control_unknown(control_unknown),
      .i_data_valid     (data_valid),
      .i_data_unknown   (data_unknown)
  );

  always @(posedge clk) begin
    if (u_check.reset_seen && (control_unknown || data_unknown)) begin
      $display("  valids desc %b rec %b layer %b, o_flush %b, o_abort %b, status %b",
               o_desc_req_valid, o_rec_valid, o_layer_valid, o_flush, o_abort, o_status);
      $display("  o_desc_req_addr %h, o_rec_addr %h, o_rec_data %h", o_desc_req_addr, o_rec_addr,
               o_rec_data);
      $display("  o_layer %h", o_layer);
    end
  end

endmodule
