# The legalization after the repairs of global routing gets the window of
# detailed placement (BZ_PLACEMENT_WINDOW). In bz_ppu the default window of
# about 27 um left two wire buffers, set by the repair between macros,
# without a site.
rename detailed_placement bz_detailed_placement
proc detailed_placement { args } {
  bz_detailed_placement -max_displacement $::env(BZ_PLACEMENT_WINDOW) {*}$args
}
