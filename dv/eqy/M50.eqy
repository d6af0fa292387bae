[gold]
read_slang -D SYNTHESIS -f gold.f wrap_bz_csr.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

[gate]
read_slang -D SYNTHESIS -f gate.f wrap_bz_csr.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

# A load of the upper counter half in the first cycle after reset reads the
# snapshot registers, which the same reset has cleared.
[match *]
gold-nomatch started
gate-nomatch started
gold-nomatch u_unit.latch_pending_r
gate-nomatch u_unit.latch_pending_r

[collect *]
group *

[strategy induction]
use sat
depth 4

[strategy pdr]
use sby
engine abc pdr
timeout 900
