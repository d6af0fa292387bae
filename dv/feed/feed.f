+incdir+dv/lib
-f rtl/pkg/pkg.f
rtl/lib/bz_fifo.sv
rtl/lib/bz_skid.sv
rtl/lib/bz_slice.sv
rtl/lib/bz_fifo_rf.sv
rtl/ram/bz_ram_rf_64x64.sv
rtl/ram/model/fakeregfile_64x64.sv
rtl/feed/bz_feed_pipe.sv
rtl/feed/bz_feed_filter.sv
rtl/feed/bz_feed_ifmap.sv
rtl/feed/bz_feed.sv
dv/feed/tb_bz_feed.sv
