[tasks]
w64 width64 check
w32 width32 check
w64_cover width64 reach
w32_cover width32 reach

[options]
check: mode prove
reach: mode cover
depth 1

[engines]
smtbmc bitwuzla

[script]
width64: read_slang -D SYNTHESIS -G DATA_W=64 -f secded.f --top bz_secded_formal
width32: read_slang -D SYNTHESIS -G DATA_W=32 -f secded.f --top bz_secded_formal
prep -top bz_secded_formal
flatten

[file secded.f]
bz_secded_pkg.sv
bz_secded_enc.sv
bz_secded_dec.sv
bz_secded_formal.sv

[files]
rtl/pkg/bz_secded_pkg.sv
rtl/lib/bz_secded_enc.sv
rtl/lib/bz_secded_dec.sv
dv/formal/bz_secded_formal.sv
