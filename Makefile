# =============================================================================
# Makefile : Apus-DSP build, lint, elaboration and tests
# =============================================================================

SHELL        := /bin/bash
BUILD        ?= build
JOBS         ?= $(shell nproc)
SEED         ?= 1
export TMPDIR ?= /tmp

VERILATOR    ?= verilator
VFLAGS       := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
                -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
                --output-split 20000 -O1 -CFLAGS "-O1"
RUNFLAGS     := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNITS        := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint elab test units clean $(addprefix unit_,$(UNITS))

all: lint elab test

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<unit>/files.f lists RTL and testbench, top module is tb
# -----------------------------------------------------------------------------
unit_%:
	@mkdir -p $(BUILD)/unit_$*
	$(VERILATOR) $(VFLAGS) --top-module tb -Mdir $(BUILD)/unit_$* -f dv/unit/$*/files.f \
	  -o Vtb > $(BUILD)/unit_$*/build.log 2>&1 || (tail -40 $(BUILD)/unit_$*/build.log; exit 1)
	$(BUILD)/unit_$*/Vtb $(RUNFLAGS) | tee $(BUILD)/unit_$*/run.log
	@grep -q '^PASS' $(BUILD)/unit_$*/run.log

units: $(addprefix unit_,$(UNITS))

clean:
	rm -rf $(BUILD)
