# =============================================================================
# Makefile : lint, tests, elaboration and synthesis of Kiang-ME
# =============================================================================
BUILD  ?= build
JOBS   ?= $(shell nproc)
ONLY   ?=

include tools/tools.mk

RTL_LIST   := rtl/kme.f
UNIT_LIST  := $(sort $(wildcard dv/tests/unit_*.list))
TOP_LIST   := dv/tests/top.list

.PHONY: all check lint test test-unit test-top test-long test-verilator coverage coverage-full inputs \
  model-test elab synth mutants clean

all: check

# The command that continuous integration runs
check: lint test test-verilator coverage elab mutants

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped file list
# -----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module kme_top \
	  rtl/lint/waivers.vlt -f rtl/kme_macros.f -f $(RTL_LIST)
	slang --top kme_top -Weverything -f rtl/kme_macros.f -f $(RTL_LIST)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: inputs model-test
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) \
	  $(UNIT_LIST) $(TOP_LIST)

test-unit:
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) $(UNIT_LIST)

test-top: inputs
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) $(TOP_LIST)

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

# Line and branch coverage of the shipped RTL, each bench built once by
# Verilator. Continuous integration leaves out the search unit list, whose
# rows take the most time and reach no point that the others miss.
COVERAGE_LISTS := $(filter-out dv/tests/unit_search.list,$(UNIT_LIST)) $(TOP_LIST)

coverage: inputs
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS) $(COVERAGE_LISTS)

coverage-full: inputs
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS) $(UNIT_LIST) $(TOP_LIST)

model-test:
	bash dv/model/model_test.sh $(BUILD)/model

inputs:
	bash dv/tests/cases/make_inputs.sh build/inputs

# -----------------------------------------------------------------------------
# Elaboration and synthesis
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CMD) $(RTL_LIST)

synth:
	bash tools/synth.sh $(BUILD)/synth

mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
