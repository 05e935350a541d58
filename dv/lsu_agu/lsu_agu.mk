# Address generator testbench. Include after tools/flow.mk, or run
#   make -f tools/flow.mk -f dv/lsu_agu/lsu_agu.mk lsu-agu-test
# from the repository root.

LSU_AGU_SEEDS ?= 1 2 3 4
LSU_AGU_RUN = $(SIM) -f dv/lsu_agu/tb.f --timescale 1ns/1ps --top tb_lsu_agu

# the last two runs hold the element port and the index queue always ready and mostly stalled
TEST_UNITS += lsu_agu
TEST_CMD_lsu_agu = for seed in $(LSU_AGU_SEEDS); do \
  $(LSU_AGU_RUN) --seed $$seed +seed=$$seed || exit 1; done && \
  $(LSU_AGU_RUN) --seed 11 +seed=11 +ready=100 +fetch=100 && \
  $(LSU_AGU_RUN) --seed 12 +seed=12 +ready=15 +fetch=30

.PHONY: lsu-agu-test

lsu-agu-test:
	@$(TEST_CMD_lsu_agu)
