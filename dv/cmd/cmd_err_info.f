-f dv/cmd/cmd.f
dv/cmd/bz_cmd_err_info_check.sv
