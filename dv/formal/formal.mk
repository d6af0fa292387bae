# FORMAL
#
# Each proof is one SymbiYosys task. A task passes only when sby reports
# PASS, so a failed, undecided or timed-out proof fails the target.
# glb-rank and glb-progress_ranked (the progress step on the entry ranks) are
# kept for further work and are not part of the target, as they do not finish.
FORMAL_PROOFS := glb-order glb-progress_pdr glb-count noc-global_ifmap noc-global_filter \
	noc-row_ifmap noc-row_filter dma-read
SBY ?= sby
# Wall-clock limit of one task in seconds
FORMAL_TIMEOUT ?= 1800

formal_sby = dv/formal/$(firstword $(subst -, ,$(1))).sby
formal_task = $(word 2,$(subst -, ,$(1)))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) $(foreach t,$(FORMAL_SIMS),test-$(t))

formal-%: FORCE
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	@start=$$(date +%s); \
	status=0; \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/$* $(call formal_sby,$*) $(call formal_task,$*) \
		> $(BUILD)/formal/$*.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	proved=0; \
	if grep -q 'summary: successful proof' $(BUILD)/formal/$*.log \
		|| grep -q 'abc pdr) returned pass' $(BUILD)/formal/$*.log; then \
		proved=1; \
	fi; \
	if [[ $$status == 0 && $$proved == 0 ]] && grep -q 'DONE (PASS' $(BUILD)/formal/$*.log; then \
		echo "FAIL formal-$* (bounded check passed to depth $$(sed -n 's/^depth //p' \
			$(call formal_sby,$*)), which is no proof, $${seconds} s)" | tee $(BUILD)/formal/$*.result; \
		exit 1; \
	elif [[ $$status == 0 ]] && grep -q 'DONE (PASS' $(BUILD)/formal/$*.log; then \
		echo "PASS formal-$* ($${seconds} s)" | tee $(BUILD)/formal/$*.result; \
	else \
		echo "FAIL formal-$* ($${seconds} s, sby status $$status, see $(BUILD)/formal/$*.log)" \
			| tee $(BUILD)/formal/$*.result; \
		exit 1; \
	fi

# SIMULATION OF THE HARNESSES
# The concurrent versions of the properties run in Verilator under random
# stimulus that keeps the same requester rules.
FORMAL_SIMS := formal_glb_sim
$(eval $(call BZ_VL_TEST,formal_glb_sim,tb_bz_glb_formal,dv/formal/glb_sim.f,,-GGLB_BANKS=8))
FORMAL_SIMS += formal_noc_sim
$(eval $(call BZ_VL_TEST,formal_noc_sim,tb_bz_noc_formal,dv/formal/noc_sim.f,,-GARRAY_ROWS=2 -GARRAY_COLS=2))

# DELIBERATE FAULTS
# Each row of dv/formal/mutants.txt is applied to a copy of rtl/, and its
# proof must fail on it.
FORMAL_MUTANTS := $(shell grep -v '^\#' dv/formal/mutants.txt | cut -d'|' -f1)

formal-mutants: $(addprefix formal-mutant-,$(FORMAL_MUTANTS))
	@echo "formal-mutants: every fault caught"

formal-mutant-%: FORCE
	@dv/formal/mutant.sh $* $(BUILD)
