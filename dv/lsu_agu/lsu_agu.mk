# Address generator testbench, from the repository root:
#   make -f dv/lsu_agu/lsu_agu.mk lsu-agu-test

include tools/flow.mk

LSU_AGU_SEEDS ?= 1 2 3 4
LSU_AGU_LIST := dv/lsu_agu/tb.f

.PHONY: lsu-agu-test
.DEFAULT_GOAL := lsu-agu-test

lsu-agu-test:
	@for seed in $(LSU_AGU_SEEDS); do \
	  $(SIM) -f $(LSU_AGU_LIST) --timescale 1ns/1ps --top tb_lsu_agu --seed $$seed +seed=$$seed \
	    || exit 1; \
	done
