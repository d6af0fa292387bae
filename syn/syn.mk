SYN_WORK := $(abspath $(BUILD))/syn
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_CORES ?= 2
SYN_STA ?= sta
BZ_DESIGN ?= bz_top
BZ_SIZE ?= full

# HIERARCHY
# slang elaborates every instance into a module of its own, so a kept module
# would still be mapped once per instance. Each unit is therefore synthesized
# alone, and its parent reads it as a black box and is timed against the
# unit's timing model.
SYN_UNITS := bz_csr bz_cmd bz_dma bz_glb bz_feed bz_noc bz_seq bz_ppu bz_pe bz_arr
syn_blackboxes_bz_arr := bz_pe
syn_blackboxes_bz_top := bz_csr bz_cmd bz_dma bz_glb bz_feed bz_noc bz_arr bz_seq bz_ppu

# bz_arr, bz_dma and bz_ppu are over the cell limit, so some of their
# submodules are laid out first as blocks, and the unit's own layout places
# their abstracts as macros. bz_arr places 16 abstracts of one bz_pe layout
# and one abstract of one bz_noc_row layout per row, so the chain links
# between PEs and the event counters are laid out and timed with the blocks
# as they are. A row stage takes its row number from a port, so one layout
# serves every row. A block must come before its parent in the list.
#
# The read buffer of bz_dma stays in the parent with its 33 register-file
# macros, because a block routes no higher than M5 and nothing can cross a
# macro there except on M5. The load realigner has no macro and becomes a
# block, and the write engine, whose ports are nearly all ports of the unit,
# becomes the other one with its 12 queue macros.
PNR_UNITS ?= bz_csr bz_cmd bz_dma_rd_data bz_dma_wr bz_dma bz_glb bz_feed bz_noc \
	bz_pe bz_noc_row bz_arr bz_seq bz_ppu_lane bz_ppu_pool bz_ppu
PNR_MAX_CELLS := 40000
pnr_blocks_bz_arr := bz_noc_row bz_pe
pnr_blocks_bz_dma := bz_dma_rd_data bz_dma_wr
pnr_blocks_bz_ppu := bz_ppu_lane bz_ppu_pool
pnr_block_designs := $(pnr_blocks_bz_arr) $(pnr_blocks_bz_dma) $(pnr_blocks_bz_ppu)

# ORFS reads its settings from the environment, so the project's make flags
# must not reach it.
syn_orfs = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) --no-print-directory \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_WORK) \
	NUM_CORES=$(SYN_CORES) BZ_DESIGN=$(1) BZ_SIZE=$(2)
syn_results = $(SYN_WORK)/results/asap7/$(1)/$(2)
syn_reports = $(SYN_WORK)/reports/asap7/$(1)/$(2)
syn_logs = $(SYN_WORK)/logs/asap7/$(1)/$(2)
syn_model = $(call syn_results,$(1),$(BZ_SIZE))/$(1).lib

# Timing before placement needs no LEF, so OpenSTA runs it through the ORFS
# run target.
syn_sta = $(call syn_orfs,$(1),$(2)) OPENROAD_CMD="$(SYN_STA) -exit" \
	RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing

.PHONY: synth pnr syn-flow-check $(addprefix syn-,$(SYN_UNITS) bz_top)

syn-flow-check:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
		{ echo "FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }

# Yosys writes the parameters of a black box onto its instances, and the
# Verilog reader of OpenSTA refuses them, so timing reads a copy without them.
syn_strip_params = sed -E -e '/^  bz_[a-z0-9_]+ \#\($$/,/^  \) /{ s/ \#\($$//; /^    \./d; s/^  \) /  /; }'

# One design: ORFS decides whether the netlist is out of date, and the
# timing run against the models of the black boxes follows only when the
# netlist or one of those models is newer than the design's own model.
# bz_top has no parent, so its timing run writes no model.
define syn_design
$$(call syn_results,$(1),$$(BZ_SIZE))/1_2_yosys.v: FORCE | syn-flow-check
	$$(call syn_orfs,$(1),$$(BZ_SIZE)) SYNTH_BLACKBOXES="$(syn_blackboxes_$(1))" $$@

$$(call syn_results,$(1),$$(BZ_SIZE))/timing.log: $$(call syn_results,$(1),$$(BZ_SIZE))/1_2_yosys.v \
		$$(foreach b,$(syn_blackboxes_$(1)),$$(call syn_model,$$(b)))
	$$(syn_strip_params) $$< > $$(@D)/timing.v
	$$(call syn_sta,$(1),$$(BZ_SIZE)) BZ_NETLIST=$$(@D)/timing.v \
		BZ_TIMING_MODEL=$(if $(filter bz_top,$(1)),,$$(call syn_model,$(1))) \
		BZ_BLOCK_MODELS="$$(foreach b,$(syn_blackboxes_$(1)),$$(call syn_model,$$(b)))" run
	cp $$(call syn_logs,$(1),$$(BZ_SIZE))/synth_timing.log $$@

$$(call syn_model,$(1)): $$(call syn_results,$(1),$$(BZ_SIZE))/timing.log

syn-$(1): $$(call syn_results,$(1),$$(BZ_SIZE))/timing.log
endef
$(foreach d,$(SYN_UNITS) bz_top,$(eval $(call syn_design,$(d))))

# Synthesis runs are heavy, so they run one at a time even under make -j.
.NOTPARALLEL: synth $(addprefix syn-,$(SYN_UNITS) bz_top)

synth: syn-$(BZ_DESIGN)
	@syn/summary.sh $(SYN_WORK) $(BZ_SIZE) $(BZ_DESIGN) \
		$(if $(filter bz_top,$(BZ_DESIGN)),$(SYN_UNITS))

# A design is laid out only if it is under PNR_MAX_CELLS after synthesis. It
# passes when syn/signoff.tcl finds every net routed, no DRC violation and no
# negative slack at either corner. A block writes its abstract even when it
# fails, so that its parent can still be laid out and its own failure stays
# on the list.
pnr_variant = small$(if $(pnr_blocks_$(1)),_blocks)
pnr_orfs = $(call syn_orfs,$(1),small) BZ_BLOCKS="$(pnr_blocks_$(1))" \
	BZ_BLOCK=$(if $(filter $(1),$(pnr_block_designs)),1)
pnr_abstracts = $(foreach b,$(pnr_blocks_$(1)),$(call syn_results,$(b),small)/$(b).lef)

define pnr_design
	missing=""; \
	for lef in $(pnr_abstracts); do [[ -f $$lef ]] || missing="$$missing $$lef"; done; \
	if [[ -n $$missing ]]; then \
		echo "$(1): no block abstract$$missing"; \
		failed="$$failed $(1)"; \
	elif ! $(call pnr_orfs,$(1)) synth; then \
		failed="$$failed $(1)"; \
	elif cells=$$(awk '/ cells$$/ { print $$1; exit }' \
			$(SYN_WORK)/reports/asap7/$(1)/$(call pnr_variant,$(1))/synth_stat.txt); \
		(( $${cells:-$(PNR_MAX_CELLS)} >= $(PNR_MAX_CELLS) )); then \
		echo "$(1): $${cells:-no} cells, over the layout limit"; \
		failed="$$failed $(1)"; \
	elif ! $(call pnr_orfs,$(1)) finish; then \
		failed="$$failed $(1)"; \
	else \
		$(call pnr_orfs,$(1)) RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
			RUN_LOG_NAME_STEM=signoff run || failed="$$failed $(1)"; \
		$(if $(filter $(1),$(pnr_block_designs)),$(call pnr_orfs,$(1)) generate_abstract || \
			failed="$$failed $(1)";) \
	fi;
endef

pnr: syn-flow-check
	@failed=""; \
	$(foreach d,$(PNR_UNITS),$(call pnr_design,$(d))) \
	syn/pnr_summary.sh $(SYN_WORK) $(foreach d,$(PNR_UNITS),$(d):$(call pnr_variant,$(d))) || \
		failed="$$failed summary"; \
	if [[ -n "$$failed" ]]; then echo "pnr failed:$$failed"; exit 1; fi; \
	echo "pnr: every unit passed"

# BLOCKS BEFORE LAYOUT
# make synth-blocks BZ_DESIGN=<unit> runs the synthesis of make pnr for the
# blocks of a unit and for the unit with them as black boxes, and times each
# netlist at the slow corner before placement. The unit's own synth target
# reads the abstracts of its blocks, which only their layouts write, so the
# unit stops at its netlist and is timed against models written from the
# blocks' netlists. That netlist is read as it is, so a parameter left on a
# block instance stops the timing run as it would stop OpenROAD.
blocks_models = $(SYN_WORK)/block_models/$(BZ_DESIGN)
blocks_netlist = $(call syn_results,$(1),$(call pnr_variant,$(1)))/1_2_yosys.v
blocks_sta = $(call syn_sta,$(1),small) BZ_BLOCKS="$(pnr_blocks_$(1))" \
	BZ_BLOCK=$(if $(filter $(1),$(pnr_block_designs)),1) BZ_NETLIST=$(call blocks_netlist,$(1))
blocks_list = $(foreach b,$(pnr_blocks_$(BZ_DESIGN)),$(b):small) $(BZ_DESIGN):small_blocks

.PHONY: synth-blocks

synth-blocks: syn-flow-check
	@test -n "$(pnr_blocks_$(BZ_DESIGN))" || { echo "$(BZ_DESIGN) has no blocks"; exit 1; }
	mkdir -p $(blocks_models)
	$(foreach b,$(pnr_blocks_$(BZ_DESIGN)),$(call pnr_orfs,$(b)) synth && \
		$(call blocks_sta,$(b)) BZ_TIMING_MODEL=$(blocks_models)/$(b).lib run && ) true
	$(call pnr_orfs,$(BZ_DESIGN)) $(call blocks_netlist,$(BZ_DESIGN))
	$(call blocks_sta,$(BZ_DESIGN)) BZ_BLOCK_WC_LIBS= \
		BZ_BLOCK_MODELS="$(foreach b,$(pnr_blocks_$(BZ_DESIGN)),$(blocks_models)/$(b).lib)" run
	@status=0; \
	for entry in $(blocks_list); do \
		design=$${entry%%:*}; \
		variant=$${entry#*:}; \
		cells=$$(awk '/ cells$$/ { print $$1; exit }' \
			$(SYN_WORK)/reports/asap7/$$design/$$variant/synth_stat.txt); \
		slack=$$(awk '/^worst slack max/ { print $$4; exit }' \
			$(SYN_WORK)/logs/asap7/$$design/$$variant/synth_timing.log); \
		printf "%-16s %8s cells, worst slack %s ps\n" $$design "$${cells:?no cell count}" \
			"$${slack:?no slack}"; \
		(( cells < $(PNR_MAX_CELLS) )) || { echo "$$design: over the layout limit"; status=1; }; \
	done; \
	exit $$status

# CELLS BY MODULE
# make synth-modules runs the synthesis of one design with every module kept
# and prints the cells of each module instance. Kept modules are not
# optimized across their ports, so the total is above that of make synth.
SYN_MODULES_WORK := $(abspath $(BUILD))/syn-modules

.PHONY: synth-modules

synth-modules: syn-flow-check
	env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) --no-print-directory \
		-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_MODULES_WORK) \
		NUM_CORES=$(SYN_CORES) BZ_DESIGN=$(BZ_DESIGN) BZ_SIZE=$(BZ_SIZE) SYNTH_HIERARCHICAL=1 \
		$(SYN_MODULES_WORK)/results/asap7/$(BZ_DESIGN)/$(BZ_SIZE)/1_2_yosys.v
	@awk '/=== design hierarchy ===/ { on = 1; next } on && / wires$$/ { exit } \
		on && $$1 ~ /^[0-9]+$$/ && $$NF !~ /^bz_ram_/' \
		$(SYN_MODULES_WORK)/reports/asap7/$(BZ_DESIGN)/$(BZ_SIZE)/synth_stat.txt

include syn/gls.mk
