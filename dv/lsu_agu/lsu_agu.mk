# Address generator testbench, from the repository root:
#   make -f dv/lsu_agu/lsu_agu.mk lsu-agu-test

include tools/flow.mk

LSU_AGU_SEEDS ?= 1 2 3 4
LSU_AGU_LIST := dv/lsu_agu/tb.f
LSU_AGU_RUN = $(SIM) -f $(LSU_AGU_LIST) --timescale 1ns/1ps --top tb_lsu_agu

.PHONY: lsu-agu-test
.DEFAULT_GOAL := lsu-agu-test

# the last two runs hold the element port and the index queue always ready and mostly stalled
lsu-agu-test:
	@for seed in $(LSU_AGU_SEEDS); do \
	  $(LSU_AGU_RUN) --seed $$seed +seed=$$seed || exit 1; \
	done
	@$(LSU_AGU_RUN) --seed 11 +seed=11 +ready=100 +fetch=100
	@$(LSU_AGU_RUN) --seed 12 +seed=12 +ready=15 +fetch=30
