# Load-store unit block testbench. Include after tools/flow.mk, or run
#   make -f tools/flow.mk -f dv/lsu_tb/lsu_tb.mk lsu-tb-test
# from the repository root.

LSU_TB_OUT ?= $(if $(TEST_OUT),$(TEST_OUT),build)/lsu_tb
LSU_TB_JOBS ?= $(if $(TEST_JOBS),$(TEST_JOBS),2)

TEST_UNITS += lsu_tb
TEST_BUILD_lsu_tb = mkdir -p $(CURDIR)/$(LSU_TB_OUT) && $(MAKE) -C dv/lsu_tb VERILATOR="$(SIM_VERILATE)" \
  BUILD=$(CURDIR)/$(LSU_TB_OUT) JOBS=$(LSU_TB_JOBS)
TEST_CMD_lsu_tb = LSU_TB_BIN=$(LSU_TB_OUT) dv/lsu_tb/run_tests.sh $(LSU_TB_JOBS)

# The smaller configurations run the directed tests and seed 1 of each random test. The
# rate tests are left out, because their figures are stated for the default.
LSU_TB_RATE_TESTS := l6_segment_unpack_rate l9_gather_index64_rate l10_unit_rate_aligned \
  l10_unit_rate_misaligned l13_strided_rate_20 l14_element_rate_lmul8 latency_idle
LSU_TB_CONFIG_BUILD = mkdir -p $(CURDIR)/$(LSU_TB_OUT)_$(1) && $(MAKE) -C dv/lsu_tb \
  VERILATOR="$(SIM_VERILATE)" BUILD=$(CURDIR)/$(LSU_TB_OUT)_$(1) JOBS=$(LSU_TB_JOBS) \
  PARAMS="$(LSU_PARAMS_$(1))"
LSU_TB_CONFIG_CMD = LSU_TB_BIN=$(LSU_TB_OUT)_$(1) LSU_TB_SEEDS=1 \
  LSU_TB_SKIP="model_check $(LSU_TB_RATE_TESTS)" dv/lsu_tb/run_tests.sh $(LSU_TB_JOBS)

TEST_UNITS += lsu_tb_small lsu_tb_medium
TEST_BUILD_lsu_tb_small = $(call LSU_TB_CONFIG_BUILD,small)
TEST_CMD_lsu_tb_small = $(call LSU_TB_CONFIG_CMD,small)
TEST_BUILD_lsu_tb_medium = $(call LSU_TB_CONFIG_BUILD,medium)
TEST_CMD_lsu_tb_medium = $(call LSU_TB_CONFIG_CMD,medium)

.PHONY: lsu-tb-test

lsu-tb-test:
	@$(TEST_BUILD_lsu_tb) > /dev/null && $(TEST_CMD_lsu_tb)
