-f dv/noc/noc.f
dv/bind/bz_noc_psum_in_idle_check.sv
