[tasks]
read

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f dma.f --top bz_dma_formal
prep -top bz_dma_formal
flatten

[file dma.f]
-f rtl/pkg/pkg.f
+libext+.sv
-y rtl/lib
-y rtl/ram
-y rtl/ram/model
-y rtl/dma
rtl/dma/bz_dma.sv
bz_dma_formal.sv

[files]
rtl
dv/formal/bz_dma_formal.sv
