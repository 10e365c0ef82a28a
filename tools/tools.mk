# Command lines of the team's simulator, synthesis, layout and equivalence tools

SIM ?= poppy
SYN ?= gatesyn

TEAM_TOOLS := $(SIM) $(SYN)

# One test: the runner fills in the fields and puts the test's own options at {args}.
# The runner already keeps every core busy with tests, so each test compiles
# its model on one thread: with the default, eight tests at once spent about
# 40 % more CPU on the same work (top_resize_80_8_80: 93 s against 54 s of
# user time, and no longer on the wall clock).
SIM_TEST_CMD := $(SIM) sim --build-threads 1 --cache {cache} -f {filelist} --top {top} --seed {seed} {args}
ifeq ($(WAVES),1)
SIM_TEST_CMD += -vcd {build}/waves.vcd
endif

# Options for a test line with --random-init=MODULE: that module starts from random values
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

# Design-rule elaboration of one build
#   $(call elab_cmd,RECORD,TOP,DEFINES,TRUSTED_FILES,FILE_LIST)
# The run record is read back, so a silent crash or a run that checked nothing fails.
elab_cmd = $(SYN) --run-record $(1) lint --top $(2) --rules chip --no-latches \
	$(foreach d,$(3),-D$(d)) $(foreach f,$(4),--ours $(f)) -f $(5)
elab_check = $(PYTHON) scripts/check_run_record.py $(1) $(2)

# Synthesis of one top with tools/syn.tcl
#   $(call syn_cmd,OUT,TOP,SOURCE_WORDS,SETTINGS_LIST,KEEP_PARAMS,EXTRA_WORDS)
# KEEP_PARAMS is * for a whole build. The log stays in OUT/syn.log, and the
# note with the timing estimate of the layout joins OUT/summary.txt.
SYN_THREADS ?= 2
syn_cmd = mkdir -p $(1) && rm -f $(1)/summary.txt $(1)/netlist.v && TMPDIR=/tmp $(SYN) tools/syn.tcl top=$(2) files="$(3)" \
	settings=$(4) keep_params="$(5)" sdc=$(SYN_SDC) out=$(1) libs="$(SYN_LIBS)" \
	defines="$(SYN_DEFINES)" threads=$(SYN_THREADS) $(6) > $(1)/syn.log 2>&1 \
	|| { tail -n 30 $(1)/syn.log; echo "$(2): FAIL: synthesis stopped ($(1)/syn.log)"; exit 1; }; \
	grep -h 'FLOW-040\]' $(1)/syn.log >> $(1)/summary.txt \
	|| { echo "$(2): FAIL: synthesis gave no layout estimate ($(1)/syn.log)"; exit 1; }; \
	grep -q '^wns_ps -*[0-9]' $(1)/summary.txt && test -s $(1)/netlist.v \
	|| { echo "$(2): FAIL: synthesis left no netlist or slack ($(1))"; exit 1; }; \
	cat $(1)/summary.txt

# Layout: the stock OpenROAD flow with the router in place of openroad
#   $(call pnr_cmd,WORK,TOP,NETLIST,TARGET)
# WORK gets the flow's logs, reports and results. The flow's synthesis step
# only copies NETLIST.
PNR ?= laypnr
PNR_CORES ?= 2
pnr_cmd = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile $(4) \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(1)) \
	PNR_TOP=$(2) PNR_NETLIST=$(abspath $(3)) PNR_ROOT=$(CURDIR) \
	OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(PNR_CORES)

# Equivalence of a routed netlist with its RTL
#   $(call eq_cmd,WORK,TOP,NETLIST,SYNTH_OUT,SOURCE_WORDS)
# SYNTH_OUT is the folder of syn_cmd with stages=1, whose stages guide the proof.
eq_cmd = SYN_LIBS="$(SYN_LIBS)" SYN_DEFINES="$(SYN_DEFINES)" \
	tools/eq_run.sh $(1) $(2) $(3) $(4)/stages $(4)/summary.txt $(5)

# Simulation models of the standard cells, without delays
#   $(call gate_models_cmd,FILE)
gate_models_cmd = mkdir -p $(dir $(1)) && $(SYN) models $(foreach l,$(ASAP7_WC_LIBS),--lib $(l)) -o $(1)

# One top-level test on a netlist, four-state from X
#   $(call gl_sim_cmd,FILE_LIST,LOG,ARGS)
# The test passes on exit code 0 with one TEST PASSED line and no TEST FAILED line.
gl_sim_cmd = $(SIM) sim -f $(1) --top tb_top --seed 1 $(3) > $(2) 2>&1; status=$$?; \
	tail -n 5 $(2); grep -q '^TEST FAILED:' $(2) && status=1; \
	test "$$(grep -c '^TEST PASSED:' $(2))" = 1 || status=1; exit $$status

# Coverage: every test built and run in Verilator with line, branch and user
# coverage. The runner takes the rest of its command line from the Makefile.
COV_CMD := $(PYTHON) scripts/coverage.py
