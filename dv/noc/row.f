+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/lib/bz_skid.sv
rtl/lib/bz_slice.sv
rtl/noc/bz_noc_row.sv
dv/noc/bz_noc_tb_pkg.sv
dv/noc/tb_bz_noc_row.sv
