# Reference model, team programs and the Spike comparison

BUILD ?= build
PYTHON ?= python3
SPIKE ?= spike
HOST_CC ?= gcc
REFMODEL_CXX ?= g++
RISCV_PREFIX ?= riscv64-unknown-elf-

REFMODEL_BUILD := $(BUILD)/refmodel
REFMODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/common -Idv/refmodel

# Model and DPI sources, also compiled into the testbench
REFMODEL_SOURCES := $(filter-out dv/refmodel/jc_iss.cc dv/refmodel/jc_ref_selftest.cc dv/refmodel/jc_ref_fpvec.cc,$(wildcard dv/refmodel/*.cc))
REFMODEL_HEADERS := $(wildcard dv/refmodel/*.h) $(wildcard dv/common/*.h)
JC_DPI_SOURCES := dv/common/jc_dpi.cc dv/common/jc_elf.cc dv/common/jc_sparse_mem.cc $(REFMODEL_SOURCES)
JC_DPI_INCLUDES := -Idv/common -Idv/refmodel

$(REFMODEL_BUILD)/jc_iss: dv/refmodel/jc_iss.cc $(REFMODEL_SOURCES) dv/common/jc_elf.cc dv/common/jc_sparse_mem.cc $(REFMODEL_HEADERS)
	@mkdir -p $(@D)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -o $@ $(filter %.cc,$^)

$(REFMODEL_BUILD)/jc_ref_fpvec: dv/refmodel/jc_ref_fpvec.cc dv/refmodel/jc_ref_softfloat.cc dv/refmodel/jc_ref_softfloat.h
	@mkdir -p $(@D)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -o $@ $(filter %.cc,$^)

$(REFMODEL_BUILD)/jc_ref_selftest: dv/refmodel/jc_ref_selftest.cc $(JC_DPI_SOURCES) $(REFMODEL_HEADERS)
	@mkdir -p $(@D)
	$(REFMODEL_CXX) $(REFMODEL_CXXFLAGS) -o $@ $(filter %.cc,$^)

# Team programs: each is linked at hart 0's and at hart 1's boot address
CASES_DIR := dv/tests/cases
CASES_ASM := rv64i_alu rv64i_branch rv64i_mem rv64m rv64a rv64c traps csr misc io
CASES_KERNELS := intkernel hashprobe listwalk compute
CASES_FP_KERNELS := sgemm fpstream fplist
CASES_ALL := $(CASES_ASM) $(CASES_KERNELS) $(CASES_FP_KERNELS)
CASES_RUN := $(CASES_ASM) $(CASES_KERNELS)
CASES_BUILD := $(REFMODEL_BUILD)/cases
CASES_BOOT_hart0 := 0x80000000
CASES_BOOT_hart1 := 0x81000000
CASES_START := $(CASES_DIR)/crt0.S $(CASES_DIR)/jc_trap.S
CASES_DEPS := $(CASES_START) $(CASES_DIR)/link.ld $(CASES_DIR)/jc_test.h $(CASES_DIR)/jc_kernel.h
CASES_CFLAGS := -mabi=lp64 -O2 -nostdlib -static -mcmodel=medany -ffreestanding -fno-builtin \
  -fno-tree-loop-distribute-patterns -ffp-contract=off -I$(CASES_DIR) -T $(CASES_DIR)/link.ld -Wl,--no-warn-rwx-segments
CASES_ARCH := -march=rv64imac_zicsr_zifencei
CASES_FP_ARCH := -march=rv64imafdc_zicsr_zifencei

cases_hart = $(patsubst hart%,%,$(notdir $(patsubst %/,%,$(dir $(1)))))
cases_link = -DJC_HART=$(call cases_hart,$@) -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$(call cases_hart,$@))

$(foreach hart,hart0 hart1,$(foreach name,$(CASES_ASM),$(eval \
$(CASES_BUILD)/$(hart)/$(name).elf: $(CASES_DIR)/$(name).S $(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $$(cases_link) -o $$@ $(CASES_START) $$<)))

# Kernels check against a value from a host build of the same source
$(CASES_BUILD)/host/%.expected.h: $(CASES_DIR)/%.c $(CASES_DIR)/jc_kernel.h
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -ffp-contract=off -DJC_HOST -I$(CASES_DIR) -o $(@D)/$* $< -lm
	$(@D)/$* > $@

$(foreach hart,hart0 hart1,$(foreach name,$(CASES_KERNELS),$(eval \
$(CASES_BUILD)/$(hart)/$(name).elf: $(CASES_DIR)/$(name).c $(CASES_BUILD)/host/$(name).expected.h $(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) $$(cases_link) \
	  -include $(CASES_BUILD)/host/$(name).expected.h -o $$@ $(CASES_START) $$<)))

$(foreach hart,hart0 hart1,$(foreach name,$(CASES_FP_KERNELS),$(eval \
$(CASES_BUILD)/$(hart)/$(name).elf: $(CASES_DIR)/$(name).c $(CASES_BUILD)/host/$(name).expected.h $(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $(RISCV_PREFIX)gcc $(CASES_FP_ARCH) $(CASES_CFLAGS) -fno-math-errno $$(cases_link) \
	  -include $(CASES_BUILD)/host/$(name).expected.h -o $$@ $(CASES_START) $$<)))

# FP programs: hand-written ones, and those that fp_ops.py writes for each group of operations
CASES_FP_ASM := fp_csr fp_mem fp_spec fp_fma_rate fp_irq
CASES_FP_GROUPS := arith convert misc stlf
CASES_FP_GEN := $(addprefix fp_,$(CASES_FP_GROUPS))
CASES_FP := $(CASES_FP_GEN) $(CASES_FP_ASM)

$(foreach hart,hart0 hart1,$(foreach name,$(CASES_FP_ASM),$(eval \
$(CASES_BUILD)/$(hart)/$(name).elf: $(CASES_DIR)/$(name).S $(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $(RISCV_PREFIX)gcc $(CASES_FP_ARCH) $(CASES_CFLAGS) $$(cases_link) -o $$@ $(CASES_START) $$<)))

$(CASES_BUILD)/gen/fp_%.S: $(CASES_DIR)/fp_ops.py dv/scripts/fp_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) $< --group $* --output $@

$(foreach hart,hart0 hart1,$(foreach name,$(CASES_FP_GEN),$(eval \
$(CASES_BUILD)/$(hart)/$(name).elf: $(CASES_BUILD)/gen/$(name).S $(CASES_DEPS) ; \
	@mkdir -p $$(@D) && $(RISCV_PREFIX)gcc $(CASES_FP_ARCH) $(CASES_CFLAGS) $$(cases_link) -o $$@ $(CASES_START) $$<)))

CASES_ELFS := $(foreach hart,hart0 hart1,$(foreach name,$(CASES_ALL) $(CASES_FP),$(CASES_BUILD)/$(hart)/$(name).elf))

# Privilege programs, on hart 0 only, with the ISA string's S and U modes
PRIV_PROGRAMS := priv_modes priv_deleg priv_sv39 priv_pmp priv_itlb
PRIV_ELFS := $(foreach name,$(PRIV_PROGRAMS),$(CASES_BUILD)/hart0/$(name).elf)

$(PRIV_ELFS): $(CASES_BUILD)/hart0/%.elf: $(CASES_DIR)/%.S $(CASES_DEPS) $(CASES_DIR)/priv_test.h
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) -DJC_HART=0 -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart0) \
	  -o $@ $(CASES_START) $<

# Random programs on fixed seeds
RANDPROG_SEEDS ?= $(shell seq 1 20)
RANDPROG_BUILD := $(REFMODEL_BUILD)/rand
RANDPROG_ELFS := $(foreach seed,$(RANDPROG_SEEDS),$(RANDPROG_BUILD)/seed$(seed).elf)

$(RANDPROG_BUILD)/seed%.S: dv/scripts/randprog.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/randprog.py --seed $* --output $@

$(RANDPROG_BUILD)/seed%.elf: $(RANDPROG_BUILD)/seed%.S $(CASES_DEPS)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) -DJC_HART=0 -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart0) \
	  -o $@ $(CASES_START) $<

# Random programs with S and U mode segments
RANDPRIV_SEEDS ?= $(shell seq 1 10)
RANDPRIV_ELFS := $(foreach seed,$(RANDPRIV_SEEDS),$(RANDPROG_BUILD)/priv_seed$(seed).elf)

$(RANDPROG_BUILD)/priv_seed%.S: dv/scripts/randprog.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/randprog.py --seed $* --priv --output $@

$(RANDPROG_BUILD)/priv_seed%.elf: $(RANDPROG_BUILD)/priv_seed%.S $(CASES_DEPS)
	$(RISCV_PREFIX)gcc $(CASES_ARCH) $(CASES_CFLAGS) -DJC_HART=0 -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart0) \
	  -o $@ $(CASES_START) $<

# Random programs with F and D mixed in
RANDFP_SEEDS ?= $(shell seq 1 12)
RANDFP_ELFS := $(foreach seed,$(RANDFP_SEEDS),$(RANDPROG_BUILD)/fp_seed$(seed).elf)

$(RANDPROG_BUILD)/fp_seed%.S: dv/scripts/randprog.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/randprog.py --seed $* --fp --output $@

$(RANDPROG_BUILD)/fp_seed%.elf: $(RANDPROG_BUILD)/fp_seed%.S $(CASES_DEPS)
	$(RISCV_PREFIX)gcc $(CASES_FP_ARCH) $(CASES_CFLAGS) -DJC_HART=0 -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart0) \
	  -o $@ $(CASES_START) $<

.PRECIOUS: $(RANDPROG_BUILD)/fp_seed%.S $(RANDPROG_BUILD)/seed%.S $(RANDPROG_BUILD)/priv_seed%.S $(CASES_BUILD)/host/%.expected.h \
  $(CASES_BUILD)/gen/fp_%.S

.PHONY: refmodel refmodel-cases test-refmodel test-refmodel-dpi test-fp-vectors
refmodel: $(REFMODEL_BUILD)/jc_iss $(REFMODEL_BUILD)/jc_ref_selftest $(REFMODEL_BUILD)/jc_ref_fpvec
refmodel-cases: $(CASES_ELFS) $(PRIV_ELFS)

# Every program but the FP kernel on hart 0, the directed tests and one kernel on hart 1, the privilege programs and the
# random programs
REFMODEL_TEST_PROGRAMS := $(foreach name,$(CASES_RUN),$(CASES_BUILD)/hart0/$(name).elf) \
  $(foreach name,$(CASES_ASM) compute,$(CASES_BUILD)/hart1/$(name).elf:1) $(RANDPROG_ELFS) $(PRIV_ELFS) \
  $(RANDPRIV_ELFS)

# FP programs and sgemm on hart 0, the directed FP programs on hart 1, with F and D in both ISA strings
REFMODEL_FP_ISA := rv64imafdc
REFMODEL_FP_PROGRAMS := $(foreach name,$(CASES_FP) $(CASES_FP_KERNELS),$(CASES_BUILD)/hart0/$(name).elf) \
  $(foreach name,$(CASES_FP_ASM),$(CASES_BUILD)/hart1/$(name).elf:1) $(RANDFP_ELFS)

test-refmodel: $(REFMODEL_BUILD)/jc_iss $(CASES_ELFS) $(RANDPROG_ELFS) $(PRIV_ELFS) $(RANDPRIV_ELFS) $(RANDFP_ELFS)
	$(PYTHON) dv/scripts/refmodel_test.py --iss $(REFMODEL_BUILD)/jc_iss --spike $(SPIKE) \
	  --work $(REFMODEL_BUILD)/logs $(REFMODEL_TEST_PROGRAMS)
	$(PYTHON) dv/scripts/refmodel_test.py --iss $(REFMODEL_BUILD)/jc_iss --spike $(SPIKE) \
	  --model-isa $(REFMODEL_FP_ISA) --spike-isa $(REFMODEL_FP_ISA)_zicntr --work $(REFMODEL_BUILD)/logs \
	  $(REFMODEL_FP_PROGRAMS)
	$(PYTHON) dv/scripts/cosim.py --spike $(SPIKE) --program $(CASES_BUILD)/hart0/traps.elf \
	  --log $(REFMODEL_BUILD)/logs/traps.model.log
	$(PYTHON) dv/scripts/cosim.py --spike $(SPIKE) --program $(CASES_BUILD)/hart0/listwalk.elf \
	  --log $(REFMODEL_BUILD)/logs/listwalk.model.log

# The trace check the testbench calls, driven from a second copy of the model
test-refmodel-dpi: $(REFMODEL_BUILD)/jc_ref_selftest $(CASES_ELFS) $(RANDPROG_ELFS) $(PRIV_ELFS) $(RANDPRIV_ELFS) \
  $(RANDFP_ELFS)
	$(REFMODEL_BUILD)/jc_ref_selftest $(foreach name,$(CASES_RUN) $(CASES_FP) $(CASES_FP_KERNELS),$(CASES_BUILD)/hart0/$(name).elf) \
	  $(RANDPROG_ELFS) $(PRIV_ELFS) $(RANDPRIV_ELFS) $(RANDFP_ELFS) $(CASES_BUILD)/hart0/hashprobe.elf+$(CASES_BUILD)/hart1/compute.elf \
	  $(CASES_BUILD)/hart0/traps.elf+$(CASES_BUILD)/hart1/rv64a.elf

# The model's FP arithmetic against softfloatpy, on special operands and random ones at every rounding mode
test-fp-vectors: $(REFMODEL_BUILD)/jc_ref_fpvec
	$(PYTHON) dv/scripts/fp_vectors.py --model $<

TESTS += test-refmodel test-refmodel-dpi test-fp-vectors
