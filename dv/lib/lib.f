+incdir+dv/lib
rtl/pkg/bz_secded_pkg.sv
rtl/lib/bz_fifo.sv
rtl/lib/bz_fifo_rf.sv
rtl/lib/bz_skid.sv
rtl/lib/bz_slice.sv
rtl/lib/bz_rr_arb.sv
rtl/lib/bz_secded_enc.sv
rtl/lib/bz_secded_dec.sv
rtl/ram/bz_ram_sp_256x256.sv
rtl/ram/bz_ram_rf_64x64.sv
rtl/ram/model/fakeram7_256x256.sv
rtl/ram/model/fakeregfile_64x64.sv
dv/lib/tb_bz_fifo.sv
dv/lib/tb_bz_skid_slice.sv
dv/lib/tb_bz_rr_arb.sv
dv/lib/tb_bz_ram_sp_256x256.sv
dv/lib/tb_bz_ram_rf_64x64.sv
dv/lib/tb_bz_secded.sv
