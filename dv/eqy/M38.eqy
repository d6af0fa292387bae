[gold]
read_slang -D SYNTHESIS -f gold.f wrap_bz_cmd_check.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

[gate]
read_slang -D SYNTHESIS -f gate.f wrap_bz_cmd_check.sv --top bz_eqy_wrap
prep -top bz_eqy_wrap
flatten

# The mutated register and the decode words that carry it differ until the
# check loads it in CHK_DEC_A. Every other net must match.
[match *]
gold-nomatch started
gate-nomatch started
gold-nomatch u_unit.u_decode.a_reserved_ok
gate-nomatch u_unit.u_decode.a_reserved_ok
gold-nomatch u_unit.u_decode.o_decode
gate-nomatch u_unit.u_decode.o_decode
gold-nomatch u_unit.dec
gate-nomatch u_unit.dec

# The state machine, the decode steps it drives and the registers it loads
# form one partition, so the induction sees CHK_DEC_A come before CHK_RULES.
# The rest is cut into a few partitions by name to keep each proof small.
[collect *]
group u_unit.state_r,u_unit.state_nxt,u_unit.finish,u_unit.finish_detail,u_unit.done_r,u_unit.legal_r,u_unit.detail_r,u_unit.rst_n,u_unit.u_decode.rst_n,u_unit.u_decode.i_step_*,unit_o_busy,unit_o_done,unit_o_legal,unit_o_detail,o_busy,o_done,o_legal,o_detail
group /^u_unit\.u_decode\.(?!i_step_|rst_n$).*/
group /^u_unit\.(?!(state_r|state_nxt|finish|finish_detail|done_r|legal_r|detail_r|rst_n)$)[a-h].*/
group /^u_unit\.(?!(state_r|state_nxt|finish|finish_detail|done_r|legal_r|detail_r|rst_n)$)[i-p].*/
group /^u_unit\.(?!(state_r|state_nxt|finish|finish_detail|done_r|legal_r|detail_r|rst_n)$)[q-z].*/
group unit_o_derived,o_derived

[strategy induction]
use sat
depth 8

[strategy pdr]
use sby
engine abc pdr
timeout 900
