# Random tiles of passes with residual add and pooling, a sweep of every
# pooling mode, flush and reset in traffic, then the rate check
$(eval $(call BZ_VL_TEST,ppu_random,tb_bz_ppu,dv/ppu/ppu.f,,))
$(eval $(call BZ_VL_TEST,ppu_random_s5,tb_bz_ppu,dv/ppu/ppu.f,+seed=5,))

# Reduced build with four columns and eight lanes
$(eval $(call BZ_VL_TEST,ppu_small,tb_bz_ppu,dv/ppu/ppu.f,+seed=3,-GARRAY_COLS=4 -GPPU_LANES=8))
