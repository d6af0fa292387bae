+incdir+dv/lib
rtl/lib/bz_fifo.sv
rtl/lib/bz_fifo_rf.sv
rtl/lib/bz_skid.sv
rtl/lib/bz_slice.sv
rtl/lib/bz_rr_arb.sv
rtl/ram/bz_ram_sp_256x256.sv
rtl/ram/bz_ram_rf_64x64.sv
rtl/ram/model/fakeram7_256x256.sv
rtl/ram/model/fakeregfile_64x64.sv
dv/lib/tb_bz_fifo.sv
dv/lib/tb_bz_skid_slice.sv
dv/lib/tb_bz_rr_arb.sv
dv/lib/tb_bz_ram_sp_256x256.sv
dv/lib/tb_bz_ram_rf_64x64.sv
