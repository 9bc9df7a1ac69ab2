# =============================================================================
# Makefile : Apus-DSP build, lint, elaboration and tests
# =============================================================================

SHELL        := /bin/bash
BUILD        ?= build
JOBS         ?= $(shell nproc)
SEED         ?= 1
COPT         ?= -O1
TEST_JOBS    ?= $(JOBS)
export TMPDIR := /tmp
export TERM   ?= xterm

# Mutant builds differ from the baseline in one module, so a compiler cache
# shared by every copy of the tree serves most of their objects.
# The copies compile in other folders with the same relative command lines,
# so the cache key must not hold the folder.
export OBJCACHE   ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_NOHASHDIR ?= 1
export CCACHE_BASEDIR ?= $(CURDIR)

VERILATOR    ?= verilator
VFLAGS       = --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
                -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
                --output-split 20000 -O1 -CFLAGS "$(COPT)"
# PLUSARGS adds run-time options, for example +stop_first in the mutant runs
PLUSARGS     ?=
RUNFLAGS     := +verilator+rand+reset+2 +verilator+seed+$(SEED) $(PLUSARGS)

# reduced size for the shared top-level build, full size for the targets
SMALL_TAPS   := -GECHO_TAPS=32 -GNEXT_TAPS=16
UNITS        := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint elab test units units_full tb tb_full test_top test_long targets targets_long sweep widths formal synth gatesim pnr mutants clean coverage

all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the synthesis and simulation builds
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall --top-module apd_top -f rtl/apd.f syn/fakeram7_64x256_bb.sv syn/fakeram7_256x256_bb.sv
	$(VERILATOR) --lint-only -Wall --top-module apd_top -f rtl/apd_sim.f $(SMALL_TAPS)
	slang --top apd_top -f rtl/apd.f syn/fakeram7_64x256_bb.sv syn/fakeram7_256x256_bb.sv -q
	slang --top apd_top -f rtl/apd_sim.f -q

# -----------------------------------------------------------------------------
# Elaboration check in Yosys
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<unit>/files.f lists RTL and testbench, top module is tb
# -----------------------------------------------------------------------------
# Verilator reports an elaboration $error or $fatal of the design as a warning
# and builds on, so the test fails on it after the run.
unit_%: COPT := -O0
unit_%: VOPT :=

unit_%:
	@mkdir -p $(BUILD)/unit_$*
	$(VERILATOR) $(VFLAGS) $(VOPT) $(UNIT_FLAGS) --top-module tb -Mdir $(BUILD)/unit_$* -f dv/unit/$*/files.f \
	  -o Vtb > $(BUILD)/unit_$*/build.log 2>&1 || (tail -40 $(BUILD)/unit_$*/build.log; exit 1)
	$(BUILD)/unit_$*/Vtb $(RUNFLAGS) | tee $(BUILD)/unit_$*/run.log
	@grep -q '^PASS' $(BUILD)/unit_$*/run.log
	@! grep -A2 '%Warning-USER\(ERROR\|FATAL\)' $(BUILD)/unit_$*/build.log

# Unit testbenches build at -O0, because compiling takes far longer than
# running, and their mutant copies build with the same flags so that the
# compiler cache serves every object the mutant leaves unchanged. The LMS
# test runs over four times as long at -O0, so it builds at -O1.
unit_lms: COPT := -O1

# The window testbench calls its clock task from many places, and Verilator
# inlines the task with its loops unrolled at every call, which gives about
# 160 MB of C++. The window test builds with loops left rolled and modules not
# inlined, about 22 MB, which builds six times as fast and runs about 15 %
# longer.
unit_win: VOPT := -fno-inline --unroll-count 1

# The longest tests come first, so that make -j runs the short ones beside them.
UNITS_LONG   := lms ffir fext mon canc model
units: $(addprefix unit_,$(filter $(UNITS),$(UNITS_LONG)) $(filter-out $(UNITS_LONG),$(UNITS)))

# Mutant runs first build the reduced environment of dv/unit/<unit>/mutant_flags
# (scripts/run_mutants.py, which runs its baseline before the rows). Its files
# are not grouped and the DFG pass, whose temporaries are numbered across the
# model, is off, so a mutant copy recompiles only the files that hold the
# changed module and the compiler cache serves the others.
MUTANT_VFLAGS := --output-groups 0 -fno-dfg

unit_%_mutant:
	$(MAKE) unit_$* BUILD=$(BUILD)/mutant UNIT_FLAGS="$(MUTANT_VFLAGS) $$(cat dv/unit/$*/mutant_flags)"

# The LMS and fast-FIR tests at full size, outside CI
UNIT_FLAGS   ?=
FULL_UNITS   := lms ffir

unit_%_full:
	$(MAKE) unit_$* BUILD=$(BUILD)/full UNIT_FLAGS=-GFULL_SIZE=1

units_full: $(addprefix unit_,$(addsuffix _full,$(FULL_UNITS)))

# -----------------------------------------------------------------------------
# Top-level tests: one reduced-size build, one full-size build for targets
# -----------------------------------------------------------------------------
$(BUILD)/tb/Vtb: $(shell cat rtl/apd.f 2>/dev/null) $(wildcard dv/tb/* dv/env/* dv/model/*)
	@mkdir -p $(BUILD)/tb
	$(VERILATOR) $(VFLAGS) --top-module tb -Mdir $(BUILD)/tb -f dv/tb/tb.f $(SMALL_TAPS) \
	  -o Vtb > $(BUILD)/tb/build.log 2>&1 || (tail -40 $(BUILD)/tb/build.log; exit 1)

$(BUILD)/tb_full/Vtb: $(shell cat rtl/apd.f 2>/dev/null) $(wildcard dv/tb/* dv/env/* dv/model/*)
	@mkdir -p $(BUILD)/tb_full
	$(VERILATOR) $(VFLAGS) --top-module tb -Mdir $(BUILD)/tb_full -f dv/tb/tb.f \
	  -o Vtb > $(BUILD)/tb_full/build.log 2>&1 || (tail -40 $(BUILD)/tb_full/build.log; exit 1)

tb: $(BUILD)/tb/Vtb
tb_full: $(BUILD)/tb_full/Vtb

# CI runs tests.txt and targets.txt. The long lists hold the runs that do
# not fit the CI time and run outside CI.
TOP_LISTS    := dv/tb/tests.txt dv/tb/tests_long.txt

test_top: $(BUILD)/tb/Vtb
	scripts/run_tests.sh $(BUILD)/tb/Vtb dv/tb/tests.txt $(BUILD)/tb $(TEST_JOBS)

test_long: $(BUILD)/tb/Vtb
	scripts/run_tests.sh $(BUILD)/tb/Vtb dv/tb/tests_long.txt $(BUILD)/tb $(TEST_JOBS)

targets: $(BUILD)/tb_full/Vtb
	scripts/run_tests.sh $(BUILD)/tb_full/Vtb dv/tb/targets.txt $(BUILD)/tb_full $(TEST_JOBS)

targets_long: $(BUILD)/tb_full/Vtb
	scripts/run_tests.sh $(BUILD)/tb_full/Vtb dv/tb/targets_long.txt $(BUILD)/tb_full $(TEST_JOBS)

# partner starts, roles and lengths of the training reference (outside CI)
sweep: $(BUILD)/tb/Vtb
	scripts/run_tests.sh $(BUILD)/tb/Vtb dv/tb/sweep.txt $(BUILD)/tb $(TEST_JOBS)

test: units test_top targets

# one top-level test by name on the reduced build, for the top-level mutants
top_%: $(BUILD)/tb/Vtb
	@cat $(TOP_LISTS) | grep "^$* " > $(BUILD)/tb/$*.list || { echo "top_$*: in no test list"; exit 1; }
	scripts/run_tests.sh $(BUILD)/tb/Vtb $(BUILD)/tb/$*.list $(BUILD)/tb

# -----------------------------------------------------------------------------
# Coverage: line and branch coverage of rtl/ and the cover points, reduced size
# -----------------------------------------------------------------------------
# The cover files are added here only, so the ordinary builds are unchanged.
# The SRAM models of rtl/mem are removed from the figures by coverage.py,
# because they stand in for the macros and are not taped out.
COVER_FILES  := dv/tb/apd_cover_lane.sv dv/tb/apd_cover.sv

# The testbench packages switch coverage off, so only the RTL and the cover
# points are counted. At -O1 the instrumented build took over two hours, at
# -O0 about eight minutes.
$(BUILD)/tb_cov/Vtb: COPT := -O0

$(BUILD)/tb_cov/Vtb: $(shell cat rtl/apd.f 2>/dev/null) $(wildcard dv/tb/* dv/env/* dv/model/*)
	@mkdir -p $(BUILD)/tb_cov
	$(VERILATOR) $(VFLAGS) --coverage-line --coverage-user --top-module tb -Mdir $(BUILD)/tb_cov \
	  -f dv/tb/tb.f $(COVER_FILES) $(SMALL_TAPS) \
	  -o Vtb > $(BUILD)/tb_cov/build.log 2>&1 || (tail -40 $(BUILD)/tb_cov/build.log; exit 1)

coverage: $(BUILD)/tb_cov/Vtb
	cat $(TOP_LISTS) > $(BUILD)/tb_cov/all_tests.txt
	scripts/coverage.py $(BUILD)/tb_cov/Vtb $(BUILD)/tb_cov/all_tests.txt $(BUILD)/coverage $(TEST_JOBS)

# -----------------------------------------------------------------------------
# Graded widths: largest coefficient per block over the channel class
# -----------------------------------------------------------------------------
widths:
	@mkdir -p $(BUILD)/widths
	$(VERILATOR) $(VFLAGS) --top-module tb -Mdir $(BUILD)/widths -f dv/widths/files.f \
	  -o Vtb > $(BUILD)/widths/build.log 2>&1 || (tail -40 $(BUILD)/widths/build.log; exit 1)
	$(BUILD)/widths/Vtb $(RUNFLAGS) | tee $(BUILD)/widths/run.log
	@grep -q '^PASS' $(BUILD)/widths/run.log

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs at small sizes, one line per proof
# -----------------------------------------------------------------------------
FORMAL_TOOLS := sby yosys yosys-smtbmc yosys-abc
FORMAL_JOBS  ?= 2

formal:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found"; exit 1; }; done
	@mkdir -p $(BUILD)/formal
	@ls dv/formal/*/*.sby | xargs -P $(FORMAL_JOBS) -I {} sh -c ' \
	  name=$$(basename {} .sby); work=$(abspath $(BUILD))/formal/$$name; start=$$(date +%s); \
	  rm -rf $$work; (cd $$(dirname {}) && timeout 600 sby -f -d $$work $$name.sby > /dev/null 2>&1); \
	  printf "%-18s %-6s %-6s %-6s %4d s\n" $$name $$(sed -n "s/^mode *//p" {}) \
	    $$(sed -n "s/^depth *//p" {} | grep . || echo -) $$(cut -d" " -f1 $$work/status 2>/dev/null || echo ERROR) \
	    $$(( $$(date +%s) - start ))'
	@for file in dv/formal/*/*.sby; do \
	  grep -q '^PASS' $(BUILD)/formal/$$(basename $$file .sby)/status 2>/dev/null || \
	  { echo "formal: $$file did not pass"; exit 1; }; done

# -----------------------------------------------------------------------------
# Synthesis on ASAP7 (outside CI)
# -----------------------------------------------------------------------------
SYN_UNITS    ?=

synth:
	scripts/synth.sh $(BUILD)/synth $(SYN_UNITS)

# Gate-level run of the fast FIR and a small LMS engine in Icarus (outside CI)
gatesim:
	JOBS=$(JOBS) scripts/gatesim.sh $(BUILD)/gatesim

# -----------------------------------------------------------------------------
# Layout on ASAP7, unit by unit at reduced size (outside CI)
# -----------------------------------------------------------------------------
# The report reads every selected unit and fails on a flow that did not
# finish, so the flow's own exit status is left to it.
PNR_UNITS    ?=

pnr:
	@mkdir -p $(BUILD)/pnr
	-scripts/pnr.sh $(BUILD)/pnr $(PNR_UNITS)
	set -o pipefail; scripts/pnr_report.py $(BUILD)/pnr $(PNR_UNITS) | tee $(BUILD)/pnr/pnr.txt

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy against its test
# -----------------------------------------------------------------------------
mutants: units
	scripts/run_mutants.py
