`ifndef BZ_TB_AXI_SVH
`define BZ_TB_AXI_SVH

// Signals of the 256-bit AXI4 port of bz_top and bz_dma, named without their
// prefix and direction. RESP_T is the type of the two response fields.
`define BZ_TB_AXI_SIGNALS(RESP_T) \
  logic [   AXI_ID_W-1:0] awid; \
  logic [ AXI_ADDR_W-1:0] awaddr; \
  logic [  AXI_LEN_W-1:0] awlen; \
  logic [ AXI_SIZE_W-1:0] awsize; \
  logic [AXI_BURST_W-1:0] awburst; \
  logic                   awlock; \
  logic [            3:0] awcache; \
  logic [            2:0] awprot; \
  logic [            3:0] awqos; \
  logic                   awvalid; \
  logic                   awready; \
  logic [ AXI_DATA_W-1:0] wdata; \
  logic [ AXI_STRB_W-1:0] wstrb; \
  logic                   wlast; \
  logic                   wvalid; \
  logic                   wready; \
  logic [   AXI_ID_W-1:0] bid; \
  RESP_T bresp; \
  logic                   bvalid; \
  logic                   bready; \
  logic [   AXI_ID_W-1:0] arid; \
  logic [ AXI_ADDR_W-1:0] araddr; \
  logic [  AXI_LEN_W-1:0] arlen; \
  logic [ AXI_SIZE_W-1:0] arsize; \
  logic [AXI_BURST_W-1:0] arburst; \
  logic                   arlock; \
  logic [            3:0] arcache; \
  logic [            2:0] arprot; \
  logic [            3:0] arqos; \
  logic                   arvalid; \
  logic                   arready; \
  logic [   AXI_ID_W-1:0] rid; \
  logic [ AXI_DATA_W-1:0] rdata; \
  RESP_T rresp; \
  logic                   rlast; \
  logic                   rvalid; \
  logic                   rready;

// Connects the AXI4 port of a DUT instance to those signals.
`define BZ_TB_AXI_PORTS \
      .o_axi_awid   (awid), \
      .o_axi_awaddr (awaddr), \
      .o_axi_awlen  (awlen), \
      .o_axi_awsize (awsize), \
      .o_axi_awburst(awburst), \
      .o_axi_awlock (awlock), \
      .o_axi_awcache(awcache), \
      .o_axi_awprot (awprot), \
      .o_axi_awqos  (awqos), \
      .o_axi_awvalid(awvalid), \
      .i_axi_awready(awready), \
      .o_axi_wdata  (wdata), \
      .o_axi_wstrb  (wstrb), \
      .o_axi_wlast  (wlast), \
      .o_axi_wvalid (wvalid), \
      .i_axi_wready (wready), \
      .i_axi_bid    (bid), \
      .i_axi_bresp  (bresp), \
      .i_axi_bvalid (bvalid), \
      .o_axi_bready (bready), \
      .o_axi_arid   (arid), \
      .o_axi_araddr (araddr), \
      .o_axi_arlen  (arlen), \
      .o_axi_arsize (arsize), \
      .o_axi_arburst(arburst), \
      .o_axi_arlock (arlock), \
      .o_axi_arcache(arcache), \
      .o_axi_arprot (arprot), \
      .o_axi_arqos  (arqos), \
      .o_axi_arvalid(arvalid), \
      .i_axi_arready(arready), \
      .i_axi_rid    (rid), \
      .i_axi_rdata  (rdata), \
      .i_axi_rresp  (rresp), \
      .i_axi_rlast  (rlast), \
      .i_axi_rvalid (rvalid), \
      .o_axi_rready (rready)

// Inputs of a monitor that watches every one of those signals
`define BZ_TB_AXI_INPUTS \
    input logic [   AXI_ID_W-1:0] awid, \
    input logic [ AXI_ADDR_W-1:0] awaddr, \
    input logic [  AXI_LEN_W-1:0] awlen, \
    input logic [ AXI_SIZE_W-1:0] awsize, \
    input logic [AXI_BURST_W-1:0] awburst, \
    input logic                   awlock, \
    input logic [            3:0] awcache, \
    input logic [            2:0] awprot, \
    input logic [            3:0] awqos, \
    input logic                   awvalid, \
    input logic                   awready, \
    input logic [ AXI_DATA_W-1:0] wdata, \
    input logic [ AXI_STRB_W-1:0] wstrb, \
    input logic                   wlast, \
    input logic                   wvalid, \
    input logic                   wready, \
    input logic [   AXI_ID_W-1:0] bid, \
    input logic [ AXI_RESP_W-1:0] bresp, \
    input logic                   bvalid, \
    input logic                   bready, \
    input logic [   AXI_ID_W-1:0] arid, \
    input logic [ AXI_ADDR_W-1:0] araddr, \
    input logic [  AXI_LEN_W-1:0] arlen, \
    input logic [ AXI_SIZE_W-1:0] arsize, \
    input logic [AXI_BURST_W-1:0] arburst, \
    input logic                   arlock, \
    input logic [            3:0] arcache, \
    input logic [            2:0] arprot, \
    input logic [            3:0] arqos, \
    input logic                   arvalid, \
    input logic                   arready, \
    input logic [   AXI_ID_W-1:0] rid, \
    input logic [ AXI_DATA_W-1:0] rdata, \
    input logic [ AXI_RESP_W-1:0] rresp, \
    input logic                   rlast, \
    input logic                   rvalid, \
    input logic                   rready

`endif
