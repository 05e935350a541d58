# Store data path and operand fetch testbenches, run from the repository root after
# the flow include has defined SIM, as make lsu-store-test or from the unit test list.

LSU_STORE_SEEDS ?= 1 2 3 4
LSU_STORE_RUN = $(SIM) -f dv/lsu_store/tb.f --top tb_lsu_store
LSU_OPERAND_RUN = $(SIM) -f dv/lsu_store/tb_operand.f --top tb_lsu_operand

TEST_UNITS += lsu_store
TEST_CMD_lsu_store = for seed in $(LSU_STORE_SEEDS); do \
  $(LSU_STORE_RUN) --seed $$seed +seed=$$seed && \
  $(LSU_OPERAND_RUN) --seed $$seed +seed=$$seed || exit 1; done

.PHONY: lsu-store-test

lsu-store-test:
	@$(TEST_CMD_lsu_store)
