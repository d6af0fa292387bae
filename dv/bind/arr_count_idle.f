-f dv/noc/arr_count.f
dv/bind/bz_arr_count_idle_check.sv
