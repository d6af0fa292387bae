# SYNTHESIS AND LAYOUT
#
# Both targets run OpenROAD-flow-scripts at $(FLOW_HOME) with syn/config.mk.
#   make synth                                 full-size bz_top
#   make synth BZ_DESIGN=bz_glb BZ_SIZE=small  one unit
#   make pnr [PNR_UNITS="bz_csr bz_glb"]       reduced build, unit by unit

SYN_WORK := $(abspath $(BUILD))/syn
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_CORES ?= 3
SYN_STA ?= sta
BZ_DESIGN ?= bz_top
BZ_SIZE ?= full

# bz_arr is left out, because its 16 PEs are far over the cell limit, and its
# PE is laid out on its own.
PNR_UNITS ?= bz_csr bz_cmd bz_dma bz_glb bz_feed bz_noc bz_pe bz_seq bz_ppu
PNR_MAX_CELLS := 40000

# ORFS reads its settings from the environment, so the project's make flags
# must not reach it.
syn_orfs = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) --no-print-directory \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_WORK) \
	NUM_CORES=$(SYN_CORES) BZ_DESIGN=$(1) BZ_SIZE=$(2)
syn_results = $(SYN_WORK)/results/asap7/$(1)/$(2)
syn_reports = $(SYN_WORK)/reports/asap7/$(1)/$(2)
syn_logs = $(SYN_WORK)/logs/asap7/$(1)/$(2)

# Timing before placement needs no LEF, so OpenSTA runs it through the ORFS
# run target.
syn_sta = $(call syn_orfs,$(1),$(2)) OPENROAD_CMD="$(SYN_STA) -exit" \
	RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing

.PHONY: synth pnr syn-flow-check

syn-flow-check:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		{ echo "FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }

ifeq ($(BZ_DESIGN),bz_top)

# slang elaborates every instance into a module of its own, so keeping bz_pe
# as a module would still map 256 copies. The top is therefore read with
# bz_pe as a black box, and the PE is synthesized once on its own. The PE is
# timed alone and written out as a timing model, and the top is timed against
# that model. The two netlists together are the hierarchical netlist.
SYN_PE_NETLIST = $(call syn_results,bz_pe,$(BZ_SIZE))/1_2_yosys.v
SYN_PE_MODEL = $(call syn_results,bz_pe,$(BZ_SIZE))/bz_pe.lib
SYN_TOP_NETLIST = $(call syn_results,bz_top,$(BZ_SIZE))/1_2_yosys.v

synth: syn-flow-check
	$(call syn_orfs,bz_pe,$(BZ_SIZE)) $(SYN_PE_NETLIST)
	$(call syn_sta,bz_pe,$(BZ_SIZE)) BZ_TIMING_MODEL=$(SYN_PE_MODEL) \
		BZ_NETLIST=$(SYN_PE_NETLIST) run
	$(call syn_orfs,bz_top,$(BZ_SIZE)) SYNTH_BLACKBOXES=bz_pe $(SYN_TOP_NETLIST)
	cat $(SYN_TOP_NETLIST) $(SYN_PE_NETLIST) > $(SYN_WORK)/bz_top_$(BZ_SIZE).v
	$(call syn_sta,bz_top,$(BZ_SIZE)) BZ_BLOCK_MODELS=$(SYN_PE_MODEL) \
		BZ_NETLIST=$(SYN_TOP_NETLIST) run
	@grep -m1 -E " cells$$" $(call syn_reports,bz_pe,$(BZ_SIZE))/synth_stat.txt
	@grep -m1 -E " cells$$" $(call syn_reports,bz_top,$(BZ_SIZE))/synth_stat.txt
	@grep -m1 "^worst slack" $(call syn_logs,bz_pe,$(BZ_SIZE))/synth_timing.log
	@grep -m1 "^worst slack" $(call syn_logs,bz_top,$(BZ_SIZE))/synth_timing.log

else

synth: syn-flow-check
	$(call syn_orfs,$(BZ_DESIGN),$(BZ_SIZE)) \
		$(call syn_results,$(BZ_DESIGN),$(BZ_SIZE))/1_2_yosys.v
	$(call syn_sta,$(BZ_DESIGN),$(BZ_SIZE)) \
		BZ_NETLIST=$(call syn_results,$(BZ_DESIGN),$(BZ_SIZE))/1_2_yosys.v run
	@grep -m1 -E " cells$$" $(call syn_reports,$(BZ_DESIGN),$(BZ_SIZE))/synth_stat.txt
	@grep -m1 "^worst slack" $(call syn_logs,$(BZ_DESIGN),$(BZ_SIZE))/synth_timing.log

endif

# A unit is laid out only if it is under PNR_MAX_CELLS after synthesis. It
# passes when syn/signoff.tcl finds every net routed, no DRC violation and no
# negative slack at either corner.
pnr: syn-flow-check
	@failed=""; \
	for unit in $(PNR_UNITS); do \
		$(call syn_orfs,$$unit,small) synth || { failed="$$failed $$unit"; continue; }; \
		cells=$$(awk '/ cells$$/ { print $$1; exit }' \
			$(SYN_WORK)/reports/asap7/$$unit/small/synth_stat.txt); \
		if (( cells >= $(PNR_MAX_CELLS) )); then \
			echo "$$unit: $$cells cells, over the layout limit"; \
			failed="$$failed $$unit"; \
			continue; \
		fi; \
		$(call syn_orfs,$$unit,small) finish && \
		$(call syn_orfs,$$unit,small) RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
			RUN_LOG_NAME_STEM=signoff run || failed="$$failed $$unit"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "pnr failed:$$failed"; exit 1; fi; \
	echo "pnr: every unit passed"
