# Fault unit testbench. Include from the top Makefile or run
#   make -f dv/fault_unit/fault_unit.mk fault-unit-test
# from the repository root.

FAULT_UNIT_BUILD ?= build/fault
FAULT_UNIT_SEEDS ?= 6
FAULT_UNIT_LIST := dv/fault_unit/tb.f
FAULT_UNIT_SRC = $(shell cat $(FAULT_UNIT_LIST))

FAULT_UNIT_VFLAGS = --binary --timing --timescale 1ns/1ps --assert -O2 -Wno-fatal -Wno-lint \
	-Wno-style --top-module tb_fault_unit --build-jobs 4 -CFLAGS -O1

# the small build is the size of the formal proofs
FAULT_UNIT_PARAMS_default =
FAULT_UNIT_PARAMS_hwad0 = -GHwAd=0
FAULT_UNIT_PARAMS_small = -GLanes=2 -GEntries=4

FAULT_UNIT_ARGS_default = +seeds=$(FAULT_UNIT_SEEDS)
FAULT_UNIT_ARGS_hwad0 = +seeds=$(FAULT_UNIT_SEEDS)
FAULT_UNIT_ARGS_small = +seeds=$(FAULT_UNIT_SEEDS) +test=random

TEST_UNITS += fault_unit
TEST_BUILD_fault_unit = $(MAKE) --no-print-directory -f dv/fault_unit/fault_unit.mk \
	fault-unit-build
TEST_CMD_fault_unit = $(MAKE) --no-print-directory -f dv/fault_unit/fault_unit.mk \
	fault-unit-test

.PHONY: fault-unit-build fault-unit-test

$(FAULT_UNIT_BUILD)/%/Vtb_fault_unit: $(FAULT_UNIT_SRC) $(FAULT_UNIT_LIST)
	verilator $(FAULT_UNIT_VFLAGS) $(FAULT_UNIT_PARAMS_$*) --Mdir $(FAULT_UNIT_BUILD)/$* \
		-f $(FAULT_UNIT_LIST)

fault-unit-build: $(FAULT_UNIT_BUILD)/default/Vtb_fault_unit \
		$(FAULT_UNIT_BUILD)/hwad0/Vtb_fault_unit $(FAULT_UNIT_BUILD)/small/Vtb_fault_unit

fault-unit-test: fault-unit-build
	@for build in default hwad0 small; do \
	  log=$(FAULT_UNIT_BUILD)/$$build/run.log; \
	  case $$build in \
	    default) args="$(FAULT_UNIT_ARGS_default)" ;; \
	    hwad0) args="$(FAULT_UNIT_ARGS_hwad0)" ;; \
	    small) args="$(FAULT_UNIT_ARGS_small)" ;; \
	  esac; \
	  $(FAULT_UNIT_BUILD)/$$build/Vtb_fault_unit $$args > $$log 2>&1; rc=$$?; \
	  echo "fault unit, $$build build:"; \
	  grep -E '^(PASS|FAIL|ERROR|coverage|[0-9]+ passed)' $$log; \
	  [ $$rc -eq 0 ] || exit 1; \
	done
