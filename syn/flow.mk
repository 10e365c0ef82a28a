# Synthesis and layout targets, included by the Makefile after tools/tools.mk

include syn/asap7.mk
include syn/units.mk

SYN_SDC := syn/bl_imux.sdc
SYN_DEFINES := BL_RAM_MACROS
SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr

# Registers of the decapsulator's length-chain loop, reported on their own
CHAIN_LOOP := u_delin.word_r* u_delin.here_r* u_delin.ahead_r* u_delin.locked_r*
WATCH_bl_decap := $(CHAIN_LOOP)
WATCH_top := $(addprefix u_decap.,$(CHAIN_LOOP))

# The pnr build is past 40,000 cells, so it is laid out unit by unit
PNR_UNITS ?= $(UNITS)

.PHONY: synth synth-units pnr pnr-top-netlist pnr-gl

# Full default build in one run, and each unit alone for comparison
synth:
	$(call syn_cmd,$(SYNTH_DIR)/top,$(TOP),-f $(FILES_default),$(FILES_default),*,watch="$(WATCH_top)")
	@git describe --always --dirty > $(SYNTH_DIR)/top/source.txt
	@git status --short rtl >> $(SYNTH_DIR)/top/source.txt

synth-units: $(addprefix synth-unit-,$(UNITS))

synth-unit-%:
	$(call syn_cmd,$(SYNTH_DIR)/units/$*,$*,$(call unit_files,$*),$(FILES_default),$(UNIT_PARAMS_$*),watch="$(WATCH_$*)")

# One unit of the pnr build: synthesis, layout, sign-off figures, equivalence
pnr: $(addprefix pnr-,$(PNR_UNITS))
	@cat $(foreach u,$(PNR_UNITS),$(PNR_DIR)/$(u)/result.txt)

pnr-%:
	@rm -rf $(PNR_DIR)/$*/result.txt $(PNR_DIR)/$*/signoff.txt $(PNR_DIR)/$*/equivalence.txt \
		$(PNR_DIR)/$*/flow
	$(call syn_cmd,$(PNR_DIR)/$*/synth,$*,$(call unit_files,$*),$(FILES_pnr),$(UNIT_PARAMS_$*),stages=1)
	$(call pnr_cmd,$(PNR_DIR)/$*/flow,$*,$(PNR_DIR)/$*/synth/netlist.v,finish) \
		> $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/flow.log; \
		echo "$*: FAIL: layout stopped ($(PNR_DIR)/$*/flow.log)"; exit 1; }
	$(call pnr_cmd,$(PNR_DIR)/$*/flow,$*,$(PNR_DIR)/$*/synth/netlist.v,run \
		RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl PNR_CHECK_OUT=$(abspath $(PNR_DIR)/$*/signoff.txt) \
		PNR_WATCH='$(WATCH_$*)') > $(PNR_DIR)/$*/check.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/check.log; \
		echo "$*: FAIL: sign-off checks stopped ($(PNR_DIR)/$*/check.log)"; exit 1; }
	status=0; $(call eq_cmd,$(PNR_DIR)/$*/eq,$*,$(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v, \
		$(PNR_DIR)/$*/synth,$(call unit_files,$*)) > $(PNR_DIR)/$*/equivalence.txt 2>&1 || status=$$?; \
		echo "exit $$status" >> $(PNR_DIR)/$*/equivalence.txt
	@status=0; $(PYTHON) syn/signoff.py $* $(PNR_DIR)/$*/signoff.txt $(PNR_DIR)/$*/equivalence.txt \
		> $(PNR_DIR)/$*/result.txt || status=$$?; cat $(PNR_DIR)/$*/result.txt; exit $$status

# Whole pnr build as one netlist, for the gate-level test
pnr-top-netlist:
	$(call syn_cmd,$(PNR_DIR)/top/synth,$(TOP),-f $(FILES_pnr),$(FILES_pnr),*)
	$(call gate_models_cmd,$(PNR_DIR)/top/cells.v)
	sed 's/^module $(TOP)\b/module $(TOP)_gates/' $(PNR_DIR)/top/synth/netlist.v > $(PNR_DIR)/top/netlist_gates.v

# One top-level test on that netlist. The skew is cut to 100 cycles because
# the default spread does not fit the 512-word deskew of this build.
GL_TEST_ARGS := +test=top_paths_2 +bad_percent=5 +skew=100 -G NUM_PATHS=2 -G DESKEW_WORDS=512

pnr-gl:
	@test -s $(PNR_DIR)/top/netlist_gates.v || { echo "pnr-gl: FAIL: run make pnr-top-netlist first"; exit 1; }
	$(call gl_sim_cmd,syn/gl/gl.f,$(PNR_DIR)/top/gl.log,$(GL_TEST_ARGS))
