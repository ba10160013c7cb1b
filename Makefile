# Gustavia-ROC build and checks
#
# Tool command lines live in tools/tools.mk. Outputs go to build/<target>/.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := help

include tools/tools.mk

PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
RUMUR ?= rumur
CC ?= cc
JOBS ?= $(shell nproc)

# Give BUILD=build/<name> to keep your outputs apart from other runs in the same tree
BUILD ?= build

# Build each unit's testbench in Verilator in make test as well; make ci
# leaves that to make coverage, which builds every unit there and runs every line
TEST_VERILATOR ?= 1

# Units and tops
UNITS := $(patsubst dv/units/%/,%,$(sort $(wildcard dv/units/*/)))
UNIT_MODULES := gr_xdom gr_fcmd gr_trig gr_colmgr gr_l1m gr_wilk gr_ped gr_evb gr_uplink gr_cfg gr_dchain
TOPS := gr_cont_top gr_train_top
RTL_SOURCES := $(shell find rtl -name '*.sv' 2>/dev/null)
ELAB_FILELIST ?= rtl/gr_cont_top.f

# Source files of a file list, and whether some file of a list defines a module
list_sources = $(if $(wildcard $(1)),$(shell grep -v -E '^\s*($$|[-+#]|//)' $(1)))
defines = $(if $(2),$(shell grep -l -E '^\s*module\s+$(1)\b' $(2) 2>/dev/null | head -1))
ready_tops = $(strip $(foreach top,$(TOPS),$(if $(call defines,$(top),$(call list_sources,rtl/$(top).f)),$(top))))
unit_sources = $(or $(call list_sources,$(ELAB_FILELIST)),$(RTL_SOURCES))

# Lint every shipped top, or every unit until the continuous top builds from its list
LINT_FILELISTS ?= $(wildcard $(foreach top,$(TOPS),rtl/$(top).f))
LINT_TOPS ?= $(or $(ready_tops),$(strip $(foreach module,$(UNIT_MODULES),$(if $(call defines,$(module),$(unit_sources)),$(module)))))

# Units whose mutants run in CI
MUTANT_UNITS ?= xdom fcmd trig colmgr l1m wilk ped evb uplink cfg dchain tp tplink fine tabcrc

# ASAP7 slow corner with the RAM macros
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACROS := fakeram7_256x34 fakeram7_128x64 fakeram7_2048x39
MACRO_LIBS := $(foreach macro,$(MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
MACRO_MODELS := $(PLATFORM_DIR)/verilog/fakeram7_256x34.v $(PLATFORM_DIR)/verilog/fakeram7_128x64.sv \
  $(PLATFORM_DIR)/verilog/fakeram7_2048x39.v
CLOCK_GATE_MODULES ?=

# Leave out the cells that the stock flow leaves out on this platform
export SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Map large arrays to the RAM macros in synthesis and its structural checks
export SYNTH_DEFINES := GR_RAM_MACROS

# Name no reset port, because every unit resets from the synchronized reset
export SYNTH_RESET ?=

SYNTH_TOP ?= gr_cont_top
SYNTH_FILELIST ?= rtl/$(SYNTH_TOP).f
SYNTH_SDC ?= syn/$(SYNTH_TOP).sdc

# Murphi models, each with a limit of five minutes
MODELS := $(wildcard dv/murphi/*.m)
MODEL_LIMIT ?= 300
MODEL_CFLAGS := -O2 -mcx16

# Verilator builds of the testbenches
# Warnings do not stop the build: make lint judges the RTL, and the testbench
# code is not linted. The build takes no -j, so that its compiler runs share
# the jobserver that scripts/units.py sets up or finds. Large functions are
# split, because the compiler takes minutes over the single function that
# holds the clocked logic of a top. The runtime library is compiled once for
# every build of a call of scripts/units.py (scripts/runtime_cache.sh).
# The model's code is compiled with -O1, which built the testbenches in 20 to
# 40 % less processor time than the default -Os. The top-level runs took up to
# 8 % longer with it, and the unit runs less time.
VERILATOR_SPLIT ?= 2000
VERILATOR_OPT ?= -O1
VERILATOR_BUILD := $(VERILATOR) --binary --timing --assert -Wno-fatal --output-split-cfuncs $(VERILATOR_SPLIT) \
  -MAKEFLAGS OPT_FAST=$(VERILATOR_OPT) -MAKEFLAGS OBJCACHE=$(abspath scripts/runtime_cache.sh) lint/verilator.vlt

# Model outputs of the top-level runs, shared by the simulator and the
# Verilator runs
MODELS_DIR := $(BUILD)/models

# Runs that the coverage step leaves to the simulator alone
SIMULATOR_ONLY ?= dv/simulator_only.txt

# Every RTL file, packages first, for use until the top file lists exist
write_rtl_list = { ls rtl/pkg/*.sv 2>/dev/null; printf '%s\n' $(sort $(RTL_SOURCES)) | grep -v '^rtl/pkg/'; }

# Fail unless the command exists
require = command -v $(firstword $(1)) >/dev/null 2>&1 || { echo "error: $(firstword $(1)) not found on PATH" >&2; exit 2; }

# Fail unless the file exists
require_file = test -e $(1) || { echo "error: $(1) not found" >&2; exit 2; }

.PHONY: help ci test test-unit verilate-unit lint elab model mutants mutants-unit mutants-draw \
  stats-k10 train-full synth tmr-check gates pnr equiv coverage formal formal-faults versions clean \
  loss loss-one conv-time mutants-eqy fine-bounds

help:
	@echo "make ci                      lint, test, elab, formal, formal-faults, coverage and the mutants of MUTANT_UNITS, side by side"
	@echo "make test                    every unit in the simulator and in Verilator"
	@echo "make test-unit UNIT=name     one unit in the simulator (RUNS=a,b for some runs)"
	@echo "make verilate-unit UNIT=name one unit's first run in Verilator"
	@echo "make lint                    Verilator and slang on each top's file list"
	@echo "make elab                    structural checks of LINT_TOPS by synthesis"
	@echo "make model                   Murphi models"
	@echo "make mutants                 every mutant (mutants-unit UNIT=name for one unit)"
	@echo "make mutants-eqy             equivalence proofs of the mutants that survive their tests"
	@echo "make loss                    continuous loss target over 2 million bunches, both time sources and AUTO (outside CI)"
	@echo "make conv-time               column conversion time at 8 to 12 bits, Wilkinson, interpolator and AUTO"
	@echo "make stats-k10               pedestal statistics over 1,024 events at the top (outside CI)"
	@echo "make fine-bounds             edge to write and read age of the fine time stamps against their bounds"
	@echo "make train-full              full-memory train conversion and readout targets, EXTERNAL and AUTO (outside CI)"
	@echo "make coverage                line and branch coverage of the RTL over every unit run"
	@echo "make formal                  every proof in dv/formal, with the depth of each bounded one"
	@echo "make formal-faults           planted faults that the simulator twins of the proofs must catch"
	@echo "make synth                   synthesis of $(SYNTH_TOP) at the slow corner"
	@echo "make tmr-check               three flop banks per triplicated register in the synthesized netlist"
	@echo "make gates                   GATE_RUNS on the synthesized netlists from unknown values (outside CI)"
	@echo "make pnr                     synthesis, layout and equivalence of PNR_TOPS (both tops, outside CI)"
	@echo "make equiv                   equivalence of the routed netlists of make pnr with the RTL"
	@echo "make versions                versions of the tools"

# Every step of make ci, the longest first. They run side by side and share
# JOBS slots through the make jobserver, and each step also runs on its own.
CI_STEPS ?= formal coverage test $(addprefix mutants-unit@,$(MUTANT_UNITS)) mutants-eqy formal-faults lint elab
CI_DIR := $(BUILD)/ci

# Processor seconds of the children of a recipe shell, from the output of
# times in that shell. times must run in the recipe shell itself, because a
# subshell has no children of its own.
cpu_seconds = awk 'END { for (i = 1; i <= 2; i++) { split($$i, part, "m"); total += part[1] * 60 + part[2] } printf "%d", total }' $(1)

# Run every step even after a failure, so one CI run reports them all
ci:
	@rm -rf $(CI_DIR); mkdir -p $(CI_DIR)
	@echo "make ci: $(words $(CI_STEPS)) steps side by side in $(JOBS) slots, logs in $(CI_DIR)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix ci-step@,$(CI_STEPS)) || true; \
	failed=""; \
	for step in $(CI_STEPS); do \
	  code=$$(cat $(CI_DIR)/$$step.code 2>/dev/null || echo missing); \
	  if [ "$$code" != 0 ]; then \
	    failed="$$failed $$step"; \
	    echo; echo "--- log of $$step (exit $$code)"; cat $(CI_DIR)/$$step.log 2>/dev/null || true; \
	  fi; \
	done; \
	times > $(CI_DIR)/times; \
	echo "make ci took $$(( $$(date +%s) - start )) s and $$($(call cpu_seconds,$(CI_DIR)/times)) processor seconds"; \
	if [ -z "$$failed" ]; then echo "PASS: make ci"; else echo "FAIL: make ci ($${failed# })"; exit 1; fi

# One step of make ci, with its output in its own log
ci-step@%:
	@step=$*; target=$${step%@*}; unit=$${step#*@}; \
	if [ "$$target" = "$$step" ]; then unit=""; fi; \
	options=$${unit:+UNIT=$$unit}; \
	if [ "$$target" = test ]; then options=TEST_VERILATOR=0; fi; \
	log=$(CI_DIR)/$$step.log; start=$$(date +%s); \
	echo "=== make $$target$${options:+ $$options} started"; \
	code=0; $(MAKE) --no-print-directory $$target $$options > $$log 2>&1 || code=$$?; \
	echo $$code > $(CI_DIR)/$$step.code; \
	result=$$(grep -E '^(PASS|FAIL)' $$log | tail -1 || true); \
	times > $(CI_DIR)/$$step.times; \
	echo "=== make $$target$${options:+ $$options}: $${result:-no result line}, exit $$code, $$(( $$(date +%s) - start )) s, $$($(call cpu_seconds,$(CI_DIR)/$$step.times)) processor seconds"

# Unit tests

test-unit:
	@test -n "$(UNIT)" || { echo "error: give UNIT=<name>" >&2; exit 2; }
	@$(call require_file,dv/units/$(UNIT))
	@$(PYTHON) scripts/units.py --build-dir $(BUILD)/test --models-dir $(MODELS_DIR) run $(UNIT) \
	  --compile "$(SIM_COMPILE)" --run "$(SIM_RUN)" \
	  --jobs $(JOBS) $(if $(RUNS),--runs $(RUNS)) $(if $(SIM_TIMEOUT),--timeout $(SIM_TIMEOUT))

verilate-unit:
	@test -n "$(UNIT)" || { echo "error: give UNIT=<name>" >&2; exit 2; }
	@$(call require,$(VERILATOR))
	@$(call require_file,dv/units/$(UNIT))
	@$(PYTHON) scripts/units.py --build-dir $(BUILD)/test --models-dir $(MODELS_DIR) verilate $(UNIT) \
	  --verilator "$(VERILATOR_BUILD)" --jobs $(JOBS)

# Every unit in one pool, so that the runs of one unit fill the slots that
# another leaves idle
test:
	@test -n "$(UNITS)" || { echo "error: no unit folder under dv/units" >&2; exit 2; }
	@status=0; \
	$(PYTHON) scripts/units.py --build-dir $(BUILD)/test --models-dir $(MODELS_DIR) run $(UNITS) \
	  --compile "$(SIM_COMPILE)" --run "$(SIM_RUN)" \
	  --jobs $(JOBS) $(if $(SIM_TIMEOUT),--timeout $(SIM_TIMEOUT)) || status=1; \
	if [ "$(TEST_VERILATOR)" = 1 ]; then \
	  $(call require,$(VERILATOR)); \
	  $(PYTHON) scripts/units.py --build-dir $(BUILD)/test --models-dir $(MODELS_DIR) verilate $(UNITS) \
	    --verilator "$(VERILATOR_BUILD)" --jobs $(JOBS) || status=1; \
	fi; \
	$(PYTHON) scripts/units.py --build-dir $(BUILD)/test summary $(UNITS) \
	  $(if $(filter 0,$(TEST_VERILATOR)),--no-verilator) || status=1; \
	if [ $$status -eq 0 ]; then echo "PASS: make test"; else echo "FAIL: make test"; fi; \
	exit $$status

# Lint

lint:
	@$(call require,$(VERILATOR))
	@$(call require,$(SLANG))
	@mkdir -p $(BUILD)/lint
	@lists="$(LINT_FILELISTS)"; \
	if [ -z "$$lists" ]; then \
	  test -n "$(RTL_SOURCES)" || { echo "error: no file list and no RTL" >&2; exit 2; }; \
	  echo "note: no top file list yet, linting every RTL file"; \
	  lists=$(BUILD)/lint/rtl.f; $(write_rtl_list) > $$lists; \
	fi; \
	status=0; \
	for list in $$lists; do \
	  top=$$(basename $$list .f); \
	  sources=$$(grep -v -E '^\s*($$|[-+#]|//)' $$list || true); \
	  if [ -n "$$sources" ] && grep -q -E "^\s*module\s+$$top\b" $$sources; then \
	    verilator_top="--top-module $$top"; slang_top="--top $$top"; \
	  else \
	    echo "note: module $$top not found, linting every module of $$list"; \
	    verilator_top=""; slang_top=""; \
	  fi; \
	  echo "lint $$list (Verilator)"; \
	  if $(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $$list $$verilator_top \
	      > $(BUILD)/lint/$$top-verilator.log 2>&1; then \
	    echo "  PASS  Verilator $$top"; \
	  else \
	    cat $(BUILD)/lint/$$top-verilator.log; echo "  FAIL  Verilator $$top"; status=1; \
	  fi; \
	  echo "lint $$list (slang)"; \
	  if $(SLANG) -q -f $$list $$slang_top > $(BUILD)/lint/$$top-slang.log 2>&1; then \
	    echo "  PASS  slang $$top"; \
	  else \
	    cat $(BUILD)/lint/$$top-slang.log; echo "  FAIL  slang $$top"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make lint"; else echo "FAIL: make lint"; fi; \
	exit $$status

# Structural checks: latches, loops, undriven and multiply driven nets

elab:
	@$(call require,$(SYNTH_LINT_EXE))
	@test -n "$(LINT_TOPS)" || { echo "error: LINT_TOPS is empty (no unit or top module in rtl/)" >&2; exit 2; }
	@for model in $(MACRO_MODELS); do $(call require_file,$$model); done
	@mkdir -p $(BUILD)/elab
	@status=0; \
	fallback=$(BUILD)/elab/rtl.f; $(write_rtl_list) > $$fallback; \
	for top in $(LINT_TOPS); do \
	  list=$(ELAB_FILELIST); \
	  if [ -f rtl/$$top.f ]; then list=rtl/$$top.f; fi; \
	  if [ ! -f $$list ]; then echo "note: $$list not found, reading every RTL file"; list=$$fallback; fi; \
	  echo "elab $$top ($$list)"; \
	  if $(SYNTH_LINT) --top $$top -f $$list > $(BUILD)/elab/$$top.log 2>&1; then \
	    echo "  PASS  $$top"; \
	  else \
	    cat $(BUILD)/elab/$$top.log; echo "  FAIL  $$top"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make elab"; else echo "FAIL: make elab"; fi; \
	exit $$status

# Murphi models

model:
	@$(call require,$(RUMUR))
	@$(call require,$(CC))
	@test -n "$(MODELS)" || { echo "error: no model in dv/murphi" >&2; exit 2; }
	@mkdir -p $(BUILD)/model
	@status=0; \
	for model in $(MODELS); do \
	  name=$$(basename $$model .m); \
	  out=$(BUILD)/model/$$name; \
	  echo "model $$model"; \
	  if ! $(RUMUR) --output $$out.c $$model > $$out.log 2>&1 \
	      || ! $(CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread >> $$out.log 2>&1; then \
	    tail -20 $$out.log; echo "  FAIL  $$name (does not build)"; status=1; continue; \
	  fi; \
	  code=0; timeout $(MODEL_LIMIT) $$out >> $$out.log 2>&1 || code=$$?; \
	  if [ $$code -eq 0 ]; then \
	    echo "  PASS  $$name"; \
	  elif [ $$code -eq 124 ]; then \
	    echo "  FAIL  $$name (no end within $(MODEL_LIMIT) s)"; status=1; \
	  else \
	    tail -40 $$out.log; echo "  FAIL  $$name (exit $$code)"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make model"; else echo "FAIL: make model"; fi; \
	exit $$status

# Mutants

mutants:
	@$(PYTHON) scripts/mutants.py run

mutants-unit:
	@test -n "$(UNIT)" || { echo "error: give UNIT=<name>" >&2; exit 2; }
	@$(PYTHON) scripts/mutants.py run --unit $(UNIT)

mutants-draw:
	@test -n "$(UNIT)" || { echo "error: give UNIT=<name>" >&2; exit 2; }
	@$(PYTHON) scripts/mutants.py draw --unit $(UNIT)

mutants-eqy:
	@$(call require,eqy)
	@$(PYTHON) scripts/mutants.py prove --jobs $(JOBS)

# Loss target: 10-bit conversion, latency 128, one bunch in ten with a hit,
# 100 kHz Poisson accepts, 2 million bunches, fewer than 0.1 % of accepts lost.
# Every hit has a TOT and the trigger-primitive link runs, so no closure may be
# lost and every link word must match the model. The runs of LOSS_RUNS are made
# one after the other: the Wilkinson time, the interpolator, whose stamps must
# be within one unit of the model, and AUTO gain selection with charges on both
# sides of the switch level, whose picks must match the model, and the
# Wilkinson time again with both signature compares enabled after their
# references are written, which must declare no fault while both pass counts
# advance.
LOSS_DIR := $(BUILD)/loss
LOSS_RUNS ?= wilkinson interp auto checks
LOSS_BUNCHES ?= 2000000
LOSS_CASE_wilkinson := loss_long
LOSS_CASE_interp := loss_long_interp
LOSS_CASE_auto := loss_long_auto
LOSS_CASE_checks := loss_long_checks
LOSS_SEED_wilkinson := 20
LOSS_SEED_interp := 21
LOSS_SEED_auto := 22
LOSS_SEED_checks := 23
LOSS_OPTIONS_wilkinson := --time-src wilkinson
LOSS_OPTIONS_interp := --time-src interp
LOSS_OPTIONS_auto := --time-src wilkinson --gain auto
LOSS_OPTIONS_checks := --time-src wilkinson --checks
loss:
	@failed=""; \
	for run in $(LOSS_RUNS); do \
	  case $$run in wilkinson|interp|auto|checks) ;; *) echo "FAIL: make loss (unknown run $$run)"; exit 1;; esac; \
	  echo "loss: run $$run, log $(LOSS_DIR)/$$run/loss.log"; \
	  $(MAKE) --no-print-directory loss-one LOSS_ONE=$$run || failed="$$failed $$run"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL: make loss (missed:$$failed)"; exit 1; fi; \
	echo "PASS: make loss ($(strip $(LOSS_RUNS)))"

loss-one:
	@mkdir -p $(LOSS_DIR)/$(LOSS_ONE)/model
	@echo "loss $(LOSS_ONE): generating $(LOSS_BUNCHES) bunches and running the model"
	$(PYTHON) dv/model/gen_loss.py --bunches $(LOSS_BUNCHES) $(LOSS_OPTIONS_$(LOSS_ONE)) \
	  --out $(LOSS_DIR)/$(LOSS_ONE)/model/$(LOSS_CASE_$(LOSS_ONE)).stim \
	  --model-out $(LOSS_DIR)/$(LOSS_ONE)/model/$(LOSS_CASE_$(LOSS_ONE)) --max-lost-fraction 0.001
	@echo "loss $(LOSS_ONE): simulating"
	@status=0; \
	$(SIM_RUN) dv/units/cont_top/files.f tb_cont_top $(LOSS_DIR)/sim $(LOSS_SEED_$(LOSS_ONE)) \
	  +case=$(LOSS_CASE_$(LOSS_ONE)) +stim=$(LOSS_DIR)/$(LOSS_ONE)/model/$(LOSS_CASE_$(LOSS_ONE)).stim \
	  +model_dir=$(LOSS_DIR)/$(LOSS_ONE)/model +loss_target=0.001 | tee $(LOSS_DIR)/$(LOSS_ONE)/loss.log || status=$$?; \
	$(PYTHON) scripts/loss_figures.py $(LOSS_DIR)/$(LOSS_ONE)/loss.log --run $(LOSS_ONE) --limit 0.001; \
	if [ $$status -ne 0 ]; then echo "FAIL: loss $(LOSS_ONE) (simulator exit $$status)"; exit 1; fi

# Column conversion time at the top: five columns back to back in each block,
# 8 to 12 bits, each resolution with the Wilkinson time and then with the
# interpolator, and then each in AUTO with both charge samples converted,
# every comparator left to time out (outside CI)
CONV_TIME_DIR := $(BUILD)/conv_time
conv-time:
	@mkdir -p $(CONV_TIME_DIR)/model
	@echo "conv-time: generating the stimulus and running the model"
	$(PYTHON) dv/model/gen_conv_time.py --out $(CONV_TIME_DIR)/conv_time.stim \
	  --model-out $(CONV_TIME_DIR)/model/conv_time
	@echo "conv-time: simulating"
	@status=0; \
	$(SIM_RUN) dv/units/cont_top/files.f tb_cont_top $(CONV_TIME_DIR)/sim 80 +case=conv_time \
	  +stim=$(CONV_TIME_DIR)/conv_time.stim +model_dir=$(CONV_TIME_DIR)/model +conv_time \
	  | tee $(CONV_TIME_DIR)/conv_time.log || status=$$?; \
	$(PYTHON) scripts/conv_time.py $(CONV_TIME_DIR)/conv_time.log $(CONV_TIME_DIR)/model/conv_time/plan.txt; \
	if [ $$status -ne 0 ]; then echo "FAIL: conv-time (simulator exit $$status)"; exit 1; fi

# Bounds of the fine time stamps: the worst edge to write and read age of the
# burst run and the back-to-back drain run of the gr_fine unit, and of the
# top-level run that adds the uplink's turns on the derandomizer port
FINE_BOUNDS_RUNS := burst_guard drain_back_to_back
FINE_BOUNDS_TOP_RUNS := fine_contention
FINE_EDGE_TO_WRITE_MAX := 320
FINE_READ_AGE_MAX := 480
fine-bounds:
	@status=0; \
	$(PYTHON) scripts/units.py --build-dir $(BUILD)/test run fine --compile "$(SIM_COMPILE)" --run "$(SIM_RUN)" \
	  --jobs $(JOBS) --runs $$(echo $(FINE_BOUNDS_RUNS) | tr ' ' ',') || status=1; \
	$(PYTHON) scripts/units.py --build-dir $(BUILD)/test run cont_top --compile "$(SIM_COMPILE)" --run "$(SIM_RUN)" \
	  --jobs $(JOBS) --runs $$(echo $(FINE_BOUNDS_TOP_RUNS) | tr ' ' ',') || status=1; \
	for run in $(addprefix fine/,$(FINE_BOUNDS_RUNS)) $(addprefix cont_top/,$(FINE_BOUNDS_TOP_RUNS)); do \
	  log=$(BUILD)/test/$$run.log; \
	  edge=$$(sed -n 's/^figure edge_to_write: \([0-9][0-9]*\)$$/\1/p' $$log 2>/dev/null | tail -1); \
	  age=$$(sed -n 's/^figure read_age: \([0-9][0-9]*\)$$/\1/p' $$log 2>/dev/null | tail -1); \
	  if [ -z "$$edge" ] || [ -z "$$age" ]; then \
	    echo "  FAIL  $$run: figures missing from $$log"; status=1; continue; \
	  fi; \
	  verdict=PASS; \
	  if [ $$edge -gt $(FINE_EDGE_TO_WRITE_MAX) ] || [ $$age -gt $(FINE_READ_AGE_MAX) ]; then verdict=FAIL; status=1; fi; \
	  echo "  $$verdict  $$run: edge to write at most $$edge core cycles (bound $(FINE_EDGE_TO_WRITE_MAX)), read age at most $$age (bound $(FINE_READ_AGE_MAX))"; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make fine-bounds"; else echo "FAIL: make fine-bounds"; fi; \
	exit $$status

# Pedestal statistics over 1,024 events (K = 10) at the top, read back
# through the indirect window and checked against NumPy (outside CI)
STATS_DIR := $(BUILD)/stats
stats-k10:
	@mkdir -p $(STATS_DIR)/model
	$(PYTHON) dv/model/gen_cases.py --case stats_k10 --out $(STATS_DIR) --model-out $(STATS_DIR)/model
	$(SIM_RUN) dv/units/cont_top/files.f tb_cont_top $(STATS_DIR)/sim 30 +case=stats_k10 \
	  +stim=$(STATS_DIR)/stats_k10.stim +model_dir=$(STATS_DIR)/model | tee $(STATS_DIR)/stats.log
	@grep -q "PASS" $(STATS_DIR)/stats.log && ! grep -q "FAIL" $(STATS_DIR)/stats.log

# Train targets at the top: a full memory in each of four chips at 12 bits
# converts within 139,000 core cycles, and each record leaves within
# 20,000 bunch clocks (4 ms at 5 MHz) (outside CI)
TRAIN_FULL_DIR := $(BUILD)/train_full

# Full memories in EXTERNAL and in AUTO, each with the seed of its run in tests.txt
TRAIN_FULL_CASES ?= train_full train_gain_full
TRAIN_CONV_LIMIT := 139000
TRAIN_READOUT_LIMIT := 20000
train-full:
	@mkdir -p $(TRAIN_FULL_DIR)/model
	@status=0; for name in $(TRAIN_FULL_CASES); do \
	  seed=$$(awk -v plusarg=+case=$$name '$$4 == plusarg { print $$3 }' dv/units/train_top/tests.txt); \
	  log=$(TRAIN_FULL_DIR)/$$name.log; \
	  echo "train-full: $$name, seed $$seed, log $$log"; \
	  $(PYTHON) dv/model/gr_train_model.py --stim dv/tests/cases/$$name.stim \
	    --out $(TRAIN_FULL_DIR)/model/$$name || status=1; \
	  $(SIM_RUN) dv/units/train_top/files.f tb_train_top $(TRAIN_FULL_DIR)/sim $${seed:-2} +case=$$name \
	    +model_dir=$(TRAIN_FULL_DIR)/model +conv_limit=$(TRAIN_CONV_LIMIT) +readout_limit=$(TRAIN_READOUT_LIMIT) \
	    2>&1 | tee $$log || status=1; \
	  conv=$$(sed -n 's/^tb_train_top: longest conversion \([0-9]*\) core cycles.*/\1/p' $$log | tail -1); \
	  readout=$$(sed -n 's/^tb_train_top: longest readout \([0-9]*\) bunch clocks.*/\1/p' $$log | tail -1); \
	  verdict=PASS; \
	  if ! grep -q "^PASS" $$log || grep -q "FAIL" $$log || [ -z "$$conv" ] || [ -z "$$readout" ] \
	      || [ $$conv -gt $(TRAIN_CONV_LIMIT) ] || [ $$readout -gt $(TRAIN_READOUT_LIMIT) ]; then \
	    verdict=FAIL; status=1; grep -E "ERROR|FAIL" $$log | head -20; \
	  fi; \
	  echo "  $$verdict  $$name: conversion $${conv:-missing} core cycles (limit $(TRAIN_CONV_LIMIT)), readout $${readout:-missing} bunch clocks (limit $(TRAIN_READOUT_LIMIT)), worst of four chips"; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make train-full"; else echo "FAIL: make train-full"; fi; \
	exit $$status

# Synthesis

synth:
	@$(call require_file,$(SYNTH_FILELIST))
	@$(call require_file,$(SYNTH_SDC))
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set (platform files)" >&2; exit 2; }
	@$(SYNTH) $(SYNTH_TOP) $(SYNTH_FILELIST) $(SYNTH_SDC) $(BUILD)/synth $(ASAP7_SLOW_LIBS) $(MACRO_LIBS)

# Triplicated registers, read from the netlist of make synth
tmr-check:
	@$(PYTHON) scripts/tmr_check.py $(BUILD)/synth/$(SYNTH_TOP).v

# Gate-level runs of both synthesized netlists from unknown values (outside CI)
GATES_DIR := $(BUILD)/gates
GATE_RUNS ?= cont_top/smoke cont_top/fine_random cont_top/gain_random cont_top/sig_load train_top/smoke \
  train_top/sig_resets
CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v

$(BUILD)/synth/%.v: rtl/%.f syn/%.sdc $(RTL_SOURCES)
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$*

gates:
	@for model in $(CELL_MODELS); do $(call require_file,$$model); done
	@status=0; \
	for run in $(GATE_RUNS); do \
	  unit=$${run%/*}; name=$${run#*/}; top=gr_$$unit; work=$(GATES_DIR)/$$unit; \
	  echo "gates $$unit/$$name (netlist $(BUILD)/synth/$$top.v)"; \
	  if ! $(MAKE) -s --no-print-directory $(BUILD)/synth/$$top.v; then \
	    echo "  FAIL  $$unit/$$name: no netlist"; status=1; continue; \
	  fi; \
	  mkdir -p $$work; \
	  if ! dv/units/$$unit/models $$work > $$work/models.log 2>&1; then \
	    cat $$work/models.log; echo "  FAIL  $$unit/$$name: model outputs"; status=1; continue; \
	  fi; \
	  line=$$(grep -E "^$$name\s" dv/units/$$unit/tests.txt || true); \
	  if [ -z "$$line" ]; then echo "  FAIL  $$unit/$$name: not in tests.txt"; status=1; continue; fi; \
	  set -- $${line%%#*}; \
	  log=$$work/$$name.log; start=$$(date +%s); code=0; \
	  echo "  run   $${@:4} (seed $$3), log in $$log"; \
	  $(SIM_GATES) dv/units/$$unit/gates.f $$2 $$work $$3 $${@:4} +unit_work=$$work \
	    $(BUILD)/synth/$$top.v $(CELL_MODELS) > $$log 2>&1 || code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$code -eq 0 ] && grep -q PASS $$log && ! grep -q FAIL $$log; then \
	    echo "  PASS  $$unit/$$name in $$seconds s"; \
	  else \
	    { grep -E 'ERROR|FAIL|error' $$log || true; } | head -20; \
	    echo "  FAIL  $$unit/$$name (exit $$code) in $$seconds s, see $$log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make gates"; else echo "FAIL: make gates"; fi; \
	exit $$status

# Line and branch coverage of the RTL in Verilator, over every unit run but
# those that SIMULATOR_ONLY leaves to the simulator. With any run left out,
# every line and branch outside the exclusions must still be reached.
# Give SIMULATOR_ONLY= to run every line.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MIN ?= 90
# Processor seconds of each coverage run. The runs of the configuration unit
# come close to 600 on a fully loaded machine.
COVERAGE_RUN_LIMIT ?= 1500

coverage:
	@$(call require,$(VERILATOR))
	@$(call require,$(VERILATOR_COVERAGE))
	@test -n "$(UNITS)" || { echo "error: no unit folder under dv/units" >&2; exit 2; }
	@rm -rf $(COVERAGE_DIR); mkdir -p $(COVERAGE_DIR)
	@status=0; \
	$(PYTHON) scripts/units.py --build-dir $(COVERAGE_DIR) --models-dir $(MODELS_DIR) verilate $(UNITS) \
	  --all-runs --coverage $(if $(SIMULATOR_ONLY),--simulator-only $(SIMULATOR_ONLY)) \
	  --jobs $(JOBS) --timeout $(COVERAGE_RUN_LIMIT) --verilator "$(VERILATOR_BUILD) --coverage-line" || status=1; \
	$(PYTHON) scripts/coverage.py --build-dir $(COVERAGE_DIR) --minimum $(COVERAGE_MIN) \
	  $(if $(SIMULATOR_ONLY),--simulator-only $(SIMULATOR_ONLY)) \
	  --verilator-coverage $(VERILATOR_COVERAGE) $(UNITS) || status=1; \
	if [ $$status -eq 0 ]; then echo "PASS: make coverage"; else echo "FAIL: make coverage"; fi; \
	exit $$status

# Formal proofs, all at once on their own or in free slots under make ci,
# each given at most FORMAL_LIMIT seconds.
# A job in bmc mode is bounded and reports its depth, and one in prove mode is unbounded.
FORMAL_JOBS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_LIMIT ?= 1800

formal:
	@$(call require,sby)
	@test -n "$(FORMAL_JOBS)" || { echo "error: no proof in dv/formal" >&2; exit 2; }
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.code
	@case "$$MAKEFLAGS" in *jobserver*) slots="";; *) slots=-j$(words $(FORMAL_JOBS));; esac; \
	$(MAKE) --no-print-directory $$slots $(patsubst dv/formal/%.sby,formal-proof@%,$(FORMAL_JOBS)) || true
	@status=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  log=$(BUILD)/formal/$$name.log; \
	  mode=$$(sed -n 's/^mode[[:space:]]*//p' $$job | head -1); \
	  depth=$$(sed -n 's/^depth[[:space:]]*//p' $$job | head -1); \
	  if [ "$$mode" = bmc ]; then kind="bounded, depth $${depth:-20}"; else kind="unbounded"; fi; \
	  code=$$(cat $(BUILD)/formal/$$name.code 2>/dev/null || echo missing); \
	  elapsed=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log | tail -1); \
	  if [ "$$code" = 0 ] && grep -q 'DONE (PASS' $$log; then \
	    echo "  PASS  $$name: proved, $$kind, $${elapsed:-?} s"; \
	  else \
	    grep -E 'failed assertion|ERROR|counterexample' $$log || tail -20 $$log; \
	    if [ "$$code" = 124 ]; then echo "  FAIL  $$name: no result within $(FORMAL_LIMIT) s"; \
	    else echo "  FAIL  $$name: not proved (exit $$code), see $$log"; fi; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make formal"; else echo "FAIL: make formal"; fi; \
	exit $$status

# One proof, in a slot of the jobserver under make ci
formal-proof@%:
	@echo "formal dv/formal/$*.sby started"
	@code=0; timeout $(FORMAL_LIMIT) sby -f -d $(BUILD)/formal/$* dv/formal/$*.sby \
	  > $(BUILD)/formal/$*.log 2>&1 || code=$$?; \
	echo $$code > $(BUILD)/formal/$*.code

# Planted faults of the proof harnesses, each in a copy under $(BUILD)/formal_faults
formal-faults:
	@$(PYTHON) scripts/formal_faults.py --jobs $(JOBS)

# Layout of each top: synthesis, place and route, the report and the
# equivalence of the routed netlist with the RTL
PNR_TOPS ?= $(TOPS)
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := syn/config.mk
PNR_CORES ?= 4
PNR_CLOCKS := i_clk_core i_clk_bx
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base

# Prove the routed netlist of the shell variable top
pnr_equiv = EQUIV_THREADS=$(PNR_CORES) $(EQUIV) $$top rtl/$$top.f $(call pnr_results,$$top)/6_final.v \
  $(PNR_DIR)/$$top/synth/stages $(PNR_DIR)/$$top/equiv "$(PNR_CLOCKS)" $(ASAP7_SLOW_LIBS) $(MACRO_LIBS)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set (platform files)" >&2; exit 2; }
	@status=0; failed=""; \
	for top in $(PNR_TOPS); do \
	  dir=$(PNR_DIR)/$$top; \
	  echo "=== $$top"; \
	  start=$$(date +%s); \
	  if ! SYNTH_THREADS=$(PNR_CORES) $(SYNTH) $$top rtl/$$top.f syn/$$top.sdc $$dir/synth \
	      $(ASAP7_SLOW_LIBS) $(MACRO_LIBS); then \
	    status=1; failed="$$failed $$top:synth"; continue; \
	  fi; \
	  echo "synthesis of $$top done in $$(( $$(date +%s) - start )) s"; \
	  LAYOUT_CORES=$(PNR_CORES) $(LAYOUT) $$top $(PNR_CONFIG) $$dir/synth/$$top.v syn/$$top.sdc $$dir/flow \
	    || { status=1; failed="$$failed $$top:layout"; continue; }; \
	  $(PYTHON) scripts/pnr_report.py --top $$top --work $$dir/flow | tee $$dir/summary.txt \
	    || { status=1; failed="$$failed $$top:report"; }; \
	  $(pnr_equiv) || { status=1; failed="$$failed $$top:equiv"; }; \
	  echo "$$top done in $$(( $$(date +%s) - start )) s"; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make pnr"; else echo "FAIL: make pnr ($${failed# })"; fi; \
	exit $$status

# Equivalence of each routed netlist of make pnr with its RTL
equiv:
	@status=0; \
	for top in $(PNR_TOPS); do \
	  $(pnr_equiv) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: make equiv"; else echo "FAIL: make equiv"; fi; \
	exit $$status

versions:
	@for command in $(TOOL_VERSION_COMMANDS) "$(VERILATOR) --version" "$(SLANG) --version" \
	  "$(RUMUR) --version" "verible-verilog-format --version"; do \
	  echo "$$command: $$($$command 2>&1 | head -2 | paste -sd " ")"; \
	done

clean:
	rm -rf $(BUILD)/test $(BUILD)/lint $(BUILD)/elab $(BUILD)/model $(BUILD)/mutants $(BUILD)/synth $(BUILD)/coverage $(BUILD)/formal \
	  $(MODELS_DIR) \
	  $(BUILD)/formal_faults $(BUILD)/gates $(PNR_DIR) $(CI_DIR)
