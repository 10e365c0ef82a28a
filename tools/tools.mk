# Command lines of the team's simulator and synthesis tool

SIM ?= poppy
SYN ?= gatesyn

TEAM_TOOLS := $(SIM) $(SYN)

# One test: the runner fills in the fields and puts the test's own options at {args}
SIM_TEST_CMD := $(SIM) sim -f {filelist} --top {top} --seed {seed} {args}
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
elab_check = $(PYTHON) tools/check_run_record.py $(1) $(2)
