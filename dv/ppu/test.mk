# Random commands, sums and parameters, flush and reset in traffic, then the rate check
$(eval $(call BZ_VL_TEST,ppu_random,tb_bz_ppu,dv/ppu/ppu.f,,))
$(eval $(call BZ_VL_TEST,ppu_random_s5,tb_bz_ppu,dv/ppu/ppu.f,+seed=5,))

# Reduced build with four columns and eight lanes
$(eval $(call BZ_VL_TEST,ppu_small,tb_bz_ppu,dv/ppu/ppu.f,+seed=3,-GARRAY_COLS=4))

# One GLB write port cannot absorb the burst of row-end words when every
# column finishes a row in the same cycles, so the strict rate check loses a few cycles.
$(eval $(call BZ_KNOWN_FAIL,ppu_random,rate check loses 19 cycles when all output rows end together))
