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
	if (( status != 0 )) || grep -Eq 'FAIL|VVP ERROR' $(GLS_WORK)/sim.log || \
		! grep -q '^PASS $(GLS_TOP_$(GLS_UNIT))' $(GLS_WORK)/sim.log || \
		! grep -Eq '^gate level: [1-9][0-9]* edges with known outputs after reset, 0 edges' \
			$(GLS_WORK)/sim.log; then \
		echo "gls $(GLS_UNIT): FAIL (exit status $$status, see $(GLS_WORK)/sim.log)"; \
		exit 1; \
	fi; \
	echo "gls $(GLS_UNIT): PASS"
