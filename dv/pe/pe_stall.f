-f dv/pe/pe_tb.f
dv/pe/bz_pe_stall_check.sv
