[gold]
read_slang -D SYNTHESIS -f gold.f wrap_bz_noc_psum_out.sv --top bz_eqy_wrap -G ARRAY_COLS=4
prep -top bz_eqy_wrap
flatten

[gate]
read_slang -D SYNTHESIS -f gate.f wrap_bz_noc_psum_out.sv --top bz_eqy_wrap -G ARRAY_COLS=4
prep -top bz_eqy_wrap
flatten

# The word count of the current command is read only while the command is
# open or a column holds words, and neither happens before the first command
# loads it. Four columns keep the proof small, and the argument does not
# depend on the column count.
[match *]
gold-nomatch started
gate-nomatch started
gold-nomatch u_unit.cur_words_r
gate-nomatch u_unit.cur_words_r

[collect *]
group *

[strategy induction]
use sat
depth 6

[strategy pdr]
use sby
engine abc pdr
timeout 900
