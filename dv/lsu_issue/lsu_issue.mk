# run from the repository root: make -f dv/lsu_issue/lsu_issue.mk lsu-issue-test

ifndef SIM
include tools/flow.mk
endif

LSU_ISSUE_SEEDS ?= 1 2 3 4
LSU_ISSUE_LIST := dv/lsu_issue/tb.f

TEST_UNITS += lsu_issue
TEST_CMD_lsu_issue = $(MAKE) --no-print-directory -f dv/lsu_issue/lsu_issue.mk lsu-issue-test

.PHONY: lsu-issue-test

lsu-issue-test:
	@for seed in $(LSU_ISSUE_SEEDS); do \
	  echo "lsu issue seed $$seed"; \
	  $(SIM) -f $(LSU_ISSUE_LIST) --timescale 1ns/1ps --top tb_lsu_issue --seed $$seed \
	    +seed=$$seed || exit 1; \
	done
