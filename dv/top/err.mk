# ERROR, ABORT, RING AND RESET TESTS
# Registered with BZ_TOP_TEST on the shared top-level builds of test.mk.
$(eval $(call BZ_TOP_TEST,top_err_desc,top_build_full,+watchdog=1500000))
$(eval $(call BZ_TOP_TEST,top_err_ifmap,top_build_full,+watchdog=1500000))
$(eval $(call BZ_TOP_TEST,top_err_weight,top_build_full,+watchdog=1500000))
$(eval $(call BZ_TOP_TEST,top_err_param,top_build_full,+watchdog=1500000))
$(eval $(call BZ_TOP_TEST,top_err_output,top_build_full,+watchdog=1500000))
$(eval $(call BZ_TOP_TEST,top_err_record,top_build_full,+watchdog=1500000))
$(eval $(call BZ_TOP_TEST,top_err_late_write,top_build_full,+watchdog=1000000))
$(eval $(call BZ_TOP_TEST,top_abort_random,top_build_full,+watchdog=3000000))
$(eval $(call BZ_TOP_TEST,top_abort_drain,top_build_full,+watchdog=1500000))
$(eval $(call BZ_TOP_TEST,top_abort_record,top_build_full,+watchdog=1000000))
$(eval $(call BZ_TOP_TEST,top_ring_wrap,top_build_full,+watchdog=2000000))
$(eval $(call BZ_TOP_TEST,top_reset_kinds,top_build_full,+watchdog=2000000))
$(eval $(call BZ_TOP_TEST,top_illegal_rules,top_build_full,+watchdog=2000000))

$(eval $(call BZ_KNOWN_FAIL,top_err_param,reads of the failing layer are presented up to 23 cycles after a DECERR on its parameter read))
