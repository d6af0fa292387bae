$(eval $(call BZ_VL_TEST,cmd_full,tb_bz_cmd,dv/cmd/cmd.f,,))
$(eval $(call BZ_VL_TEST,cmd_small,tb_bz_cmd,dv/cmd/cmd.f,+seed=9,-GARRAY_ROWS=4 -GARRAY_COLS=4 -GGLB_BANKS=4))
