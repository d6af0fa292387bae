+incdir+dv/lib
+incdir+dv/pe
rtl/pkg/bz_pkg.sv
rtl/pkg/bz_noc_pkg.sv
rtl/lib/bz_fifo.sv
rtl/ram/bz_ram_rf_64x64.sv
rtl/ram/model/fakeregfile_64x64.sv
rtl/pe/bz_pe_ifmap.sv
rtl/pe/bz_pe_weight.sv
rtl/pe/bz_pe_ctrl.sv
rtl/pe/bz_pe_mac.sv
rtl/pe/bz_pe_chain.sv
rtl/pe/bz_pe.sv
dv/pe/bz_pe_tb_pkg.sv
dv/pe/tb_bz_pe.sv
