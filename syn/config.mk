export PLATFORM = asap7

BZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BZ_DESIGN ?= bz_top
BZ_SIZE ?= full

# SIZES
BZ_PARAMS_full = ARRAY_ROWS 16 ARRAY_COLS 16 GLB_BANKS 32 PPU_LANES 32
BZ_PARAMS_small = ARRAY_ROWS 4 ARRAY_COLS 4 GLB_BANKS 4 PPU_LANES 8

# DESIGN
export DESIGN_NAME = $(BZ_DESIGN)
export DESIGN_NICKNAME = $(BZ_DESIGN)
export FLOW_VARIANT = $(BZ_SIZE)$(if $(BZ_BLOCKS),_blocks)

# Every top gets all four parameters. slang ignores the ones a unit does not
# declare, so one list serves the units and bz_top alike.
export VERILOG_TOP_PARAMS = $(BZ_PARAMS_$(BZ_SIZE))

# A design reads the packages, the library, the RAM wrappers and its own
# folders, so an edit in another unit leaves its netlist up to date. The
# macro models under rtl/ram/model are left out, because synthesis takes the
# macros as black boxes from their Liberty views.
BZ_FOLDERS_bz_arr = arr noc pe
BZ_FOLDERS_bz_noc_row = noc
BZ_FOLDERS_bz_ppu_lane = ppu
BZ_FOLDERS_bz_ppu_pool = ppu
BZ_FOLDERS_bz_dma_rd_data = dma
BZ_FOLDERS_bz_dma_wr = dma
BZ_FOLDERS_bz_top = *
BZ_FOLDERS = lib ram $(or $(BZ_FOLDERS_$(BZ_DESIGN)),$(patsubst bz_%,%,$(BZ_DESIGN)))
BZ_PACKAGES := $(addprefix $(BZ_ROOT)/,$(shell cat $(BZ_ROOT)/rtl/pkg/pkg.f))
export VERILOG_FILES = $(BZ_PACKAGES) $(filter-out $(BZ_ROOT)/rtl/pkg/%, \
  $(sort $(foreach folder,$(BZ_FOLDERS),$(wildcard $(BZ_ROOT)/rtl/$(folder)/*.sv))))
export VERILOG_INCLUDE_DIRS = $(BZ_ROOT)/rtl/pkg
export SDC_FILE = $(BZ_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
BZ_MACRO_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# BLOCKS
# make pnr sets BZ_BLOCK for a design that is laid out as a block of a
# parent, and BZ_BLOCKS for a parent, which places the abstracts of those
# blocks (LEF and one timing model per corner) as macros. A parent is
# synthesized into a variant of its own, so that its netlist with black boxes
# never replaces the flat one of make synth.
BZ_BLOCK_RESULTS = $(foreach block,$(BZ_BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(block)/$(BZ_SIZE)/$(block))
BZ_BLOCK_WC_LIBS = $(addsuffix _WC.lib,$(BZ_BLOCK_RESULTS))
BZ_BLOCK_BC_LIBS = $(addsuffix _BC.lib,$(BZ_BLOCK_RESULTS))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(BZ_BLOCK_RESULTS))
export ADDITIONAL_GDS += $(foreach block,$(BZ_BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(block)/$(BZ_SIZE)/6_final.gds)
export ADDITIONAL_LIBS = $(BZ_MACRO_LIBS)

# Synthesis takes the blocks as black boxes from the RTL and not from their
# timing models, because slang puts every parameter of a block, local ones
# too, on its instances, and those do not exist on a Liberty cell.
# syn/blocks.tcl then removes them, since the netlist reader of OpenROAD
# refuses parameters on an instance.
ifneq ($(BZ_BLOCKS),)
export SYNTH_BLACKBOXES = $(BZ_BLOCKS)
export SYNTH_CANONICALIZE_TCL = $(BZ_ROOT)/syn/blocks.tcl
endif

# A block ends its power grid on M5 and routes no higher, so the parent
# can run its M6 stripes and its own wires over it.
#
# Under that ceiling the M4 pins of two register-file macros that face each
# other across their halos can only leave through the channel between them,
# and global routing of bz_ppu_pool ended there with an overflow of 107
# (GRT-0116). A block's global route may therefore end congested, and the
# detailed router, whose DRC count is part of the sign-off, has to resolve it.
# The incremental route after the repair of the design does not take this
# option, so bz_ppu_pool stopped there too (GRT-0232), and the two blocks
# with macros take a wider halo below instead.
ifneq ($(BZ_BLOCK),)
export PDN_TCL = $(BZ_ROOT)/syn/pdn.tcl
export MAX_ROUTING_LAYER = M5
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 \
  -allow_congestion -verbose
endif
ifneq ($(BZ_BLOCKS),)
export PDN_TCL = $(BZ_ROOT)/syn/pdn.tcl
endif

# The write engine of bz_dma is a block with 12 register-file macros, whose
# pins all sit on one vertical edge. Under the M5 ceiling the wires of two
# facing pin edges can only run down the channel between them, and 4 um
# holds about 145 tracks for some 210 wires. This block therefore keeps 6 um
# free at the sides of each macro.
#
# The pooling block gets the same 6 um for its six column-queue macros. With
# 2 um the macro placer set two of them 4 um apart, the pin edge of one
# facing the back of the other, and the global route overflowed in that
# channel. Neither block needs a congested route to pass, so both fail at
# the first route that overflows. The 33 read-buffer macros of the bz_dma
# parent have the same pin edge and get the same halo.
ifneq ($(filter $(BZ_DESIGN),bz_dma_wr bz_ppu_pool bz_dma),)
export MACRO_PLACE_HALO = 6 2
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose
endif

# The parent reaches the pins of a PE abstract on M4 and M5 beside the
# block, since the block's own wires and grid fill those layers over it.
# With the default halo of 2 um the global route of bz_arr overflowed by
# 22,846 around the PEs at 14% use overall, so the PEs keep 10 um free on
# every side, and so do the row-stage abstracts.
ifeq ($(BZ_DESIGN)$(if $(BZ_BLOCKS),_blocks),bz_arr_blocks)
export MACRO_PLACE_HALO = 10 10
endif

# The write data of the GLB banks and of the PE's weight memory reach the
# macros' inputs with little more than their hold time. The flow repairs hold
# only before detailed routing, and with no margin the final parasitics left
# -5.9 ps (bz_glb) and -2.9 ps (bz_pe) at the fast corner, so these designs
# repair hold with 10 ps to spare. With 20 ps clock tree synthesis of bz_glb
# ran out of buffers (RSZ-0060).
ifneq ($(filter $(BZ_DESIGN),bz_glb bz_pe),)
export HOLD_SLACK_MARGIN = 10
endif

# The floorplan gives every load of a constant its own tie cell. In bz_feed
# 2,212 of the 2,726 loads are inputs of the 28 register-file macros, among
# them the 64 write-mask pins of each. The halos beside those pins are closed
# to standard cells, so tie cells piled up in a single free cell row between
# two rows of macros, and legalization failed on 38 of them in placement and
# on 42 in clock tree synthesis. bz_feed therefore keeps the one tie-high and
# one tie-low cell of synthesis.
ifeq ($(BZ_DESIGN),bz_feed)
export SKIP_REPAIR_TIE_FANOUT = 1
endif

# By default clock tree synthesis clustered the clock pins of the 16 PE
# abstracts of bz_arr in groups of up to four within 192 um, and a trial
# tree reached them after 559 to 1,314 ps. In pairs within 50 um the spread
# was 591 to 943 ps.
ifeq ($(BZ_DESIGN)$(if $(BZ_BLOCKS),_blocks),bz_arr_blocks)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_max_diameter 50 -macro_clustering_size 2
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(BZ_MACRO_LIBS) $(BZ_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(BZ_MACRO_LIBS) $(BZ_BLOCK_BC_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# A parent holds little logic beside the abstracts of its blocks, so at 40%
# its die is mostly empty and its clock tree long: bz_arr came to 619 um a
# side for 16 PEs of 96 um. Parents are packed to 60%, and their clock port
# is fixed at the middle of the bottom edge (syn/io_clock.tcl). The macro
# placer keeps their macros BZ_MACRO_FENCE um inside the core
# (syn/macro_fence.tcl), because in the first layouts it set macros against
# the top edge of the core, the hold buffers of the input ports there had no
# free row within reach, and clock tree synthesis stopped when it could not
# legalize them (DPL-0036).
# bz_dma is packed to 45% instead, because at 60% its global route
# overflowed on M6 and M7, the only layers that cross its blocks and the
# read-buffer macros. bz_arr is packed to 45% as well, because at 60% its
# PEs with their 10 um halos took 91% of the core and the macro placer
# found no solution (MPL-0040).
ifneq ($(BZ_BLOCKS),)
export CORE_UTILIZATION = $(if $(filter bz_dma bz_arr,$(BZ_DESIGN)),45,60)
export IO_CONSTRAINTS = $(BZ_ROOT)/syn/io_clock.tcl
export BZ_MACRO_FENCE = 10
export MACRO_PLACEMENT_TCL = $(BZ_ROOT)/syn/macro_fence.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BZ_ROOT)/syn/grt_window.tcl
endif

# Cells that global placement leaves inside the halos of a row of macros,
# such as the port buffers behind the bottom macros of bz_feed, can be further
# from a free site than the default window of about 27 um, so the window of
# detailed placement is widened to 100 um. The legalization inside clock tree
# synthesis keeps the default window.
# The flow keeps DETAIL_PLACEMENT_ARGS for placement only, so the window is
# also given as BZ_PLACEMENT_WINDOW for the legalization after global
# routing of a parent (syn/grt_window.tcl).
export BZ_PLACEMENT_WINDOW = 100 100
export DETAIL_PLACEMENT_ARGS = -max_displacement {$(BZ_PLACEMENT_WINDOW)}

export NUM_CORES ?= $(shell nproc)

# ABC can hang when TMPDIR is a long path, so its scratch files go to /tmp.
export TMPDIR = /tmp
