ROOT    := $(abspath ../..)
BUILD   ?= $(ROOT)/build/lsu_sys
RTL_F   := $(ROOT)/rtl/cvt.f
LSU_F   := $(ROOT)/rtl/cvt_lsu.f
TOP_SV  := $(ROOT)/dv/lsu_sys/lsu_sys_top.sv
SOURCES := $(wildcard $(ROOT)/rtl/*.sv) $(RTL_F) $(LSU_F) $(TOP_SV)
TB_CPP  := $(wildcard $(ROOT)/dv/lsu_sys/*.cpp) $(ROOT)/dv/model/cvt_model.cpp \
           $(ROOT)/dv/lsu_model/lsu_model.cpp
TB_HDR  := $(wildcard $(ROOT)/dv/lsu_sys/*.h) $(ROOT)/dv/model/cvt_model.h $(ROOT)/dv/lsu_model/lsu_model.h
JOBS    ?= 2
VERILATOR ?= verilator

# the load-store list repeats the translation package, which the translation list already holds
LSU_FILES = $(filter-out rtl/cvt_pkg.sv,$(shell cat $(LSU_F)))

VFLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique --top-module lsu_sys_top \
          -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/model -I$(ROOT)/dv/lsu_model -I$(ROOT)/dv/lsu_sys" \
          -j $(JOBS)

all: $(BUILD)/lsu_sys

$(BUILD)/lsu_sys: $(SOURCES) $(TB_CPP) $(TB_HDR)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj -f rtl/cvt.f $(LSU_FILES) $(TOP_SV) $(TB_CPP) -o $@

test: $(BUILD)/lsu_sys
	cd $(ROOT) && LSU_SYS_BIN=$(BUILD) dv/lsu_sys/run_tests.sh $(JOBS)

.PHONY: all test
