# Hingham-SpMM flow configuration, ASAP7
# HGM_BUILD selects the full build (make synth), the reduced build (make pnr) or
# the reduced build read flat like the full one (make gls).
# HGM_UNIT, HGM_UNIT_LIST and HGM_UNIT_BLACKBOXES select one unit for syn/unit_timing.sh.

export PLATFORM = asap7

HGM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HGM_BUILD ?= full

ifeq ($(HGM_UNIT),)
export DESIGN_NAME = hgm_top
export DESIGN_NICKNAME = hgm_$(HGM_BUILD)
export HGM_RTL_FILES = $(addprefix $(HGM_ROOT)/,$(shell cd $(HGM_ROOT) && bash syn/filelist.sh rtl/hgm_top.f))
export VERILOG_FILES = $(HGM_RTL_FILES)

# Read flat, the 32 FMA and dequant lanes and the 16 scale multipliers would be
# mapped once per instance. In the full and gate-level builds they stay black
# boxes, and each lane is mapped once and stitched into the top netlist.
export HGM_LANES = hgm_fma32:rtl/dp.f hgm_dequant:rtl/dp.f hgm_out_fmul:rtl/out.f
ifneq ($(filter full gls,$(HGM_BUILD)),)
export SYNTH_BLACKBOXES = $(foreach lane,$(HGM_LANES),$(firstword $(subst :, ,$(lane))))

# The flow reads slang with --keep-hierarchy, which drives the other units'
# slices of a shared interface array with x. The full build is elaborated flat
# by syn/flat_rtl.sh and read back with the Verilog front end.
export VERILOG_FILES = $(WORK_HOME)/hgm_$(HGM_BUILD)_flat.v
export SYNTH_HDL_FRONTEND =
export SYNTH_HIERARCHICAL = 0
else
export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = 1
endif
else
# Units keep their interface ports, which slang flattens into one port per signal
export DESIGN_NAME = $(HGM_UNIT)
export DESIGN_NICKNAME = $(HGM_UNIT)
export VERILOG_FILES = $(addprefix $(HGM_ROOT)/,$(shell cd $(HGM_ROOT) && for list in rtl/hgm.f $(HGM_UNIT_LIST); do bash syn/filelist.sh $$list; done))
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_BLACKBOXES = $(HGM_UNIT_BLACKBOXES)
export SYNTH_HDL_FRONTEND = slang
endif

export VERILOG_DEFINES = -D HGM_ASAP7_MACROS
export SDC_FILE = $(HGM_ROOT)/syn/constraint.sdc

# Reduced build, passed to slang as -G NAME=VALUE pairs
ifneq ($(filter reduced gls,$(HGM_BUILD)),)
export VERILOG_TOP_PARAMS = NUM_QUEUES 4 RB_SLOTS 64 NUM_TAGS 16 ACC_VECTORS 64 CSR_CHUNKS 16
endif

export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Register-file macros behind hgm_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Fix hold 10 ps past zero, because the parasitics of detailed routing can take
# a few tenths of a picosecond from a path that was repaired to exactly zero
export HOLD_SLACK_MARGIN = 10

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Write the router's violations after every pass of detailed routing, so that a
# run stopped early still shows where its violations are. The other arguments
# are the flow's defaults.
export DETAILED_ROUTE_ARGS = -droute_end_iter 64 -verbose 1 -drc_report_iter_step 1
export GDS_ALLOW_EMPTY = fake.*

# Layout (make pnr), one run per unit from the reduced top netlist
# Keep every module of the top, because a black-box lane carries no area for the
# size threshold
ifneq ($(HGM_PNR_UNITS),)
export HGM_PNR_UNITS
export SYNTH_BLACKBOXES = $(HGM_PNR_BLACKBOXES)
export SYNTH_MINIMUM_KEEP_SIZE =
export SYNTH_CANONICALIZE_TCL = $(HGM_ROOT)/syn/pnr_top.tcl
endif

# Unit netlist and the abstracts of the lanes that it places as macros
# A unit run depends on its own netlist only, so other RTL changes leave it current
ifneq ($(HGM_PNR_NETLIST),)
export SYNTH_NETLIST_FILES = $(HGM_PNR_NETLIST)
export VERILOG_FILES = $(HGM_PNR_NETLIST)
endif

# A part is timed with the port budgets that syn/part_budget.tcl takes from its
# unit's timing, because a path of the unit can pass through the part
ifneq ($(HGM_PNR_SDC),)
export SDC_FILE = $(HGM_PNR_SDC)
endif

ifneq ($(HGM_PNR_MACROS),)
export HGM_PNR_MACROS
export ADDITIONAL_LEFS += $(foreach macro,$(HGM_PNR_MACROS),$(HGM_PNR_ABSTRACTS)/$(macro).lef)
export WC_LIB_FILES += $(foreach macro,$(HGM_PNR_MACROS),$(HGM_PNR_ABSTRACTS)/$(macro)_WC.lib)
export BC_LIB_FILES += $(foreach macro,$(HGM_PNR_MACROS),$(HGM_PNR_ABSTRACTS)/$(macro)_BC.lib)
export PDN_TCL = $(HGM_ROOT)/syn/pdn_macros.tcl
# Merge the placed lanes and parts as empty cells, because their layouts are
# runs of their own
export GDS_ALLOW_EMPTY = fake.*|hgm_.*
endif

# Glue runs leave 4 um around each laid-out macro. With 2 um the macro placer
# left a channel 1.4 um tall between two macros of the output writer's glue,
# which the power grid could not fill (PDN-0179).
ifneq ($(filter %_glue,$(HGM_UNIT)),)
export MACRO_PLACE_HALO = 4 4
endif

# A run whose abstract is placed in another run keeps to M6, because its
# abstract blocks every layer it routes on and the parent's straps need M7
ifeq ($(HGM_PNR_MACRO_RUN),1)
export MAX_ROUTING_LAYER = M6
endif

# Units whose die is set by their pin count rather than their cells. The pins
# take about 0.1 um of die edge each. Inputs that nothing in a run reads are left
# out of its netlist and take no pin.
# hgm_fault_mgr stays at 8%, where its 2,346 pins get about 0.2 um of edge each.
# A smaller die would bring them toward the 0.17 um per pin at which detailed
# routing of hgm_mem_port stalled.
ifeq ($(HGM_UNIT),hgm_fault_mgr)
export CORE_UTILIZATION = 8
endif
ifeq ($(HGM_UNIT),hgm_regs)
export CORE_UTILIZATION = 25
endif

# At 40% the 1,853 pins of hgm_mem_port were packed at the placer's two-track
# minimum along most of three die edges, and detailed routing stalled at 720
# violations. At 25% about 80% of the violations still lay within 15 um of the
# edge, but they fell to 0 in the fourth pass.
ifeq ($(HGM_UNIT),hgm_mem_port)
export CORE_UTILIZATION = 25
endif

# The descriptor fetcher (1,895 pins since it looks up the settings of one queue
# at a time) also places its top and bottom pins on M7, which hgm_regs left almost
# unused (0.2% of its global routes), because the extra pin tracks let the die
# shrink and the router's memory grows with die area. It keeps the 25% that
# hgm_mem_port routed its 1,853 pins at.
ifeq ($(HGM_UNIT),hgm_desc_fetch)
export CORE_UTILIZATION = 25
export IO_PLACER_V = M5 M7
endif

# The arbiter ended at -0.4 ps of hold slack at the fast corner with the 10 ps
# margin, while the slow corner kept 19.7 ps, so it is repaired further
ifeq ($(HGM_UNIT),hgm_fair_arb)
export HOLD_SLACK_MARGIN = 30
endif

# The streamer's refill part (1,833 pins) and row-pointer part (704 pins on 392
# um2) would get 0.15 and 0.18 um of edge per pin at 40%, where hgm_mem_port
# stalled, so both get about the 0.22 um that hgm_mem_port routed with at 25%.
ifeq ($(HGM_UNIT),hgm_csr_stream_csr_refill)
export CORE_UTILIZATION = 20
endif
ifeq ($(HGM_UNIT),hgm_csr_stream_csr_rowptr)
export CORE_UTILIZATION = 25
endif

# The segment store part holds one 64x64 register file, which with its halo is
# 32 um tall, more than the 31 um core that its 1,158 cells give at 40%
ifeq ($(HGM_UNIT),hgm_csr_stream_csr_store)
export CORE_UTILIZATION = 30
endif

# The chunk pool part holds 12 register files whose pins sit on one long edge.
# Placed by the macro placer in rows 4 um apart, with pins facing a neighbour or
# the die edge, global routing overflowed beside the pin edges. Its register
# files are stacked in back-to-back pairs in the middle of a tall core, pins
# facing the left and right edges, which hold every port.
ifeq ($(HGM_UNIT),hgm_csr_stream_csr_pool)
export MACRO_PLACEMENT_TCL = $(HGM_ROOT)/syn/pnr_macros.tcl
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 3
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
endif

# A lane group of hgm_reduce places its 8 lanes as an array of 2 rows of 4, from
# syn/pnr_array.tcl. Each register file stands in the 20 um channel between the
# two lanes whose bits it holds, the other columns and the core edge are 10 um
# apart and the rows 12 um. The glue places the 4 groups as an array of 2 rows
# of 2 in the same way, with its own logic in a 30 um channel between the
# columns. The core of each run is sized from the abstract that it places.
# The first routed run of the whole unit missed hold by 11.3 ps (WC) and 8.6 ps
# (BC) after repair to the usual 10 ps margin, so both runs aim at 40 ps.
# In the glue, an input on the bottom edge under a group was routed straight
# across it and global routing overflowed there, so the glue's channel is 40 um,
# its margins 20 um and its rows 30 um apart. With those, hold repair first
# stopped at the buffer limit, as in the output writer's glue, so the groups
# are clocked early as there.
ifeq ($(HGM_UNIT),hgm_reduce_reduce_group)
export HGM_PNR_ARRAY = 4 2 20 10 12
HGM_ARRAY_MACRO = hgm_fma32
endif
ifeq ($(HGM_UNIT),hgm_reduce_glue)
export HGM_PNR_ARRAY = 2 2 40 20 30
export PRE_CTS_TCL = $(HGM_ROOT)/syn/pnr_macro_clock.tcl
export HGM_PNR_ARRAY_INDEX = g_group
HGM_ARRAY_MACRO = hgm_reduce_reduce_group
endif

# The aligner's glue places its 32 dequant lanes as an array of 4 rows of 8 and
# its 4 realignment parts as one row in the middle, each part centred under two
# columns. Every channel and the core edge are 20 um wide. The macro placer
# packed the lanes 8 um apart against the core edge, so the ports and the lane
# pins that faced the edge had only those channels to escape through, and
# global routing did not remove the overflow.
ifeq ($(HGM_UNIT),hgm_align_conv_glue)
export HGM_PNR_ARRAY = 8 4 20 20 20
export HGM_PNR_PART_ROW = hgm_align_conv_realign 2
HGM_ARRAY_MACRO = hgm_dequant
endif

ifneq ($(HGM_ARRAY_MACRO),)
export HOLD_SLACK_MARGIN = 40
export MACRO_PLACEMENT_TCL = $(HGM_ROOT)/syn/pnr_array.tcl
HGM_ARRAY_SIZE := $(shell awk '$$1 == "SIZE" {print $$2, $$4; exit}' $(HGM_PNR_ABSTRACTS)/$(HGM_ARRAY_MACRO).lef 2>/dev/null)
HGM_CORE_SIZE := $(shell echo $(HGM_ARRAY_SIZE) $(HGM_PNR_ARRAY) | awk 'NF == 7 {printf "%.3f %.3f", \
  $$3 * $$1 + $$3 / 2 * $$5 + ($$3 / 2 + 1) * $$6, $$4 * $$2 + ($$4 + 1) * $$7}')
# Add a row of parts and its channel
ifneq ($(HGM_PNR_PART_ROW),)
HGM_PART_HEIGHT := $(shell awk '$$1 == "SIZE" {print $$4; exit}' $(HGM_PNR_ABSTRACTS)/$(firstword $(HGM_PNR_PART_ROW)).lef 2>/dev/null)
HGM_CORE_SIZE := $(shell echo $(HGM_CORE_SIZE) $(HGM_PART_HEIGHT) $(lastword $(HGM_PNR_ARRAY)) | awk 'NF == 4 {printf "%.3f %.3f", \
  $$1, $$2 + $$3 + $$4}')
endif
export CORE_UTILIZATION =
export CORE_AREA = 1 1 $(shell echo $(HGM_CORE_SIZE) | awk '{printf "%.3f %.3f", $$1 + 1, $$2 + 1}')
export DIE_AREA = 0 0 $(shell echo $(HGM_CORE_SIZE) | awk '{printf "%.3f %.3f", $$1 + 2, $$2 + 2}')
endif

# Timing-driven global placement of the streamer's glue stopped on an internal
# error of the resizer (RSZ-2007 on u_refill/rd_en, then a logger error) while it
# buffered a pin of the refill part. The resizer step after global placement
# buffers the same net without error, so this run places without timing.
ifeq ($(HGM_UNIT),hgm_csr_stream_glue)
export GPL_TIMING_DRIVEN = 0
endif

# The output writer's glue clocks its laid-out parts early by the insertion
# delay of their own trees (syn/pnr_macro_clock.tcl). Clock tree synthesis
# balanced only the mean of its macro tree, where the parts share 52 sinks with
# 21 register files, so the job table part was clocked 111 ps after the
# reference flop at the fast corner instead of 104 ps before it, and hold repair
# stopped at the buffer limit (RSZ-0060) after 9,872 buffers.
# Its macro placer puts the job table part against the left core edge (y 95 to
# 160 um), and with the ports placed beside it global routing overflowed on 7,246
# cells, all around that part, mostly on job.fields. The ports keep off that
# stretch of the left edge.
ifeq ($(HGM_UNIT),hgm_out_writer_glue)
export PRE_CTS_TCL = $(HGM_ROOT)/syn/pnr_macro_clock.tcl
export PLACE_PINS_ARGS = -exclude left:85-170
endif
