# line, branch and cover point coverage over the top-level and unit testbenches

BUILD_DIR ?= build
VERILATOR ?= verilator
PYTHON ?= python3

COV_DIR ?= $(BUILD_DIR)/cov
COV_MIN ?= 90
COV_JOBS ?= $(shell nproc)
COV_FLAGS := --coverage-line --coverage-user

# the builds take longer than the runs, so C++ is compiled without optimization
COV_CXX_OPT ?= -O0
COV_FLAGS += $(foreach v,OPT_FAST OPT_SLOW OPT_GLOBAL,-MAKEFLAGS $(v)=$(COV_CXX_OPT))
COV_RTL := $(shell cat rtl/cvt.f) rtl/cvt.f

# top-level testbench, as dv/tb/Makefile builds it, plus the cover points and the coverage dump
COV_TOP_SV := dv/tb/cvt_tb_top.sv dv/coverage/cvt_cover_points.sv dv/coverage/cvt_cov_dump.sv
COV_TOP_CPP := $(wildcard dv/tb/*.cpp) dv/model/cvt_model.cpp dv/coverage/cvt_cov_dump.cpp
COV_TOP_DEPS := $(COV_RTL) $(COV_TOP_SV) $(COV_TOP_CPP) $(wildcard dv/tb/*.h) dv/model/cvt_model.h
COV_TOP_FLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module cvt_tb_top -j $(COV_JOBS) \
  -CFLAGS "$(COV_CXX_OPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb" $(COV_FLAGS)

# unit testbenches, with the flags of their own make fragments
COV_UNIT_FLAGS := --binary --timing --timescale 1ns/1ps --assert -O2 -Wno-fatal -Wno-lint \
  -Wno-style --build-jobs $(COV_JOBS) -CFLAGS $(COV_CXX_OPT) $(COV_FLAGS)
COV_WALKER_SRC := rtl/cvt_pkg.sv rtl/cvt_page_walker_check.sv rtl/cvt_page_walker_cache.sv \
  rtl/cvt_page_walker.sv dv/page_walker/cvt_page_walker_tb.sv
COV_WALKER_FLAGS := --cc --exe --build -j $(COV_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -CFLAGS $(COV_CXX_OPT) --top-module cvt_page_walker_tb $(COV_FLAGS)

# page walker builds: sv48, napot and hw_ad
COV_WALKER_default := 1 1 1
COV_WALKER_no_sv48 := 0 1 1
COV_WALKER_no_napot := 1 0 1
COV_WALKER_no_hw_ad := 1 1 0
cov_walker_param = $(word $(2),$(COV_WALKER_$(1)))

# top-level builds with Sv48 or NAPOT left out: HwAd, Sv48 and Napot of each
COV_TOP_nosv48 := 1 0 1
COV_TOP_nonapot := 1 1 0
COV_TOP_minimal := 0 0 0
COV_TOP_OPTION_BINS := $(foreach b,nosv48 nonapot minimal,$(COV_DIR)/top_$(b)/cvt_tb)
cov_top_param = $(word $(2),$(COV_TOP_$(1)))

# load-store unit: the block testbench as dv/lsu_tb/Makefile builds it, and its unit testbenches
COV_LSU_RTL := $(shell cat rtl/cvt_lsu.f) rtl/cvt_lsu.f
COV_LSU_SV := dv/lsu_tb/lsu_tb_top.sv dv/coverage/lsu_cov_dump.sv
COV_LSU_CPP := $(wildcard dv/lsu_tb/*.cpp) dv/lsu_model/lsu_model.cpp dv/coverage/cvt_cov_dump.cpp
COV_LSU_DEPS := $(COV_LSU_RTL) $(COV_LSU_SV) $(COV_LSU_CPP) $(wildcard dv/lsu_tb/*.h) dv/lsu_model/lsu_model.h
COV_LSU_FLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --top-module lsu_tb_top -j $(COV_JOBS) \
  -CFLAGS "$(COV_CXX_OPT) -std=c++17 -I$(CURDIR)/dv/lsu_model -I$(CURDIR)/dv/lsu_tb" $(COV_FLAGS)

COV_LSU_UNITS := agu load queue issue store operand
COV_LSU_UNIT_BINS := $(foreach u,$(COV_LSU_UNITS),$(COV_DIR)/lsu_$(u)/Vtb_lsu_$(u))
COV_LSU_UNIT_LIST_operand := dv/lsu_store/tb_operand.f
cov_lsu_unit_list = $(or $(COV_LSU_UNIT_LIST_$(1)),dv/lsu_$(1)/tb.f)

COV_BINS := $(COV_DIR)/top_ad/cvt_tb $(COV_DIR)/top_noad/cvt_tb_noad $(COV_TOP_OPTION_BINS) \
  $(COV_DIR)/fault_default/Vtb_fault_unit $(COV_DIR)/fault_hwad0/Vtb_fault_unit \
  $(COV_DIR)/trk_default/Vtb_miss_tracker $(COV_DIR)/trk_hwad0/Vtb_miss_tracker \
  $(COV_DIR)/stlb_default/Vtb_stlb \
  $(foreach b,default no_sv48 no_napot no_hw_ad,$(COV_DIR)/walker_$(b)/Vcvt_page_walker_tb) \
  $(COV_DIR)/lsu_tb/lsu_tb $(COV_LSU_UNIT_BINS)

.PHONY: coverage coverage-build

coverage:
	@$(MAKE) --no-print-directory -f dv/coverage/coverage.mk -j $(COV_JOBS) COV_DIR=$(COV_DIR) \
	  VERILATOR=$(VERILATOR) COV_CXX_OPT="$(COV_CXX_OPT)" coverage-build
	@dv/coverage/run.sh $(COV_DIR) $(COV_JOBS)
	@$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --logs $(COV_DIR)/logs \
	  --exclude dv/coverage/exclusions.tsv --exclude-cover dv/coverage/cover_exclusions.tsv --plan doc/test_plan.rst --min $(COV_MIN)

coverage-build: $(COV_BINS)

$(COV_DIR)/top_ad/cvt_tb: $(COV_TOP_DEPS)
	@mkdir -p $(@D)
	@echo "coverage build top_ad"
	@$(VERILATOR) $(COV_TOP_FLAGS) -CFLAGS -DTB_HW_AD=1 --Mdir $(@D)/obj \
	  -f rtl/cvt.f $(COV_TOP_SV) $(COV_TOP_CPP) -o $(abspath $@) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_DIR)/top_noad/cvt_tb_noad: $(COV_TOP_DEPS)
	@mkdir -p $(@D)
	@echo "coverage build top_noad"
	@$(VERILATOR) $(COV_TOP_FLAGS) -CFLAGS -DTB_HW_AD=0 -GHwAd=0 --Mdir $(@D)/obj \
	  -f rtl/cvt.f $(COV_TOP_SV) $(COV_TOP_CPP) -o $(abspath $@) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_TOP_OPTION_BINS): $(COV_DIR)/top_%/cvt_tb: $(COV_TOP_DEPS)
	@mkdir -p $(@D)
	@echo "coverage build top_$*"
	@$(VERILATOR) $(COV_TOP_FLAGS) --Mdir $(@D)/obj \
	  -CFLAGS "-DTB_HW_AD=$(call cov_top_param,$*,1) -DTB_SV48=$(call cov_top_param,$*,2) -DTB_NAPOT=$(call cov_top_param,$*,3)" \
	  -GHwAd=$(call cov_top_param,$*,1) -GSv48=$(call cov_top_param,$*,2) -GNapot=$(call cov_top_param,$*,3) \
	  -f rtl/cvt.f $(COV_TOP_SV) $(COV_TOP_CPP) -o $(abspath $@) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_DIR)/fault_%/Vtb_fault_unit: $(shell cat dv/fault_unit/tb.f) dv/fault_unit/tb.f
	@mkdir -p $(@D)
	@echo "coverage build fault_$*"
	@$(VERILATOR) $(COV_UNIT_FLAGS) --top-module tb_fault_unit $(if $(filter hwad0,$*),-GHwAd=0) \
	  --Mdir $(@D) -f dv/fault_unit/tb.f > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_DIR)/trk_%/Vtb_miss_tracker: $(shell cat dv/miss_tracker/tb.f) dv/miss_tracker/tb.f
	@mkdir -p $(@D)
	@echo "coverage build trk_$*"
	@$(VERILATOR) $(COV_UNIT_FLAGS) --top-module tb_miss_tracker $(if $(filter hwad0,$*),-GHwAd=0) \
	  --Mdir $(@D) -f dv/miss_tracker/tb.f > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_DIR)/stlb_default/Vtb_stlb: $(shell cat dv/stlb/stlb.f) dv/stlb/stlb.f
	@mkdir -p $(@D)
	@echo "coverage build stlb_default"
	@$(VERILATOR) $(COV_UNIT_FLAGS) --top-module tb_stlb --Mdir $(@D) -f dv/stlb/stlb.f \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_DIR)/walker_%/Vcvt_page_walker_tb: $(COV_WALKER_SRC) dv/page_walker/tb_page_walker.cpp
	@mkdir -p $(@D)
	@echo "coverage build walker_$*"
	@$(VERILATOR) $(COV_WALKER_FLAGS) --Mdir $(@D) -GSv48=$(call cov_walker_param,$*,1) \
	  -GNapot=$(call cov_walker_param,$*,2) -GHwAd=$(call cov_walker_param,$*,3) \
	  -CFLAGS "-DTB_SV48=$(call cov_walker_param,$*,1) -DTB_NAPOT=$(call cov_walker_param,$*,2) -DTB_HW_AD=$(call cov_walker_param,$*,3)" \
	  $(COV_WALKER_SRC) dv/page_walker/tb_page_walker.cpp > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_DIR)/lsu_tb/lsu_tb: $(COV_LSU_DEPS)
	@mkdir -p $(@D)
	@echo "coverage build lsu_tb"
	@$(VERILATOR) $(COV_LSU_FLAGS) --Mdir $(@D)/obj -f rtl/cvt_lsu.f $(COV_LSU_SV) $(COV_LSU_CPP) \
	  -o $(abspath $@) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(COV_LSU_UNIT_BINS): $(COV_LSU_RTL) $(wildcard dv/lsu_*/tb*.sv dv/lsu_*/tb*.f)
	@mkdir -p $(@D)
	@echo "coverage build $(notdir $(@D))"
	@$(VERILATOR) $(COV_UNIT_FLAGS) --top-module $(patsubst V%,%,$(@F)) --Mdir $(@D) \
	  -f $(call cov_lsu_unit_list,$(patsubst lsu_%,%,$(notdir $(@D)))) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }
