-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/lib/bz_fifo_rf.sv
rtl/ram/bz_ram_rf_64x64.sv
rtl/ram/model/fakeregfile_64x64.sv
rtl/dma/bz_dma_agen.sv
rtl/dma/bz_dma_burst.sv
rtl/dma/bz_dma_piece.sv
rtl/dma/bz_dma_rbuf.sv
rtl/dma/bz_dma_report.sv
rtl/dma/bz_dma_rd_data.sv
rtl/dma/bz_dma_rd.sv
rtl/dma/bz_dma_wr_data.sv
rtl/dma/bz_dma_wr.sv
rtl/dma/bz_dma.sv
