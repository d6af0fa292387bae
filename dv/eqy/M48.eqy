[gold]
read_slang -D SYNTHESIS -f gold.f wrap_bz_csr.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

[gate]
read_slang -D SYNTHESIS -f gate.f wrap_bz_csr.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

# The clamp gives the same value when the written field equals the minimum.
[match *]
gold-nomatch started
gate-nomatch started

[collect *]
group *

[strategy induction]
use sat
depth 4

[strategy pdr]
use sby
engine abc pdr
timeout 900
