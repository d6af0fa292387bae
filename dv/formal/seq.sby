[tasks]
mark
mark_reach

[options]
mark: mode prove
mark: depth 4
mark_reach: mode bmc
mark_reach: depth 45
mark_reach: aigsmt bitwuzla

[engines]
mark: smtbmc bitwuzla
mark_reach: abc bmc3

[script]
mark: read_slang -D SYNTHESIS -f seq.f --top bz_seq_pass_formal
mark_reach: read_slang -D SYNTHESIS -D BZ_FORMAL_REACH -f seq.f --top bz_seq_pass_formal
prep -top bz_seq_pass_formal
flatten

[file seq.f]
-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/seq/bz_seq_build.sv
rtl/seq/bz_seq_pass.sv
rtl/seq/bz_seq_queue.sv
bz_seq_pass_formal.sv

[files]
rtl
dv/formal/bz_seq_pass_formal.sv
