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

elab: $(addprefix elab-,$(BUILDS)) elab-lsu $(addprefix elab-lsu-,$(LSU_CONFIGS))
	@echo "elab: $(words $(BUILDS)) builds and $(words default $(LSU_CONFIGS)) load-store unit configurations clean"

elab-lsu:
	@mkdir -p $(ELAB_DIR)
	@echo "elab lsu"
	@$(GATESYN) lint --top $(LSU_TOP) $(ELAB_RULES) -f $(LSU_LIST) > $(ELAB_DIR)/lsu.log 2>&1 \
	  || { cat $(ELAB_DIR)/lsu.log; exit 1; }

elab-lsu-%:
	@test -n "$(LSU_PARAMS_$*)" || { echo "elab-lsu-$*: no load-store unit configuration $*"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	@echo "elab lsu $*"
	@$(GATESYN) lint --top $(LSU_BUILD_TOP) $(addprefix -G,$(LSU_PARAMS_$*)) $(ELAB_RULES) \
	  -f $(LSU_LIST) $(LSU_BUILD_WRAPPER) > $(ELAB_DIR)/lsu_$*.log 2>&1 \
	  || { cat $(ELAB_DIR)/lsu_$*.log; exit 1; }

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
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_THREADS=$(THREADS) SYN_OPTIONS="$(SYN_OPTIONS)" \
	  $(GATESYN) tools/synth.tcl > $(SYN_DIR)/synth.log 2>&1 \
	  || { tail -n 60 $(SYN_DIR)/synth.log; exit 1; }

# synthesis of the load-store unit on the same cells and script, without macros
# because every array in it is built from flops

SYN_LSU_DIR ?= $(BUILD_DIR)/syn_lsu

# At the default goal the mapper trades every spare picosecond for area against its
# own wire estimate, which leaves the block about 200 ps short against the fan-out
# report that signs it off, on whichever carry chains it chose last. The speed goal
# closes with margin at about 6% more area.
SYN_LSU_OPTIONS ?= -effort high -goal speed
SYN_LSU_SDC := syn/cvt_lsu_top.sdc
SYN_LSU_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

.PHONY: synth-lsu

synth-lsu: $(SYN_LSU_DIR)/$(LSU_TOP).v
	@grep -v '^#' $(SYN_LSU_DIR)/results.rpt
	@echo "five worst paths:"
	@cat $(SYN_LSU_DIR)/paths_end.rpt

$(SYN_LSU_DIR)/$(LSU_TOP).v: $(LSU_LIST) $(SYN_LSU_SDC) tools/synth.tcl $(shell grep '\.s\?v$$' $(LSU_LIST) 2>/dev/null) | $(SYN_LSU_DIR)/
	@test -n "$(FLOW_HOME)" || { echo "synth-lsu: FLOW_HOME is not set"; exit 1; }
	@echo "synth $(LSU_TOP) at the slow corner"
	@SYN_TOP=$(LSU_TOP) SYN_FILES=$(LSU_LIST) SYN_SDC=$(SYN_LSU_SDC) SYN_OUT=$(SYN_LSU_DIR) \
	  SYN_LIBS="$(SYN_CELL_LIBS)" SYN_LEFS="$(SYN_LSU_LEFS)" \
	  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_THREADS=$(THREADS) SYN_OPTIONS="$(SYN_LSU_OPTIONS)" \
	  $(GATESYN) tools/synth.tcl > $(SYN_LSU_DIR)/synth.log 2>&1 \
	  || { tail -n 60 $(SYN_LSU_DIR)/synth.log; exit 1; }

%/:
	@mkdir -p $@

# layout of the synthesized netlist under the stock flow, then the release checks
# on the synthesized netlist before it and on the routed netlist after it

PNR_DIR ?= $(SYN_DIR)/pnr
PNR_CONFIG := syn/config.mk

pnr: synth
	@$(MAKE) --no-print-directory signoff-synth
	@$(MAKE) --no-print-directory layout
	@$(MAKE) --no-print-directory layout-report
	@$(MAKE) --no-print-directory signoff-route
	@echo "pnr: layout and release checks passed"

layout: $(SYN_DIR)/$(SYN_TOP).v | $(PNR_DIR)/
	@test -n "$(FLOW_HOME)" || { echo "layout: FLOW_HOME is not set"; exit 1; }
	cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile $(PNR_VARS)

PNR_VARS = DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
  NUM_CORES=$(THREADS) SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(SYN_TOP).v) CVT_ROOT=$(CURDIR) \
  WORK_HOME=$(abspath $(PNR_DIR))
PNR_REPORTS = $(PNR_DIR)/reports/asap7/cvt/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/cvt/base

# routing, router DRC, antennas and setup and hold at both corners of the finished layout
layout-report:
	@test -f $(PNR_REPORTS)/5_route_drc.rpt || { echo "layout-report: no router DRC report"; exit 1; }
	@cd $(PNR_DIR) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile $(PNR_VARS) \
	  run RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl > $(abspath $(PNR_DIR))/layout_report.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/layout_report.log; echo "layout-report: timing run failed"; exit 1; }
	@grep -h "^layout \|^Design area" $(PNR_DIR)/layout_report.log | tee $(PNR_DIR)/layout_summary.txt
	@echo "router DRC violations $$(grep -c . $(PNR_REPORTS)/5_route_drc.rpt)"
	@grep -h "antenna violations\|net violations" $(PNR_LOGS)/5_2_route.log | tail -n 2
	@test $$(grep -c "worst slack" $(PNR_DIR)/layout_summary.txt) -eq 4 \
	  || { echo "layout-report: slack lines missing"; exit 1; }
	@test $$(grep -c "clock insertion" $(PNR_DIR)/layout_summary.txt) -eq 2 \
	  || { echo "layout-report: clock insertion lines missing"; exit 1; }
	@grep -q "^layout unrouted nets 0$$" $(PNR_DIR)/layout_summary.txt \
	  || { echo "layout-report: unrouted nets"; exit 1; }
	@test ! -s $(PNR_REPORTS)/5_route_drc.rpt || { echo "layout-report: router DRC violations"; exit 1; }
	@! grep "worst slack -" $(PNR_DIR)/layout_summary.txt || { echo "layout-report: negative slack"; exit 1; }
	@! grep -h "Found [1-9][0-9]* \(antenna\|net\|pin\) violations" $(PNR_LOGS)/5_2_route.log \
	  || { echo "layout-report: antenna violations"; exit 1; }

# release checks, each on the synthesized (synth) or the routed (route) netlist

SIGNOFF_DIR ?= $(BUILD_DIR)/signoff
ROUTED_NETLIST ?= $(PNR_DIR)/results/asap7/cvt/base/6_final.v
NETLIST_synth = $(SYN_DIR)/$(SYN_TOP).v
NETLIST_route = $(ROUTED_NETLIST)
SIGNOFF_CHECKS := equiv netsim xreset

.PHONY: layout layout-report signoff-synth signoff-route

signoff-synth signoff-route: signoff-%: $(addsuffix -%,$(SIGNOFF_CHECKS))
	@echo "signoff $*: equivalence, netlist tests and reset from unknown values passed"

NEED_NETLIST = test -f "$(NETLIST_$*)" || { echo "no $* netlist at $(NETLIST_$*)"; exit 1; }
SIGNOFF_MODELS = $(abspath $(RTL_PACKAGES) $(MACRO_MODELS) $(CELL_MODELS))

# equivalence to the RTL as synthesized, with each macro compared at its pins
EQ_STAGES ?= $(SYN_DIR)/stages
EQ_BUDGET_S ?= 3600

equiv-%: $(SYN_DIR)/files.f
	@echo "equivalence of the $* netlist"
	@$(NEED_NETLIST)
	@EQ_THREADS=$(THREADS) EQ_BUDGET_S=$(EQ_BUDGET_S) tools/equiv.sh $(SIGNOFF_DIR)/$*/equiv \
	  $(NETLIST_$*) $(EQ_STAGES) $(SYN_DIR)/files.f $(SYN_TOP) clk_i $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

# netlist simulation with the platform's cell models and the macro models of syn/models
CELL_MODEL_DIR = $(ASAP7_DIR)/verilog/stdcell
CELL_MODELS = $(wildcard $(CELL_MODEL_DIR)/*_RVT_*.v) $(CELL_MODEL_DIR)/empty.v
MACRO_MODELS = $(wildcard syn/models/*.v)
RTL_PACKAGES = $(filter %_pkg.sv,$(shell cat $(RTL_LIST)))

# every directed test of the top-level harness on seed 1, then the random test
# with backpressure and misses on each seed
NETSIM_SEEDS ?= 0 1 2 3

netsim-%:
	@echo "top-level tests on the $* netlist"
	@$(NEED_NETLIST)
	@rm -rf $(SIGNOFF_DIR)/$*/netsim/logs && mkdir -p $(SIGNOFF_DIR)/$*/netsim/logs
	@printf '%s\n' $(SIGNOFF_MODELS) $(abspath dv/netlist/cvt_tb_top.sv $(NETLIST_$*)) \
	  > $(SIGNOFF_DIR)/$*/netsim.f
	@$(MAKE) --no-print-directory -C dv/tb netlist VERILATOR="$(SIM_VERILATE)" JOBS=$(THREADS) \
	  BUILD=$(CURDIR)/$(SIGNOFF_DIR)/$*/netsim NETLIST_F=$(CURDIR)/$(SIGNOFF_DIR)/$*/netsim.f \
	  > $(SIGNOFF_DIR)/$*/netsim_build.log 2>&1 \
	  || { tail -n 40 $(SIGNOFF_DIR)/$*/netsim_build.log; echo "netlist testbench did not build"; exit 1; }
	@bin=$(SIGNOFF_DIR)/$*/netsim/cvt_tb_netlist; logs=$(SIGNOFF_DIR)/$*/netsim/logs; \
	directed=$$($$bin list | awk '$$1 !~ /^random/ {print $$1 ":1"}') && [ -n "$$directed" ] \
	  || { echo "netsim: the harness lists no tests"; exit 1; }; \
	tests="$$directed $(addprefix random:,$(NETSIM_SEEDS))"; \
	passed=0; failed=0; \
	for t in $$tests; do \
	  log=$$logs/$${t%:*}_$${t#*:}.log; \
	  if timeout 600 $$bin $${t%:*} --seed $${t#*:} > $$log 2>&1 && grep -q "^PASS" $$log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$t ($$log)"; tail -n 5 $$log; \
	  fi; \
	done; \
	grep -h "^target" $$logs/*.log || true; \
	echo "netsim $*: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# four-state run from unknown registers and RAM words through reset into traffic
xreset-%:
	@echo "reset from unknown values on the $* netlist"
	@$(NEED_NETLIST)
	@mkdir -p $(SIGNOFF_DIR)/$*
	@printf '%s\n' $(SIGNOFF_MODELS) $(abspath dv/netlist/cvt_reset_tb.sv $(NETLIST_$*)) \
	  > $(SIGNOFF_DIR)/$*/xreset.f
	@timeout 1800 $(SIM) -nospecify --timescale 1ns/1ps --top cvt_reset_tb -f $(SIGNOFF_DIR)/$*/xreset.f \
	  > $(SIGNOFF_DIR)/$*/xreset.log 2>&1 && grep -q "^PASS" $(SIGNOFF_DIR)/$*/xreset.log \
	  || { tail -n 20 $(SIGNOFF_DIR)/$*/xreset.log; echo "reset check of the $* netlist failed"; exit 1; }
	@grep "^PASS" $(SIGNOFF_DIR)/$*/xreset.log
