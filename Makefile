# Bolan-IMUX build and test targets, run from the repository root

PYTHON ?= python3
BUILD ?= build

include tools/tools.mk

# Shipped builds: file list, top and defines of each
BUILDS ?= default pnr formal

FILES_default := rtl/bl_imux.f
FILES_pnr := rtl/bl_imux_pnr.f
FILES_formal := rtl/bl_imux_formal.f

TOP := bl_imux_top
top_of = $(or $(TOP_$(1)),$(TOP))

# The layout maps every large RAM to the fakeram macros, so that build is
# linted with them and with our own models standing in for the macros.
DEFINES_pnr := BL_RAM_MACROS
MODELS_pnr := dv/models/models.f

# Synthesis, layout, equivalence and the gate-level run (outside CI)
include syn/flow.mk

# Lint
VERILATOR ?= verilator
SLANG ?= slang
LINT_WAIVERS := $(wildcard lint/*.vlt)

# Tests
TESTS ?= *
TEST_JOBS ?= 0
TEST_TIMEOUT ?= 600
# Wall-clock limit of one coverage run in Verilator
COV_TIMEOUT ?= 3000
# GB that the coverage builds may hold at once, 0 for the machine's memory less 3
COV_MEMORY ?= 0
# Wall-clock limit of one equivalence proof of a mutant row
MUTANT_PROOF_TIMEOUT ?= 240

.PHONY: help check-tools lint test elab model mutants mutant-proofs coverage formal clean

help:
	@echo "make check-tools  every tool of the CI targets is on PATH"
	@echo "make lint     Verilator -Wall and slang on the builds: $(BUILDS)"
	@echo "make test     every test of dv/**/tests.list in the simulator"
	@echo "              TESTS=<globs> picks tests, TEST_JOBS=<n> runs n at once,"
	@echo "              TEST_TIMEOUT=<s> stops a test after s seconds (600), WAVES=1 dumps waves"
	@echo "make elab     synthesis design rules on the builds: $(BUILDS)"
	@echo "make model    the protocol models (not part of CI)"
	@echo "make coverage line and branch coverage in Verilator, against 90 %: every unit test"
	@echo "              and the top-level tests of dv/coverage/verilator.list"
	@echo "              COV_TIMEOUT=<s> stops a Verilator test after s seconds (3000),"
	@echo "              COV_MEMORY=<GB> caps the memory of the builds at once"
	@echo "make formal   the small-size proofs of formal/*.sby"
	@echo "make mutant-proofs  the equivalence proofs of formal/mutants/m*.sby, each mutant row against the RTL"
	@echo "make mutants  the mutant table's rows of the units listed in dv/mutants/ci_units.list"
	@echo "make synth    synthesis of the default build; synth-units, synth-unit-<u> per unit"
	@echo "make pnr      layout of the pnr build, unit by unit (make -k pnr); pnr-<u> one unit"
	@echo "make pnr-top-netlist  the synthesized pnr build for the gate-level run"
	@echo "make clean    remove $(BUILD)/"

check-tools:
	@status=0; for tool in $(PYTHON) $(VERILATOR) $(VERILATOR)_coverage $(SLANG) sby yosys $(TEAM_TOOLS); do \
		command -v $$tool >/dev/null || { echo "$$tool is not on PATH"; status=1; }; \
	done; exit $$status

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint/$*
	$(VERILATOR) --lint-only -Wall --top-module $(call top_of,$*) --Mdir $(BUILD)/lint/$* \
		$(foreach d,$(DEFINES_$*),-D$(d)) $(LINT_WAIVERS) \
		-f $(FILES_$*) $(addprefix -f ,$(MODELS_$*))
	$(SLANG) -Wextra -Werror --top $(call top_of,$*) \
		$(foreach d,$(DEFINES_$*),-D$(d)) \
		-f $(FILES_$*) $(addprefix -f ,$(MODELS_$*))

test:
	$(PYTHON) scripts/run_tests.py --command '$(SIM_TEST_CMD)' \
		--random-init '$(SIM_RANDOM_INIT)' --tests '$(TESTS)' --jobs $(TEST_JOBS) \
		--timeout $(TEST_TIMEOUT) --out $(BUILD)/test

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/$*.json
	status=0; $(call elab_cmd,$(BUILD)/elab/$*.json,$(call top_of,$*),$(DEFINES_$*), \
		$(if $(MODELS_$*),$(shell cat $(MODELS_$*))),$(FILES_$*)) || status=$$?; \
	$(call elab_check,$(BUILD)/elab/$*.json,$$status)

model:
	bash model/run_models.sh

formal:
	FORMAL_OUT=$(abspath $(BUILD))/formal bash formal/run_formal.sh

# Mutant rows proved equivalent, each applied to a copy in the build folder
mutant-proofs:
	$(PYTHON) formal/mutants/run_proofs.py --out $(BUILD)/mutant_proofs --timeout $(MUTANT_PROOF_TIMEOUT)

coverage:
	@mkdir -p $(BUILD)/coverage
	status=0; \
	$(COV_CMD) --tests '$(TESTS)' --jobs $(TEST_JOBS) --timeout $(COV_TIMEOUT) \
		--memory $(COV_MEMORY) --out $(BUILD)/coverage || status=1; \
	$(PYTHON) scripts/coverage_report.py $(BUILD)/coverage/coverage.info \
		--results $(BUILD)/coverage/results.txt --sources $(BUILD)/coverage/sources.txt \
		--user-points $(BUILD)/coverage/cover_points.txt || status=1; \
	exit $$status

# Each row of the table is a deliberate test bug, applied to a copy of the tree
mutants:
	$(PYTHON) scripts/run_mutants.py --jobs $(if $(filter 0,$(TEST_JOBS)),$(shell nproc),$(TEST_JOBS)) \
		--proof-timeout $(MUTANT_PROOF_TIMEOUT)

clean:
	rm -rf $(BUILD)
