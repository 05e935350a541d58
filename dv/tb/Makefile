ROOT    := $(abspath ../..)
BUILD   ?= $(ROOT)/build/top
RTL_F   := $(ROOT)/rtl/cvt.f
PROPS   := $(addprefix $(ROOT)/formal/,cvt_ctx_fence_props.sv cvt_page_walker_props.sv \
             cvt_miss_tracker_props.sv cvt_fault_unit_props.sv cvt_credit_props.sv \
             cvt_fence_fill_props.sv cvt_props_bind.sv)
SOURCES := $(wildcard $(ROOT)/rtl/*.sv) $(RTL_F) $(PROPS)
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
	  -f rtl/cvt.f $(ROOT)/dv/tb/cvt_tb_top.sv $(PROPS) $(TB_CPP) -o $@

$(BUILD)/cvt_tb_noad: $(SOURCES) $(ROOT)/dv/tb/cvt_tb_top.sv $(TB_CPP) $(TB_HDR)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -CFLAGS -DTB_HW_AD=0 -GHwAd=0 --Mdir $(BUILD)/obj_noad \
	  -f rtl/cvt.f $(ROOT)/dv/tb/cvt_tb_top.sv $(PROPS) $(TB_CPP) -o $@

# builds with Sv48 or NAPOT left out: HwAd, Sv48 and Napot of each
OPTION_BUILDS := nosv48 nonapot minimal
OPTIONS_nosv48 := 1 0 1
OPTIONS_nonapot := 1 1 0
OPTIONS_minimal := 0 0 0
OPTION_BINS := $(addprefix $(BUILD)/cvt_tb_,$(OPTION_BUILDS))
option = $(word $(2),$(OPTIONS_$(1)))

all: $(OPTION_BINS)

$(OPTION_BINS): $(BUILD)/cvt_tb_%: $(SOURCES) $(ROOT)/dv/tb/cvt_tb_top.sv $(TB_CPP) $(TB_HDR)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj_$* \
	  -CFLAGS "-DTB_HW_AD=$(call option,$*,1) -DTB_SV48=$(call option,$*,2) -DTB_NAPOT=$(call option,$*,3)" \
	  -GHwAd=$(call option,$*,1) -GSv48=$(call option,$*,2) -GNapot=$(call option,$*,3) \
	  -f rtl/cvt.f $(ROOT)/dv/tb/cvt_tb_top.sv $(PROPS) $(TB_CPP) -o $@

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

options: $(OPTION_BINS)

# asid reduced to eight bits at the context and fence ports
all: $(BUILD)/cvt_tb_asid8

$(BUILD)/cvt_tb_asid8: $(SOURCES) $(ROOT)/dv/tb/cvt_tb_top.sv $(TB_CPP) $(TB_HDR)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -CFLAGS -DTB_HW_AD=1 -CFLAGS -DTB_ASID_WIDTH=8 -GAsidWidth=8 \
	  --Mdir $(BUILD)/obj_asid8 -f rtl/cvt.f $(ROOT)/dv/tb/cvt_tb_top.sv $(PROPS) $(TB_CPP) -o $@

asid8: $(BUILD)/cvt_tb_asid8

.PHONY: all ad noad options asid8 netlist
