$(eval $(call BZ_VL_TEST,csr_full,tb_bz_csr,dv/csr/csr.f,,))
$(eval $(call BZ_VL_TEST,csr_small,tb_bz_csr,dv/csr/csr.f,+seed=5,-GARRAY_ROWS=4 -GARRAY_COLS=4 -GGLB_BANKS=4 -GPPU_LANES=8))
