# Load-store unit system testbench, with Chaco-VTLB behind its translation ports.
# Include after tools/flow.mk, or run
#   make -f tools/flow.mk -f dv/lsu_sys/lsu_sys.mk lsu-sys-test
# from the repository root.

LSU_SYS_OUT ?= $(if $(TEST_OUT),$(TEST_OUT),build)/lsu_sys
LSU_SYS_JOBS ?= $(if $(TEST_JOBS),$(TEST_JOBS),2)

TEST_UNITS += lsu_sys
TEST_BUILD_lsu_sys = mkdir -p $(CURDIR)/$(LSU_SYS_OUT) && $(MAKE) -C dv/lsu_sys VERILATOR="$(SIM_VERILATE)" \
  BUILD=$(CURDIR)/$(LSU_SYS_OUT) JOBS=$(LSU_SYS_JOBS) all
TEST_CMD_lsu_sys = LSU_SYS_BIN=$(LSU_SYS_OUT) dv/lsu_sys/run_tests.sh $(LSU_SYS_JOBS)

.PHONY: lsu-sys-test

lsu-sys-test:
	@$(TEST_BUILD_lsu_sys) > /dev/null && $(TEST_CMD_lsu_sys)
