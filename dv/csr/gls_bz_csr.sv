// Gate-level shell of bz_csr that checks every output for unknown bits once reset has been applied.
module bz_csr
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_csr_pkg::*;
#(
    // The netlist is built for one size, and the testbench checks CONFIG against these.
    /* verilator lint_off UNUSEDPARAM */
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32,
    parameter int PPU_LANES  = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            i_apb_psel,
    input  logic                            i_apb_penable,
    input  logic                            i_apb_pwrite,
    input  logic           [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic           [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic           [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic           [           2:0] i_apb_pprot,
    output logic           [APB_DATA_W-1:0] o_apb_prdata,
    output logic                            o_apb_pready,
    output logic                            o_apb_pslverr,
    output bz_ctrl_t                        o_ctrl,
    input  bz_cmd_status_t                  i_status,
    input  bz_count_inc_t                   i_count_dma,
    input  bz_count_inc_t                   i_count_glb,
    input  bz_count_inc_t                   i_count_arr,
    output logic                            o_irq
);

  bz_csr_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_ctrl       (o_ctrl),
      .i_status     (i_status),
      .i_count_dma  (i_count_dma),
      .i_count_glb  (i_count_glb),
      .i_count_arr  (i_count_arr),
      .o_irq        (o_irq)
  );

  // KNOWN OUTPUTS
  // The control outputs must be known at every edge, and the read data
  // whenever a read completes. The testbench's compares do not fail on
  // unknown bits.
  logic control_unknown;
  logic read_done;

  // Each output is tested alone, because Icarus Verilog reports unknown bits
  // in a concatenation that holds a packed structure.
  assign control_unknown = $isunknown(
      o_apb_pready
  ) || $isunknown(
      o_apb_pslverr
  ) || $isunknown(
      o_ctrl
  ) || $isunknown(
      o_irq
  );

  assign read_done = i_apb_psel && i_apb_penable && o_apb_pready && !i_apb_pwrite;

  bz_gls_check #(
      .UNIT("bz_csr")
  ) u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_control_unknown(control_unknown),
      .i_data_valid     (read_done),
      .i_data_unknown   (read_done && $isunknown(o_apb_prdata))
  );

endmodule
