# Team tool steps: elaboration checks with gatesyn, simulation with Poppy.

GATESYN ?= gatesyn
POPPY ?= poppy

.PHONY: elab elab-small elab-large poppy-unit

elab: elab-small elab-large

# No latch, combinational loop, undriven or multiply driven net. The macro
# simulation models are trusted, so their arrays are not judged as logic.
$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab $*"
	@cd rtl && $(GATESYN) lint --top sct_core --rules chip --no-latches \
	  --ours common/macros/fakeram7_64x256.sv \
	  --ours common/macros/fakeram7_256x256.sv \
	  --ours common/macros/fakeram7_256x32.sv \
	  pkg/sct_cfg_$*.sv -F sct_files.f

# A unit testbench under the second simulator.
poppy-unit-%:
	@mkdir -p $(BUILD)/poppy/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/poppy/$*/vectors; fi
	$(POPPY) sim -f dv/unit/$*/tb.f --top tb_$* --seed 1 +vectors=$(BUILD)/poppy/$*/vectors

# SYNTHESIS
# Full-size builds at the slow corner; the summary lands in $(BUILD)/synth/<build>/report.txt.
SYNTH_THREADS ?= $(JOBS)

.PHONY: synth $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@rm -rf $(BUILD)/synth/$* && mkdir -p $(BUILD)/synth/$*
	@echo "synth $*"
	@$(GATESYN) tools/synth.tcl $* $(abspath $(BUILD))/synth/$* $(SYNTH_THREADS) \
	  > $(BUILD)/synth/$*/synth.log 2>&1 || { tail -20 $(BUILD)/synth/$*/synth.log; exit 1; }
	@$(PYTHON) tools/synth_report.py $(BUILD)/synth/$* $*

