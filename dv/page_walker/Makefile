ROOT    ?= $(abspath ../..)
RTL_DIR ?= $(ROOT)/rtl
BUILD   ?= $(ROOT)/build/walker
SEED    ?= 1
SEEDS   ?= 1 2 3 4 5 6 7 8
VERILATOR ?= verilator
VFLAGS  := --cc --exe --build -j 4 --assert -Wno-fatal -Wno-lint -Wno-style \
           --x-assign unique --x-initial unique -CFLAGS -O1
SOURCES  = $(RTL_DIR)/cvt_pkg.sv $(RTL_DIR)/cvt_page_walker_check.sv \
           $(RTL_DIR)/cvt_page_walker_cache.sv $(RTL_DIR)/cvt_page_walker.sv \
           $(ROOT)/dv/page_walker/cvt_page_walker_tb.sv
HARNESS := $(ROOT)/dv/page_walker/tb_page_walker.cpp

# build name, then sv48, napot and hw_ad
BUILDS := default:1:1:1 no_sv48:0:1:1 no_napot:1:0:1 no_hw_ad:1:1:0
NAMES  := $(foreach b,$(BUILDS),$(firstword $(subst :, ,$(b))))

field = $(word $(2),$(subst :, ,$(1)))

.PHONY: all test seeds lint coverage $(addprefix run-,$(NAMES))

all: $(foreach n,$(NAMES),$(BUILD)/$(n)/Vcvt_page_walker_tb)

test: $(addprefix run-,$(NAMES))

define build_rule
$(BUILD)/$(call field,$(1),1)/Vcvt_page_walker_tb: $(SOURCES) $(HARNESS)
	@mkdir -p $(BUILD)
	@echo "build $(call field,$(1),1)"
	@$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/$(call field,$(1),1) --top-module cvt_page_walker_tb \
	  -GSv48=$(call field,$(1),2) -GNapot=$(call field,$(1),3) -GHwAd=$(call field,$(1),4) \
	  -CFLAGS "-DTB_SV48=$(call field,$(1),2) -DTB_NAPOT=$(call field,$(1),3) -DTB_HW_AD=$(call field,$(1),4)" \
	  $(SOURCES) $(HARNESS) > $(BUILD)/$(call field,$(1),1).log 2>&1 \
	  || { tail -n 30 $(BUILD)/$(call field,$(1),1).log; exit 1; }

run-$(call field,$(1),1): $(BUILD)/$(call field,$(1),1)/Vcvt_page_walker_tb
	$$< +seed=$(SEED)
endef

$(foreach b,$(BUILDS),$(eval $(call build_rule,$(b))))

seeds: $(foreach n,$(NAMES),$(BUILD)/$(n)/Vcvt_page_walker_tb)
	@for seed in $(SEEDS); do for n in $(NAMES); do \
	  $(BUILD)/$$n/Vcvt_page_walker_tb +seed=$$seed > $(BUILD)/$$n.seed$$seed.log 2>&1 \
	    && echo "$$n seed $$seed passed" \
	    || { echo "$$n seed $$seed FAILED"; grep -v ' pass ' $(BUILD)/$$n.seed$$seed.log | head -n 20; exit 1; }; \
	done; done

lint:
	@for cfg in "1 1 1" "0 1 1" "1 0 1" "1 1 0"; do \
	  set -- $$cfg; \
	  echo "lint sv48=$$1 napot=$$2 hw_ad=$$3"; \
	  verilator --lint-only -Wall --top-module cvt_page_walker_tb -GSv48=$$1 -GNapot=$$2 -GHwAd=$$3 \
	    $(RTL_DIR)/lint.vlt $(ROOT)/dv/page_walker/lint.vlt $(SOURCES) || exit 1; \
	  slang --top cvt_page_walker_tb -Wextra -Werror --error-limit 0 -G Sv48=$$1 -G Napot=$$2 -G HwAd=$$3 \
	    -f $(RTL_DIR)/lint_slang.f $(SOURCES) -q || exit 1; \
	done

# line and branch coverage of the walker over the default build
coverage: $(BUILD)/cov/Vcvt_page_walker_tb
	@rm -f $(BUILD)/cov/*.dat
	@for seed in $(SEEDS); do \
	  $(BUILD)/cov/Vcvt_page_walker_tb +seed=$$seed +coverage=$(BUILD)/cov/seed$$seed > $(BUILD)/cov/seed$$seed.log \
	    || { tail -n 20 $(BUILD)/cov/seed$$seed.log; exit 1; }; \
	done
	@verilator_coverage --write $(BUILD)/cov/all.dat $(BUILD)/cov/seed*_*.dat
	@verilator_coverage --annotate $(BUILD)/cov/annotated --annotate-min 1 $(BUILD)/cov/all.dat | tail -n 3

$(BUILD)/cov/Vcvt_page_walker_tb: $(SOURCES) $(HARNESS)
	@mkdir -p $(BUILD)/cov
	@$(VERILATOR) $(VFLAGS) --coverage-line --Mdir $(BUILD)/cov --top-module cvt_page_walker_tb \
	  $(SOURCES) $(HARNESS) > $(BUILD)/cov.log 2>&1 || { tail -n 30 $(BUILD)/cov.log; exit 1; }
