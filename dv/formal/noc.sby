[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --blackboxed-module bz_noc_psum_in --blackboxed-module bz_noc_psum_out bz_pkg.sv bz_desc_pkg.sv bz_glb_pkg.sv bz_noc_pkg.sv bz_ppu_pkg.sv bz_seq_pkg.sv bz_fifo.sv bz_rr_arb.sv bz_skid.sv bz_slice.sv bz_fifo_rf.sv bz_noc_psum_in.sv bz_noc_psum_out.sv bz_noc.sv bz_noc_row.sv bz_noc_formal_track.sv bz_noc_formal.sv --top bz_noc_formal
prep -top bz_noc_formal
cutpoint -blackbox
flatten

[files]
rtl/pkg/bz_pkg.sv
rtl/pkg/bz_desc_pkg.sv
rtl/pkg/bz_glb_pkg.sv
rtl/pkg/bz_noc_pkg.sv
rtl/pkg/bz_ppu_pkg.sv
rtl/pkg/bz_seq_pkg.sv
rtl/lib/bz_fifo.sv
rtl/lib/bz_rr_arb.sv
rtl/lib/bz_skid.sv
rtl/lib/bz_slice.sv
rtl/lib/bz_fifo_rf.sv
rtl/noc/bz_noc_psum_in.sv
rtl/noc/bz_noc_psum_out.sv
rtl/noc/bz_noc.sv
rtl/noc/bz_noc_row.sv
dv/formal/bz_noc_formal_track.sv
dv/formal/bz_noc_formal.sv
