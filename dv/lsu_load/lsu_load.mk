# Load data path testbench. Include after tools/flow.mk, or run
#   make -f tools/flow.mk -f dv/lsu_load/lsu_load.mk lsu-load-test
# from the repository root.

LSU_LOAD_OUT ?= build/lsu_load
LSU_LOAD_SEEDS ?= 1 2 3 4
LSU_LOAD_RUN = $(SIM) -f dv/lsu_load/tb.f --timescale 1ns/1ps --top tb_lsu_load

TEST_UNITS += lsu_load
TEST_CMD_lsu_load = mkdir -p $(LSU_LOAD_OUT) && for seed in $(LSU_LOAD_SEEDS); do \
  log=$(LSU_LOAD_OUT)/seed$$seed.log; \
  $(LSU_LOAD_RUN) --seed $$seed +seed=$$seed > $$log 2>&1 && grep -q "^PASS" $$log \
    || { tail -n 20 $$log; exit 1; }; \
  grep "^PASS" $$log; done

.PHONY: lsu-load-test

lsu-load-test:
	@$(TEST_CMD_lsu_load)
