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

# The SECDED encoder and decoder alone against the codec budget of syn/sct_ecc.sdc. The target
# reports the latest arrival at each output group and judges nothing.
ECC_CODEC_TOPS := sct_ecc_enc sct_ecc_dec

.PHONY: synth-ecc

synth-ecc:
	@for top in $(ECC_CODEC_TOPS); do \
	  out=$(BUILD)/synth/ecc/$$top; rm -rf $$out && mkdir -p $$out; \
	  $(GATESYN) tools/synth.tcl small $(abspath $(BUILD))/synth/ecc/$$top 1 $$top $(abspath syn/sct_ecc.sdc) \
	    > $$out/synth.log 2>&1 || { tail -20 $$out/synth.log; exit 1; }; \
	  grep -q "arrival at" $$out/paths.txt || { echo "synth-ecc: no path report for $$top"; exit 1; }; \
	  echo "synth-ecc $$top: $$(grep '^cells' $$out/results.txt), $$(grep '^worst slack' $$out/results.txt) ps"; \
	  awk '/arrival at/ {name=$$4; sub(/\[.*/, "", name); if (!(name in seen)) {seen[name]=1; print "  " name ": " $$1 " ps"}}' \
	    $$out/paths.txt; \
	done

# LAYOUT
# Each unit of the small build is synthesized alone, laid out by the stock flow under laypnr,
# and its routed netlist is proved against the RTL. syn/layout/pnr_report.py judges the runs.
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
PNR_UNITS ?= regs sched dispatch fetch converge l1d fma sfu alu opc lsu mma
PNR_CORES ?= 2
PNR_DIR = $(abspath $(BUILD))/pnr
ASAP7_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32
# The proof takes the macros from their Liberty models, not from the boxes file of the reference.
# With the boxes file alone the synthesis stages name undefined cells, and eqcheck leaves them out.
MACRO_LIBS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

.PHONY: pnr

pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(PYTHON) syn/layout/pnr_report.py $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/in
	@echo "pnr sct_$*"
	@$(GATESYN) tools/synth.tcl small $(PNR_DIR)/$*/in $(PNR_CORES) sct_$* \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -5 $(PNR_DIR)/$*/synth.log; exit 1; }
	@MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/layout/config.mk) \
	  UNIT=sct_$* UNIT_NETLIST=$(PNR_DIR)/$*/in/sct_$*.v WORK_HOME=$(PNR_DIR)/$*/flow \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -5 $(PNR_DIR)/$*/flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-proof-$*

# The proof alone proves a finished layout against the RTL as it now stands.
pnr-proof-%:
	@rm -f $(PNR_DIR)/$*/equivalence.rc
	@cp $(PNR_DIR)/$*/flow/results/asap7/sct_$*/base/6_final.v $(PNR_DIR)/$*/in/routed.v
	@cd rtl && $(GATESYN) ref --top sct_$* $(addprefix --lib ,$(ASAP7_LIBS)) $(addprefix --blackbox ,$(MACROS)) \
	  --ignore-assertions -o $(PNR_DIR)/$*/in/ref.v pkg/sct_cfg_small.sv -F sct_files.f -F sct_macros.f \
	  > $(PNR_DIR)/$*/ref.log 2>&1 || { tail -5 $(PNR_DIR)/$*/ref.log; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - 'in/ref.v'"; \
	   echo "  - 'in/routed.v'"; \
	   echo "verilog_design1_top: 'sct_$*'"; \
	   echo "verilog_design2_top: 'sct_$*'"; \
	   echo "liberty_files: [$(foreach lib,$(ASAP7_LIBS) $(MACRO_LIBS),'$(lib)',) ]" | sed 's/, ]/]/'; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "budget_wall_s: 1800"; } > $(PNR_DIR)/$*/equivalence.yaml
	@cd $(PNR_DIR)/$* && $(EQCHECK) --config equivalence.yaml > equivalence.log 2>&1; \
	  echo $$? > $(PNR_DIR)/$*/equivalence.rc

# GATE LEVEL
# The synthesized small netlist of make synth-small, started from unknown state under the simulator.
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

GATE_JOBS ?= 2

.PHONY: gate-reset gate-test

gate-reset:
	@test -f $(BUILD)/synth/small/sct_core.v || { echo "gate-reset: run make synth-small first"; exit 1; }
	$(POPPY) sim -nospecify --top sct_core_reset_tb rtl/pkg/sct_cfg_small.sv rtl/pkg/sct_pkg.sv \
	  syn/gate/sct_core_reset_tb.sv $(BUILD)/synth/small/sct_core.v $(ASAP7_CELL_MODELS) \
	  rtl/common/macros/fakeram7_64x256.sv rtl/common/macros/fakeram7_256x256.sv \
	  rtl/common/macros/fakeram7_256x32.sv

# The C++ harness through the top-level ports only (poppy verilate), one kernel, checked against
# the reference model. The build takes about 10 GB.
gate-test:
	@test -f $(BUILD)/synth/small/sct_core.v || { echo "gate-test: run make synth-small first"; exit 1; }
	@$(PYTHON) syn/gate/run_gate_test.py --netlist $(BUILD)/synth/small/sct_core.v --build $(BUILD)/gate \
	  --verilator "$(POPPY) verilate" --jobs $(GATE_JOBS) $(ASAP7_CELL_MODELS)
