# GATE-LEVEL SIMULATION
# make gls runs outside CI, after make pnr. It simulates the final netlist of
# one laid-out unit of the reduced build in Icarus Verilog with the PDK's
# cell models, which start every flop unknown, against the unit's own
# testbench. A shell module under the unit's name stands in for it,
# instantiates the netlist, renamed, and checks its outputs for unknown bits
# with the checker that every shell shares (dv/lib/bz_gls_check.sv).
IVERILOG ?= iverilog
VVP ?= vvp
GLS_UNIT ?= bz_csr
GLS_NETLIST ?= $(call syn_results,$(GLS_UNIT),small)/6_final.v
GLS_WORK = $(abspath $(BUILD))/gls/$(GLS_UNIT)
GLS_TIMEOUT ?= 7200
GLS_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Testbench top, parameters, include folders, files after the packages and run
# arguments of each unit
GLS_TOP_bz_csr := tb_bz_csr
GLS_PARAMS_bz_csr := ARRAY_ROWS=4 ARRAY_COLS=4 GLB_BANKS=4 PPU_LANES=8
GLS_FILES_bz_csr := dv/csr/gls_bz_csr.sv dv/csr/tb_bz_csr.sv
GLS_ARGS_bz_csr := +seed=5

GLS_TOP_bz_pe := tb_bz_pe
GLS_INCS_bz_pe := dv/pe
GLS_FILES_bz_pe := rtl/ram/model/fakeregfile_64x64.sv dv/pe/gls_bz_pe.sv \
	dv/pe/bz_pe_tb_pkg.sv dv/pe/tb_bz_pe.sv
GLS_ARGS_bz_pe := +mode=random +passes=400 +row=5 +seed=2

GLS_TOP_bz_cmd := tb_bz_cmd
GLS_PARAMS_bz_cmd := ARRAY_ROWS=4 ARRAY_COLS=4 GLB_BANKS=4
GLS_FILES_bz_cmd := dv/cmd/gls_bz_cmd.sv dv/cmd/tb_bz_cmd.sv
GLS_ARGS_bz_cmd := +seed=9

# Flops that a shell forces to seeded values until their first write. The
# rule lists every bit of them found in the netlist for the shell to include.
GLS_HELD_bz_pe := u_mac.acc_r

.PHONY: gls

# Verdict of a run from the exit status in $status and the log: the bench's
# PASS line, the checker's count of edges with known outputs, and no FAIL or
# VVP ERROR line. Arguments are the label, the log and the bench.
gls_verdict = if (( status != 0 )) || grep -Eq 'FAIL|VVP ERROR' $(2) || \
		! grep -q '^PASS $(3)' $(2) || \
		! grep -Eq '^gate level: [1-9][0-9]* edges with known outputs after reset, 0 edges' \
			$(2); then \
		echo "$(1): FAIL (exit status $$status, see $(2))"; \
		exit 1; \
	fi; \
	echo "$(1): PASS"

# The cell models name no timescale, so one is given ahead of every file. vvp
# reports some run-time errors and carries on, so they fail the run as well.
gls: syn-flow-check
	@test -n "$(GLS_TOP_$(GLS_UNIT))" || { echo "gls: no testbench for $(GLS_UNIT)"; exit 1; }
	@test -f $(GLS_NETLIST) || { echo "gls: $(GLS_NETLIST) is missing, run make pnr"; exit 1; }
	@mkdir -p $(GLS_WORK)
	sed -E -e 's/^module $(GLS_UNIT)( |\()/module $(GLS_UNIT)_netlist\1/' $(GLS_NETLIST) > $(GLS_WORK)/netlist.v
	@grep -Eq '^module $(GLS_UNIT)_netlist( |\()' $(GLS_WORK)/netlist.v || \
		{ echo "gls: no module $(GLS_UNIT) in $(GLS_NETLIST)"; exit 1; }
	echo '`timescale 1ns/1ps' > $(GLS_WORK)/timescale.v
	rm -f $(GLS_WORK)/gls_hold.svh $(GLS_WORK)/gls_release.svh
	touch $(GLS_WORK)/gls_hold.svh $(GLS_WORK)/gls_release.svh
	$(if $(GLS_HELD_$(GLS_UNIT)),grep -oE '\\$(subst .,\.,$(GLS_HELD_$(GLS_UNIT)))\[[0-9]+\]' \
		$(GLS_WORK)/netlist.v | sort -u | \
		awk '{ print "force u_netlist." $$0 " = held_start[" NR - 1 "];" > "$(GLS_WORK)/gls_hold.svh"; \
		print "release u_netlist." $$0 " ;" > "$(GLS_WORK)/gls_release.svh" }'; \
		test -s $(GLS_WORK)/gls_hold.svh || \
		{ echo "gls: no flop $(GLS_HELD_$(GLS_UNIT)) in the netlist"; exit 1; })
	$(IVERILOG) -g2012 -o $(GLS_WORK)/sim -s $(GLS_TOP_$(GLS_UNIT)) -Idv/lib -Irtl/pkg -I$(GLS_WORK) \
		$(foreach d,$(GLS_INCS_$(GLS_UNIT)),-I$(d)) \
		$(foreach p,$(GLS_PARAMS_$(GLS_UNIT)),-P$(GLS_TOP_$(GLS_UNIT)).$(p)) $(GLS_WORK)/timescale.v \
		$$(cat rtl/pkg/pkg.f) $(GLS_WORK)/netlist.v $(GLS_CELLS) dv/lib/bz_gls_check.sv \
		$(GLS_FILES_$(GLS_UNIT)) \
		> $(GLS_WORK)/compile.log 2>&1 || { cat $(GLS_WORK)/compile.log; exit 1; }
	@status=0; \
	timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_WORK)/sim $(GLS_ARGS_$(GLS_UNIT)) \
		> $(GLS_WORK)/sim.log 2>&1 || status=$$?; \
	grep -E '^(PASS|FAIL)|^gate level' $(GLS_WORK)/sim.log || true; \
	$(call gls_verdict,gls $(GLS_UNIT),$(GLS_WORK)/sim.log,$(GLS_TOP_$(GLS_UNIT)))

# TOP LEVEL
# make gls-top runs outside CI, after make synth BZ_SIZE=small. It takes the
# netlists of that run, bz_top and bz_arr with their black boxes and each unit
# alone, strips the parameters of the black-box instances and renames the top
# for its shell (dv/top/gls_bz_top.sv). The macros run on their models in
# rtl/ram/model.
#
# gls-top-sim runs one top-level test of tb_bz_top on it in Verilator, which
# starts every flop at a random value, as make test does. gls-top-reset starts
# every flop at X in Icarus Verilog and checks that the control outputs are
# known after reset (dv/top/gls_tb_bz_top.sv).
GLS_TOP_WORK = $(abspath $(BUILD))/gls/bz_top
GLS_TOP_DESIGNS := bz_top $(SYN_UNITS)
GLS_TOP_NETLISTS = $(foreach d,$(GLS_TOP_DESIGNS),$(GLS_TOP_WORK)/netlist/$(d).v)
GLS_TOP_RAMS := rtl/ram/model/fakeram7_256x256.sv rtl/ram/model/fakeregfile_64x64.sv
GLS_TOP_TEST ?= top_smoke
GLS_TOP_ARGS ?= +watchdog=400000 +seed=1 +verilator+seed+1
GLS_TOP_TIMEOUT ?= 14400

# Flattened into one model, the netlist was still being elaborated by
# Verilator after 20 minutes at 5 GB, and a unit alone takes about 20 kB per
# cell. Each unit is therefore built alone as a library, bz_pe once for its
# 16 instances, and the testbench build links them. Verilator's own
# hierarchical mode does the same, but it hands the testbench package, whose
# tasks wait, to every unit, and refuses a library with timing controls.
GLS_TOP_LIBS := bz_pe $(filter-out bz_pe,$(SYN_UNITS))
GLS_TOP_LINK := $(filter-out bz_pe,$(SYN_UNITS)) bz_pe
gls_top_lib = $(GLS_TOP_WORK)/lib/$(1)
gls_top_rename = sed -E -e 's/^module bz_top\(/module bz_top_netlist(/'

# Verilator takes the PDK's models of the combinational cells and its own
# model of the one flop that synthesis uses (dv/top/gls_dff.v), because it
# runs the flop of the PDK with blocking assignments and flops in series
# raced. A netlist with another flop fails to build.
GLS_TOP_VL_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GLS_CELLS)) $(CURDIR)/dv/top/gls_dff.v

# The netlist and the cell models are not linted, and Verilator ignores the
# timing of the cells. The wrapper of a library passes every input to every
# output in one call, so a ready that returns as a valid looks like a loop
# (UNOPTFLAT), which Verilator settles by evaluating again.
GLS_TOP_VL_COMMON = --timescale 1ns/1ps -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-UNOPTFLAT \
	-j $(VL_JOBS) --x-initial unique --x-assign unique
GLS_TOP_VL_FLAGS = --binary --timing --assert $(VL_WAIVERS) -Idv/lib $(GLS_TOP_VL_COMMON)

.PHONY: gls-top gls-top-netlist gls-top-sim gls-top-reset

gls-top: gls-top-sim gls-top-reset

gls-top-netlist: syn-flow-check
	@for design in $(GLS_TOP_DESIGNS); do \
		netlist=$(call syn_results,$$design,small)/1_2_yosys.v; \
		test -f $$netlist || { echo "gls-top: $$netlist is missing, run make synth BZ_SIZE=small"; exit 1; }; \
	done
	@mkdir -p $(GLS_TOP_WORK)/netlist
	$(foreach d,$(GLS_TOP_DESIGNS),$(syn_strip_params) $(call syn_results,$(d),small)/1_2_yosys.v | \
		$(gls_top_rename) > $(GLS_TOP_WORK)/netlist/$(d).v;)
	cat $(GLS_TOP_NETLISTS) > $(GLS_TOP_WORK)/netlist.v
	@modules=$$(grep -cE '^module ' $(GLS_TOP_WORK)/netlist.v); \
	if (( modules != $(words $(GLS_TOP_DESIGNS)) )) || grep -q '^  bz_[a-z0-9_]* #' $(GLS_TOP_WORK)/netlist.v || \
		! grep -q '^module bz_top_netlist(' $(GLS_TOP_WORK)/netlist.v; then \
		echo "gls-top: $(GLS_TOP_WORK)/netlist.v is not one module per design without parameters"; \
		exit 1; \
	fi
	@awk 'function total(name, kind,   sum, child) { sum = count[name, kind]; \
			for (child in units) if ((name, child) in inst) sum += inst[name, child] * total(child, kind); \
			return sum } \
		/^module / { module = $$2; sub(/\(.*/, "", module) } \
		$$1 ~ /_ASAP7_75t_R$$/ { count[module, "cells"]++; if ($$1 ~ /^DFF/) count[module, "flops"]++ } \
		$$1 ~ /^fake/ { count[module, "macros"]++ } \
		$$1 ~ /^bz_/ { inst[module, $$1]++; units[$$1] = 1 } \
		END { printf "gls-top: %d cells, %d of them flops, and %d macros\n", total("bz_top_netlist", "cells"), \
			total("bz_top_netlist", "flops"), total("bz_top_netlist", "macros") }' $(GLS_TOP_WORK)/netlist.v

# A unit's library takes the wrappers of its black boxes, which are libraries
# built before it, and the linker takes bz_pe after bz_arr, which calls it.
gls-top-sim: gls-top-netlist
	@mkdir -p $(GLS_TOP_WORK)/lib $(GLS_TOP_WORK)/$(GLS_TOP_TEST)
	@rm -f $(GLS_TOP_WORK)/$(GLS_TOP_TEST)/sim
	@start=$$SECONDS; \
	$(foreach u,$(GLS_TOP_LIBS),echo "gls-top-sim: library $(u)"; \
		$(VERILATOR) --cc --build --lib-create $(u) $(GLS_TOP_VL_COMMON) --top-module $(u) \
			-Mdir $(call gls_top_lib,$(u)) $(GLS_TOP_WORK)/netlist/$(u).v $(GLS_TOP_VL_CELLS) $(GLS_TOP_RAMS) \
			$(foreach b,$(syn_blackboxes_$(u)),$(call gls_top_lib,$(b))/$(b).sv) \
			> $(call gls_top_lib,$(u)).log 2>&1 || \
			{ tail -20 $(call gls_top_lib,$(u)).log; echo "gls-top-sim: build of $(u) failed"; exit 1; };) \
	echo "gls-top-sim: testbench"; \
	$(VERILATOR) $(GLS_TOP_VL_FLAGS) -f dv/top/gls_top.f $(GLS_TOP_WORK)/netlist/bz_top.v \
		$(foreach u,$(GLS_TOP_LINK),$(call gls_top_lib,$(u))/$(u).sv $(call gls_top_lib,$(u))/lib$(u).a) \
		--top-module tb_bz_top $(TOP_SMALL_FLAGS) -Mdir $(GLS_TOP_WORK)/vl -o sim \
		$(CURDIR)/dv/model/bz_model.c -CFLAGS "-I$(CURDIR)/dv/model" > $(GLS_TOP_WORK)/build.log 2>&1 || \
		{ tail -20 $(GLS_TOP_WORK)/build.log; echo "gls-top-sim: build of the testbench failed"; exit 1; }; \
	echo "gls-top-sim: build took $$((SECONDS - start)) s"
	@ln -s $(GLS_TOP_WORK)/vl/sim $(GLS_TOP_WORK)/$(GLS_TOP_TEST)/sim
	@start=$$SECONDS; \
	scripts/run_test.sh $(GLS_TOP_TEST) $(GLS_TOP_WORK) $(GLS_TOP_TIMEOUT) +test=$(GLS_TOP_TEST) \
		$(GLS_TOP_ARGS) $(VL_RUN_ARGS); \
	echo "gls-top-sim: run took $$((SECONDS - start)) s"
	@cat $(GLS_TOP_WORK)/$(GLS_TOP_TEST).result
	@grep -q '^PASS' $(GLS_TOP_WORK)/$(GLS_TOP_TEST).result

gls-top-reset: gls-top-netlist
	echo '`timescale 1ns/1ps' > $(GLS_TOP_WORK)/timescale.v
	@start=$$SECONDS; \
	$(IVERILOG) -g2012 -o $(GLS_TOP_WORK)/reset_sim -s gls_tb_bz_top -Idv/lib -Irtl/pkg \
		$(GLS_TOP_WORK)/timescale.v $$(cat rtl/pkg/pkg.f) $(GLS_TOP_WORK)/netlist.v $(GLS_CELLS) \
		$(GLS_TOP_RAMS) dv/lib/bz_gls_check.sv \
		dv/top/gls_bz_top.sv dv/top/gls_tb_bz_top.sv \
		> $(GLS_TOP_WORK)/reset_compile.log 2>&1 || { cat $(GLS_TOP_WORK)/reset_compile.log; exit 1; }; \
	echo "gls-top-reset: compile took $$((SECONDS - start)) s"
	@status=0; start=$$SECONDS; \
	timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_TOP_WORK)/reset_sim > $(GLS_TOP_WORK)/reset.log 2>&1 || status=$$?; \
	echo "gls-top-reset: run took $$((SECONDS - start)) s"; \
	grep -E '^(PASS|FAIL|read )|^gate level|edges after reset' $(GLS_TOP_WORK)/reset.log || true; \
	$(call gls_verdict,gls-top-reset,$(GLS_TOP_WORK)/reset.log,gls_tb_bz_top)
