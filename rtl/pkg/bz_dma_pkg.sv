// DMA transfer commands.
package bz_dma_pkg;

  import bz_pkg::*;

  localparam int DMA_LEN_W = 16;
  localparam int DMA_CNT_W = 16;
  localparam int DMA_STRIDE_W = 32;

  // A transfer is cnt3 x cnt2 x cnt1 chunks of len0 contiguous DRAM bytes at
  // addr + i3 * stride3 + i2 * stride2 + i1 * stride1. On the GLB side the
  // chunks fill rows of whole words starting at glb_addr, one row after the
  // other. Without pack1 every chunk starts a row. With pack1 the cnt1 chunks
  // of one (i2, i3) share a row back to back. A load row begins with
  // glb_offset zero bytes and ends with zero bytes up to the word boundary.
  // A load with ring_size other than zero writes a ring of ring_size words at
  // ring_base, so the word after ring_base + ring_size - 1 is ring_base.
  typedef struct packed {
    layer_tag_t              tag;
    logic                    last;        // last command of the layer
    logic [AXI_ADDR_W-1:0]   addr;
    logic [DMA_LEN_W-1:0]    len0;        // 1..65535 bytes
    logic [DMA_CNT_W-1:0]    cnt1;        // 1..
    logic [DMA_STRIDE_W-1:0] stride1;
    logic [DMA_CNT_W-1:0]    cnt2;
    logic [DMA_STRIDE_W-1:0] stride2;
    logic [DMA_CNT_W-1:0]    cnt3;
    logic [DMA_STRIDE_W-1:0] stride3;
    glb_addr_t               glb_addr;
    logic [4:0]              glb_offset;  // loads only, stores use zero
    logic                    pack1;
    glb_addr_t               ring_base;   // loads only
    glb_size_t               ring_size;   // words, zero for no ring
  } bz_dma_cmd_t;

  // Error seen on a tensor transfer, reported once per failing command.
  typedef struct packed {
    layer_tag_t            tag;
    logic                  write;
    axi_resp_e             resp;
    logic [AXI_ADDR_W-1:0] addr;   // address of the failing burst
  } bz_dma_err_t;

endpackage
