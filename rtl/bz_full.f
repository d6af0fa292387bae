-f rtl/pkg/pkg.f
+incdir+rtl/pkg
+libext+.sv
-y rtl/lib
-y rtl/ram
-y rtl/ram/model
-y rtl/csr
-y rtl/cmd
-y rtl/dma
-y rtl/glb
-y rtl/feed
-y rtl/noc
-y rtl/pe
-y rtl/arr
-y rtl/seq
-y rtl/ppu
rtl/top/bz_top.sv
