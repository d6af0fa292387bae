+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/lib/bz_skid.sv
rtl/lib/bz_fifo.sv
rtl/lib/bz_fifo_rf.sv
rtl/lib/bz_rr_arb.sv
rtl/ppu/bz_ppu_lane.sv
rtl/ppu/bz_ppu_param.sv
rtl/ram/bz_ram_rf_64x64.sv
rtl/ram/model/fakeregfile_64x64.sv
rtl/ppu/bz_ppu_queue.sv
rtl/ppu/bz_ppu_pack.sv
rtl/ppu/bz_ppu_fc.sv
rtl/ppu/bz_ppu_intake.sv
rtl/ppu/bz_ppu_finish.sv
rtl/ppu/bz_ppu_pool_window.sv
rtl/ppu/bz_ppu_pool.sv
rtl/ppu/bz_ppu.sv
dv/ppu/tb_bz_ppu.sv
