// Top level of the Bozcaada-NPU, wiring only.
module bz_top
  import bz_pkg::*;
  import bz_desc_pkg::*;
  import bz_glb_pkg::*;
  import bz_dma_pkg::*;
  import bz_noc_pkg::*;
  import bz_seq_pkg::*;
  import bz_csr_pkg::*;
#(
    parameter int ARRAY_ROWS = 16,
    parameter int ARRAY_COLS = 16,
    parameter int GLB_BANKS  = 32,
    parameter int PPU_LANES  = 32
) (
    input logic clk,
    input logic rst_n,

    // AXI WRITE ADDRESS
    output logic [   AXI_ID_W-1:0] o_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] o_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] o_axi_awsize,
    output logic [AXI_BURST_W-1:0] o_axi_awburst,
    output logic                   o_axi_awlock,
    output logic [            3:0] o_axi_awcache,
    output logic [            2:0] o_axi_awprot,
    output logic [            3:0] o_axi_awqos,
    output logic                   o_axi_awvalid,
    input  logic                   i_axi_awready,

    // AXI WRITE DATA
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,

    // AXI WRITE RESPONSE
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [AXI_RESP_W-1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,

    // AXI READ ADDRESS
    output logic [   AXI_ID_W-1:0] o_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [  AXI_LEN_W-1:0] o_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] o_axi_arsize,
    output logic [AXI_BURST_W-1:0] o_axi_arburst,
    output logic                   o_axi_arlock,
    output logic [            3:0] o_axi_arcache,
    output logic [            2:0] o_axi_arprot,
    output logic [            3:0] o_axi_arqos,
    output logic                   o_axi_arvalid,
    input  logic                   i_axi_arready,

    // AXI READ DATA
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [AXI_RESP_W-1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    // APB
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // CONTROL AND STATUS
  bz_ctrl_t                             ctrl;
  bz_cmd_status_t                       cmd_status;
  bz_count_inc_t                        count_dma;
  bz_count_inc_t                        count_glb;
  bz_count_inc_t                        count_arr;
  logic                                 flush;
  logic                                 abort;
  logic                                 idle_dma;
  logic                                 idle_seq;
  logic                                 idle_feed;
  logic                                 idle_noc;
  logic                                 idle_arr;
  logic                                 idle_ppu;

  // DESCRIPTORS AND RECORDS
  logic                                 desc_req_valid;
  logic                                 desc_req_ready;
  logic            [    AXI_ADDR_W-1:0] desc_req_addr;
  logic                                 desc_valid;
  bz_desc_t                             desc_data;
  axi_resp_e                            desc_resp;
  logic                                 rec_valid;
  logic                                 rec_ready;
  logic            [    AXI_ADDR_W-1:0] rec_addr;
  bz_record_t                           rec_data;
  logic                                 rec_done;
  axi_resp_e                            rec_resp;

  // LAYERS
  logic                                 layer_valid;
  logic                                 layer_ready;
  bz_layer_t                            layer;
  logic                                 layer_wr_done;
  layer_tag_t                           layer_wr_done_tag;
  logic                                 dma_err_valid;
  bz_dma_err_t                          dma_err;

  // DMA COMMANDS
  logic                                 load_valid;
  logic                                 load_ready;
  bz_dma_cmd_t                          load_cmd;
  logic                                 load_done;
  logic                                 load_part;
  logic                                 store_valid;
  logic                                 store_ready;
  bz_dma_cmd_t                          store_cmd;
  logic                                 store_read_done;
  logic                                 store_done;

  // PASS COMMANDS
  logic                                 filter_cmd_valid;
  logic                                 filter_cmd_ready;
  bz_filter_cmd_t                       filter_cmd;
  logic                                 ifmap_cmd_valid;
  logic                                 ifmap_cmd_ready;
  bz_ifmap_cmd_t                        ifmap_cmd;
  logic                                 psum_cmd_valid;
  logic                                 psum_cmd_ready;
  bz_psum_cmd_t                         psum_cmd;
  logic                                 ppu_cmd_valid;
  logic                                 ppu_cmd_ready;
  bz_ppu_cmd_t                          ppu_cmd;
  logic                                 ppu_done;
  logic                                 ppu_pool_done;
  logic                                 filter_pass_read;
  logic            [ GLB_MAX_BANKS-1:0] ring_full;
  logic                                 ring_read_valid;
  logic            [GLB_BANK_IDX_W-1:0] ring_read_slot;

  // GLB PORTS
  logic            [     GLB_PORTS-1:0] glb_req_valid;
  logic            [     GLB_PORTS-1:0] glb_req_ready;
  bz_glb_req_t     [     GLB_PORTS-1:0] glb_req;
  logic            [     GLB_PORTS-1:0] glb_rvalid;
  glb_word_t       [     GLB_PORTS-1:0] glb_rdata;

  // NOC STREAMS
  logic                                 feed_filter_valid;
  logic                                 feed_filter_ready;
  bz_filter_word_t                      feed_filter;
  logic                                 feed_ifmap_valid;
  logic                                 feed_ifmap_ready;
  bz_ifmap_word_t                       feed_ifmap;

  logic            [    ARRAY_ROWS-1:0] row_filter_valid;
  logic            [    ARRAY_ROWS-1:0] row_filter_ready;
  bz_filter_word_t                      row_filter;
  logic            [    ARRAY_ROWS-1:0] row_ifmap_valid;
  logic            [    ARRAY_ROWS-1:0] row_ifmap_ready;
  bz_ifmap_word_t                       row_ifmap;

  logic            [    ARRAY_COLS-1:0] col_psum_valid;
  logic            [    ARRAY_COLS-1:0] col_psum_ready;
  lane_word_t      [    ARRAY_COLS-1:0] col_psum;
  logic            [    ARRAY_COLS-1:0] col_out_valid;
  logic            [    ARRAY_COLS-1:0] col_out_ready;
  lane_word_t      [    ARRAY_COLS-1:0] col_out;

  logic                                 ppu_psum_valid;
  logic                                 ppu_psum_ready;
  bz_psum_word_t                        ppu_psum;
  logic            [    ARRAY_COLS-1:0] ppu_psum_hold;

  // REGISTERS
  bz_csr #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS),
      .PPU_LANES (PPU_LANES)
  ) u_csr (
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
      .o_ctrl       (ctrl),
      .i_status     (cmd_status),
      .i_count_dma  (count_dma),
      .i_count_glb  (count_glb),
      .i_count_arr  (count_arr),
      .o_irq        (o_irq)
  );

  // COMMAND PROCESSOR
  bz_cmd #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS)
  ) u_cmd (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_ctrl             (ctrl),
      .o_status           (cmd_status),
      .o_desc_req_valid   (desc_req_valid),
      .i_desc_req_ready   (desc_req_ready),
      .o_desc_req_addr    (desc_req_addr),
      .i_desc_valid       (desc_valid),
      .i_desc_data        (desc_data),
      .i_desc_resp        (desc_resp),
      .o_rec_valid        (rec_valid),
      .i_rec_ready        (rec_ready),
      .o_rec_addr         (rec_addr),
      .o_rec_data         (rec_data),
      .i_rec_done         (rec_done),
      .i_rec_resp         (rec_resp),
      .o_layer_valid      (layer_valid),
      .i_layer_ready      (layer_ready),
      .o_layer            (layer),
      .i_layer_wr_done    (layer_wr_done),
      .i_layer_wr_done_tag(layer_wr_done_tag),
      .i_dma_err_valid    (dma_err_valid),
      .i_dma_err          (dma_err),
      .o_flush            (flush),
      .o_abort            (abort),
      .i_idle             ({idle_ppu, idle_arr, idle_noc, idle_feed, idle_seq, idle_dma})
  );

  // DMA
  bz_dma u_dma (
      .clk                (clk),
      .rst_n              (rst_n),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_awlock       (o_axi_awlock),
      .o_axi_awcache      (o_axi_awcache),
      .o_axi_awprot       (o_axi_awprot),
      .o_axi_awqos        (o_axi_awqos),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (axi_resp_e'(i_axi_bresp)),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (o_axi_bready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_arlock       (o_axi_arlock),
      .o_axi_arcache      (o_axi_arcache),
      .o_axi_arprot       (o_axi_arprot),
      .o_axi_arqos        (o_axi_arqos),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (axi_resp_e'(i_axi_rresp)),
      .i_axi_rlast        (i_axi_rlast),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (o_axi_rready),
      .i_desc_req_valid   (desc_req_valid),
      .o_desc_req_ready   (desc_req_ready),
      .i_desc_req_addr    (desc_req_addr),
      .o_desc_valid       (desc_valid),
      .o_desc_data        (desc_data),
      .o_desc_resp        (desc_resp),
      .i_rec_valid        (rec_valid),
      .o_rec_ready        (rec_ready),
      .i_rec_addr         (rec_addr),
      .i_rec_data         (rec_data),
      .o_rec_done         (rec_done),
      .o_rec_resp         (rec_resp),
      .i_load_valid       (load_valid),
      .o_load_ready       (load_ready),
      .i_load_cmd         (load_cmd),
      .o_load_done        (load_done),
      .o_load_part        (load_part),
      .i_store_valid      (store_valid),
      .o_store_ready      (store_ready),
      .i_store_cmd        (store_cmd),
      .o_store_read_done  (store_read_done),
      .o_store_done       (store_done),
      .o_layer_wr_done    (layer_wr_done),
      .o_layer_wr_done_tag(layer_wr_done_tag),
      .o_err_valid        (dma_err_valid),
      .o_err              (dma_err),
      .o_glb_load_valid   (glb_req_valid[GLB_PORT_LOAD]),
      .i_glb_load_ready   (glb_req_ready[GLB_PORT_LOAD]),
      .o_glb_load_req     (glb_req[GLB_PORT_LOAD]),
      .o_glb_store_valid  (glb_req_valid[GLB_PORT_STORE]),
      .i_glb_store_ready  (glb_req_ready[GLB_PORT_STORE]),
      .o_glb_store_req    (glb_req[GLB_PORT_STORE]),
      .i_glb_store_rvalid (glb_rvalid[GLB_PORT_STORE]),
      .i_glb_store_rdata  (glb_rdata[GLB_PORT_STORE]),
      .i_flush            (flush),
      .i_abort            (abort),
      .o_idle             (idle_dma),
      .o_count            (count_dma)
  );

  // GLOBAL BUFFER
  bz_glb #(
      .GLB_BANKS(GLB_BANKS)
  ) u_glb (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_flush    (flush),
      .i_req_valid(glb_req_valid),
      .o_req_ready(glb_req_ready),
      .i_req      (glb_req),
      .o_rvalid   (glb_rvalid),
      .o_rdata    (glb_rdata),
      .o_count    (count_glb)
  );

  // SEQUENCER
  bz_seq #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .GLB_BANKS (GLB_BANKS)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_layer_valid     (layer_valid),
      .o_layer_ready     (layer_ready),
      .i_layer           (layer),
      .o_load_valid      (load_valid),
      .i_load_ready      (load_ready),
      .o_load_cmd        (load_cmd),
      .i_load_done       (load_done),
      .i_load_part       (load_part),
      .o_store_valid     (store_valid),
      .i_store_ready     (store_ready),
      .o_store_cmd       (store_cmd),
      .i_store_read_done (store_read_done),
      .i_store_done      (store_done),
      .o_filter_cmd_valid(filter_cmd_valid),
      .i_filter_cmd_ready(filter_cmd_ready),
      .o_filter_cmd      (filter_cmd),
      .o_ifmap_cmd_valid (ifmap_cmd_valid),
      .i_ifmap_cmd_ready (ifmap_cmd_ready),
      .o_ifmap_cmd       (ifmap_cmd),
      .o_psum_cmd_valid  (psum_cmd_valid),
      .i_psum_cmd_ready  (psum_cmd_ready),
      .o_psum_cmd        (psum_cmd),
      .o_ppu_cmd_valid   (ppu_cmd_valid),
      .i_ppu_cmd_ready   (ppu_cmd_ready),
      .o_ppu_cmd         (ppu_cmd),
      .i_ppu_done        (ppu_done),
      .i_ppu_pool_done   (ppu_pool_done),
      .i_filter_pass_read(filter_pass_read),
      .o_ring_full       (ring_full),
      .i_ring_read_valid (ring_read_valid),
      .i_ring_read_slot  (ring_read_slot),
      .i_flush           (flush),
      .o_idle            (idle_seq)
  );

  // FEEDER
  bz_feed u_feed (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_filter_cmd_valid(filter_cmd_valid),
      .o_filter_cmd_ready(filter_cmd_ready),
      .i_filter_cmd      (filter_cmd),
      .i_ifmap_cmd_valid (ifmap_cmd_valid),
      .o_ifmap_cmd_ready (ifmap_cmd_ready),
      .i_ifmap_cmd       (ifmap_cmd),
      .o_glb_if_valid    (glb_req_valid[GLB_PORT_IFMAP]),
      .i_glb_if_ready    (glb_req_ready[GLB_PORT_IFMAP]),
      .o_glb_if_req      (glb_req[GLB_PORT_IFMAP]),
      .i_glb_if_rvalid   (glb_rvalid[GLB_PORT_IFMAP]),
      .i_glb_if_rdata    (glb_rdata[GLB_PORT_IFMAP]),
      .o_glb_flt_valid   (glb_req_valid[GLB_PORT_FILTER]),
      .i_glb_flt_ready   (glb_req_ready[GLB_PORT_FILTER]),
      .o_glb_flt_req     (glb_req[GLB_PORT_FILTER]),
      .i_glb_flt_rvalid  (glb_rvalid[GLB_PORT_FILTER]),
      .i_glb_flt_rdata   (glb_rdata[GLB_PORT_FILTER]),
      .o_filter_valid    (feed_filter_valid),
      .i_filter_ready    (feed_filter_ready),
      .o_filter          (feed_filter),
      .o_ifmap_valid     (feed_ifmap_valid),
      .i_ifmap_ready     (feed_ifmap_ready),
      .o_ifmap           (feed_ifmap),
      .o_filter_pass_read(filter_pass_read),
      .i_ring_full       (ring_full),
      .o_ring_read_valid (ring_read_valid),
      .o_ring_read_slot  (ring_read_slot),
      .i_flush           (flush),
      .o_idle            (idle_feed)
  );

  // NOC
  bz_noc #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_noc (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_filter_valid    (feed_filter_valid),
      .o_filter_ready    (feed_filter_ready),
      .i_filter          (feed_filter),
      .i_ifmap_valid     (feed_ifmap_valid),
      .o_ifmap_ready     (feed_ifmap_ready),
      .i_ifmap           (feed_ifmap),
      .o_row_filter_valid(row_filter_valid),
      .i_row_filter_ready(row_filter_ready),
      .o_row_filter      (row_filter),
      .o_row_ifmap_valid (row_ifmap_valid),
      .i_row_ifmap_ready (row_ifmap_ready),
      .o_row_ifmap       (row_ifmap),
      .o_col_psum_valid  (col_psum_valid),
      .i_col_psum_ready  (col_psum_ready),
      .o_col_psum        (col_psum),
      .i_col_out_valid   (col_out_valid),
      .o_col_out_ready   (col_out_ready),
      .i_col_out         (col_out),
      .i_psum_cmd_valid  (psum_cmd_valid),
      .o_psum_cmd_ready  (psum_cmd_ready),
      .i_psum_cmd        (psum_cmd),
      .o_glb_prd_valid   (glb_req_valid[GLB_PORT_PSUM_RD]),
      .i_glb_prd_ready   (glb_req_ready[GLB_PORT_PSUM_RD]),
      .o_glb_prd_req     (glb_req[GLB_PORT_PSUM_RD]),
      .i_glb_prd_rvalid  (glb_rvalid[GLB_PORT_PSUM_RD]),
      .i_glb_prd_rdata   (glb_rdata[GLB_PORT_PSUM_RD]),
      .o_glb_pwr_valid   (glb_req_valid[GLB_PORT_PSUM_WR]),
      .i_glb_pwr_ready   (glb_req_ready[GLB_PORT_PSUM_WR]),
      .o_glb_pwr_req     (glb_req[GLB_PORT_PSUM_WR]),
      .o_ppu_valid       (ppu_psum_valid),
      .i_ppu_ready       (ppu_psum_ready),
      .o_ppu             (ppu_psum),
      .i_ppu_hold        (ppu_psum_hold),
      .i_flush           (flush),
      .o_idle            (idle_noc)
  );

  // ARRAY
  bz_arr #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_arr (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_row_filter_valid(row_filter_valid),
      .o_row_filter_ready(row_filter_ready),
      .i_row_filter      (row_filter),
      .i_row_ifmap_valid (row_ifmap_valid),
      .o_row_ifmap_ready (row_ifmap_ready),
      .i_row_ifmap       (row_ifmap),
      .i_col_psum_valid  (col_psum_valid),
      .o_col_psum_ready  (col_psum_ready),
      .i_col_psum        (col_psum),
      .o_col_out_valid   (col_out_valid),
      .i_col_out_ready   (col_out_ready),
      .o_col_out         (col_out),
      .i_flush           (flush),
      .o_idle            (idle_arr),
      .o_count           (count_arr)
  );

  // POST-PROCESSING
  bz_ppu #(
      .PPU_LANES (PPU_LANES),
      .ARRAY_COLS(ARRAY_COLS)
  ) u_ppu (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_cmd_valid    (ppu_cmd_valid),
      .o_cmd_ready    (ppu_cmd_ready),
      .i_cmd          (ppu_cmd),
      .o_done         (ppu_done),
      .o_pool_done    (ppu_pool_done),
      .i_psum_valid   (ppu_psum_valid),
      .o_psum_ready   (ppu_psum_ready),
      .i_psum         (ppu_psum),
      .o_psum_hold    (ppu_psum_hold),
      .o_glb_rd_valid (glb_req_valid[GLB_PORT_PPU_RD]),
      .i_glb_rd_ready (glb_req_ready[GLB_PORT_PPU_RD]),
      .o_glb_rd_req   (glb_req[GLB_PORT_PPU_RD]),
      .i_glb_rd_rvalid(glb_rvalid[GLB_PORT_PPU_RD]),
      .i_glb_rd_rdata (glb_rdata[GLB_PORT_PPU_RD]),
      .o_glb_wr_valid (glb_req_valid[GLB_PORT_PPU_WR]),
      .i_glb_wr_ready (glb_req_ready[GLB_PORT_PPU_WR]),
      .o_glb_wr_req   (glb_req[GLB_PORT_PPU_WR]),
      .i_flush        (flush),
      .o_idle         (idle_ppu)
  );

endmodule
