# =============================================================================
# config.mk : layout settings of both engines on ASAP7
# =============================================================================
# KME_ROOT names the repository, KME_NETLIST the netlist of synthesis and
# KME_DESIGN its top level. All three come from the make pnr and make pnr-frac
# targets.

KME_DESIGN ?= kme_top

export PLATFORM    = asap7
export DESIGN_NAME = $(KME_DESIGN)

export SYNTH_NETLIST_FILES = $(KME_NETLIST)
export VERILOG_FILES       = $(KME_NETLIST)
export SDC_FILE            = $(KME_ROOT)/syn/kme.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER  = WC
export CORNERS = WC BC

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
KME_MACROS = fakeram7_64x256 fakeram7_256x32 fakeram7_128x64

export ADDITIONAL_LEFS = $(foreach m,$(KME_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KME_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# Both engines share one die. The integer engine's 86 macros take about
# 127,000 um2, 154,000 um2 with their halos, and its cells about 73,000 um2
# before buffering. The refinement engine's 81 macros take about 125,000 um2,
# 152,000 um2 with their halos, and its cells about 71,000 um2.
export DIE_AREA      = 0 0 580 580
export CORE_AREA     = 5 5 575 575
export PLACE_DENSITY = 0.55

# The integer engine's hold repair adds about 35,000 buffers, and on the
# 580 um die its global routing overflowed in a channel between window
# macros and the top edge. Its die is therefore larger and its macros keep
# wider halos.
ifeq ($(KME_DESIGN),kme_top)
export DIE_AREA         = 0 0 620 620
export CORE_AREA        = 5 5 615 615
export MACRO_PLACE_HALO = 4 4
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired after clock tree synthesis and after global routing on
# estimated wires, 20 ps above zero, and again after detailed routing on
# extracted wires, 5 ps above zero. Each repair before routing may add
# buffers up to a fifth of the cells. The integer engine reaches that limit
# after clock tree synthesis (about 60,000 ends miss 20 ps and 80,000 miss
# 50 ps), so a larger margin there buys nothing and the last ps are mended on
# the routed wires.
export HOLD_SLACK_MARGIN      = 20
export KME_ROUTED_HOLD_MARGIN = 5

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
# The reset is timed from clock tree synthesis on, once placement has
# buffered it. The routed design's timing is repaired by the router's own
# step, which is kept with the tools. The figures of make pnr are written at
# the end of the flow.
export PRE_CTS_TCL           = $(KME_ROOT)/syn/kme_reset.sdc
export POST_DETAIL_ROUTE_TCL = $(KME_ROOT)/tools/pnr_route_repair.tcl
export POST_FINAL_REPORT_TCL = $(KME_ROOT)/syn/layout_figures.tcl
