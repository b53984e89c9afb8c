# Layout settings of every unit for the stock flow on IHP SG13G2

# PNR_UNIT, PNR_NETLIST and PNR_ROOT come from the make command line.
ifndef PNR_UNIT
$(error PNR_UNIT names the unit to lay out)
endif

pnr_here := $(PNR_ROOT)/pnr
pnr_sram := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
pnr_macro := RM_IHPSG13_2P_256x32_c2_bm_bist

# A part cut out of a larger unit keeps that unit's module name.
export DESIGN_NAME = $(or $(PNR_TOP),$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/pgo.sdc

# Corners and margins
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

# Floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON ?= 0.15

# Fill cells only, because the decap cells break rule M1.b in the sign-off DRC
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Steps added to the flow
# The floorplan's repair times data pins only, because the reset net is a
# single unbuffered net until placement buffers it.
export PRE_FLOORPLAN_TCL = $(pnr_here)/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(pnr_here)/floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(pnr_here)/signoff.tcl

# The port delays move to the unit's reference register once the clock tree
# is built, so the repair that follows the tree runs after that move. The
# reference is taken again on the global routes.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(pnr_here)/cts_post.tcl
export POST_GLOBAL_ROUTE_TCL = $(pnr_here)/grt_post.tcl

# Unit sizes
# Small units keep the default utilization. The TLBs and walkers are mostly
# flops in wide compare trees and get more room to route.
ifneq ($(filter pgo_itlb pgo_dtlb pgo_ptw pgo_ptw_walker pgo_pwc pgo_ptw_rest pgo_own pgo_l2_super,$(PNR_UNIT)),)
export CORE_UTILIZATION = 40
endif

# The rest of the walkers' unit meets the walkers and the walk caches on
# about 5,300 pins, more than the edge of a die sized for its cells holds.
ifeq ($(PNR_UNIT),pgo_ptw_rest)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1400 1400
export CORE_AREA = 20 20 1380 1380
endif

# Parts of the L2 with wide ports
# The rest of the L2 is little more than the buffers of about 5,800 pins
# that pass between the other three parts, so its pins take every track
# and its die is sized for them. The answer stage has about 2,000 pins
# beside the miss queue.
ifeq ($(PNR_UNIT),pgo_l2tlb_rest)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1200 1200
export CORE_AREA = 20 20 1180 1180
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(PNR_UNIT),pgo_l2_answer)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1000 1000
export CORE_AREA = 20 20 980 980
endif

# L2 TLB, or its SRAM side alone, with the SRAM macros
# Eighteen 256x32 dual-port macros in two columns of nine, with the logic
# between the columns and in the channels. Each macro has all of its pins on
# its bottom edge, so every row keeps a channel below it.
ifneq ($(filter pgo_l2tlb pgo_l2_sram,$(PNR_UNIT)),)
export CORE_UTILIZATION =
ifeq ($(PNR_UNIT),pgo_l2tlb)
export DIE_AREA = 0 0 3100 3100
export CORE_AREA = 40 40 3060 3060
else
# On a 2200 um die the array's read multiplexers left half of it short of
# routing tracks in global routing, so the SRAM side gets the whole L2's die
# and spreads its cells evenly.
export DIE_AREA = 0 0 3000 3000
export CORE_AREA = 40 40 2960 2960
export PLACE_DENSITY_LB_ADDON = 0.05
endif
# The SRAM side's tree reaches 17,500 registers across the die, 1.1 to 2.1 ns
# deep at the slow corner. The tree may skew a register by up to a tenth of
# the period where a data path gains.
# Its repair also aims a fifth under the capacitance and slew limits, because
# routing adds wire to the macros' read data that placement leaves out.
ifeq ($(PNR_UNIT),pgo_l2_sram)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -useful_skew 10%
export CAP_MARGIN = 20
export SLEW_MARGIN = 20
endif
export MACRO_PLACE_HALO = 8 8
export MACRO_PLACEMENT_TCL = $(pnr_here)/l2tlb_macros.tcl
export PDN_TCL = $(pnr_here)/pdn.tcl
export ADDITIONAL_LEFS = $(pnr_sram)/lef/$(pnr_macro).lef
export ADDITIONAL_SLOW_LIBS = $(pnr_sram)/lib/$(pnr_macro)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(pnr_sram)/lib/$(pnr_macro)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(pnr_sram)/lib/$(pnr_macro)_typ_1p20V_25C.lib
export ADDITIONAL_GDS = $(pnr_sram)/gds/$(pnr_macro).gds
endif
