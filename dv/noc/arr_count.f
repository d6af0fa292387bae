+incdir+dv/lib
rtl/arr/bz_arr_count.sv
dv/noc/tb_bz_arr_count.sv
