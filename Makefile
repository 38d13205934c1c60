# Scoter-SM build, lint and test targets.

BUILD ?= build
BUILDS := small large
JOBS ?= $(shell nproc)
PYTHON ?= python3

VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
CC ?= cc

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

# Compiler cache for the generated C++, when it is installed. The runtime library of the
# simulator is then compiled once for all unit testbenches, and a mutant recompiles only what
# its mutation changed.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(abspath $(BUILD))
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif
KNOWN_ISSUES := dv/known_issues.txt

# Tool-specific targets: elab, synthesis (synth), layout (pnr), the gate-level reset check
# (gate-reset), the top-level test on the netlist (gate-test) and the second simulator (second-sim).
include tools/flow.mk

.PHONY: all ci lint lint-verilator lint-slang test unit top second-sim elab mutants coverage formal formal-long equiv model clean

all: ci

# The steps of a group run at once and the groups run in order, because make coverage and make
# mutants take the builds and verdicts of make test. Each step's output is shown when it ends,
# with its wall and CPU time.
CI_GROUPS := lint,elab,formal,equiv,test coverage,mutants

ci:
	@mkdir -p $(BUILD)/ci
	@start=$$(date +%s); \
	for group in $(CI_GROUPS); do \
	  pids=""; \
	  for step in $$(echo $$group | tr , ' '); do \
	    bash -c 'TIMEFORMAT="ci step $$0: %R s wall, %U s user, %S s system"; \
	      { time $$1 --no-print-directory $$0 > $$2/$$0.log 2>&1; } 2> $$2/$$0.time; \
	      code=$$?; cat $$2/$$0.log $$2/$$0.time; exit $$code' $$step "$(MAKE)" $(BUILD)/ci & \
	    pids="$$pids $$!"; \
	  done; \
	  status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	  test $$status = 0 || { echo "ci: a step of $$group failed"; exit 1; }; \
	done; \
	echo "ci: $$(( $$(date +%s) - start )) s wall from lint to mutants"

# LINT
lint: lint-verilator lint-slang

# The SECDED encoder and decoder are linted as tops of their own until a unit instantiates them.
# They depend on no build, so Verilator reads them alone. With the core's file list and another
# top, every parameter of the core's packages would be reported as unused.
ECC_TOPS := sct_ecc_enc sct_ecc_dec
ECC_SOURCES := rtl/ecc/sct_ecc_pkg.sv rtl/ecc/sct_ecc_enc.sv rtl/ecc/sct_ecc_dec.sv

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -F rtl/sct_$$b.f rtl/lint.vlt --top-module sct_core || exit 1; \
	done
	@for top in $(ECC_TOPS); do \
	  echo "lint verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt $(ECC_SOURCES) --top-module $$top || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint slang $$b"; \
	  $(SLANG) -q -F rtl/sct_$$b.f --top sct_core $(addprefix --top ,$(ECC_TOPS)) || exit 1; \
	done

# TESTS
# The tests run on coverage builds, so make coverage measures these same runs when the sources
# have not changed since, and make mutants starts from these builds. The unit testbenches and the
# second simulator fill the cores while the top-level harnesses compile.
test:
	@$(MAKE) --no-print-directory -j$(JOBS) top $(addprefix unit-,$(UNIT_TESTS)) second-sim

unit:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	@$(PYTHON) dv/run_unit.py --unit $* --build $(BUILD)/unit --known $(KNOWN_ISSUES) --jobs 1 --coverage

# The run times of each run land in $(BUILD)/top/run_times.txt, the form of dv/tests/run_times.txt,
# which orders the tests.
top:
	@$(PYTHON) dv/tests/run_top.py --build $(BUILD)/top --builds small,large --known $(KNOWN_ISSUES) --jobs $(JOBS) \
	  --coverage --write-times $(BUILD)/top/run_times.txt

# COVERAGE
coverage:
	@$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD)/cov --test-build $(BUILD) --known $(KNOWN_ISSUES) --jobs $(JOBS)

# MUTANTS
# One mutant per job, each built on a single core from the builds of make test.
mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --known $(KNOWN_ISSUES) \
	  --jobs 1 --parallel $(JOBS) --test-build $(BUILD)

# FORMAL
# Each entry is <folder>:<task>; the bounded latency task of sct_converge runs outside CI.
FORMAL_JOBS := converge:conserve converge:progress opc: ecc:
FORMAL_LONG_JOBS := converge:latency
SBY ?= sby

formal:
	@$(MAKE) --no-print-directory formal-run FORMAL_LIST="$(FORMAL_JOBS)"

formal-long:
	@$(MAKE) --no-print-directory formal-run FORMAL_LIST="$(FORMAL_LONG_JOBS)"

formal-run:
	@mkdir -p $(BUILD)/formal
	@for job in $(FORMAL_LIST); do \
	  folder=$${job%%:*}; task=$${job#*:}; \
	  sby_file=$$(cd formal/$$folder && ls *.sby); \
	  work=$(abspath $(BUILD))/formal/$$folder$${task:+_$$task}; \
	  rm -rf $$work; \
	  echo "formal $$folder $$task"; \
	  (cd formal/$$folder && $(SBY) -f -d $$work $$sby_file $$task) > $$work.log 2>&1 || { tail -20 $$work.log; exit 1; }; \
	  grep -q "DONE (PASS" $$work.log || { tail -20 $$work.log; exit 1; }; \
	done

# MUTANT EQUIVALENCE
# Each entry is <mutant>:<eqy file>; only a finished proof passes. The proofs run at once.
EQUIV_JOBS := M24:formal/equiv/sfu.eqy M38:formal/equiv/fma_half.eqy M46:formal/equiv/mma.eqy

equiv:
	@pids=""; for job in $(EQUIV_JOBS); do \
	  $(PYTHON) formal/equiv/run_equiv.py --mutant $${job%%:*} --config $${job#*:} \
	    --build $(abspath $(BUILD))/equiv --jobs 2 & pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; exit $$status

# PROTOCOL MODELS (outside CI)
# Besides the defaults in the files, each model runs with two MSHRs or an abort. The message
# model's two-MSHR run is the smallest size with a stale and a fresh MSHR of one line. Both abort
# runs have three instructions in all, since four ran past five minutes. The pipeline model also
# runs with three lines and no write by another core (the smallest size at which a fresh miss
# meets a held unit). Its two-MSHR run takes more than five minutes and is left out. The error
# runs answer one refill with an error.
MODEL_ABORT := -e 's/^  TOTAL: WARPS \* OPS;/  TOTAL: 3;/' -e 's/^  ABORTS: 0; /  ABORTS: 1; /'
MODEL_PIPE_LINES := -e 's/^  LINES: 2; /  LINES: 3; /' -e 's/^  EXTERNAL: 1; /  EXTERNAL: 0; /'
MODEL_ERROR := -e 's/^  ERRORS: 0; /  ERRORS: 1; /'
MODEL_RUNS := sct_mem_msg_two_mshrs sct_mem_msg_abort sct_mem_msg_error sct_l1d_pipe_abort \
  sct_l1d_pipe_three_lines sct_l1d_pipe_error

model:
	@mkdir -p $(BUILD)/model
	@sed 's/^  MSHRS: 1;/  MSHRS: 2;/' model/sct_mem_msg.m > $(BUILD)/model/sct_mem_msg_two_mshrs.m
	@sed $(MODEL_ABORT) model/sct_mem_msg.m > $(BUILD)/model/sct_mem_msg_abort.m
	@sed $(MODEL_ERROR) model/sct_mem_msg.m > $(BUILD)/model/sct_mem_msg_error.m
	@sed $(MODEL_ABORT) model/sct_l1d_pipe.m > $(BUILD)/model/sct_l1d_pipe_abort.m
	@sed $(MODEL_PIPE_LINES) model/sct_l1d_pipe.m > $(BUILD)/model/sct_l1d_pipe_three_lines.m
	@sed $(MODEL_ERROR) model/sct_l1d_pipe.m > $(BUILD)/model/sct_l1d_pipe_error.m
	@for c in sct_mem_msg:sct_mem_msg_two_mshrs:1 sct_mem_msg:sct_mem_msg_abort:2 \
	  sct_mem_msg:sct_mem_msg_error:1 sct_l1d_pipe:sct_l1d_pipe_abort:2 \
	  sct_l1d_pipe:sct_l1d_pipe_three_lines:2 sct_l1d_pipe:sct_l1d_pipe_error:1; do \
	  set -- $$(echo $$c | tr : ' '); \
	  n=$$(diff model/$$1.m $(BUILD)/model/$$2.m | grep -c '^>'); \
	  test "$$n" = "$$3" || { echo "model: $$2 changes $$n lines, not $$3"; exit 1; }; \
	done
	@for m in model/*.m $(addprefix $(BUILD)/model/,$(addsuffix .m,$(MODEL_RUNS))); do \
	  n=$$(basename $$m .m); \
	  $(RUMUR) --deadlock-detection stuttering --pack-state off --threads $(JOBS) \
	    --output $(BUILD)/model/$$n.c $$m || exit 1; \
	  $(CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread || exit 1; \
	  echo "model $$n"; \
	  timeout 1800 $(BUILD)/model/$$n || exit 1; \
	done

clean:
	rm -rf $(BUILD)
