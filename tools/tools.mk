# =============================================================================
# tools.mk : commands of the team's simulation and synthesis tools
# =============================================================================
# The Makefile and dv/run_tests.py reach these tools only through the
# variables below, so a change of tools stays inside this folder.

SIM_TOOL     := poppy
SYN_TOOL     := gatesyn

# One simulation run: compile (cached) and run at once
SIM_TEMPLATE := $(SIM_TOOL) sim -f {flist} {csrc} --top {top} --seed {seed} --cache {cache} {plusargs}

# Gate-level run of a netlist with the kit's cell models, four-state from
# unknown values, with the cells' timing paths and checks off
NETSIM_TEMPLATE := $(SIM_TOOL) sim -nospecify -f {flist} {csrc} --top {top} --seed {seed} --cache {cache} {plusargs}

# Same run starting the named top from a random two-state image
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

# Elaboration check with the chip rules, latches refused
ELAB_MACROS := fakeram7_64x256 fakeram7_256x32 fakeram7_128x64
ELAB_CMD = $(SYN_TOOL) lint --top kme_top --rules chip --no-latches \
  $(foreach m,$(ELAB_MACROS),--blackbox $(m)) $(foreach m,$(ELAB_MACROS),rtl/macros/$(m).v) -f
ELAB_FRAC_CMD = $(SYN_TOOL) lint --top kme_frac_top --rules chip --no-latches \
  $(foreach m,$(ELAB_MACROS),--blackbox $(m)) $(foreach m,$(ELAB_MACROS),rtl/macros/$(m).v) -f
ELAB_LA_CMD = $(SYN_TOOL) lint --top kme_la_top --rules chip --no-latches \
  $(foreach m,$(ELAB_MACROS),--blackbox $(m)) $(foreach m,$(ELAB_MACROS),rtl/macros/$(m).v) -f
# Any other unit as its own top, named after the command with its file list
ELAB_UNIT_CMD = $(SYN_TOOL) lint --rules chip --no-latches \
  $(foreach m,$(ELAB_MACROS),--blackbox $(m)) $(foreach m,$(ELAB_MACROS),rtl/macros/$(m).v) --top

export SIM_TEMPLATE
export NETSIM_TEMPLATE
export SIM_RANDOM_INIT

# Build check alone, for the mutant runs
SIM_LINT_TEMPLATE := $(SIM_TOOL) sim --lint-only -f {flist} {csrc} --top {top}
export SIM_LINT_TEMPLATE

# Ends a mutant run at its 100th error, because a fault that fails an
# assertion every cycle otherwise floods the log until the cycle watchdog
SIM_STOP_OPTIONS := --stop-after-errors 100
export SIM_STOP_OPTIONS
# Layout: the OpenROAD flow run by laypnr on a synthesized netlist
PNR_TOOL := laypnr
PNR_RUN  := bash tools/pnr.sh
