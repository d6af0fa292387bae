# FORMAL
#
# Each proof is one SymbiYosys task. A proof passes only when sby reports a
# proof, and, if its sby file has a task <task>_cover, when that passes too.
# A bounded task (mode bmc) passes only when sby reports PASS, its cover task
# <task>_cover passes, and its depth is more than the DONE_BY cycle by which
# its harness asserts that every run has ended. Anything else, an undecided
# or timed-out run included, fails the target.
FORMAL_PROOFS := glb-arb glb-order glb-age glb-count noc-global_ifmap noc-global_filter \
	noc-row_ifmap noc-row_filter dma-read dma-write
SBY ?= sby
# Wall-clock limit of one task in seconds
FORMAL_TIMEOUT ?= 1800

formal_sby = dv/formal/$(firstword $(subst -, ,$(1))).sby
formal_task = $(word 2,$(subst -, ,$(1)))

formal-%: FORCE
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$* $(BUILD)/formal/$*_cover
	@start=$$(date +%s); \
	sby_file=$(call formal_sby,$*); \
	status=0; \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/$* $$sby_file $(call formal_task,$*) \
		> $(BUILD)/formal/$*.log 2>&1 || status=$$?; \
	verdict=fail; \
	if grep -q 'summary: successful proof' $(BUILD)/formal/$*.log \
		|| grep -q 'abc pdr) returned pass' $(BUILD)/formal/$*.log; then \
		verdict=proof; \
	elif grep -q 'DONE (PASS' $(BUILD)/formal/$*.log && grep -q 'mode bmc' $(BUILD)/formal/$*/config.sby; then \
		verdict=bounded; \
	fi; \
	note=""; \
	if [[ $$status == 0 && $$verdict == bounded ]]; then \
		depth=$$(sed -n 's/^depth //p' $(BUILD)/formal/$*/config.sby); \
		done_by=$$(sed -n 's/.*-G DONE_BY=\([0-9]*\).*/\1/p' $(BUILD)/formal/$*/config.sby); \
		if [[ -z $$done_by || -z $$depth ]] || (( depth <= done_by )); then \
			status=1; note=", depth $$depth does not pass DONE_BY $$done_by"; \
		else \
			note=", bounded to depth $$depth, every run ends by cycle $$done_by"; \
		fi; \
	fi; \
	if [[ $$status == 0 && $$verdict != fail ]] && { [[ $$verdict == bounded ]] || \
			grep -Eq '^$(call formal_task,$*)_cover( |$$)' $$sby_file; }; then \
		cover=0; \
		TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/$*_cover $$sby_file \
			$(call formal_task,$*)_cover > $(BUILD)/formal/$*_cover.log 2>&1 || cover=$$?; \
		if [[ $$cover != 0 ]] || ! grep -q 'DONE (PASS' $(BUILD)/formal/$*_cover.log; then \
			status=1; note=", cover task failed, see $(BUILD)/formal/$*_cover.log"; \
		else \
			note="$$note, covers reached"; \
		fi; \
	fi; \
	seconds=$$(( $$(date +%s) - start )); \
	if [[ $$status == 0 && $$verdict != fail ]]; then \
		echo "PASS formal-$* ($${seconds} s$$note)" | tee $(BUILD)/formal/$*.result; \
	else \
		echo "FAIL formal-$* ($${seconds} s, sby status $$status$$note, see $(BUILD)/formal/$*.log)" \
			| tee $(BUILD)/formal/$*.result; \
		exit 1; \
	fi

# SEQUENCER
# The mark and parameter-load proofs are k-induction tasks. The reach task
# asserts that the bound of the mark proof is never reached, and passes only
# when that assertion, and no other, fails.
FORMAL_PROOFS += seq-mark seq-mark_reach seq-param

formal-seq-mark_reach: FORCE
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/seq-mark_reach
	@start=$$(date +%s); status=0; log=$(BUILD)/formal/seq-mark_reach.log; \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/seq-mark_reach \
		dv/formal/seq.sby mark_reach > $$log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	failed=$$(grep -c 'summary: *failed assertion' $$log || true); \
	if grep -q 'DONE (FAIL' $$log && [[ $$failed == 1 ]] \
		&& grep 'summary: *failed assertion' $$log | grep -q reach_three_marks; then \
		step=$$(sed -n 's/.*failed assertion.*reach_three_marks.* step \([0-9]*\)$$/\1/p' $$log); \
		echo "PASS formal-seq-mark_reach ($${seconds} s, bound reached$${step:+ in step $$step})" \
			| tee $(BUILD)/formal/seq-mark_reach.result; \
	else \
		echo "FAIL formal-seq-mark_reach ($${seconds} s, sby status $$status, see $$log)" \
			| tee $(BUILD)/formal/seq-mark_reach.result; \
		exit 1; \
	fi

# SECDED CODEC
# The codec has no state, so each width is one k-induction proof of depth 1
# over every data word and inverted position, followed by its cover task.
FORMAL_PROOFS += secded-w64 secded-w32

# SIMULATION OF THE HARNESSES
# The concurrent versions of the properties run in Verilator under random
# stimulus that keeps the same requester rules.
FORMAL_SIMS := formal_glb_sim
$(eval $(call BZ_VL_TEST,formal_glb_sim,tb_bz_glb_formal,dv/formal/glb_sim.f,,-GGLB_BANKS=8))
FORMAL_SIMS += formal_noc_sim
$(eval $(call BZ_VL_TEST,formal_noc_sim,tb_bz_noc_formal,dv/formal/noc_sim.f,,-GARRAY_ROWS=2 -GARRAY_COLS=2))
FORMAL_SIMS += formal_dma_sim
$(eval $(call BZ_VL_TEST,formal_dma_sim,tb_bz_dma_formal,dv/formal/dma_sim.f,,))

# The harness simulations are listed above, so the target is defined here.
formal: $(addprefix formal-,$(FORMAL_PROOFS)) $(foreach t,$(FORMAL_SIMS),test-$(t))

# DELIBERATE FAULTS
# Each row of dv/formal/mutants.txt is applied to a copy of rtl/, and its
# proof must fail on it.
FORMAL_MUTANTS := $(shell grep -v '^\#' dv/formal/mutants.txt | cut -d'|' -f1)

formal-mutants: $(addprefix formal-mutant-,$(FORMAL_MUTANTS))
	@echo "formal-mutants: every fault caught"

formal-mutant-%: FORCE
	@dv/formal/mutant.sh $* $(BUILD)
