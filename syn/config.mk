# =============================================================================
# config.mk : OpenROAD flow settings for dgn_top on ASAP7
# =============================================================================
# The project Makefile supplies DGN_ROOT, DGN_DESIGN (dgn_top or a unit),
# DGN_VERILOG_FILES (its file lists expanded) and DGN_TOP_PARAMS (empty for
# the default build), and for the default build DGN_BLACKBOXES or
# DGN_NETLISTS.

export DESIGN_NAME        = $(DGN_DESIGN)
export DESIGN_NICKNAME    = dgn
export PLATFORM           = asap7

export VERILOG_FILES      = $(DGN_VERILOG_FILES)
export VERILOG_DEFINES    = -D DGN_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(DGN_TOP_PARAMS)
export SDC_FILE           = $(DGN_ROOT)/syn/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=

# Modules above the size below keep their hierarchy, so the cell count of
# every unit and of its larger blocks can be read from the statistics.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

# The top level of the default build is synthesized with its units as black
# boxes, and is then timed from that netlist together with the unit netlists.
export SYNTH_BLACKBOXES        = $(DGN_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL  = $(DGN_ROOT)/syn/keep_boxes.tcl
export SYNTH_NETLIST_FILES     = $(DGN_NETLISTS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# Every macro that dgn_ram_sp and dgn_ram_1r1w can tile. The flow reads the
# Liberty views as black boxes, so the simulation models are not read here.
DGN_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS    = $(foreach m,$(DGN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(DGN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY    = fake.*
DGN_MACRO_HALO.dgn_lock = 5 5
export MACRO_PLACE_HALO   = $(or $(DGN_MACRO_HALO.$(DGN_DESIGN)),2 2)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to 20 ps above zero. The flow repairs hold only up to
# global routing, with estimated parasitics, and routed units missed hold at
# BC by up to 6.6 ps when it was repaired to zero.
export HOLD_SLACK_MARGIN ?= 20
export POST_CTS_TCL        = $(DGN_ROOT)/syn/hold_repair.tcl

# The acquisition registers' 3,798 registered outputs each need a chain of
# hold buffers for the 5 % hold budget of their ports, beyond the default
# buffer cap of the flow's repair, so syn/hold_repair.tcl repairs them.
DGN_HOLD_HOOK_ONLY = dgn_acq_regs
export SKIP_CTS_REPAIR_TIMING = $(if $(filter $(DGN_HOLD_HOOK_ONLY),$(DGN_DESIGN)),1,0)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The host interface has 8,267 ports, for which its die at 40 % had 6,072
# pin positions, so it is floorplanned at 20 %. The acquisition registers
# have 4,516 ports, 200 more than the positions of their die at 40 %, and
# their 3,798 registered outputs take about 2,200 hold buffers near the die
# edge, for which detailed placement at 30 % found no room. The scheduler
# at reduced size has 13,962, against 8,640 positions at 40 %.
# The lock unit's clock tree synthesis adds about 7,400 hold buffers, most of
# them at the write data of its 39 macros, and at 40 % detailed placement
# found no site for 113 of them. At 30 % the macro placer left a channel
# of 1.1 um that the power grid could not fill, so its macros keep 5 um
# halos.
DGN_UTILIZATION.dgn_host     = 20
DGN_UTILIZATION.dgn_acq_regs = 20
DGN_UTILIZATION.dgn_sched    = 14
DGN_UTILIZATION.dgn_lock     = 30

export CORE_UTILIZATION   = $(if $(DIE_AREA),,$(or $(DGN_UTILIZATION.$(DGN_DESIGN)),40))
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY      = 0.60

# A design with DGN_DIE_AREA gets its die and core (x0 y0 x1 y1, um) as
# given, without a utilization target. A design with DGN_MACRO_ARRAY
# (columns, x gap, y gap in um) has its macros placed in that array at the
# core centre by syn/macro_array.tcl, and the flow's macro placer is left
# nothing to place.
#
# The event queue has 3,587 ports and 16 macros with 152 pins each on the
# west edge. Its macros sit in one row across the middle of a wide die with
# 7 um between them, so every pin edge faces its own channel and the cells
# above and below it, and the die edge holds 5,770 pin positions.
# Placed by the flow's macro placer against the die edges, beside the pins
# of the event inputs, the macros left the global router with an overflow
# of 1,772.
#
# The core is 226.8 um wide so that the row keeps its place on the M5 strap
# pitch of 5.4 um and the strips east and west of it each hold a strap. At
# 216 um the strip east of the halos held none, and the power grid check
# found the M1 rails there unconnected.
DGN_DIE_AREA.dgn_evq        = 0 0 228.8 62
DGN_CORE_AREA.dgn_evq       = 1 1 227.8 61
DGN_MACRO_ARRAY.dgn_evq     = 16 7 0

# The code memory's core is sized from its 16 macros, two rows of eight
# with 6 um channels and a 12 um row of cells between the rows, for 69 %
# utilization. At 40 % its core was 368 um a side.
DGN_DIE_AREA.dgn_codemem    = 0 0 223 364
DGN_CORE_AREA.dgn_codemem   = 1 1 222 363
DGN_MACRO_ARRAY.dgn_codemem = 8 6 12

# The sample ring is laid out at reduced size (Makefile, PNR_PARAMS), with
# one fakeram7_256x256 per bank row and a fakeram7_64x256 for the last row.
# The flow's macro placer left 1.1 um channels between macros that the
# power grid could not fill, so the 11 macros sit in two rows of six with
# 8 um channels, and at least 19 um of cells on every side.
DGN_DIE_AREA.dgn_ring       = 0 0 280 240
DGN_CORE_AREA.dgn_ring      = 1 1 279 239
DGN_MACRO_ARRAY.dgn_ring    = 6 8 12

export DIE_AREA            = $(DGN_DIE_AREA.$(DGN_DESIGN))
export CORE_AREA           = $(DGN_CORE_AREA.$(DGN_DESIGN))
export DGN_MACRO_ARRAY     = $(DGN_MACRO_ARRAY.$(DGN_DESIGN))
export MACRO_PLACEMENT_TCL = $(if $(DGN_MACRO_ARRAY),$(DGN_ROOT)/syn/macro_array.tcl)
