+incdir+dv/lib
-f dv/dma/dma_rtl.f
dv/dma/tb_bz_dma.sv
