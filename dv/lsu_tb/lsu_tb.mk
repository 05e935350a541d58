# Load-store unit block testbench. Include after tools/flow.mk, or run
#   make -f tools/flow.mk -f dv/lsu_tb/lsu_tb.mk lsu-tb-test
# from the repository root.

LSU_TB_OUT ?= $(if $(TEST_OUT),$(TEST_OUT),build)/lsu_tb
LSU_TB_JOBS ?= $(if $(TEST_JOBS),$(TEST_JOBS),2)

TEST_UNITS += lsu_tb
TEST_BUILD_lsu_tb = mkdir -p $(CURDIR)/$(LSU_TB_OUT) && $(MAKE) -C dv/lsu_tb VERILATOR="$(SIM_VERILATE)" \
  BUILD=$(CURDIR)/$(LSU_TB_OUT) JOBS=$(LSU_TB_JOBS)
TEST_CMD_lsu_tb = LSU_TB_BIN=$(LSU_TB_OUT) dv/lsu_tb/run_tests.sh $(LSU_TB_JOBS)

.PHONY: lsu-tb-test

lsu-tb-test:
	@$(TEST_BUILD_lsu_tb) > /dev/null && $(TEST_CMD_lsu_tb)
