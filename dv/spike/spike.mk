SPIKE ?= $(SPIKE_OUT)/sim/riscv/data/bin/spike
SPIKE_ISA := rv64gcv_zvl512b_svnapot
SPIKE_MEMORY := 0x80000000:0x20000000
SPIKE_PROGRAMS := sv39 sv48 fof
SPIKE_SOURCES := dv/tests/cases

RISCV_CC ?= riscv64-unknown-elf-gcc
RISCV_NM ?= riscv64-unknown-elf-nm
RISCV_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -ffreestanding -fno-builtin \
  -nostdlib -nostartfiles -Wall -Wextra -Werror

SPIKE_COMMON := $(addprefix $(SPIKE_SOURCES)/,crt.S vm.c vm.h link.ld)
SPIKE_CASES := $(patsubst %,$(SPIKE_OUT)/cases/%.case,$(SPIKE_PROGRAMS))

.PHONY: spike spike-cases
.SECONDARY: $(patsubst %,$(SPIKE_OUT)/%.elf,$(SPIKE_PROGRAMS)) $(patsubst %,$(SPIKE_OUT)/%.log,$(SPIKE_PROGRAMS))

# each case file is replayed as the last argument of SPIKE_REPLAY_CMD
spike: spike-cases
	$(if $(strip $(SPIKE_REPLAY_CMD)),,@echo "spike: SPIKE_REPLAY_CMD is not set"; exit 1)
	$(if $(strip $(SPIKE_REPLAY_BUILD)),@$(SPIKE_REPLAY_BUILD) > $(SPIKE_OUT)/replay_build.log 2>&1 \
	  || { tail -n 40 $(SPIKE_OUT)/replay_build.log; exit 1; })
	@passed=0; failed=0; \
	for file in $(SPIKE_CASES); do \
	  name=$$(basename $$file .case); \
	  if $(SPIKE_REPLAY_CMD) $$file > $(SPIKE_OUT)/replay_$$name.log 2>&1; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); tail -n 20 $(SPIKE_OUT)/replay_$$name.log; echo "FAIL $$name"; \
	  fi; \
	done; \
	echo "spike: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

spike-cases: $(SPIKE_CASES)

$(SPIKE_OUT)/%.elf: $(SPIKE_SOURCES)/%.c $(SPIKE_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) -T $(SPIKE_SOURCES)/link.ld -o $@ \
	  $(SPIKE_SOURCES)/crt.S $(SPIKE_SOURCES)/vm.c $<

$(SPIKE_OUT)/%.log: $(SPIKE_OUT)/%.elf
	@test -x "$(SPIKE)" || { echo "spike: no simulator at $(SPIKE); .ci/run installs it"; exit 1; }
	timeout 120 $(SPIKE) -l --log-commits --isa=$(SPIKE_ISA) -m$(SPIKE_MEMORY) $< > $@ 2>&1

$(SPIKE_OUT)/cases/%.case: $(SPIKE_OUT)/%.log dv/spike/log2case.py
	@mkdir -p $(@D)
	$(PYTHON) dv/spike/log2case.py --nm $(RISCV_NM) --elf $(SPIKE_OUT)/$*.elf --log $< --out $@
