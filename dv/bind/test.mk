# The adder tree bench of dv/noc with a bound check. The define only gives the test a build
# of its own.
$(eval $(call BZ_VL_TEST,arr_count_idle,tb_bz_arr_count,dv/bind/arr_count_idle.f,+seed=4,-GCOUNT=16 -GIN_W=1 -DBZ_ARR_IDLE))

# The psum bench of dv/noc with a bound check of the psum-in idle output
$(eval $(call BZ_VL_TEST,noc_psum_in_idle,tb_bz_noc_psum,dv/bind/psum_in_idle.f,+seed=9,-GARRAY_ROWS=4 -GARRAY_COLS=4 -DBZ_PSUM_IN_IDLE))
