# REGRESSION
# make regress SEEDS=N runs every seeded unit and top-level test on the N
# seeds after REGRESS_FIRST - 1, outside make test, and lists the seeds that
# failed. The performance tests measure one fixed layer each and are left out.
# The seed goes ahead of a test's own arguments, because a plusarg read with
# $value$plusargs takes its first match and some tests fix their +seed.
SEEDS ?= 20
REGRESS_FIRST ?= 1001
REGRESS_SKIP := top_conv_perf top_dw_perf top_w4_perf top_fc_bw top_fc_perf
REGRESS_TESTS = $(filter-out $(REGRESS_SKIP),$(BZ_SEEDED_TESTS))
REGRESS_SEEDS = $(shell seq $(REGRESS_FIRST) $$(($(REGRESS_FIRST) + $(SEEDS) - 1)))

define BZ_REGRESS_RUN
$(BUILD)/regress/$(2)/$(1).result: $(BUILD)/test/$(1)/sim
	@mkdir -p $(BUILD)/regress/$(2)/$(1)
	@ln -sfn $$(abspath $(BUILD)/test/$(1)/sim) $(BUILD)/regress/$(2)/$(1)/sim
	@scripts/run_test.sh $(1) $(BUILD)/regress/$(2) $$(or $$($(1)_TIMEOUT),$(BZ_TIMEOUT)) \
		+seed=$(2) +verilator+seed+$(2) $(BZ_RUN_ARGS_$(1)) $(VL_RUN_ARGS)
endef

ifneq ($(filter regress,$(MAKECMDGOALS)),)
$(foreach s,$(REGRESS_SEEDS),$(foreach t,$(REGRESS_TESTS),$(eval $(call BZ_REGRESS_RUN,$(t),$(s)))))
endif

.PHONY: regress
regress: $(foreach s,$(REGRESS_SEEDS),$(foreach t,$(REGRESS_TESTS),$(BUILD)/regress/$(s)/$(t).result))
	@runs=0; failed=0; \
	for s in $(REGRESS_SEEDS); do \
		for t in $(REGRESS_TESTS); do \
			runs=$$((runs + 1)); \
			if ! grep -q '^PASS' $(BUILD)/regress/$$s/$$t.result; then \
				failed=$$((failed + 1)); \
				echo "seed $$s: $$(cat $(BUILD)/regress/$$s/$$t.result)"; \
			fi; \
		done; \
	done; \
	echo "regress: $$runs runs of $(words $(REGRESS_TESTS)) tests on $(SEEDS) seeds, $$failed failed"; \
	[[ $$failed == 0 ]]
