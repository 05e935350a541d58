ROOT    := $(abspath ../..)
BUILD   ?= $(ROOT)/build/lsu_tb
CHECKERS := $(addprefix $(ROOT)/formal/,cvt_lsu_queue_props.sv cvt_lsu_order_props.sv \
  cvt_lsu_commit_props.sv cvt_lsu_rfwr_props.sv cvt_lsu_rfwr_fault_props.sv cvt_lsu_props_bind.sv)
SOURCES := $(wildcard $(ROOT)/rtl/*.sv) $(ROOT)/rtl/cvt_lsu.f $(CHECKERS) $(ROOT)/dv/lsu_tb/lsu_tb_top.sv
TB_CPP  := $(wildcard $(ROOT)/dv/lsu_tb/*.cpp) $(ROOT)/dv/lsu_model/lsu_model.cpp
TB_HDR  := $(wildcard $(ROOT)/dv/lsu_tb/*.h) $(ROOT)/dv/lsu_model/lsu_model.h $(ROOT)/dv/lsu_model/lsu_rules.h
JOBS    ?= 2
# configuration as parameters of lsu_tb_top (LoadIds=8 IndexRegs=1), empty for the default
PARAMS  ?=
VERILATOR ?= verilator
CXX     ?= g++

VFLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique --top-module lsu_tb_top \
          -Werror-USERFATAL $(addprefix -G,$(PARAMS)) \
          -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/lsu_model -I$(ROOT)/dv/lsu_tb" \
          -j $(JOBS)

all: $(BUILD)/lsu_tb $(BUILD)/model_check

$(BUILD)/lsu_tb: $(SOURCES) $(TB_CPP) $(TB_HDR)
	@mkdir -p $(BUILD)/obj
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj -f rtl/cvt_lsu.f \
	  $(CHECKERS) $(ROOT)/dv/lsu_tb/lsu_tb_top.sv $(TB_CPP) -o $@

$(BUILD)/model_check: $(ROOT)/dv/lsu_model/model_check.cpp $(ROOT)/dv/lsu_model/lsu_model.cpp \
  $(wildcard $(ROOT)/dv/lsu_model/*.h)
	@mkdir -p $(BUILD)
	$(CXX) -O1 -std=c++17 -Wall -o $@ $(ROOT)/dv/lsu_model/model_check.cpp $(ROOT)/dv/lsu_model/lsu_model.cpp

test: all
	cd $(ROOT) && LSU_TB_BIN=$(BUILD) dv/lsu_tb/run_tests.sh $(JOBS)

.PHONY: all test
