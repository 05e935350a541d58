SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.DEFAULT_GOAL := help

RTL_DIR ?= rtl
RTL_LIST ?= $(RTL_DIR)/cvt.f
BUILD_DIR ?= build

# the test builds run in subfolders and name their output from the repository root
ifneq ($(filter /%,$(BUILD_DIR)),)
$(error BUILD_DIR must be a path relative to the repository root)
endif

CI_DIR ?= $(BUILD_DIR)/ci

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

# shipped builds and the build wrapper parameters of each
BUILDS := default no_sv48 no_napot no_hw_ad minimal
BUILD_PARAMS_default :=
BUILD_PARAMS_no_sv48 := Sv48=0
BUILD_PARAMS_no_napot := Napot=0
BUILD_PARAMS_no_hw_ad := HwAd=0
BUILD_PARAMS_minimal := Sv48=0 Napot=0 HwAd=0
BUILD_TOP := cvt_build
BUILD_WRAPPER := syn/cvt_build.sv

LINT_WAIVERS := rtl/lint.vlt
SLANG_WAIVERS := rtl/lint_slang.f

# the vector load-store unit, a block of its own beside the translation unit
LSU_LIST := $(RTL_DIR)/cvt_lsu.f
LSU_TOP := cvt_lsu_top
LSU_LINT_WAIVERS := rtl/lint_lsu.vlt

# load-store unit configurations beside the default and the build wrapper parameters of each
LSU_CONFIGS := small medium
LSU_PARAMS_small := LoadIds=8 IndexRegs=1 RspLines=2 Coalesce=1
LSU_PARAMS_medium := LoadIds=16 IndexRegs=2 RspLines=4 Coalesce=4
LSU_BUILD_TOP := cvt_lsu_build
LSU_BUILD_WRAPPER := syn/cvt_lsu_build.sv

# test lists
#
# Every name N in TEST_UNITS or TEST_TOP runs the command TEST_CMD_N from the
# repository root. TEST_BUILD_N, when given, builds the test first, so that the
# mutant runner can tell a mutant that does not build from one that the test catches.
TEST_OUT ?= $(CI_DIR)/test
TEST_JOBS ?= $(shell nproc)
TEST_UNITS := fault_unit miss_tracker page_walker stlb
TEST_TOP := top

# unit testbenches, each on fixed seeds and in the builds it supports
FAULT_UNIT_RUN = $(SIM) -f dv/fault_unit/tb.f --timescale 1ns/1ps --top tb_fault_unit --seed 1
TEST_CMD_fault_unit = $(FAULT_UNIT_RUN) +seeds=6 && $(FAULT_UNIT_RUN) -G HwAd=0 +seeds=6 && \
  $(FAULT_UNIT_RUN) -G Lanes=2 -G Entries=4 +seeds=6 +test=random

MISS_TRACKER_RUN = $(SIM) -f dv/miss_tracker/tb.f --timescale 1ns/1ps --top tb_miss_tracker
TEST_CMD_miss_tracker = for seed in 1 2 3 4; do \
  $(MISS_TRACKER_RUN) --seed $$seed +seed=$$seed && \
  $(MISS_TRACKER_RUN) -G HwAd=0 --seed $$seed +seed=$$seed || exit 1; done

TEST_BUILD_page_walker = $(MAKE) -C dv/page_walker VERILATOR="$(SIM_VERILATE)" \
  BUILD=$(CURDIR)/$(TEST_OUT)/page_walker all
TEST_CMD_page_walker = $(MAKE) -C dv/page_walker VERILATOR="$(SIM_VERILATE)" \
  BUILD=$(CURDIR)/$(TEST_OUT)/page_walker test

TEST_CMD_stlb = for seed in 1 2 3 4; do \
  $(SIM) -f dv/stlb/stlb.f --top tb_stlb --seed $$seed +seed=$$seed || exit 1; done

# top-level testbench: every directed test, the targets, random seeds and the case replays
TEST_BUILD_top = mkdir -p $(CURDIR)/$(TEST_OUT)/top && $(MAKE) -C dv/tb -j $(TEST_JOBS) VERILATOR="$(SIM_VERILATE)" \
  BUILD=$(CURDIR)/$(TEST_OUT)/top JOBS=$(TEST_JOBS)
TEST_CMD_top = TB_BIN=$(TEST_OUT)/top dv/tb/run_tests.sh $(TEST_JOBS)

# spike replay: the top-level harness command, which takes a case file as its last
# argument, and the command that builds it
SPIKE_REPLAY_BUILD ?= mkdir -p $(CURDIR)/$(BUILD_DIR)/spike/tb && \
  $(MAKE) -C dv/tb ad VERILATOR="$(SIM_VERILATE)" BUILD=$(CURDIR)/$(BUILD_DIR)/spike/tb
SPIKE_REPLAY_CMD ?= $(BUILD_DIR)/spike/tb/cvt_tb --replay

# protocol models
MODELS := messages messages_live resolve_pipe resolve_pipe_uncovered \
  lsu_order lsu_order_one_tag lsu_order_three_vector lsu_pipe lsu_pipe_three
MODEL_DIR ?= model
MODEL_OUT ?= $(CI_DIR)/model
RUMUR ?= rumur
RUMUR_FLAGS ?= --deadlock-detection stuck

# variants are edited copies of a base model
MODEL_BASE_messages_live := messages
MODEL_EDIT_messages_live := -e 's/^  MaxRebind: 1;/  MaxRebind: 0;/' \
  -e 's/^  CheckLiveness: false;/  CheckLiveness: true;/'
MODEL_BASE_resolve_pipe_uncovered := resolve_pipe
MODEL_EDIT_resolve_pipe_uncovered := -e 's/^  FenceCovers: true;/  FenceCovers: false;/'
MODEL_BASE_lsu_order_one_tag := lsu_order
MODEL_EDIT_lsu_order_one_tag := -e 's/^  NumTag: 2;/  NumTag: 1;/'
MODEL_BASE_lsu_order_three_vector := lsu_order
MODEL_EDIT_lsu_order_three_vector := -e 's/^  NumVec: 2;/  NumVec: 3;/' \
  -e 's/^  NumScalar: 2;/  NumScalar: 1;/' -e 's/^  MaxDeny: 1;/  MaxDeny: 0;/'
MODEL_BASE_lsu_pipe_three := lsu_pipe
MODEL_EDIT_lsu_pipe_three := -e 's/^  NumInst: 2;/  NumInst: 3;/'

# variants with one rule removed, each of which must fail with one of the messages
# that its pattern allows; the verifier's threads decide which error is found first
MODEL_FAILS := lsu_order_no_beat_hold lsu_order_early_completion lsu_order_early_commit_vector \
  lsu_order_early_commit_no_trap lsu_order_free_before_record lsu_order_free_before_write \
  lsu_order_order_drop lsu_pipe_hold_bypass lsu_pipe_hold_accepted_only lsu_pipe_drop_early \
  lsu_pipe_stage2_no_fault lsu_pipe_free_early
MODEL_BASE_lsu_order_no_beat_hold := lsu_order
MODEL_EDIT_lsu_order_no_beat_hold := -e 's/^  FirstBeatHold: true;/  FirstBeatHold: false;/'
MODEL_EXPECT_lsu_order_no_beat_hold := committed instruction flushed
MODEL_BASE_lsu_order_early_completion := lsu_order
MODEL_EDIT_lsu_order_early_completion := \
  -e 's/^  CompletionAfterRecord: true;/  CompletionAfterRecord: false;/'
MODEL_EXPECT_lsu_order_early_completion := committed instruction flushed
MODEL_EARLY_COMMIT := -e 's/^  CommitAfterOlder: true;/  CommitAfterOlder: false;/'
MODEL_BASE_lsu_order_early_commit_vector := lsu_order
MODEL_EDIT_lsu_order_early_commit_vector := $(MODEL_EARLY_COMMIT) \
  -e 's/^  NumScalar: 2;/  NumScalar: 0;/' -e 's/^  NumInst: 4;/  NumInst: 2;/' \
  -e 's/^  scalars: 0..NumScalar;/  scalars: 0..1;/'
MODEL_EXPECT_lsu_order_early_commit_vector := committed instruction killed
MODEL_BASE_lsu_order_early_commit_no_trap := lsu_order
MODEL_EDIT_lsu_order_early_commit_no_trap := $(MODEL_EARLY_COMMIT) \
  -e 's/^  MaxTrap: 1;/  MaxTrap: 0;/' -e 's/^  traps: 0..MaxTrap;/  traps: 0..1;/' \
  -e 's/^  MaxDeny: 1;/  MaxDeny: 0;/' -e 's/^  denies: 0..MaxDeny;/  denies: 0..1;/'
MODEL_EXPECT_lsu_order_early_commit_no_trap := load sees the latest older store
MODEL_BASE_lsu_order_free_before_record := lsu_order
MODEL_EDIT_lsu_order_free_before_record := \
  -e 's/^  TagFreeAfterRecord: true;/  TagFreeAfterRecord: false;/'
MODEL_EXPECT_lsu_order_free_before_record := (result|record) for a tag that expects none
MODEL_BASE_lsu_order_free_before_write := lsu_order
MODEL_EDIT_lsu_order_free_before_write := \
  -e 's/^  TagFreeAfterWrites: true;/  TagFreeAfterWrites: false;/'
MODEL_EXPECT_lsu_order_free_before_write := \
  committed store never performed|load sees the latest older store|deadlock
MODEL_BASE_lsu_order_order_drop := lsu_order
MODEL_EDIT_lsu_order_order_drop := -e 's/^  OrderHeldToFree: true;/  OrderHeldToFree: false;/'
MODEL_EXPECT_lsu_order_order_drop := deadlock
MODEL_BASE_lsu_pipe_hold_bypass := lsu_pipe
MODEL_EDIT_lsu_pipe_hold_bypass := -e 's/^  HoldRegistered: true;/  HoldRegistered: false;/'
MODEL_EXPECT_lsu_pipe_hold_bypass := committed instruction flushed
MODEL_BASE_lsu_pipe_hold_accepted_only := lsu_pipe
MODEL_EDIT_lsu_pipe_hold_accepted_only := \
  -e 's/^  HoldCountsOffered: true;/  HoldCountsOffered: false;/'
MODEL_EXPECT_lsu_pipe_hold_accepted_only := committed instruction flushed
MODEL_BASE_lsu_pipe_drop_early := lsu_pipe
MODEL_EDIT_lsu_pipe_drop_early := -e 's/^  DropRegistered: true;/  DropRegistered: false;/'
MODEL_EXPECT_lsu_pipe_drop_early := scalar load sees every older vector write
MODEL_BASE_lsu_pipe_stage2_no_fault := lsu_pipe
MODEL_EDIT_lsu_pipe_stage2_no_fault := \
  -e 's/^  FaultStopsStage2: true;/  FaultStopsStage2: false;/'
MODEL_EXPECT_lsu_pipe_stage2_no_fault := store write above a denied element
MODEL_BASE_lsu_pipe_free_early := lsu_pipe
MODEL_EDIT_lsu_pipe_free_early := -e 's/^  FreeSeesIssue: true;/  FreeSeesIssue: false;/'
MODEL_EXPECT_lsu_pipe_free_early := load response for a freed tag
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16 -pthread

# mutants of these tests run in CI; a test joins once it first passes
MUTANT_TESTS ?= fault_unit miss_tracker page_walker stlb top lsu_agu lsu_load lsu_queue lsu_store \
  lsu_issue
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_OUT ?= $(BUILD_DIR)/mutants
# a mutant that fires assertions without stopping its test can need most of this on a loaded machine
MUTANT_TIMEOUT ?= 600
MUTANT_JOBS ?= $(shell nproc)
MUTANT_SEED ?= chaco-vtlb-1
MUTANT_TOP_TEST ?= top
MUTANT_LSU_SEED ?= lsu-1
MUTANT_LSU_COUNT ?= 30

include tools/flow.mk

# load-store unit testbenches, each adding itself to TEST_UNITS
include dv/lsu_agu/lsu_agu.mk dv/lsu_load/lsu_load.mk dv/lsu_queue/lsu_queue.mk \
  dv/lsu_store/lsu_store.mk dv/lsu_issue/lsu_issue.mk dv/lsu_tb/lsu_tb.mk dv/lsu_sys/lsu_sys.mk

.PHONY: help lint test model mutants mutants-draw mutants-draw-lsu mutants-all clean

help:
	@echo "targets: lint test elab coverage formal mutants model synth synth-lsu spike pnr clean"
	@echo "layout and release checks: layout equiv-synth netsim-synth xreset-synth equiv-route netsim-route xreset-route"

# lint

lint: $(addprefix lint-,$(BUILDS)) lint-lsu $(addprefix lint-lsu-,$(LSU_CONFIGS))
	@echo "lint: $(words $(BUILDS)) builds and $(words default $(LSU_CONFIGS)) load-store unit configurations clean"

lint-lsu:
	@mkdir -p $(CI_DIR)/lint
	@echo "lint lsu (verilator)"
	@$(VERILATOR) --lint-only -Wall --top-module $(LSU_TOP) $(LSU_LINT_WAIVERS) -f $(LSU_LIST) \
	  > $(CI_DIR)/lint/verilator_lsu.log 2>&1 \
	  || { cat $(CI_DIR)/lint/verilator_lsu.log; exit 1; }
	@echo "lint lsu (slang)"
	@$(SLANG) --top $(LSU_TOP) -Wextra -Werror --error-limit 0 -f $(SLANG_WAIVERS) -f $(LSU_LIST) \
	  > $(CI_DIR)/lint/slang_lsu.log 2>&1 \
	  || { cat $(CI_DIR)/lint/slang_lsu.log; exit 1; }

lint-lsu-%:
	@test -n "$(LSU_PARAMS_$*)" || { echo "lint-lsu-$*: no load-store unit configuration $*"; exit 1; }
	@mkdir -p $(CI_DIR)/lint
	@echo "lint lsu $* (verilator)"
	@$(VERILATOR) --lint-only -Wall --top-module $(LSU_BUILD_TOP) $(addprefix -G,$(LSU_PARAMS_$*)) \
	  $(LSU_LINT_WAIVERS) -f $(LSU_LIST) $(LSU_BUILD_WRAPPER) > $(CI_DIR)/lint/verilator_lsu_$*.log 2>&1 \
	  || { cat $(CI_DIR)/lint/verilator_lsu_$*.log; exit 1; }
	@echo "lint lsu $* (slang)"
	@$(SLANG) --top $(LSU_BUILD_TOP) -Wextra -Werror --error-limit 0 $(addprefix -G ,$(LSU_PARAMS_$*)) \
	  -f $(SLANG_WAIVERS) -f $(LSU_LIST) $(LSU_BUILD_WRAPPER) > $(CI_DIR)/lint/slang_lsu_$*.log 2>&1 \
	  || { cat $(CI_DIR)/lint/slang_lsu_$*.log; exit 1; }

lint-%:
	@mkdir -p $(CI_DIR)/lint
	@echo "lint $* (verilator)"
	@$(VERILATOR) --lint-only -Wall --top-module $(BUILD_TOP) \
	  $(addprefix -G,$(BUILD_PARAMS_$*)) $(LINT_WAIVERS) -f $(RTL_LIST) $(BUILD_WRAPPER) \
	  > $(CI_DIR)/lint/verilator_$*.log 2>&1 \
	  || { cat $(CI_DIR)/lint/verilator_$*.log; exit 1; }
	@echo "lint $* (slang)"
	@$(SLANG) --top $(BUILD_TOP) -Wextra -Werror --error-limit 0 \
	  $(addprefix -G ,$(BUILD_PARAMS_$*)) -f $(SLANG_WAIVERS) -f $(RTL_LIST) $(BUILD_WRAPPER) \
	  > $(CI_DIR)/lint/slang_$*.log 2>&1 \
	  || { cat $(CI_DIR)/lint/slang_$*.log; exit 1; }

# tests

test:
	@tests="$(strip $(TEST_UNITS) $(TEST_TOP))"; \
	if [ -z "$$tests" ]; then echo "test: no tests listed in TEST_UNITS or TEST_TOP"; exit 1; fi; \
	passed=0; failed=0; \
	for t in $$tests; do \
	  if $(MAKE) --no-print-directory test-build-$$t test-$$t; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$t"; \
	  fi; \
	done; \
	echo "test: $$passed passed, $$failed failed"; \
	if [ -d $(TEST_OUT)/top/logs ]; then grep -h '^target \|^figure ' $(TEST_OUT)/top/logs/*.log; fi; \
	if [ -d $(TEST_OUT)/lsu_sys/logs ]; then grep -h '^target \|^figure ' $(TEST_OUT)/lsu_sys/logs/*.log | sort -u; fi; \
	[ $$failed -eq 0 ]

test-build-%:
	$(if $(strip $(TEST_BUILD_$*)),@mkdir -p $(TEST_OUT)/$* && echo "build $*" && \
	  ( $(TEST_BUILD_$*) ) > $(TEST_OUT)/$*/build.log 2>&1 \
	  || { tail -n 40 $(TEST_OUT)/$*/build.log; echo "build of $* failed"; exit 1; },@true)

test-check-%:
	$(if $(strip $(TEST_CMD_$*)),@true,@echo "test $*: TEST_CMD_$* is not set"; exit 1)

test-%: test-check-%
	@mkdir -p $(TEST_OUT)/$*
	@echo "test $*"
	@( $(TEST_CMD_$*) ) > $(TEST_OUT)/$*/run.log 2>&1 \
	  || { tail -n 40 $(TEST_OUT)/$*/run.log; echo "test $* failed"; exit 1; }

# protocol models

model:
	@mkdir -p $(MODEL_OUT)
	@$(foreach m,$(MODELS),\
	  echo "model $(m)"; \
	  sed -e '' $(MODEL_EDIT_$(m)) $(MODEL_DIR)/$(or $(MODEL_BASE_$(m)),$(m)).m \
	    > $(MODEL_OUT)/$(m).m; \
	  $(RUMUR) $(RUMUR_FLAGS) --output $(MODEL_OUT)/$(m).c $(MODEL_OUT)/$(m).m; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_OUT)/$(m) $(MODEL_OUT)/$(m).c; \
	  timeout 300 $(MODEL_OUT)/$(m) > $(MODEL_OUT)/$(m).log 2>&1 \
	    || { tail -n 40 $(MODEL_OUT)/$(m).log; echo "model $(m) failed"; exit 1; }; \
	  grep -A2 "State Space Explored" $(MODEL_OUT)/$(m).log | tail -n 1;)
	@$(foreach m,$(MODEL_FAILS),\
	  echo "model $(m), must fail"; \
	  sed -e '' $(MODEL_EDIT_$(m)) $(MODEL_DIR)/$(MODEL_BASE_$(m)).m > $(MODEL_OUT)/$(m).m; \
	  $(RUMUR) $(RUMUR_FLAGS) --output $(MODEL_OUT)/$(m).c $(MODEL_OUT)/$(m).m; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_OUT)/$(m) $(MODEL_OUT)/$(m).c; \
	  if timeout 300 $(MODEL_OUT)/$(m) > $(MODEL_OUT)/$(m).log 2>&1; then \
	    echo "model $(m) found no error"; exit 1; fi; \
	  grep -A2 "error trace for" $(MODEL_OUT)/$(m).log | grep -qE '$(MODEL_EXPECT_$(m))' \
	    || { tail -n 40 $(MODEL_OUT)/$(m).log; echo "model $(m) did not fail with: $(MODEL_EXPECT_$(m))"; exit 1; }; \
	  grep -A2 "error trace for" $(MODEL_OUT)/$(m).log | tail -n 1;)

# formal proofs

FORMAL_DIR ?= formal
FORMAL_OUT ?= $(BUILD_DIR)/formal
FORMAL_PROOFS ?= cvt_ctx_fence cvt_page_walker cvt_miss_tracker cvt_fault_unit cvt_fence_fill \
  cvt_fence_fill_cover cvt_lsu_queue cvt_lsu_order cvt_lsu_commit cvt_lsu_rfwr cvt_lsu_rfwr_fault
FORMAL_TIMEOUT ?= 300
SBY ?= sby

.PHONY: formal

# proofs whose .sby file also has a cover task, run to show the depths the proof reaches
FORMAL_COVERS ?= cvt_fault_unit cvt_lsu_queue cvt_lsu_order cvt_lsu_commit cvt_lsu_rfwr

formal: $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-cover-,$(FORMAL_COVERS))
	@echo "formal: $(words $(FORMAL_PROOFS) $(FORMAL_COVERS)) runs passed"

# sby exits 0 only on PASS, so a failed, unknown or timed out proof stops the target
formal-%:
	@mkdir -p $(FORMAL_OUT)
	@echo "formal $*"
	@cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f $*.sby -d $(abspath $(FORMAL_OUT))/$* \
	  > $(abspath $(FORMAL_OUT))/$*.log 2>&1 \
	  || { grep -E "summary|DONE|ERROR" $(abspath $(FORMAL_OUT))/$*.log | tail -n 20; \
	       echo "formal $* failed"; exit 1; }
	@grep -E "DONE|Elapsed clock" $(abspath $(FORMAL_OUT))/$*.log | sed 's/^SBY *[0-9:]* //'

# a cover run passes only when every cover statement is reached
formal-cover-%:
	@mkdir -p $(FORMAL_OUT)
	@echo "formal cover $*"
	@cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f $*.sby cover -d $(abspath $(FORMAL_OUT))/$*_cover \
	  > $(abspath $(FORMAL_OUT))/$*_cover.log 2>&1 \
	  || { grep -E "summary|DONE|ERROR|Unreached" $(abspath $(FORMAL_OUT))/$*_cover.log | tail -n 20; \
	       echo "formal cover $* failed"; exit 1; }
	@grep -E "Reached cover|DONE" $(abspath $(FORMAL_OUT))/$*_cover.log | sed 's/^SBY *[0-9:]* //'

# coverage

include dv/coverage/coverage.mk

# mutants

mutants:
	$(if $(strip $(MUTANT_TESTS)),@dv/mutants/run.sh --table $(MUTANT_TABLE) --out $(MUTANT_OUT) \
	  --timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS) --tests "$(MUTANT_TESTS)",@echo "mutants: no test listed in MUTANT_TESTS")

mutants-draw:
	$(PYTHON) dv/mutants/draw.py --seed $(MUTANT_SEED) --top-test $(MUTANT_TOP_TEST) \
	  --table $(MUTANT_TABLE) --work $(MUTANT_OUT)

mutants-draw-lsu:
	$(PYTHON) dv/mutants/draw.py --block lsu --seed $(MUTANT_LSU_SEED) --count $(MUTANT_LSU_COUNT) \
	  --table $(MUTANT_TABLE) --work $(MUTANT_OUT)

mutants-all:
	@dv/mutants/run.sh --table $(MUTANT_TABLE) --out $(MUTANT_OUT) --timeout $(MUTANT_TIMEOUT) \
	  --jobs $(MUTANT_JOBS)

# spike check

SPIKE_OUT ?= $(BUILD_DIR)/spike
include dv/spike/spike.mk

clean:
	rm -rf $(BUILD_DIR)

# spike check of the load-store unit: its programs' logs replayed through the system testbench
.PHONY: spike-lsu
spike: spike-lsu

spike-lsu:
	@mkdir -p $(SPIKE_OUT)/lsu_sys
	@$(MAKE) --no-print-directory -C dv/lsu_sys spike VERILATOR="$(SIM_VERILATE)" \
	  BUILD=$(abspath $(SPIKE_OUT))/lsu_sys JOBS=$(TEST_JOBS) SPIKE=$(abspath $(SPIKE)) \
	  > $(SPIKE_OUT)/lsu_sys/spike.log 2>&1 \
	  || { tail -n 40 $(SPIKE_OUT)/lsu_sys/spike.log; echo "spike-lsu failed"; exit 1; }
	@grep -E '^(replay |spike lsu: )' $(SPIKE_OUT)/lsu_sys/spike.log
