# Test programs and their committed paths

PROG_DIR ?= dv/tests/cases
PROG_BUILD ?= build/sw
PROG_PREFIX ?= riscv64-unknown-elf-
PROG_QEMU ?= qemu-riscv64
PROG_CHECK ?= scripts/check_trace.py
PROGRAMS ?= interp tree sort fir hash loops recurse straddle callret dense shortloop straight fencei ecall far
PROGRAMS += ubtbloop
PROG_DIRECTED ?= isolate loopexit looptrip loopbreak scbias dispatch aging callret_s4 qmac lpexit lpfence lockloop fencelock
PROG_DIRECTED += tenloop lpbody33 lpbody63 lpbody64

PROG_CFLAGS := -march=rv64gc -mabi=lp64d -O2 -static -nostdlib -nostartfiles -ffreestanding \
  -fno-tree-loop-distribute-patterns -Wall -Wextra -Werror
# Keep debug data for the source lines of the perf report, which leaves the code unchanged
PROG_CFLAGS += -g
PROG_COMMON := $(PROG_DIR)/start.S $(PROG_DIR)/prog.h $(PROG_DIR)/programs.mk
PROG_SHORT := $(addsuffix _short,$(PROGRAMS))
PROG_OUTPUTS = $(foreach name,$(1),$(addprefix $(PROG_BUILD)/$(name),.elf .bin .base .trace))

.PHONY: programs programs-short
PROG_ALL := $(PROGRAMS) $(PROG_DIRECTED)
.SECONDARY: $(call PROG_OUTPUTS,$(PROG_ALL) $(addsuffix _short,$(PROG_ALL)))
programs: $(call PROG_OUTPUTS,$(PROG_ALL) $(addsuffix _short,$(PROG_ALL)))
programs-short: $(call PROG_OUTPUTS,$(PROG_SHORT))

$(PROG_BUILD):
	mkdir -p $@

# Link every program with link.ld unless it has its own script
PROG_LINK_far := $(PROG_DIR)/far.ld
PROG_LINK = $(or $(PROG_LINK_$(1)),$(PROG_DIR)/link.ld)

# Compile each program twice, the short variant with SHORT defined
define PROG_RULES
$(PROG_BUILD)/$(1).elf: $(firstword $(wildcard $(PROG_DIR)/$(1).c $(PROG_DIR)/$(1).S)) $(call PROG_LINK,$(1)) \
  $(PROG_COMMON) | $(PROG_BUILD)
	$(PROG_PREFIX)gcc $(PROG_CFLAGS) -T $(call PROG_LINK,$(1)) -o $$@ $(PROG_DIR)/start.S $$<
$(PROG_BUILD)/$(1)_short.elf: $(firstword $(wildcard $(PROG_DIR)/$(1).c $(PROG_DIR)/$(1).S)) $(call PROG_LINK,$(1)) \
  $(PROG_COMMON) | $(PROG_BUILD)
	$(PROG_PREFIX)gcc $(PROG_CFLAGS) -DSHORT -T $(call PROG_LINK,$(1)) -o $$@ $(PROG_DIR)/start.S $$<
endef
$(foreach name,$(PROG_ALL),$(eval $(call PROG_RULES,$(name))))

# Rebuild the loop-body programs when their shared source changes
$(foreach name,lpbody33 lpbody63 lpbody64,$(PROG_BUILD)/$(name).elf $(PROG_BUILD)/$(name)_short.elf): \
  $(PROG_DIR)/lpbody.inc

# Dump every loadable section as one image from its lowest address
$(PROG_BUILD)/%.bin: $(PROG_BUILD)/%.elf
	$(PROG_PREFIX)objcopy -O binary $< $@

# Write the lowest address of a loaded section
$(PROG_BUILD)/%.base: $(PROG_BUILD)/%.elf
	$(PROG_PREFIX)objdump -h $< | awk '/^ *[0-9]+ / { address = $$4; next } \
	  /LOAD/ && /CONTENTS/ && (lowest == "" || address < lowest) { lowest = address } \
	  END { if (lowest == "") exit 1; sub(/^0+/, "", lowest); print lowest }' > $@

# Record the committed path, one pc per executed instruction, and check it
$(PROG_BUILD)/%.trace: $(PROG_BUILD)/%.elf $(PROG_BUILD)/%.bin $(PROG_BUILD)/%.base $(PROG_CHECK)
	@echo "programs: running $* under $(PROG_QEMU)"
	$(PROG_QEMU) -one-insn-per-tb -d exec,nochain -D $(PROG_BUILD)/$*.log $< || \
	  { status=$$?; echo "programs: $* failed its own check with exit status $$status" >&2; exit 1; }
	awk '/^Trace [0-9]+: / { split($$0, field, /[[\/]/); pc = field[3]; sub(/^0+/, "", pc); print pc; next } \
	  { print "unparsed log line: " $$0 > "/dev/stderr"; bad = 1 } END { exit bad }' \
	  $(PROG_BUILD)/$*.log > $@.tmp
	python3 $(PROG_CHECK) $(PROG_PREFIX)objdump $< $@.tmp $(PROG_BUILD)/$*.bin $(PROG_BUILD)/$*.base
	rm -f $(PROG_BUILD)/$*.log
	mv $@.tmp $@
