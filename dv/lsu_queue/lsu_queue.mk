# Instruction queue testbench. Include after tools/flow.mk, or run
#   make -f tools/flow.mk -f dv/lsu_queue/lsu_queue.mk lsu-queue-test
# from the repository root.

LSU_QUEUE_SEEDS ?= 1 2 3 4
LSU_QUEUE_RUN = $(SIM) -f dv/lsu_queue/tb.f --timescale 1ns/1ps --top tb_lsu_queue

TEST_UNITS += lsu_queue
TEST_CMD_lsu_queue = for seed in $(LSU_QUEUE_SEEDS); do \
  $(LSU_QUEUE_RUN) --seed $$seed || exit 1; done

.PHONY: lsu-queue-test

lsu-queue-test:
	@$(TEST_CMD_lsu_queue)
