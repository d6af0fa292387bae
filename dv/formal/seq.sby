[tasks]
mark
mark_reach
param

[options]
mark: mode prove
mark: depth 4
mark_reach: mode bmc
mark_reach: depth 45
mark_reach: aigsmt bitwuzla
param: mode prove
param: depth 4

[engines]
mark: smtbmc bitwuzla
mark_reach: abc bmc3
param: smtbmc bitwuzla

[script]
mark: read_slang -D SYNTHESIS -f seq.f --top bz_seq_pass_formal
mark_reach: read_slang -D SYNTHESIS -D BZ_FORMAL_REACH -f seq.f --top bz_seq_pass_formal
param: read_slang -D SYNTHESIS -f param.f --top bz_seq_load_formal
~param: prep -top bz_seq_pass_formal
param: prep -top bz_seq_load_formal
flatten

[file seq.f]
-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/seq/bz_seq_build.sv
rtl/seq/bz_seq_pass.sv
rtl/seq/bz_seq_queue.sv
bz_seq_pass_formal.sv

[file param.f]
-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/lib/bz_slice.sv
rtl/seq/bz_seq_ring.sv
rtl/seq/bz_seq_load.sv
bz_seq_load_formal.sv

[files]
rtl
dv/formal/bz_seq_pass_formal.sv
dv/formal/bz_seq_load_formal.sv
