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

# SECOND SIMULATOR
# Every unit testbench with its bound checkers, and a few short top-level tests through the C++
# harness (poppy verilate), all with assertions on. Poppy exits 1 on $error or a failed
# assertion, and a run that prints no pass line fails too.
POPPY_TOP_TESTS ?= int_ops,fp_ops,sfu,coalesced_bp,misaligned,smem,atomics,mshr_full,bar_diverge,illegal_insn,reset_mid_traffic,gen_mem

.PHONY: second-sim poppy-top

second-sim: $(addprefix poppy-unit-,$(UNIT_TESTS)) poppy-top

poppy-unit-%:
	@mkdir -p $(BUILD)/poppy/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/poppy/$*/vectors > /dev/null; fi
	@$(POPPY) sim -f dv/unit/$*/tb.f --top tb_$* --seed 1 +vectors=$(BUILD)/poppy/$*/vectors \
	  > $(BUILD)/poppy/$*/run.log 2>&1 && grep -q "TEST PASSED" $(BUILD)/poppy/$*/run.log \
	  && echo "poppy unit-$*: PASS" \
	  || { tail -30 $(BUILD)/poppy/$*/run.log; echo "poppy unit-$*: FAIL, see $(BUILD)/poppy/$*/run.log"; exit 1; }

poppy-top:
	@$(PYTHON) dv/tests/run_top.py --build $(BUILD)/poppy/top --builds small --only $(POPPY_TOP_TESTS) \
	  --known /dev/null --jobs $(JOBS) --verilator "$(POPPY) verilate"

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

