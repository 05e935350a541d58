GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
POPPY ?= poppy

# simulator commands for test recipes
SIM ?= $(POPPY) sim
SIM_VERILATE ?= $(POPPY) verilate

THREADS ?= $(shell nproc)

# elaboration check

ELAB_DIR ?= $(BUILD_DIR)/ci/elab
ELAB_RULES := --rules chip --no-latches

.PHONY: elab synth synth-report pnr

elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

elab-default:
	@mkdir -p $(ELAB_DIR)
	@echo "elab default"
	@$(GATESYN) lint --top cvt_top $(ELAB_RULES) -f $(RTL_LIST) > $(ELAB_DIR)/default.log 2>&1 \
	  || { cat $(ELAB_DIR)/default.log; exit 1; }

elab-%:
	@mkdir -p $(ELAB_DIR)
	@echo "elab $*"
	@$(GATESYN) lint --top $(BUILD_TOP) $(addprefix -G,$(BUILD_PARAMS_$*)) $(ELAB_RULES) \
	  -f $(RTL_LIST) $(BUILD_WRAPPER) > $(ELAB_DIR)/$*.log 2>&1 \
	  || { cat $(ELAB_DIR)/$*.log; exit 1; }

# synthesis of the full-size default build at the slow corner

SYN_DIR ?= $(BUILD_DIR)/syn
SYN_TOP := cvt_top
SYN_SDC := syn/cvt_top.sdc
SYN_RAM_LIST := syn/ram.f
SYN_RAM_FILES = $(shell grep -v '^\s*\(#\|//\|$$\)' $(SYN_RAM_LIST))

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS = $(ASAP7_DIR)/lib/NLDM
SYN_CELL_LIBS = $(addprefix $(ASAP7_LIBS)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS := fakeram_256x128 fakeregfile_64x64
SYN_MACRO_LIBS = $(addprefix $(ASAP7_LIBS)/,$(addsuffix .lib,$(SYN_MACROS)))
SYN_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(SYN_MACROS)))
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth: $(SYN_DIR)/$(SYN_TOP).v
	@grep -v '^#' $(SYN_DIR)/results.rpt
	@echo "five worst paths:"
	@cat $(SYN_DIR)/paths_end.rpt

# the synthesis list is the RTL list with each RAM model swapped for its macro wrapper
$(SYN_DIR)/files.f: $(RTL_LIST) $(SYN_RAM_LIST) | $(SYN_DIR)/
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@grep -v $(foreach f,$(notdir $(SYN_RAM_FILES)),-e '/$(f)$$') $(RTL_LIST) > $@
	@printf '%s\n' $(SYN_RAM_FILES) >> $@

$(SYN_DIR)/$(SYN_TOP).v: $(SYN_DIR)/files.f $(SYN_SDC) tools/synth.tcl $(shell cat $(RTL_LIST) $(SYN_RAM_LIST) 2>/dev/null | grep '\.s\?v$$')
	@echo "synth $(SYN_TOP) at the slow corner"
	@SYN_TOP=$(SYN_TOP) SYN_FILES=$(SYN_DIR)/files.f SYN_SDC=$(SYN_SDC) SYN_OUT=$(SYN_DIR) \
	  SYN_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" SYN_LEFS="$(SYN_LEFS)" \
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_THREADS=$(THREADS) \
	  $(GATESYN) tools/synth.tcl > $(SYN_DIR)/synth.log 2>&1 \
	  || { tail -n 60 $(SYN_DIR)/synth.log; exit 1; }

%/:
	@mkdir -p $@

# layout of the synthesized netlist under the stock flow

PNR_DIR ?= $(SYN_DIR)/pnr
PNR_CONFIG := syn/config.mk

pnr: $(SYN_DIR)/$(SYN_TOP).v | $(PNR_DIR)/
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(THREADS) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYN_DIR)/$(SYN_TOP).v CVT_ROOT=$(CURDIR) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)
