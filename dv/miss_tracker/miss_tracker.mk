# Miss tracker testbench. Include from the top Makefile or run
#   make -f dv/miss_tracker/miss_tracker.mk miss-tracker-test
# from the repository root.

MISS_TRACKER_BUILD ?= build/trk
MISS_TRACKER_SEEDS ?= 1 2 3 4
MISS_TRACKER_LIST := dv/miss_tracker/tb.f
MISS_TRACKER_SRC = $(shell cat $(MISS_TRACKER_LIST))

MISS_TRACKER_VFLAGS = --binary --timing --timescale 1ns/1ps --assert -O2 -Wno-fatal -Wno-lint \
	-Wno-style --top-module tb_miss_tracker --build-jobs 4 -CFLAGS -O1

MISS_TRACKER_PARAMS_default =
MISS_TRACKER_PARAMS_hwad0 = -GHwAd=0

TEST_UNITS += miss_tracker
TEST_BUILD_miss_tracker = $(MAKE) --no-print-directory -f dv/miss_tracker/miss_tracker.mk \
	miss-tracker-build
TEST_CMD_miss_tracker = $(MAKE) --no-print-directory -f dv/miss_tracker/miss_tracker.mk \
	miss-tracker-test

.PHONY: miss-tracker-build miss-tracker-test

$(MISS_TRACKER_BUILD)/%/Vtb_miss_tracker: $(MISS_TRACKER_SRC) $(MISS_TRACKER_LIST)
	verilator $(MISS_TRACKER_VFLAGS) $(MISS_TRACKER_PARAMS_$*) --Mdir $(MISS_TRACKER_BUILD)/$* \
		-f $(MISS_TRACKER_LIST)

miss-tracker-build: $(MISS_TRACKER_BUILD)/default/Vtb_miss_tracker \
		$(MISS_TRACKER_BUILD)/hwad0/Vtb_miss_tracker

miss-tracker-test: miss-tracker-build
	@for build in default hwad0; do \
	  for seed in $(MISS_TRACKER_SEEDS); do \
	    log=$(MISS_TRACKER_BUILD)/$$build/seed$$seed.log; \
	    $(MISS_TRACKER_BUILD)/$$build/Vtb_miss_tracker +seed=$$seed > $$log 2>&1; rc=$$?; \
	    grep -E '^(PASS|FAIL|ERROR)' $$log; \
	    [ $$rc -eq 0 ] || exit 1; \
	  done; \
	done
