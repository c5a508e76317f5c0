# Fulmar-VENC build targets. Everything is written under build/.
#   lint   Verilator -Wall and slang on each configuration, Verible format check
#   test   unit and top-level tests of dv/tests.list (dv/run_tests.py)
#   elab   Yosys elaboration check of each configuration (syn/elab.tcl)
#   synth  ASAP7 synthesis of each configuration bottom-up (ORFS, one run per unit), then OpenSTA
#          of the assembled top level at the slow corner (needs FLOW_HOME)
#   perf   performance tests of dv/tests_perf.list
#   coverage  line and branch coverage of rtl/ and the required cover points, from the coverage
#          data that make test left in the tests' folders (dv/coverage/fv_cov_report.py)
#   formal SymbiYosys proofs of dv/formal/*/*.sby (an undecided proof fails)
#   format rewrite every .v and .sv file under rtl/ and dv/ with the project's Verible flags
#   mutants  the 30 one-line faults of dv/mutants/mutants.tsv, each against its killing test

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

CONFIGS     := multicam sensor
BUILD       := build
# Tests (and mutants) run at once: by default dv/run_tests.py takes the cores it may run on,
# bounded by the available memory over one whole-encoder build's or run's peak resident size.
JOBS        ?=
JOBS_FLAG   = $(if $(JOBS),-j $(JOBS))
PYTHON      ?= python3
export TMPDIR := /tmp

HDL_FILES   = $(shell find rtl dv -type f \( -name '*.v' -o -name '*.sv' \) | sort)
VERIBLE     = verible-verilog-format --flagfile=lint/verible.flags

.PHONY: all lint lint-verilator lint-slang lint-format format test perf elab coverage formal \
        synth ff-arrays clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	for cfg in $(CONFIGS); do \
	  echo "verilator --lint-only -Wall: fv_venc_$$cfg"; \
	  verilator --lint-only -Wall lint/verilator_waivers.vlt \
	    -f rtl/fv_venc_$$cfg.f --top-module fv_venc_$$cfg; \
	done

lint-slang:
	for cfg in $(CONFIGS); do \
	  echo "slang: fv_venc_$$cfg"; \
	  slang -f lint/slang.flags -f rtl/fv_venc_$$cfg.f --top fv_venc_$$cfg; \
	done

lint-format:
	@echo "verible-verilog-format --verify over rtl/ and dv/ ($(words $(HDL_FILES)) files)"
	$(VERIBLE) --verify --inplace $(HDL_FILES)

format:
	$(VERIBLE) --inplace $(HDL_FILES)

test:
	$(PYTHON) dv/run_tests.py $(JOBS_FLAG) --build-timeout 1800 --run-timeout 2400 dv/tests.list

perf:
	$(PYTHON) dv/run_tests.py $(JOBS_FLAG) --build-timeout 1800 --run-timeout 3600 dv/tests_perf.list

# Coverage of the tests of COVERAGE_LIST (default dv/tests.list) as make test ran them: their
# build folders are FV_BUILD_ROOT when set (as for dv/run_tests.py), else build/tests. The merged
# data, the report (report.txt) and the points not hit (uncovered.txt) go to
# <build folder>/_coverage. The target fails on a missing data file, a tool failure, an unparsed
# line and on every figure below 90% or required bin not hit that dv/coverage/known_misses
# (mirrored in doc/known-issues.rst) does not list. Exclusions: dv/coverage/exclusions; required
# bins of the top-level encoding tests: dv/coverage/fv_venc_enc_cov.bins.
COVERAGE_LIST ?= dv/tests.list
COVERAGE_ROOT ?= $(or $(FV_BUILD_ROOT),$(BUILD)/tests)

coverage:
	mkdir -p $(COVERAGE_ROOT)/_coverage
	$(PYTHON) dv/coverage/fv_cov_report.py --build-root $(COVERAGE_ROOT) \
	  --list $(COVERAGE_LIST) --out $(COVERAGE_ROOT)/_coverage \
	  | tee $(COVERAGE_ROOT)/_coverage/report.txt

# Each proof runs in its own folder under build/formal; sby exits non-zero on a failed or
# undecided proof, and the status line of every task must read PASS as well.
FORMAL_DIR = $(abspath $(BUILD))/formal

formal:
	mkdir -p $(FORMAL_DIR)
	for sby in dv/formal/*/*.sby; do \
	  name=$$(basename $$sby .sby); \
	  echo "sby: $$name"; \
	  (cd $$(dirname $$sby) && sby -f --prefix $(FORMAL_DIR)/$$name $$(basename $$sby)) \
	    > $(FORMAL_DIR)/$$name.log 2>&1 || { tail -20 $(FORMAL_DIR)/$$name.log; exit 1; }; \
	  grep -q "DONE (PASS" $(FORMAL_DIR)/$$name.log || { echo "$$name: no PASS"; exit 1; }; \
	  if grep "DONE (" $(FORMAL_DIR)/$$name.log | grep -v "DONE (PASS"; then \
	    echo "$$name: a task did not pass"; exit 1; \
	  fi; \
	done

elab:
	mkdir -p $(BUILD)/elab
	for cfg in $(CONFIGS); do \
	  echo "yosys elaboration check: fv_venc_$$cfg (log $(BUILD)/elab/fv_venc_$$cfg.log)"; \
	  FV_TOP=fv_venc_$$cfg FV_FILELIST=rtl/fv_venc_$$cfg.f \
	    yosys -q -l $(BUILD)/elab/fv_venc_$$cfg.log -c syn/elab.tcl > /dev/null \
	    || { grep -E 'ERROR|Warning|error:' $(BUILD)/elab/fv_venc_$$cfg.log; exit 1; }; \
	done

# Synthesis (doc/integration.rst, synthesis): each configuration of SYNTH_CONFIGS bottom-up
# (syn/fv_synth.py): each unit's top in its own ORFS run with the parameters of its instance,
# SYNTH_JOBS runs at once, then the top level with the units as black boxes, then OpenSTA of the
# top level assembled from the unit netlists at the slow corner with syn/fv_venc.sdc, so the
# paths between the units are timed. Output under build/synth/<configuration>/: summary.txt
# (cells, flip-flops and macro bits per unit, worst setup slack per clock, worst paths between
# units, crossings outside the crossing cells, worst hold slack per clock at the fast corner),
# sta/timing_wc.rpt and sta/timing_bc.rpt. Fails on a failed run and on a missing or unparsed
# report.
# With SYNTH_TOP (and SYNTH_F, SYNTH_SDC) one module is synthesized and timed on its own with
# its default parameters (timing_wc.rpt for setup, timing_bc.rpt for hold), e.g.
#   make synth SYNTH_TOP=fv_tq_mb SYNTH_F=rtl/tq/tq.f SYNTH_SDC=syn/fv_unit.sdc
SYNTH_CONFIGS ?= $(CONFIGS)
SYNTH_JOBS    ?= 2
SYNTH_F       ?= rtl/fv_venc_multicam.f
SYNTH_SDC     ?= syn/fv_venc.sdc
SYNTH_DIR      = $(CURDIR)/$(BUILD)/synth/$(SYNTH_TOP)
ORFS           = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                 DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_DIR)/orfs \
                 FV_ROOT=$(CURDIR) FV_SYNTH_TOP=$(SYNTH_TOP) FV_SYNTH_F=$(SYNTH_F) \
                 FV_SYNTH_SDC=$(CURDIR)/$(SYNTH_SDC)

# Flip-flop registers above 4,096 bits of each configuration (syn/fv_ff_arrays.py), listed in
# build/synth/<configuration>/ff_arrays.txt.
ff-arrays:
	test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	for cfg in $(SYNTH_CONFIGS); do \
	  $(PYTHON) syn/fv_ff_arrays.py --config $$cfg --out $(BUILD)/synth/$$cfg \
	    --flow-home "$$FLOW_HOME"; \
	done

ifeq ($(origin SYNTH_TOP),undefined)
synth:
	test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	for cfg in $(SYNTH_CONFIGS); do \
	  echo "bottom-up synthesis and timing: fv_venc_$$cfg ($(BUILD)/synth/$$cfg)"; \
	  $(PYTHON) syn/fv_synth.py --config $$cfg --out $(BUILD)/synth/$$cfg \
	    --jobs $(SYNTH_JOBS) --flow-home "$$FLOW_HOME"; \
	done
else
synth:
	test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_DIR)
	rm -f $(SYNTH_DIR)/timing_wc.rpt
	$(ORFS) synth
	for c in wc bc; do \
	  C=$$(echo $$c | tr a-z A-Z); rm -f $(SYNTH_DIR)/timing_$$c.rpt; \
	  FV_NETLIST=$(SYNTH_DIR)/orfs/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v \
	  FV_SDC=$(CURDIR)/$(SYNTH_SDC) FV_REPORT=$(SYNTH_DIR)/timing_$$c.rpt FV_TOP=$(SYNTH_TOP) \
	  FV_LIBS="$$($(ORFS) print-$${C}_LIB_FILES | sed -n "s/^$${C}_LIB_FILES: //p")" \
	    sta -no_init -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/sta_$$c.log 2>&1 \
	    || { tail -20 $(SYNTH_DIR)/sta_$$c.log; exit 1; }; \
	  grep -q "^FV_SLACK" $(SYNTH_DIR)/timing_$$c.rpt || exit 1; \
	done
	@echo "Timing of the synthesized netlist (ps), setup at the slow corner:"
	@echo "  $(SYNTH_DIR)/timing_wc.rpt; hold at the fast corner: $(SYNTH_DIR)/timing_bc.rpt"
	grep -E "^FV_SLACK setup" $(SYNTH_DIR)/timing_wc.rpt
	grep -E "^FV_SLACK hold" $(SYNTH_DIR)/timing_bc.rpt
endif

# Mutants (doc/mutants.rst): the 30 deliberate one-line faults of dv/mutants/mutants.tsv, each
# planted in a copy under build/mutants/<n>/ and run against its killing test; fails when a
# mutant survives without a waiver, is not killed by the test's own check, or cannot be run.
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(JOBS_FLAG) --out $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
