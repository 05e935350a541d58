# Memory issue testbench. Include after tools/flow.mk, or run
#   make -f tools/flow.mk -f dv/lsu_issue/lsu_issue.mk lsu-issue-test
# from the repository root.

LSU_ISSUE_SEEDS ?= 1 2 3 4
LSU_ISSUE_RUN = $(SIM) -f dv/lsu_issue/tb.f --timescale 1ns/1ps --top tb_lsu_issue

TEST_UNITS += lsu_issue
TEST_CMD_lsu_issue = for seed in $(LSU_ISSUE_SEEDS); do \
  $(LSU_ISSUE_RUN) --seed $$seed +seed=$$seed || exit 1; done

.PHONY: lsu-issue-test

lsu-issue-test:
	@$(TEST_CMD_lsu_issue)
