# The macro placer of a parent keeps every macro BZ_MACRO_FENCE um inside
# the core, so that rows of standard cells remain between the macros and the
# ports on each edge. The flow reads the fence from these variables after
# this script and passes it to the macro placer.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set margin $::env(BZ_MACRO_FENCE)
set ::env(RTLMP_FENCE_LX) [expr {[$core xMin] / $dbu + $margin}]
set ::env(RTLMP_FENCE_LY) [expr {[$core yMin] / $dbu + $margin}]
set ::env(RTLMP_FENCE_UX) [expr {[$core xMax] / $dbu - $margin}]
set ::env(RTLMP_FENCE_UY) [expr {[$core yMax] / $dbu - $margin}]
puts "Macro fence: $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY)\
  $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY) um"
