# Cross-check of the reference model against QEMU, run from the repository root with make iss

ROOT := $(abspath ../..)
BUILD := $(ROOT)/build/iss
CASES := $(sort $(wildcard $(ROOT)/dv/tests/cases/walks/*.json))
PYTHON ?= python3
SEED ?= 1
ROUNDS ?= 2
CROSS ?= riscv64-unknown-elf-
QEMU ?= qemu-system-riscv64

ARCH_FLAGS := -march=rv64gc_h -mabi=lp64d -mcmodel=medany
CFLAGS := $(ARCH_FLAGS) -O2 -ffreestanding -fno-builtin -nostdlib -nostartfiles -Wall -Wextra
LDFLAGS := -T link.ld -Wl,--no-warn-rwx-segments

.PHONY: all clean

all: $(BUILD)/harness.elf
	$(PYTHON) crosscheck.py --elf $(BUILD)/harness.elf --build $(BUILD) --qemu $(QEMU) \
		--known known_differences.txt --random-seed $(SEED) --random-rounds $(ROUNDS) $(CASES)

$(BUILD)/harness.elf: harness.S harness.c link.ld
	@mkdir -p $(BUILD)
	$(CROSS)gcc $(CFLAGS) $(LDFLAGS) harness.S harness.c -o $@

clean:
	rm -rf $(BUILD)
