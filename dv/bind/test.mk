# The adder tree bench of dv/noc with a bound check. The define only gives the test a build
# of its own.
$(eval $(call BZ_VL_TEST,arr_count_idle,tb_bz_arr_count,dv/bind/arr_count_idle.f,+seed=4,-GCOUNT=16 -GIN_W=1 -DBZ_ARR_IDLE))
