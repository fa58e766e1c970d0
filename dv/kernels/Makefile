KERNELS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(KERNELS_DIR)/../..)
BUILD_DIR ?= $(REPO_DIR)/build/kernels
TRACE_DIR := $(REPO_DIR)/dv/tests/cases/traces
GENERATOR := $(REPO_DIR)/dv/scripts/gen_trace.py

CC := riscv64-unknown-elf-gcc
PYTHON ?= python3
# medany is needed because the image is linked at 0x80000000, outside the medlow range.
CFLAGS := -march=rv64im_zicsr -mabi=lp64 -mcmodel=medany -O2 -nostdlib -ffreestanding -static
LDFLAGS := -T $(KERNELS_DIR)/common/link.ld -Wl,--no-warn-rwx-segments
COMMON := $(KERNELS_DIR)/common/crt0.S $(KERNELS_DIR)/common/link.ld

# TRACE LIST
STRUCT_SIZES := 24 48 80 96 160
TRACES := array_sweep $(STRUCT_SIZES:%=struct_stride_%) list_walk_2048 list_walk_40000 hash_probe gather

SOURCE_array_sweep := array_sweep
SOURCE_hash_probe := hash_probe
SOURCE_gather := gather
SOURCE_list_walk_2048 := list_walk
DEFINES_list_walk_2048 := -DNODES=2048 -DSET_CONFLICT
SOURCE_list_walk_40000 := list_walk
DEFINES_list_walk_40000 := -DNODES=40000
$(foreach size,$(STRUCT_SIZES),$(eval SOURCE_struct_stride_$(size) := struct_stride))
$(foreach size,$(STRUCT_SIZES),$(eval DEFINES_struct_stride_$(size) := -DSTRUCT_BYTES=$(size)))

# RULES
.PHONY: all elfs clean
.SECONDEXPANSION:

all: $(TRACES:%=$(TRACE_DIR)/%.trace.gz)

elfs: $(TRACES:%=$(BUILD_DIR)/%.elf)

$(BUILD_DIR)/%.elf: $(KERNELS_DIR)/$$(SOURCE_$$*).c $(COMMON)
	@mkdir -p $(BUILD_DIR)
	$(CC) $(CFLAGS) $(DEFINES_$*) $(LDFLAGS) -o $@ $(KERNELS_DIR)/common/crt0.S $<

$(TRACE_DIR)/%.trace.gz: $(BUILD_DIR)/%.elf $(GENERATOR)
	@mkdir -p $(TRACE_DIR)
	$(PYTHON) $(GENERATOR) $< --kernel $* --source dv/kernels/$(SOURCE_$*).c \
		--flags "$(strip $(CFLAGS) $(DEFINES_$*))" --output $@

clean:
	rm -rf $(BUILD_DIR)
