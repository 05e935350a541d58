ROOT    := $(abspath ../..)
BUILD   ?= $(ROOT)/build/top
RTL_F   := $(ROOT)/rtl/cvt.f
SOURCES := $(wildcard $(ROOT)/rtl/*.sv) $(RTL_F)
TB_CPP  := $(wildcard $(ROOT)/dv/tb/*.cpp) $(ROOT)/dv/model/cvt_model.cpp
TB_HDR  := $(wildcard $(ROOT)/dv/tb/*.h) $(ROOT)/dv/model/cvt_model.h
JOBS    ?= 2
VERILATOR ?= verilator

VFLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique --top-module cvt_tb_top \
          -CFLAGS "-O1 -std=c++17 -I$(ROOT)/dv/model -I$(ROOT)/dv/tb" \
          -j $(JOBS)

all: $(BUILD)/cvt_tb $(BUILD)/cvt_tb_noad

$(BUILD)/cvt_tb: $(SOURCES) $(ROOT)/dv/tb/cvt_tb_top.sv $(TB_CPP) $(TB_HDR)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -CFLAGS -DTB_HW_AD=1 --Mdir $(BUILD)/obj_ad \
	  -f rtl/cvt.f $(ROOT)/dv/tb/cvt_tb_top.sv $(TB_CPP) -o $@

$(BUILD)/cvt_tb_noad: $(SOURCES) $(ROOT)/dv/tb/cvt_tb_top.sv $(TB_CPP) $(TB_HDR)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -CFLAGS -DTB_HW_AD=0 -GHwAd=0 --Mdir $(BUILD)/obj_noad \
	  -f rtl/cvt.f $(ROOT)/dv/tb/cvt_tb_top.sv $(TB_CPP) -o $@

# the harness around a netlist of the default build, from a list of absolute paths
NETLIST_F ?=
NETLIST_FILES = $(if $(NETLIST_F),$(shell cat $(NETLIST_F)))

$(BUILD)/cvt_tb_netlist: $(NETLIST_F) $(NETLIST_FILES) $(TB_CPP) $(TB_HDR)
	@test -n "$(NETLIST_F)" || { echo "netlist: NETLIST_F is not set"; exit 1; }
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -CFLAGS -DTB_HW_AD=1 --Mdir $(BUILD)/obj_netlist \
	  -f $(NETLIST_F) $(TB_CPP) -o $@

ad: $(BUILD)/cvt_tb
noad: $(BUILD)/cvt_tb_noad
netlist: $(BUILD)/cvt_tb_netlist

.PHONY: all ad noad netlist
