# ERROR, ABORT, RING AND RESET TESTS
# Registered with BZ_TOP_TEST on the shared top-level builds of test.mk.
