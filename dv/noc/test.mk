# Multicast at full size and in the four-by-four layout configuration
$(eval $(call BZ_VL_TEST,noc_mcast,tb_bz_noc_mcast,dv/noc/noc.f,,))
$(eval $(call BZ_VL_TEST,noc_mcast_4x4,tb_bz_noc_mcast,dv/noc/noc.f,+seed=3,-GARRAY_ROWS=4 -GARRAY_COLS=4))

# Psum engines against the GLB model
$(eval $(call BZ_VL_TEST,noc_psum,tb_bz_noc_psum,dv/noc/noc.f,,))
$(eval $(call BZ_VL_TEST,noc_psum_4x4,tb_bz_noc_psum,dv/noc/noc.f,+seed=9,-GARRAY_ROWS=4 -GARRAY_COLS=4))

# Event adder tree at full size, the layout size and an odd count
$(eval $(call BZ_VL_TEST,arr_count_256,tb_bz_arr_count,dv/noc/arr_count.f,,-GCOUNT=256 -GIN_W=6))
$(eval $(call BZ_VL_TEST,arr_count_16,tb_bz_arr_count,dv/noc/arr_count.f,+seed=4,-GCOUNT=16 -GIN_W=1))
$(eval $(call BZ_VL_TEST,arr_count_5,tb_bz_arr_count,dv/noc/arr_count.f,+seed=6,-GCOUNT=5 -GIN_W=4))

# One row stage against its model, at full width and at the layout width, on several rows
$(eval $(call BZ_VL_TEST,noc_row_16,tb_bz_noc_row,dv/noc/row.f,+row=0,))
$(eval $(call BZ_VL_TEST,noc_row_16_r9,tb_bz_noc_row,dv/noc/row.f,+row=9 +seed=2,))
$(eval $(call BZ_VL_TEST,noc_row_16_r15,tb_bz_noc_row,dv/noc/row.f,+row=15 +seed=3,))
$(eval $(call BZ_VL_TEST,noc_row_4x,tb_bz_noc_row,dv/noc/row.f,+row=2 +seed=4,-GARRAY_COLS=4))
$(eval $(call BZ_VL_TEST,noc_row_4x_r3,tb_bz_noc_row,dv/noc/row.f,+row=3 +seed=5,-GARRAY_COLS=4))
