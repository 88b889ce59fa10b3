# =============================================================================
# Makefile : lint, tests, synthesis and layout of Kiang-ME
# =============================================================================
BUILD  ?= build
JOBS   ?= $(shell nproc)
ONLY   ?=

include tools/tools.mk

RTL_LIST       := rtl/kme.f
FRAC_LIST      := rtl/kme_frac.f
LA_LIST        := rtl/kme_la.f
UNIT_LIST      := $(sort $(wildcard dv/tests/unit_*.list))
TOP_LIST       := dv/tests/top.list
FRAC_TOP_LIST  := dv/tests/frac_top.list
SYS_TOP_LIST   := dv/tests/sys_top.list
LA_TOP_LIST    := dv/tests/la_top.list

.PHONY: all check lint test test-unit test-top test-frac test-long test-verilator coverage coverage-full \
  coverage-frac test-la inputs model-test elab formal synth synth-frac synth-la synth-la-intra study pnr pnr-frac equiv equiv-frac netsim netsim-frac \
  mutants mutants-proofs \
  clean

all: check

# The command that continuous integration runs
check: lint test test-verilator coverage coverage-frac elab formal mutants

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped file list
# -----------------------------------------------------------------------------
# Each slang run passes only when every warning it prints is waived by name,
# with a reason, in that run's own list: slang_waivers.txt (kme_top),
# slang_frac_waivers.txt, slang_la_units_waivers.txt and slang_la_waivers.txt
# in rtl/lint. Verilator's waivers are in rtl/lint/waivers.vlt. The refinement
# engine leaves the fetch engine's field ports open, because FIELD = 0 removes
# the logic behind them. The lookahead engine's new units are linted together
# as tops, its fetch engine (FIELD = 0, REDUCE = 1) on its own, and its top
# level whole, which leaves open the same write channel outputs of its fetch
# engine.
lint:
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_top \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(RTL_LIST)
	python3 rtl/lint/slang_check.py rtl/lint/slang_waivers.txt -- \
	  slang --top kme_top -Weverything -f rtl/kme_macros.f -f $(RTL_LIST)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_frac_top \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(FRAC_LIST)
	python3 rtl/lint/slang_check.py rtl/lint/slang_frac_waivers.txt -- \
	  slang --top kme_frac_top -Weverything -f rtl/kme_macros.f -f $(FRAC_LIST)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_la_regs \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(LA_LIST)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_la_results \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(LA_LIST)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_la_write \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(LA_LIST)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_la_intra \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(LA_LIST)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_fetch -GFIELD=0 -GREDUCE=1 \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(LA_LIST)
	python3 rtl/lint/slang_check.py rtl/lint/slang_la_units_waivers.txt -- \
	  slang --top kme_la_regs --top kme_la_results --top kme_la_write --top kme_la_intra \
	  -Weverything -f rtl/kme_macros.f -f $(LA_LIST)
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_la_top \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(LA_LIST)
	python3 rtl/lint/slang_check.py rtl/lint/slang_la_waivers.txt -- \
	  slang --top kme_la_top -Weverything -f rtl/kme_macros.f -f $(LA_LIST)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: inputs model-test
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) \
	  $(UNIT_LIST) $(TOP_LIST) $(FRAC_TOP_LIST) $(SYS_TOP_LIST) $(LA_TOP_LIST)

test-unit:
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) $(UNIT_LIST)

test-top: inputs
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) $(TOP_LIST)

# The refinement engine's own unit and top-level rows and the system rows
test-frac: inputs model-test
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) \
	  $(filter dv/tests/unit_frac_%,$(UNIT_LIST)) $(FRAC_TOP_LIST) $(SYS_TOP_LIST)

# The lookahead engine's unit and top-level rows
test-la: inputs model-test
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) \
	  $(filter dv/tests/unit_la_%,$(UNIT_LIST)) $(LA_TOP_LIST)

# Jobs too long for continuous integration, such as the largest picture
test-long: inputs
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) dv/tests/long.list

# The same top-level testbench built by Verilator, which later measures
# coverage. One scenario runs to show that the build works. Lint warnings are
# off here because make lint checks the RTL on its own.
test-verilator: inputs
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_top \
	  -Mdir $(BUILD)/verilator -f dv/tb/files.f dv/model/kme_model.c -CFLAGS -O1 -j $(JOBS) \
	  > $(BUILD)/verilator_build.log 2>&1 || (tail -40 $(BUILD)/verilator_build.log; exit 1)
	$(BUILD)/verilator/Vtb_top +test=cif +gen=noise +verilator+seed+13 > $(BUILD)/verilator_run.log 2>&1 \
	  || (tail -20 $(BUILD)/verilator_run.log; exit 1)
	grep -q '^TEST PASSED' $(BUILD)/verilator_run.log && echo "Verilator build of the testbench: TEST PASSED"

# Line and branch coverage of the integer engine's shipped RTL, each bench
# built once by Verilator. Continuous integration leaves out the search unit
# list, whose rows take the most time and reach no point that the others miss.
# The lookahead engine's unit lists are left out too, because that block's
# coverage target comes later.
INT_UNIT_LIST  := $(filter-out dv/tests/unit_frac_% dv/tests/unit_la_%,$(UNIT_LIST))
COVERAGE_LISTS := $(filter-out dv/tests/unit_search.list,$(INT_UNIT_LIST)) $(TOP_LIST)

coverage: inputs
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS) $(COVERAGE_LISTS)

coverage-full: inputs
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS) $(INT_UNIT_LIST) $(TOP_LIST)

# Line and branch coverage of the refinement engine's own RTL from its unit
# lists and chosen rows of its top-level and system lists, with the bins of
# the top-level bench's cover points. The shared units are measured by make
# coverage, so their points are left out of these builds. The top-level rows
# are short rows that reach every line and branch point and every bin of the
# whole list between them: a reset in mid-traffic, the input check codes,
# other tags at a job's edges, a read error on the current picture, heavy
# backpressure, six random jobs, an abort, input trailers of every status,
# withdrawn beats and a flat picture. The rows of resets in each job phase
# (frac_reset_phases, frac_reset_drain_long) are left out because they end in
# a fault of Verilator's coroutine runtime, and their bins are waived for this
# run in dv/coverage/cover_waivers.txt. The system rows reset the refinement
# engine alone while the integer engine runs, and abort the integer engine
# with a job queued.
FRAC_COVERAGE_ROWS := frac_reset frac_codes_a frac_codes_b frac_tags_edges frac_slverr_cur frac_backpressure \
  frac_random_a frac_abort frac_trailers frac_withdraw frac_withdraw_states frac_flat
SYS_COVERAGE_ROWS  := sys_reset_frac sys_int_abort

# Row names joined by commas, as run_coverage.py takes them
empty     :=
space     := $(empty) $(empty)
comma     := ,
row_names  = $(subst $(space),$(comma),$(strip $(1)))

coverage-frac: inputs
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage_frac --jobs $(JOBS) \
	  --shipped $(FRAC_LIST) --files '^rtl/kme_frac_' --exclusions dv/coverage/frac_exclusions.txt \
	  --config dv/coverage/frac_coverage.vlt --cover-top tb_frac_top --cover-source kme_frac_tb_cover.sv \
	  $(filter dv/tests/unit_frac_%,$(UNIT_LIST)) \
	  $(FRAC_TOP_LIST):$(call row_names,$(FRAC_COVERAGE_ROWS)) $(SYS_TOP_LIST):$(call row_names,$(SYS_COVERAGE_ROWS))

model-test:
	bash dv/model/model_test.sh $(BUILD)/model
	bash dv/frac_model/model_test.sh $(BUILD)/frac_model
	bash dv/la_model/model_test.sh $(BUILD)/la_model

inputs:
	bash dv/tests/cases/make_inputs.sh build/inputs

# -----------------------------------------------------------------------------
# Formal proofs: every folder in dv/formal, then its planted fault on a copy
# -----------------------------------------------------------------------------
formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS)

# -----------------------------------------------------------------------------
# Elaboration and synthesis
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CMD) $(RTL_LIST)
	$(ELAB_FRAC_CMD) $(FRAC_LIST)
	$(ELAB_LA_CMD) $(LA_LIST)
	$(ELAB_UNIT_CMD) kme_la_results -f $(LA_LIST)
	$(ELAB_UNIT_CMD) kme_la_write -f $(LA_LIST)
	$(ELAB_UNIT_CMD) kme_la_intra -f $(LA_LIST)
	$(ELAB_UNIT_CMD) kme_fetch_lowcur -f $(LA_LIST)
	$(ELAB_UNIT_CMD) kme_fetch_reduce -f $(LA_LIST)

synth:
	bash tools/synth.sh $(BUILD)/synth

synth-frac:
	bash tools/synth.sh $(BUILD)/synth_frac $(FRAC_LIST) kme_frac_top

synth-la:
	bash tools/synth.sh $(BUILD)/synth_la $(LA_LIST) kme_la_top

# The lookahead intra estimate alone, whose ports have no delays set, so only
# its paths between registers are timed
synth-la-intra:
	bash tools/synth.sh $(BUILD)/synth_la_intra $(LA_LIST) kme_la_intra

# The integer engine's search quality study, in the C model
study: inputs
	bash dv/model/study/run_study.sh $(BUILD)/study build/inputs

# -----------------------------------------------------------------------------
# Netlist checks, outside continuous integration
# -----------------------------------------------------------------------------
# The equivalence check proves the netlist of make synth equal to the RTL, and
# the routed netlist too when ROUTED names it (Tool Set-up, section
# Equivalence Check).
ROUTED ?=

equiv:
	bash tools/equiv.sh $(BUILD)/equiv $(BUILD)/synth/kme_top.v $(ROUTED)

equiv-frac:
	bash tools/equiv.sh --top kme_frac_top $(BUILD)/equiv_frac $(BUILD)/synth_frac/kme_frac_top.v $(ROUTED)

# NETLIST names the netlist to simulate: that of make synth by default, or the
# routed one. The scenarios run from unknown values with X checks.
NETLIST ?= $(BUILD)/synth/kme_top.v

netsim: inputs
	python3 dv/netsim/run_netsim.py --netlist $(NETLIST) --build $(BUILD)/netsim/$(notdir $(basename $(NETLIST))) \
	  --jobs $(if $(filter $(JOBS),1),1,2) $(if $(ONLY),--only $(ONLY))

# The same for the refinement engine, on the netlist of make synth-frac by
# default
NETLIST_FRAC = $(if $(filter command line environment,$(origin NETLIST)),$(NETLIST),$(BUILD)/synth_frac/kme_frac_top.v)

netsim-frac: inputs
	python3 dv/netsim/run_netsim.py --top kme_frac_top --netlist $(NETLIST_FRAC) \
	  --build $(BUILD)/netsim_frac/$(notdir $(basename $(NETLIST_FRAC))) \
	  --jobs $(if $(filter $(JOBS),1),1,2) $(if $(ONLY),--only $(ONLY))

# -----------------------------------------------------------------------------
# Layout: the whole engine, outside continuous integration
# -----------------------------------------------------------------------------
SYN_NETLIST := $(BUILD)/synth/kme_top.v
SYN_INPUTS  := $(RTL_LIST) $(wildcard rtl/*.v rtl/include/*.vh rtl/macros/*.v) syn/kme.sdc \
               $(wildcard tools/synth.*)

$(SYN_NETLIST): $(SYN_INPUTS)
	bash tools/synth.sh $(BUILD)/synth

pnr: $(SYN_NETLIST)
	$(PNR_RUN) $(BUILD)/pnr $(SYN_NETLIST)
	python3 syn/layout_summary.py $(BUILD)/pnr > $(BUILD)/pnr/summary.txt; \
	  status=$$?; cat $(BUILD)/pnr/summary.txt; exit $$status

# The refinement engine, laid out whole with the same settings and constraints
SYN_FRAC_NETLIST := $(BUILD)/synth_frac/kme_frac_top.v
SYN_FRAC_INPUTS  := $(FRAC_LIST) $(wildcard rtl/*.v rtl/include/*.vh rtl/macros/*.v) syn/kme.sdc \
                    $(wildcard tools/synth.*)

$(SYN_FRAC_NETLIST): $(SYN_FRAC_INPUTS)
	bash tools/synth.sh $(BUILD)/synth_frac $(FRAC_LIST) kme_frac_top

pnr-frac: $(SYN_FRAC_NETLIST)
	KME_DESIGN=kme_frac_top $(PNR_RUN) $(BUILD)/pnr_frac $(SYN_FRAC_NETLIST)
	python3 syn/layout_summary.py $(BUILD)/pnr_frac kme_frac_top > $(BUILD)/pnr_frac/summary.txt; \
	  status=$$?; cat $(BUILD)/pnr_frac/summary.txt; exit $$status

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) --kind sim $(if $(ROWS),--rows $(ROWS))

# Rows proved equivalent, which take too long for every landing
mutants-proofs:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) --kind proof $(if $(ROWS),--rows $(ROWS))

clean:
	rm -rf $(BUILD)
