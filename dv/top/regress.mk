# REGRESSION
# make regress SEEDS=N runs every seeded unit and top-level test on the N
# seeds after REGRESS_FIRST - 1, outside make test, and lists the seeds that
# failed. The performance tests measure one fixed layer each and are left out.
# The seed goes ahead of a test's own arguments, because a plusarg read with
# $value$plusargs takes its first match and some tests fix their +seed.
SEEDS ?= 20
REGRESS_FIRST ?= 1001
REGRESS_SKIP := top_conv_perf top_dw_perf top_w4_perf top_fc_bw top_fc_perf

# These differ from another test only in their fixed seed, so with the seed
# replaced they would repeat its runs.
REGRESS_SKIP += dma_random_s2 feed_random_s7 ppu_random_s5

# REGRESS_SET=unit or REGRESS_SET=top narrows the run to one side.
REGRESS_SET ?= all
regress_set_all = $(BZ_SEEDED_TESTS)
regress_set_unit = $(filter-out $(BZ_TOP_TESTS),$(BZ_SEEDED_TESTS))
regress_set_top = $(filter $(BZ_TOP_TESTS),$(BZ_SEEDED_TESTS))
# Every seed of a test runs before the next test starts, and the long tests
# of test.mk go first, so that no long run is left for the tail. The two FC
# shape tests are short in make test but take about a minute on most seeds.
REGRESS_LONG := top_fc_wide top_fc_shapes top_fc_directed
regress_long = $(UNIT_LONG_TESTS) $(REGRESS_LONG) $(filter-out $(REGRESS_LONG),$(TOP_LONG_TESTS))
regress_order = $(strip $(foreach t,$(regress_long),$(filter $(t),$(1))) $(filter-out $(regress_long),$(1)))
REGRESS_TESTS = $(call regress_order,$(filter-out $(REGRESS_SKIP),$(regress_set_$(REGRESS_SET))))
REGRESS_SEEDS = $(shell seq $(REGRESS_FIRST) $$(($(REGRESS_FIRST) + $(SEEDS) - 1)))

define BZ_REGRESS_RUN
$(BUILD)/regress/$(2)/$(1).result: $(BUILD)/test/$(1)/sim
	@mkdir -p $(BUILD)/regress/$(2)/$(1)
	@ln -sfn $$(abspath $(BUILD)/test/$(1)/sim) $(BUILD)/regress/$(2)/$(1)/sim
	@scripts/run_test.sh $(1) $(BUILD)/regress/$(2) $$(or $$($(1)_TIMEOUT),$(BZ_TIMEOUT)) \
		+seed=$(2) +verilator+seed+$(2) $$(BZ_RUN_ARGS_$(1)) $(VL_RUN_ARGS)
endef

# This file is read before the last test lists, so the runs are made by a
# second make that is handed the whole list.
.PHONY: regress regress-runs
regress:
	@$(MAKE) --no-print-directory regress-runs REGRESS_LIST="$(REGRESS_TESTS)"

ifneq ($(REGRESS_LIST),)
$(foreach s,$(REGRESS_SEEDS),$(foreach t,$(REGRESS_LIST),$(eval $(call BZ_REGRESS_RUN,$(t),$(s)))))
endif

# A known failure still runs and is counted as failed, with its tag.
regress-runs: $(foreach t,$(REGRESS_LIST),$(foreach s,$(REGRESS_SEEDS),$(BUILD)/regress/$(s)/$(t).result))
	@runs=0; failed=0; known=0; \
	for s in $(REGRESS_SEEDS); do \
		for t in $(REGRESS_LIST); do \
			runs=$$((runs + 1)); \
			if ! grep -q '^PASS' $(BUILD)/regress/$$s/$$t.result; then \
				failed=$$((failed + 1)); \
				tag=""; \
				if [[ " $(KNOWN_FAIL) " == *" $$t "* ]]; then \
					known=$$((known + 1)); \
					tag=" (known failure)"; \
				fi; \
				echo "seed $$s: $$(cat $(BUILD)/regress/$$s/$$t.result)$$tag"; \
			fi; \
		done; \
	done; \
	echo "regress: $$runs runs of $(words $(REGRESS_LIST)) tests on $(SEEDS) seeds, $$failed failed, $$known of them known failures"; \
	[[ $$failed == 0 ]]
