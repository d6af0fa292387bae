$(eval $(call BZ_VL_TEST,cmd_full,tb_bz_cmd,dv/cmd/cmd.f,,))
$(eval $(call BZ_VL_TEST,cmd_small,tb_bz_cmd,dv/cmd/cmd.f,+seed=9,-GARRAY_ROWS=4 -GARRAY_COLS=4 -GGLB_BANKS=4))
# The full bench with a bound check that the error fields of the status stay clear until an
# error. The define only gives the test a build of its own.
$(eval $(call BZ_VL_TEST,cmd_err_info,tb_bz_cmd,dv/cmd/cmd_err_info.f,,-DBZ_CMD_ERR_INFO))
