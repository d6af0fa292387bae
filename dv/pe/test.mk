# Random passes at the column head and below it, with gaps, stalls and long holds
$(eval $(call BZ_VL_TEST,pe_random_head,tb_bz_pe,dv/pe/pe_tb.f,+mode=random +passes=1500 +row=0,))
$(eval $(call BZ_VL_TEST,pe_random_row,tb_bz_pe,dv/pe/pe_tb.f,+mode=random +passes=1500 +row=5 +seed=2,))

# Directed corner shapes (11x11 stride 4 on 227 positions, woven groups, 4-bit
# weights) with gaps and stalls, at the column head and below it
$(eval $(call BZ_VL_TEST,pe_shapes_head,tb_bz_pe,dv/pe/pe_tb.f,+mode=shapes +row=0 +seed=5,))
$(eval $(call BZ_VL_TEST,pe_shapes_row,tb_bz_pe,dv/pe/pe_tb.f,+mode=shapes +row=9 +seed=6,))

# Fully connected passes, S = 1 with ce up to 8, every p4, INT8 and 4-bit
# weights, then T = p4 ce K cycles per position with every input present
$(eval $(call BZ_VL_TEST,pe_fc_head,tb_bz_pe,dv/pe/pe_tb.f,+mode=fc +row=0 +seed=11,))
$(eval $(call BZ_VL_TEST,pe_fc_row,tb_bz_pe,dv/pe/pe_tb.f,+mode=fc +row=6 +seed=12,))

# Flush and reset in mid-traffic, alternating
$(eval $(call BZ_VL_TEST,pe_interrupt,tb_bz_pe,dv/pe/pe_tb.f,+mode=interrupt +passes=40 +row=3 +seed=4,))

# One MAC cycle per clock with data present and no backpressure, at row 0 and row 7
$(eval $(call BZ_VL_TEST,pe_rate,tb_bz_pe,dv/pe/pe_tb.f,+mode=rate,))

# Windows with ce of 3, 5 or 7, where a position straddles a 4-entry part and
# the 16-entry FIFO cannot hold the window. The legality check now refuses
# these shapes (ce must be 1, 2, 4 or 8), and the test stays to show the hang.
$(eval $(call BZ_VL_TEST,pe_straddle,tb_bz_pe,dv/pe/pe_tb.f,+mode=straddle,))
$(eval $(call BZ_KNOWN_FAIL,pe_straddle,ce of 3 5 or 7 hangs the ifmap FIFO and the legality check refuses it))
# The random bench with a bound check that stall events follow a configuration. The define
# only gives the test a build of its own.
$(eval $(call BZ_VL_TEST,pe_stall,tb_bz_pe,dv/pe/pe_stall.f,+mode=random +passes=1500 +row=0,-DBZ_PE_STALL))
