rtl/pkg/bz_pkg.sv
rtl/pkg/bz_desc_pkg.sv
rtl/pkg/bz_glb_pkg.sv
rtl/pkg/bz_dma_pkg.sv
rtl/pkg/bz_noc_pkg.sv
rtl/pkg/bz_ppu_pkg.sv
rtl/pkg/bz_seq_pkg.sv
rtl/pkg/bz_csr_pkg.sv
rtl/pkg/bz_cmd_pkg.sv
rtl/pkg/bz_secded_pkg.sv
