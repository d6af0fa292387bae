+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/lib/bz_rr_arb.sv
rtl/ram/bz_ram_sp_256x256.sv
rtl/ram/model/fakeram7_256x256.sv
rtl/glb/bz_glb.sv
dv/formal/bz_glb_formal.sv
dv/formal/tb_bz_glb_formal.sv
