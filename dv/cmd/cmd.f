+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/cmd/bz_cmd_age.sv
rtl/cmd/bz_cmd_muldiv.sv
rtl/cmd/bz_cmd_check_decode.sv
rtl/cmd/bz_cmd_check.sv
rtl/cmd/bz_cmd_fetch.sv
rtl/cmd/bz_cmd_record.sv
rtl/cmd/bz_cmd_window.sv
rtl/cmd/bz_cmd.sv
dv/cmd/tb_bz_cmd.sv
