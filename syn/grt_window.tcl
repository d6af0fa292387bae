# The legalization after the repairs of global routing gets the 100 um
# window of detailed placement. In bz_ppu the default window of about 27 um
# left two wire buffers, set by the repair between macros, without a site.
rename detailed_placement bz_detailed_placement
proc detailed_placement { args } {
  bz_detailed_placement -max_displacement {100 100} {*}$args
}
