# OpenROAD flow configuration for ptr_top and its units on ASAP7
export PLATFORM = asap7

# Lay out one unit by setting DESIGN_NAME, for example DESIGN_NAME=ptr_chk
export DESIGN_NAME ?= ptr_top
export DESIGN_NICKNAME = ptr

export PTR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PTR_ROOT)/,$(filter rtl/%.v,$(shell cat $(PTR_ROOT)/rtl/ptr.f)))
export VERILOG_INCLUDE_DIRS = $(PTR_ROOT)/rtl
export SDC_FILE = $(PTR_ROOT)/syn/constraint.sdc

# Reduced sizes are passed here, for example
# VERILOG_TOP_PARAMS = NUM_SESSIONS 64 NUM_INSTRUMENTS 1024 NUM_ORDERS 4096
# (give only the parameters that DESIGN_NAME declares)
export VERILOG_TOP_PARAMS ?=

# SRAM macros behind ptr_ram and the register file behind ptr_regfile
PTR_MACROS = fakeram7_64x21 fakeram7_256x32 fakeram7_2048x39 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PTR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PTR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Front end and adders
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Power grid with straps over every macro
export PDN_TCL = $(PTR_ROOT)/syn/pdn.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.5
export MACRO_PLACE_HALO = 2 2

# End the rows 2.3 um above and below a macro, clear of the 2 um halo in
# which the platform's grid cuts its M5 stripes. With rows ending at 2 um,
# the top row under a row of macros on ptr_ord had its VDD rail 0.07 um
# from the stripe ends, pdngen dropped every M2 to M5 via on it (PDN-0195),
# and check_power_grid failed on that row.
export MACRO_ROWS_HALO_Y = 2.3

# Space the 46 table macros of ptr_ref 10 um apart and keep standard cells
# out of only 1 um around each, so that rows remain between the macros. Packed
# macros pushed the clock tree's leaf buffers up to 128 um away after the tree
# was balanced, and the macro clocks arrived up to 500 ps after the flops that
# write them.
ifeq ($(DESIGN_NAME),ptr_ref)
export MACRO_PLACE_HALO = 10 10
export MACRO_BLOCKAGE_HALO = 1
endif

# Join the M1 and M2 rails of the three largest units by a cut every
# 0.216 um rather than every 0.036 um. The detailed router holds each of up
# to 1,024 routed regions of a pass until the last is done, with a checker
# that keeps every shape of the region, and the rail cuts were most of them.
# With cuts at the minimum pitch the router of ptr_ref passed 24 GB in its
# first pass and was stopped by the memory limit.
ifneq ($(filter $(DESIGN_NAME),ptr_ref ptr_exp ptr_ord),)
export PTR_RAIL_CUT_PITCH = 0.216
endif

# Space the 52 macros of ptr_ord 5 um apart, as those of ptr_exp, in a core
# 45% used. At 25% the core was 854 um square, and after placement the
# worst setup slack was -1,490 ps, mostly in wires between macros and to the
# ports. At 45% (a core 637 um square) it was -702 ps.
ifeq ($(DESIGN_NAME),ptr_ord)
export MACRO_PLACE_HALO = 5 5
export MACRO_BLOCKAGE_HALO = 1
export CORE_UTILIZATION = 45
endif

# Place the pins of ptr_ctl on every fourth track of M4 to M7. With the
# platform's settings its 2,770 pin bits, most of them host response buses,
# took every second M4 and M5 track along the left and bottom edges, and its
# detailed routing stopped with several times the violations of other units.
ifeq ($(DESIGN_NAME),ptr_ctl)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks

# Spread ptr_ctl over the whole core. At a density of 0.5 its read-select
# cells packed up to 1,550 signal pins into a 10 um square against 1,270 on
# ptr_chk, global placement could not reach its routability target, and the
# cells filled only two thirds of the core. A density of 0.4 brings the pins
# per area down to that of ptr_chk and still leaves 15% of the core spare.
export PLACE_DENSITY = 0.40
endif

# Build the clock tree of ptr_exp without dummy loads. Its first layout
# stopped in clock tree synthesis because detailed placement found no site
# within reach for one dummy load (clkload0, DPL-0036). Its 87 macros are
# spaced 10 um apart with a 1 um blockage, as those of ptr_ref: packed, they
# left no rows between them, and its second layout inserted 5,929 hold
# buffers for 4,022 endpoints in clock tree synthesis, of which 82 found no
# site (DPL-0036). A 10 um halo, as on ptr_ref, leaves the macro placer too
# little room for the cells in this core (MPL-0065).
#
# Place the pins of ptr_exp on its left edge only, in a core 35% used. Its
# logic takes a fifth of the core between the macros, and with pins on every
# edge the flops of the fault output were placed at far corners, where their
# clock came 430 ps after the flops near the tree's balance point and the
# output missed its budget by 170 ps after clock tree synthesis.
ifeq ($(DESIGN_NAME),ptr_exp)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
export MACRO_PLACE_HALO = 5 5
export MACRO_BLOCKAGE_HALO = 1
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* -exclude right:*
export CORE_UTILIZATION = 35

# Repair setup with 50 ps and hold with 20 ps to spare. With a 20 ps setup
# margin the position-table address path from the increase inputs had
# +17.9 ps after global routing and -12.1 ps after detailed routing, and with
# the 10 ps hold margin of the other units one flop-to-flop path of the
# position pipeline ended at -0.1 ps at BC.
export SETUP_SLACK_MARGIN = 50
export HOLD_SLACK_MARGIN = 20
endif

# Units kept as modules when PTR_KEEP_UNITS is 1, so that the statistics
# count cells per unit. The front end names each module after its instance.
ifeq ($(PTR_KEEP_UNITS),1)
export SYNTH_KEEP_MODULES = $(foreach unit,ingress ref chk exp ord fb ctl egress,ptr_$(unit)$$ptr_top.u_$(unit))
endif

# Modules kept by name from a file, one a line. The names hold '$', so they
# are read into a simply expanded variable, which make never expands again.
ifneq ($(PTR_KEEP_MODULES_FILE),)
export SYNTH_KEEP_MODULES := $(shell cat $(PTR_KEEP_MODULES_FILE))
endif

# Repair hold with 10 ps to spare, because detailed routing moves the
# slack at the macro data pins by several picoseconds after repair (a 5 ps
# margin left -0.8 ps at BC on a routed unit). With 15 ps, repair in clock
# tree synthesis reached the resizer's buffer limit on ptr_ingress, whose
# tightest flop allows only about 13 ps before setup suffers.
export HOLD_SLACK_MARGIN ?= 10

# Raise the buffer limit of hold repair in clock tree synthesis
export PRE_CTS_TCL = $(PTR_ROOT)/syn/repair_limit.tcl

# Repair hold after global routing with the guard bands of constraint.sdc at
# the macro clock pins and the outputs, and write the constraints without them
export PRE_GLOBAL_ROUTE_TCL = $(PTR_ROOT)/syn/grt_guard.tcl
export POST_GLOBAL_ROUTE_TCL = $(PTR_ROOT)/syn/grt_guard.tcl

# Report slack per corner after the final extraction
export POST_FINAL_REPORT_TCL = $(PTR_ROOT)/syn/corners.tcl
