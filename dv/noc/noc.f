+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/lib/bz_skid.sv
rtl/lib/bz_rr_arb.sv
rtl/noc/bz_noc_psum_in.sv
rtl/noc/bz_noc_psum_out.sv
rtl/noc/bz_noc_row.sv
dv/noc/bz_noc_tb_pkg.sv
rtl/noc/bz_noc.sv
dv/noc/tb_bz_noc_mcast.sv
dv/noc/tb_bz_noc_psum.sv
