[gold]
read_slang -D SYNTHESIS -f gold.f wrap_bz_ppu_intake.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

[gate]
read_slang -D SYNTHESIS -f gate.f wrap_bz_ppu_intake.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

# The mutated ready differs only in the cycle after a reset or flush, when
# the psum slice that it drives is empty. Every other net must match.
[match *]
gold-nomatch started
gate-nomatch started
gold-nomatch u_unit.ready_r
gate-nomatch u_unit.ready_r
gold-nomatch u_unit.u_psum_slice.i_ready
gate-nomatch u_unit.u_psum_slice.i_ready

# The slice, its clear and the accept it drives form one partition, so the
# induction sees the slice emptied in the cycle that the ready differs. The
# rest is cut into a few partitions by name to keep each proof small.
[collect *]
group u_unit.accept,u_unit.psum_valid,u_unit.psum,u_unit.clear_n,u_unit.rst_n,u_unit.i_flush,u_unit.u_psum_slice.*
group /^u_unit\.(?!(accept|psum_valid|psum|clear_n|rst_n|i_flush)$|u_psum_slice\.)[a-h].*/
group /^u_unit\.(?!(accept|psum_valid|psum|clear_n|rst_n|i_flush)$|u_psum_slice\.)[i-p].*/
group /^u_unit\.(?!(accept|psum_valid|psum|clear_n|rst_n|i_flush)$|u_psum_slice\.)[q-z].*/
group unit_o_*,o_*

[strategy induction]
use sat
depth 6

[strategy pdr]
use sby
engine abc pdr
timeout 900
