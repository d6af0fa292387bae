# FIFO depths cover one entry, odd, power of two and deep
$(eval $(call BZ_VL_TEST,lib_fifo_d1,tb_bz_fifo,dv/lib/lib.f,,-GDEPTH=1 -GWIDTH=8))
$(eval $(call BZ_VL_TEST,lib_fifo_d3,tb_bz_fifo,dv/lib/lib.f,+seed=3,-GDEPTH=3))
$(eval $(call BZ_VL_TEST,lib_fifo_d4,tb_bz_fifo,dv/lib/lib.f,,-GDEPTH=4 -GWIDTH=33))
$(eval $(call BZ_VL_TEST,lib_fifo_d13,tb_bz_fifo,dv/lib/lib.f,+seed=7,-GDEPTH=13))

# The register-file FIFO at a small depth, the DMA's 32 entries and the full macro
$(eval $(call BZ_VL_TEST,lib_fifo_rf_d2,tb_bz_fifo,dv/lib/lib.f,+seed=2,-GRF=1 -GDEPTH=2 -GWIDTH=8))
$(eval $(call BZ_VL_TEST,lib_fifo_rf_d32,tb_bz_fifo,dv/lib/lib.f,+seed=4,-GRF=1 -GDEPTH=32 -GWIDTH=51))
$(eval $(call BZ_VL_TEST,lib_fifo_rf_d64,tb_bz_fifo,dv/lib/lib.f,+seed=6,-GRF=1 -GDEPTH=64 -GWIDTH=130))

# The register-file FIFO with its head at the macro read port
$(eval $(call BZ_VL_TEST,lib_fifo_rf_head_d2,tb_bz_fifo,dv/lib/lib.f,+seed=3,-GRF=1 -GFLOP_HEAD=0 -GDEPTH=2 -GWIDTH=8))
$(eval $(call BZ_VL_TEST,lib_fifo_rf_head_d16,tb_bz_fifo,dv/lib/lib.f,+seed=5,-GRF=1 -GFLOP_HEAD=0 -GDEPTH=16 -GWIDTH=100))
$(eval $(call BZ_VL_TEST,lib_fifo_rf_head_d64,tb_bz_fifo,dv/lib/lib.f,+seed=8,-GRF=1 -GFLOP_HEAD=0 -GDEPTH=64 -GWIDTH=130))

$(eval $(call BZ_VL_TEST,lib_skid,tb_bz_skid_slice,dv/lib/lib.f,,))
$(eval $(call BZ_VL_TEST,lib_slice,tb_bz_skid_slice,dv/lib/lib.f,,-GSLICE=1))

# Arbiter widths cover a single requester, odd and power of two
$(eval $(call BZ_VL_TEST,lib_rr_arb_n1,tb_bz_rr_arb,dv/lib/lib.f,,-GN=1))
$(eval $(call BZ_VL_TEST,lib_rr_arb_n5,tb_bz_rr_arb,dv/lib/lib.f,,-GN=5))
$(eval $(call BZ_VL_TEST,lib_rr_arb_n8,tb_bz_rr_arb,dv/lib/lib.f,+seed=11,-GN=8))

$(eval $(call BZ_VL_TEST,lib_ram_sp_256x256,tb_bz_ram_sp_256x256,dv/lib/lib.f,,))
$(eval $(call BZ_VL_TEST,lib_ram_rf_64x64,tb_bz_ram_rf_64x64,dv/lib/lib.f,,))

# The register-file FIFO with one output entry, and with both head entries shown
$(eval $(call BZ_VL_TEST,lib_fifo_rf_out1_d4,tb_bz_fifo,dv/lib/lib.f,+seed=9,-GRF=1 -GOUT_DEPTH=1 -GDEPTH=4 -GWIDTH=70))
$(eval $(call BZ_VL_TEST,lib_fifo_rf_out1_d8,tb_bz_fifo,dv/lib/lib.f,+seed=10,-GRF=1 -GOUT_DEPTH=1 -GDEPTH=8 -GWIDTH=200))
$(eval $(call BZ_VL_TEST,lib_fifo_rf_heads2_d10,tb_bz_fifo,dv/lib/lib.f,+seed=12,-GRF=1 -GHEADS=2 -GDEPTH=10 -GWIDTH=256))

$(eval $(call BZ_VL_TEST,lib_ram_rf_64x64_mask,tb_bz_ram_rf_64x64,dv/lib/lib.f,+seed=2,-GWRITE_MASK=1))

# SECDED codec at the (72,64) and (39,32) codes
$(eval $(call BZ_VL_TEST,lib_secded_72_64,tb_bz_secded,dv/lib/lib.f,+seed=3,-GDATA_W=64 -GCHECK_W=8))
$(eval $(call BZ_VL_TEST,lib_secded_39_32,tb_bz_secded,dv/lib/lib.f,+seed=4,-GDATA_W=32 -GCHECK_W=7))
