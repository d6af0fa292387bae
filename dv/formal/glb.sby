[tasks]
order
rank
progress_pdr
progress_ranked
count

[options]
mode prove
order: depth 4
rank: depth 2
count: depth 4

[engines]
progress_pdr: abc pdr
progress_ranked: abc pdr
rank: smtbmc bitwuzla
order: smtbmc bitwuzla
count: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS --blackboxed-module fakeram7_256x256 bz_pkg.sv bz_desc_pkg.sv bz_glb_pkg.sv bz_noc_pkg.sv bz_csr_pkg.sv bz_rr_arb.sv fakeram7_256x256.sv bz_ram_sp_256x256.sv bz_glb.sv bz_glb_formal.sv --top bz_glb_formal
rank: read_slang -G GLB_BANKS=2 -D SYNTHESIS -D BZ_FORMAL_PROGRESS -D BZ_FORMAL_RANK --blackboxed-module fakeram7_256x256 bz_pkg.sv bz_desc_pkg.sv bz_glb_pkg.sv bz_noc_pkg.sv bz_csr_pkg.sv bz_rr_arb.sv fakeram7_256x256.sv bz_ram_sp_256x256.sv bz_glb.sv bz_glb_formal.sv --top bz_glb_formal
progress_pdr: read_slang -G GLB_BANKS=2 -D SYNTHESIS -D BZ_FORMAL_PROGRESS --blackboxed-module fakeram7_256x256 bz_pkg.sv bz_desc_pkg.sv bz_glb_pkg.sv bz_noc_pkg.sv bz_csr_pkg.sv bz_rr_arb.sv fakeram7_256x256.sv bz_ram_sp_256x256.sv bz_glb.sv bz_glb_formal.sv --top bz_glb_formal
progress_ranked: read_slang -G GLB_BANKS=2 -D SYNTHESIS -D BZ_FORMAL_PROGRESS -D BZ_FORMAL_RANK_ASSUME --blackboxed-module fakeram7_256x256 bz_pkg.sv bz_desc_pkg.sv bz_glb_pkg.sv bz_noc_pkg.sv bz_csr_pkg.sv bz_rr_arb.sv fakeram7_256x256.sv bz_ram_sp_256x256.sv bz_glb.sv bz_glb_formal.sv --top bz_glb_formal
count: read_slang -D SYNTHESIS -D BZ_FORMAL_COUNT --blackboxed-module fakeram7_256x256 bz_pkg.sv bz_desc_pkg.sv bz_glb_pkg.sv bz_noc_pkg.sv bz_csr_pkg.sv bz_rr_arb.sv fakeram7_256x256.sv bz_ram_sp_256x256.sv bz_glb.sv bz_glb_formal.sv --top bz_glb_formal
prep -top bz_glb_formal
cutpoint -blackbox
flatten

[files]
rtl/pkg/bz_pkg.sv
rtl/pkg/bz_desc_pkg.sv
rtl/pkg/bz_glb_pkg.sv
rtl/pkg/bz_noc_pkg.sv
rtl/pkg/bz_csr_pkg.sv
rtl/lib/bz_rr_arb.sv
rtl/ram/model/fakeram7_256x256.sv
rtl/ram/bz_ram_sp_256x256.sv
rtl/glb/bz_glb.sv
dv/formal/bz_glb_formal.sv
