`ifndef BZ_TB_APB_SVH
`define BZ_TB_APB_SVH

// Signals of the APB register port of bz_top and bz_csr, named without their
// prefix and direction
`define BZ_TB_APB_SIGNALS \
  logic                  psel; \
  logic                  penable; \
  logic                  pwrite; \
  logic [APB_ADDR_W-1:0] paddr; \
  logic [APB_DATA_W-1:0] pwdata; \
  logic [APB_STRB_W-1:0] pstrb; \
  logic [           2:0] pprot; \
  logic [APB_DATA_W-1:0] prdata; \
  logic                  pready; \
  logic                  pslverr;

// Connects the APB port of a DUT instance to those signals.
`define BZ_TB_APB_PORTS \
      .i_apb_psel   (psel), \
      .i_apb_penable(penable), \
      .i_apb_pwrite (pwrite), \
      .i_apb_paddr  (paddr), \
      .i_apb_pwdata (pwdata), \
      .i_apb_pstrb  (pstrb), \
      .i_apb_pprot  (pprot), \
      .o_apb_prdata (prdata), \
      .o_apb_pready (pready), \
      .o_apb_pslverr(pslverr)

`endif
