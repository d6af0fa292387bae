+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/csr/bz_csr_counter.sv
rtl/csr/bz_csr.sv
dv/csr/tb_bz_csr.sv
