# TOP-LEVEL TESTS
# The tests share one Verilator build per configuration, because the full
# design takes minutes to compile, and twelve output groups let its C++
# compile in parallel. A test's sim is a link to its build. No -O level is
# given, so Verilator's own levels apply (-Os for the evaluation code, -O0 for
# the construction code); -O2 made the C++ compile about four times longer.
TOP_SMALL_FLAGS := -GARRAY_ROWS=4 -GARRAY_COLS=4 -GGLB_BANKS=4 -GPPU_LANES=8

define BZ_TOP_BUILD
$(BUILD)/test/$(1)/sim: FORCE
	@scripts/build_test.sh $(BUILD)/test/$(1) \
		$(VERILATOR) $(VL_SIM_FLAGS) --output-groups 12 -f dv/top/top.f --top-module tb_bz_top $(2) \
		-Mdir $(BUILD)/test/$(1) -o sim $(CURDIR)/dv/model/bz_model.c \
		-CFLAGS "-I$(CURDIR)/dv/model"
endef

# A test runs on the seed given as its fourth argument, or on BZ_SEED when
# that is set on the command line.
bz_top_seed = $(if $(filter command line environment,$(origin BZ_SEED)),$(BZ_SEED),$(or $(strip $(1)),1))

define BZ_TOP_TEST
BZ_TESTS += $(1)
BZ_TOP_TESTS += $(1)
BZ_SEEDED_TESTS += $(1)
BZ_RUN_ARGS_$(1) := +test=$(1) $(3)
$(call BZ_LINK_SIM,$(1),$(BUILD)/test/$(2)/sim)

$(BUILD)/test/$(1).result: $(BUILD)/test/$(1)/sim FORCE
	@scripts/run_test.sh $(1) $(BUILD)/test $(BZ_TIMEOUT) \
		+test=$(1) $(3) +seed=$(call bz_top_seed,$(4)) +verilator+seed+$(call bz_top_seed,$(4)) \
		$(VL_RUN_ARGS)

.PHONY: test-$(1)
test-$(1): $(BUILD)/test/$(1).result
	@$$(call bz_test_verdict,$(1),$$<)
endef

$(eval $(call BZ_TOP_BUILD,top_build_full,))
$(eval $(call BZ_TOP_BUILD,top_build_small,$(TOP_SMALL_FLAGS)))

$(eval $(call BZ_TOP_TEST,top_regs,top_build_full,+watchdog=200000))
$(eval $(call BZ_TOP_TEST,top_conv_one,top_build_full,+watchdog=400000))
$(eval $(call BZ_TOP_TEST,top_conv_shapes,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_conv_b2b,top_build_full,+watchdog=2000000))
$(eval $(call BZ_TOP_TEST,top_reset,top_build_full,+watchdog=2000000))
$(eval $(call BZ_TOP_TEST,top_illegal,top_build_full,+watchdog=1000000))
$(eval $(call BZ_TOP_TEST,top_axi_error,top_build_full,+watchdog=1000000))
$(eval $(call BZ_TOP_TEST,top_conv_perf,top_build_full,+watchdog=400000))
$(eval $(call BZ_TOP_TEST,top_smoke,top_build_small,+watchdog=400000))
$(eval $(call BZ_TOP_TEST,top_conv_strided,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_conv_large,top_build_full,+watchdog=6000000))
$(eval $(call BZ_TOP_TEST,top_conv_pointwise,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_conv_w4,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_dwconv,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_conv_pool,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_pool_d2,top_build_full,+watchdog=1000000))
$(eval $(call BZ_TOP_TEST,top_residual,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_conv_crosses,top_build_full,+watchdog=8000000))
$(eval $(call BZ_TOP_TEST,top_dwconv_crosses,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_dw_perf,top_build_full,+watchdog=400000))
$(eval $(call BZ_TOP_TEST,top_w4_perf,top_build_full,+watchdog=400000))
$(eval $(call BZ_TOP_TEST,top_fc_shapes,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_fc_directed,top_build_full,+watchdog=4000000))
$(eval $(call BZ_TOP_TEST,top_fc_wide,top_build_full,+watchdog=3000000))
$(eval $(call BZ_TOP_TEST,top_fc_ring,top_build_full,+watchdog=2000000))
$(eval $(call BZ_TOP_TEST,top_fc_b2b,top_build_full,+watchdog=2000000))
$(eval $(call BZ_TOP_TEST,top_fc_bw,top_build_full,+watchdog=400000))
$(eval $(call BZ_TOP_TEST,top_fc_perf,top_build_full,+watchdog=400000))
$(eval $(call BZ_TOP_TEST,top_random_s1,top_build_full,+watchdog=3000000 +chains=6,1))
$(eval $(call BZ_TOP_TEST,top_random_s2,top_build_full,+watchdog=3000000 +chains=6,2))
$(eval $(call BZ_TOP_TEST,top_random_small_s1,top_build_small,+watchdog=3000000 +chains=30,3))
$(eval $(call BZ_TOP_TEST,top_random_small_s2,top_build_small,+watchdog=3000000 +chains=30,4))
$(eval $(call BZ_TOP_TEST,top_field_vertical,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_field_horizontal,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_field_wrap,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_field_tiles,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_field_strides,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_field_depthwise,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_field_fc_width,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_field_pool,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_dma_unaligned,top_build_full,+watchdog=2000000,1))
$(eval $(call BZ_TOP_TEST,top_fc_activation,top_build_full,+watchdog=2000000))
$(eval $(call BZ_TOP_TEST,top_conv_woven,top_build_full,+watchdog=400000,1))
$(eval $(call BZ_TOP_TEST,top_conv_woven_small,top_build_small,+watchdog=400000 +layers=40,1))
$(eval $(call BZ_KNOWN_FAIL,top_dw_perf,the 256-bit port bounds the layer at about 6.8 percent of peak against the 45 percent target and it measures 4.5 percent))

include dv/top/err.mk
include dv/top/regress.mk

# Make starts the jobs of make test in the order of its list and comes back
# to a test whose build is still running only at the end of the list. So the
# two top-level builds start first, the unit tests follow with the longest
# builds first, and the top-level runs come last, the longest by CPU time
# first, when the full build is done or nearly so.
BZ_FIRST_BUILDS += $(BUILD)/test/top_build_full/sim $(BUILD)/test/top_build_small/sim
UNIT_LONG_TESTS := noc_mcast ppu_random ppu_small noc_mcast_4x4 dma_random_s1 dma_random_s3 \
	cmd_small cmd_full seq_conv seq_small csr_full noc_psum pe_random_head glb_banks32 feed_random
TOP_LONG_TESTS := top_fc_wide top_conv_large top_conv_pointwise top_conv_perf top_residual top_conv_w4 \
	top_conv_strided top_conv_shapes top_w4_perf top_dw_perf top_dwconv top_conv_pool
TOP_LONG_TESTS += top_illegal_rules top_abort_random top_random_s1 top_random_s2 top_conv_crosses \
	top_dwconv_crosses top_abort_phases top_conv_woven
BZ_TESTS := $(foreach t,$(UNIT_LONG_TESTS),$(filter $(t),$(BZ_TESTS))) \
	$(filter-out $(UNIT_LONG_TESTS) top_%,$(BZ_TESTS)) \
	$(foreach t,$(TOP_LONG_TESTS),$(filter $(t),$(BZ_TESTS))) \
	$(filter-out $(TOP_LONG_TESTS),$(filter top_%,$(BZ_TESTS)))

# SOAK TESTS
# Wider random chains under traffic storms and APB probes, paused fetching,
# and a small network of linked layers. The random chains take more than a
# minute, so they run in make regress and alone, not in make test.
$(eval $(call BZ_TOP_TEST,top_soak_random,top_build_full,+watchdog=6000000 +chains=3,1))
$(eval $(call BZ_TOP_TEST,top_enable_pause,top_build_full,+watchdog=4000000 +chains=3,1))
$(eval $(call BZ_TOP_TEST,top_net_layers,top_build_full,+watchdog=6000000,1))
BZ_TESTS := $(filter-out top_soak_random,$(BZ_TESTS))

# A legal layer that runs at about 3% of peak, found by top_random_s1 on seed 4005
$(eval $(call BZ_TOP_TEST,top_conv_ce2_s7,top_build_full,+watchdog=1000000,1))
$(eval $(call BZ_KNOWN_FAIL,top_conv_ce2_s7,at S ce 14 the 16-entry PE ifmap FIFO takes a half only when the PE is about to stall so the row stages serve one PE at a time and the layer needs 316432 cycles with no AXI beat for more than the 200000-cycle bound))
