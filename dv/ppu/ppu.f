+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/lib/bz_skid.sv
rtl/lib/bz_rr_arb.sv
rtl/ppu/bz_ppu_lane.sv
rtl/ppu/bz_ppu_param.sv
rtl/ppu/bz_ppu_pack.sv
rtl/ppu/bz_ppu_finish.sv
rtl/ppu/bz_ppu_pool.sv
rtl/ppu/bz_ppu.sv
dv/ppu/tb_bz_ppu.sv
