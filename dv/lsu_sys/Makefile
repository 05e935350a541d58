ROOT    := $(abspath ../..)
BUILD   ?= $(ROOT)/build/lsu_sys
RTL_F   := $(ROOT)/rtl/cvt.f
LSU_F   := $(ROOT)/rtl/cvt_lsu.f
TOP_SV  := $(ROOT)/dv/lsu_sys/lsu_sys_top.sv
CHECKERS := $(addprefix $(ROOT)/formal/,cvt_lsu_queue_props.sv cvt_lsu_order_props.sv \
  cvt_lsu_commit_props.sv cvt_lsu_rfwr_props.sv cvt_lsu_rfwr_fault_props.sv cvt_lsu_props_bind.sv)
SOURCES := $(wildcard $(ROOT)/rtl/*.sv) $(RTL_F) $(LSU_F) $(CHECKERS) $(TOP_SV)
TB_CPP  := $(wildcard $(ROOT)/dv/lsu_sys/*.cpp) $(ROOT)/dv/model/cvt_model.cpp \
           $(ROOT)/dv/lsu_model/lsu_model.cpp
TB_HDR  := $(wildcard $(ROOT)/dv/lsu_sys/*.h) $(ROOT)/dv/model/cvt_model.h $(ROOT)/dv/lsu_model/lsu_model.h \
           $(ROOT)/dv/lsu_model/lsu_rules.h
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
	@mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/obj -f rtl/cvt.f $(LSU_FILES) $(CHECKERS) $(TOP_SV) $(TB_CPP) -o $@

test: $(BUILD)/lsu_sys
	cd $(ROOT) && LSU_SYS_BIN=$(BUILD) dv/lsu_sys/run_tests.sh $(JOBS)

# spike check: each program's log becomes a case file that the testbench replays
PYTHON ?= python3
SPIKE ?= $(ROOT)/build/spike/sim/riscv/data/bin/spike
SPIKE_ISA := rv64gcv_zvl512b
SPIKE_MEMORY := 0x80000000:0x20000000
SPIKE_OUT ?= $(BUILD)/spike
SPIKE_PROGRAMS := lsu_vec lsu_priv
CASES := $(ROOT)/dv/tests/cases
PROBE_SOURCES := $(CASES)/lsu_crt.S $(CASES)/lsu_probe.c
RISCV_CC ?= riscv64-unknown-elf-gcc
RISCV_NM ?= riscv64-unknown-elf-nm
RISCV_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -ffreestanding -fno-builtin \
  -nostdlib -nostartfiles -Wall -Wextra -Werror

spike: $(BUILD)/lsu_sys $(SPIKE_PROGRAMS:%=$(SPIKE_OUT)/%.lcase)
	@failed=0; \
	for name in $(SPIKE_PROGRAMS); do \
	  if $(BUILD)/lsu_sys --replay $(SPIKE_OUT)/$$name.lcase > $(SPIKE_OUT)/replay_$$name.log 2>&1; then \
	    sed -n "s/^replay: /replay $$name: /p" $(SPIKE_OUT)/replay_$$name.log; \
	  else \
	    failed=$$((failed + 1)); tail -n 30 $(SPIKE_OUT)/replay_$$name.log; \
	  fi; \
	done; \
	cat $(SPIKE_PROGRAMS:%=$(SPIKE_OUT)/replay_%.log) | awk '/^replay: / { n++; insns += $$2; traps += $$4; trims += $$6 } \
	  END { printf "spike lsu: %d programs, %d vector instructions, %d traps, %d trims, %s\n", \
	    n, insns, traps, trims, failed ? failed " differ" : "all equal" }' failed=$$failed; \
	[ $$failed -eq 0 ]

# the committed copies let the test list replay them where the simulator is not installed
spike-update: $(SPIKE_PROGRAMS:%=$(SPIKE_OUT)/%.lcase)
	cp $^ $(CASES)/

$(SPIKE_OUT)/%.elf: $(CASES)/%.c $(PROBE_SOURCES) $(CASES)/lsu_probe.h $(CASES)/link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) -T $(CASES)/link.ld -o $@ $(PROBE_SOURCES) $<

$(SPIKE_OUT)/%.log: $(SPIKE_OUT)/%.elf
	@test -x "$(SPIKE)" || { echo "spike: no simulator at $(SPIKE); .ci/run installs it"; exit 1; }
	timeout 300 $(SPIKE) -l --log-commits --isa=$(SPIKE_ISA) -m$(SPIKE_MEMORY) $< > $@ 2>&1

$(SPIKE_OUT)/%.lcase: $(SPIKE_OUT)/%.log $(ROOT)/dv/lsu_sys/spike2case.py
	$(PYTHON) $(ROOT)/dv/lsu_sys/spike2case.py --nm $(RISCV_NM) --elf $(SPIKE_OUT)/$*.elf --log $< --out $@

.PHONY: all test spike spike-update
.DELETE_ON_ERROR:
.SECONDARY: $(SPIKE_PROGRAMS:%=$(SPIKE_OUT)/%.elf) $(SPIKE_PROGRAMS:%=$(SPIKE_OUT)/%.log)
