SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD ?= build
TOP ?= bz_top
FULL_F ?= rtl/bz_full.f
SMALL_F ?= rtl/bz_small.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3

VL_JOBS ?= 3
VL_WAIVERS := lint/verilator.vlt
SLANG_WAIVERS := lint/slang.f
VL_LINT_FLAGS := -Wall --assert --timescale 1ns/1ps $(VL_WAIVERS)

# Simulation runs start from random state on a fixed seed.
BZ_SEED ?= 1
BZ_TIMEOUT ?= 900
VL_SIM_FLAGS := --binary --timing $(VL_LINT_FLAGS) -Idv/lib -j $(VL_JOBS) \
	--x-initial unique --x-assign unique
VL_RUN_ARGS := +verilator+rand+reset+2

SV_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null)

.PHONY: help lint elab test format format-check mutants mutants-all mutants-draw clean FORCE

help:
	@echo "targets: lint elab test test-<name> format format-check mutants mutants-all mutants-draw coverage regress formal clean"

# LINT

LINT_BUILDS := full small
lint_f_full := $(FULL_F)
lint_f_small := $(SMALL_F)

lint: $(foreach b,$(LINT_BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint-verilator-%: FORCE
	$(VERILATOR) --lint-only $(VL_LINT_FLAGS) -f $(lint_f_$*) --top-module $(TOP)
	@echo "lint-verilator-$*: clean"

lint-slang-%: FORCE
	$(SLANG) --quiet -Werror -f $(SLANG_WAIVERS) -f $(lint_f_$*) --top $(TOP)
	@echo "lint-slang-$*: clean"

# ELABORATION

elab: $(foreach b,$(LINT_BUILDS),elab-$(b))

# Latches, loops and multiply driven nets fail in Yosys. read_slang ties undriven
# bits to x, so any wire tied to x after flattening counts as undriven.
elab_script = read_slang -D SYNTHESIS -f $(1) --top $(TOP); \
	hierarchy -check -top $(TOP); \
	proc; \
	flatten; \
	opt_clean; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH_* t:$$_SR_*; \
	check -assert; \
	write_rtlil $(2)

elab-%: FORCE
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log \
		-p '$(call elab_script,$(lint_f_$*),$(BUILD)/elab/$*.il)'
	@if grep -E "^  connect .*[0-9]+'[01xz]*x" $(BUILD)/elab/$*.il; then \
		echo "elab-$*: undriven bits above"; \
		exit 1; \
	fi
	@echo "elab-$*: clean"

# TESTS
#
# A unit registers a test in dv/<unit>/test.mk with
#   $(eval $(call BZ_VL_TEST,<name>,<top module>,<file list>,<plusargs>,<verilator flags>))
# The file list is read with -f, so its paths are relative to the top of the tree.
# A test may set <name>_CSRCS, <name>_CFLAGS and <name>_LDLIBS to link a DPI model
# (include paths as $(CURDIR)/..., because the C++ is compiled in the build
# folder) and <name>_TIMEOUT in seconds of wall clock.
# A test that is expected to fail is listed, with a reason free of commas, by
#   $(eval $(call BZ_KNOWN_FAIL,<name>,<reason>))
#
# Tests with the same top module, file list and Verilator flags share one
# build in $(BUILD)/vl, linked with the C sources of the first of them, and
# their sim is a link to it.

BZ_TESTS :=
BZ_FIRST_BUILDS :=
KNOWN_FAIL :=

bz_empty :=
bz_space := $(bz_empty) $(bz_empty)
bz_build_key = $(1)$(subst $(bz_space),,$(subst =,_,$(strip $(2))))
bz_build_once = $(if $(BZ_VL_BUILD_LIST_$(1)),$(if $(filter-out $(4),$(BZ_VL_BUILD_LIST_$(1))),$(error $(2) shares the build of $(3) with another file list)),$(eval $(call BZ_VL_BUILD,$(1),$(3),$(4),$(5),$(2))))

# Verilator is called every time and skips the work when nothing changed. A
# failed build leaves no binary, and the run step reports it. Unit benches
# run for seconds, so their C++ is compiled without optimization, which takes
# a small fraction of the time of Verilator's -Os (the 16x16 NoC bench took
# 18 minutes).
VL_UNIT_CFLAGS := -O0

define BZ_VL_BUILD
BZ_VL_BUILD_LIST_$(1) := $(3)

$(BUILD)/vl/$(1)/sim: FORCE
	@scripts/build_test.sh $(BUILD)/vl/$(1) \
		$(VERILATOR) $(VL_SIM_FLAGS) -f $(3) --top-module $(2) $(4) \
		-Mdir $(BUILD)/vl/$(1) -o sim -CFLAGS $(VL_UNIT_CFLAGS) \
		$$(addprefix $(CURDIR)/,$$($(5)_CSRCS)) \
		$$(if $$($(5)_CFLAGS),-CFLAGS "$$($(5)_CFLAGS)") \
		$$(if $$($(5)_LDLIBS),-LDFLAGS "$$($(5)_LDLIBS)")
endef

# A test's sim is a link to its build, or is missing with the build log beside it.
define BZ_LINK_SIM
$(BUILD)/test/$(1)/sim: $(2) FORCE
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@D)/build.log
	@if [[ -x $$< ]]; then \
		ln -s $$(abspath $$<) $$@; \
	else \
		cp $$(<D)/build.log $$(@D)/build.log 2> /dev/null || true; \
	fi
endef

define BZ_VL_TEST
BZ_TESTS += $(1)
BZ_SEEDED_TESTS += $(1)
BZ_RUN_ARGS_$(1) := $(4)
$(call bz_build_once,$(call bz_build_key,$(2),$(5)),$(1),$(2),$(3),$(5))
$(call BZ_LINK_SIM,$(1),$(BUILD)/vl/$(call bz_build_key,$(2),$(5))/sim)

$(BUILD)/test/$(1).result: $(BUILD)/test/$(1)/sim FORCE
	@scripts/run_test.sh $(1) $(BUILD)/test $$(or $$($(1)_TIMEOUT),$(BZ_TIMEOUT)) \
		$(4) +seed=$(BZ_SEED) +verilator+seed+$(BZ_SEED) $(VL_RUN_ARGS)

.PHONY: test-$(1)
test-$(1): $(BUILD)/test/$(1).result
	@$$(call bz_test_verdict,$(1),$$<)
endef

define BZ_KNOWN_FAIL
KNOWN_FAIL += $(1)
KNOWN_FAIL_REASON_$(1) := $(2)
endef

# VERDICTS
# A known failure that passes fails its target, so that the known issues of
# README.md and the KNOWN_FAIL list are brought up to date with it.
bz_known_update = known-fail-passes: the known issues in README.md and the KNOWN_FAIL list must be updated for
bz_test_verdict = cat $(2); \
	$(if $(filter $(1),$(KNOWN_FAIL)),\
		if grep -q '^PASS' $(2); then \
			echo "known-fail-passes $(1)"; \
			echo "$(bz_known_update) $(1)"; \
		else \
			echo "known-fail $(1): $(KNOWN_FAIL_REASON_$(1))"; \
		fi; \
		exit 1,\
		grep -q '^PASS' $(2))

include dv/cov.mk
include $(sort $(wildcard dv/*/test.mk))
include dv/formal/formal.mk

# IMPLEMENTATION
# make synth and make pnr run outside CI.
include syn/syn.mk

# A known failure that fails is listed with its reason and not counted.
test: $(BZ_FIRST_BUILDS) $(foreach t,$(BZ_TESTS),$(BUILD)/test/$(t).result)
	@passed=0; failed=0; passing_known=""; \
	for t in $(sort $(BZ_TESTS)); do \
		line=$$(cat $(BUILD)/test/$$t.result); \
		case " $(KNOWN_FAIL) " in \
		*" $$t "*) known=1 ;; \
		*) known=0 ;; \
		esac; \
		if [[ $$line == PASS* && $$known == 1 ]]; then \
			failed=$$((failed + 1)); passing_known+=" $$t"; echo "known-fail-passes $$t"; \
		elif [[ $$line == PASS* ]]; then \
			passed=$$((passed + 1)); echo "$$line"; \
		elif [[ $$known == 0 ]]; then \
			failed=$$((failed + 1)); echo "$$line"; \
		fi; \
	done; \
	$(foreach t,$(sort $(KNOWN_FAIL)),\
		if ! grep -q '^PASS' $(BUILD)/test/$(t).result 2>/dev/null; then \
			echo "known-fail $(t): $(KNOWN_FAIL_REASON_$(t))"; \
		fi;) \
	if [[ -n $$passing_known ]]; then echo "$(bz_known_update)$$passing_known"; fi; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed == 0 ]]

# MUTATION TESTING
# make mutants runs in CI, against the verdicts of an earlier make test in the
# same build folder. make mutants-all runs the whole campaign outside CI.

MUTANT_TABLE ?= doc/mutants.rst
MUTANT_JOBS ?= 4

mutants-draw:
	$(PYTHON) scripts/mutants_draw.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants

mutants:
	$(PYTHON) scripts/mutants.py --ci --table $(MUTANT_TABLE) --build $(BUILD)/mutants \
		--root $(BUILD) --jobs $(MUTANT_JOBS)

mutants-all:
	$(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants \
		--root $(BUILD) --jobs $(MUTANT_JOBS)

# FORMATTING

format:
	$(VERIBLE_FORMAT) --inplace $(SV_SOURCES)

format-check:
	$(VERIBLE_FORMAT) --verify --inplace $(SV_SOURCES)

clean:
	rm -rf $(BUILD)

FORCE:
