# Event counters of a small array across resets
$(eval $(call BZ_VL_TEST,arr_reset,tb_bz_arr_reset,dv/arr/arr.f,+seed=2,))
