# Top-level testbench: sim, cosim and the self-test of the testbench models

TESTS += test-tb

TB_BUILD := $(BUILD)/tb
TB_DPI_PKG := dv/common/jc_dpi_pkg.sv
TB_DPI_SRCS = $(JC_DPI_SOURCES)
TB_JOBS ?= $(shell nproc)
TB_CXX ?= g++

# The reference model as one shared library, linked by Verilator and loaded by the simulator
TB_DPI_DIR := $(TB_BUILD)/dpi
TB_DPI_LIB := $(TB_DPI_DIR)/libjc_dpi.so
TB_DPI_OBJS = $(patsubst %.cc,$(TB_DPI_DIR)/%.o,$(TB_DPI_SRCS))
TB_DPI_HEADERS = $(wildcard dv/common/*.h dv/refmodel/*.h)

.SECONDEXPANSION:
$(TB_DPI_DIR)/%.o: %.cc $$(TB_DPI_HEADERS)
	@mkdir -p $(@D)
	@$(TB_CXX) -std=c++17 -O2 -fPIC $(JC_DPI_INCLUDES) -c -o $@ $<

$(TB_DPI_LIB): $$(TB_DPI_OBJS)
	@$(TB_CXX) -shared -o $@ $^

TB_PKGS := $(TB_DPI_PKG) dv/tb/jc_tb_pkg.sv dv/sva/jc_sva_pkg.sv
TB_SVA := dv/sva/jc_axi_checker.sv dv/sva/jc_apb_checker.sv dv/sva/jc_bi_checker.sv
TB_MODELS := dv/tb/jc_axi_mem.sv dv/tb/jc_bi_source.sv dv/tb/jc_irq_source.sv \
  dv/tb/jc_apb_driver.sv dv/tb/jc_trace_monitor.sv
TB_TOP := dv/sva/jc_trace_checker.sv dv/sva/jc_core_bind.sv dv/tb/jc_fence_check.sv dv/tb/jc_fence_iso.sv \
  dv/tb/jc_tb.sv

# Monitors bound inside jc_core, which the self-test leaves out
TB_CORE_MONITORS := dv/tb/jc_slot_monitor.sv dv/tb/jc_mmu_monitor.sv

# The open-read tracker of the AXI read ports, which the memory, drain, back-invalidate wait,
# runahead stop, sleeping-hart cover and wake share checkers instantiate. It comes before
# them, for its package.
TB_CORE_TRACKERS := dv/sva/jc_open_read_tracker.sv

TB_SELFTEST := dv/tb/tests/jc_selftest_master.sv dv/tb/tests/jc_selftest_apb_slave.sv \
  dv/tb/tests/jc_selftest_bind.sv dv/tb/tests/jc_tb_selftest.sv

# Random initial state: Verilator randomizes every variable that has no initializer
# (--x-initial unique, run with +verilator+rand+reset+2), the simulator by its option
TB_VFLAGS = --binary --timing --assert -j $(TB_JOBS) -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -Irtl/include -Idv/sva $(abspath $(TB_DPI_LIB)) \
  -LDFLAGS "-Wl,-rpath,$(abspath $(TB_DPI_DIR))"

# The core's model is large, so it is compiled at -O1 in as many files as Verilator writes; the
# self-test runs briefly, so it is compiled fast
TB_OPT_SIM := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --output-groups 0
TB_OPT_SELFTEST := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# The core's sources, replaced only to try the testbench on another model of the ports
TB_CORE_FILES ?= -f rtl/$(VARIANT).f
TB_CORE_DEPS ?= $(shell find rtl -type f -name '*.v' -o -type f -name '*.vh' -o -type f -name '*.f')
TB_EXTRA ?=
# Monitors that a measurement adds to its own build
TB_MONITORS ?=
TB_EXTRA += $(TB_MONITORS)

# Unit checkers bound inside jc_core, with the concurrent forms of the proofs of make formal
TB_UNIT_SVA ?= dv/sva/jc_ren_checker.sv dv/units/jc_ren/jc_ren_bind.sv dv/sva/jc_core_fp_checker.sv \
  dv/sva/jc_dc_checker.sv dv/sva/jc_biu_checker.sv dv/sva/jc_rob_checker.sv dv/sva/jc_lsu_checker.sv \
  dv/units/jc_dc/jc_dc_proof_bind.sv dv/units/jc_biu/jc_biu_proof_bind.sv \
  dv/units/jc_rob/jc_rob_proof_bind.sv dv/units/jc_lsu/jc_lsu_proof_bind.sv

# sim and cosim
ELF0 ?=
ELF1 ?=
TB_ARGS ?=
TB_SIM_DIR := $(TB_BUILD)/$(VARIANT)
TB_SIM_BIN := $(TB_SIM_DIR)/obj/Vtb
TB_TRACE_LOG := $(TB_SIM_DIR)/trace.log
TB_RUN_ARGS = +elf0=$(ELF0) $(if $(filter 2,$(NUM_HARTS)),+elf1=$(ELF1)) +memlat=$(MEMLAT) \
  +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
  +verilator+coverage+file+$(TB_SIM_DIR)/coverage.dat $(TB_ARGS)
TB_SOURCES = $(TB_PKGS) $(TB_SVA) $(TB_UNIT_SVA) $(TB_MODELS) $(TB_CORE_MONITORS) $(TB_CORE_TRACKERS) $(TB_TOP)
TB_DEPS = $(TB_CORE_DEPS) $(TB_SOURCES) $(MACRO_MODELS) $(TB_EXTRA) $(wildcard rtl/include/*.vh) \
  dv/sva/jc_axi_read_ports.svh mk/tb.mk

# Line and branch coverage of the RTL, and the cover properties of the checkers
TB_COV_FLAGS := --coverage-line --coverage-user

.PHONY: sim cosim test-tb tb-build tb-need-core tb-need-dpi tb-need-program

tb-need-dpi:
	@test -f $(TB_DPI_PKG) || { echo "tb: $(TB_DPI_PKG) from the reference model is missing"; exit 1; }
	@test -n "$(strip $(TB_DPI_SRCS))" || { echo "tb: no reference model sources (JC_DPI_SOURCES)"; exit 1; }
	@$(MAKE) --no-print-directory -j$(TB_JOBS) $(TB_DPI_LIB)

tb-need-core: tb-need-dpi
	@test "$(TB_CORE_FILES)" != "-f rtl/$(VARIANT).f" || test -f rtl/jc_core.v || \
	  { echo "$(MAKECMDGOALS): needs the integrated core (rtl/jc_core.v), which does not exist yet"; exit 1; }
	@test "$(TB_CORE_FILES)" != "-f rtl/$(VARIANT).f" || test -f rtl/$(VARIANT).f || \
	  { echo "$(MAKECMDGOALS): rtl/$(VARIANT).f is missing"; exit 1; }

tb-need-program:
	@test -n "$(ELF0)" || { echo "$(MAKECMDGOALS): give the program of hart 0 as ELF0=FILE"; exit 1; }
	@test $(NUM_HARTS) -eq 1 || test -n "$(ELF1)" || { echo "$(MAKECMDGOALS): give the program of hart 1 as ELF1=FILE"; exit 1; }

# One model per variant, built once until a source changes, with line coverage so that the
# same runs serve the tests and the coverage report
$(TB_SIM_BIN): $(TB_DEPS)
	@mkdir -p $(TB_SIM_DIR)
	@echo "tb: building the $(VARIANT) testbench on Verilator"
	@$(VERILATOR) $(TB_VFLAGS) $(TB_OPT_SIM) $(TB_COV_FLAGS) -GNUM_HARTS=$(NUM_HARTS) $(TB_CORE_FILES) \
	  $(MACRO_MODELS) $(TB_SOURCES) $(TB_EXTRA) --top-module tb -Mdir $(TB_SIM_DIR)/obj -o Vtb \
	  > $(TB_SIM_DIR)/verilate.log 2>&1 || { tail -30 $(TB_SIM_DIR)/verilate.log; exit 1; }
	@$(call vlt_slim,$(TB_SIM_DIR)/obj,Vtb)
	@echo "tb: built $(TB_SIM_BIN)"

tb-build: tb-need-core
	@$(MAKE) --no-print-directory $(TB_SIM_BIN)

sim: tb-need-program tb-build
	@echo "sim: $(VARIANT), ELF0=$(ELF0) $(if $(filter 2,$(NUM_HARTS)),ELF1=$(ELF1)) MEMLAT=$(MEMLAT) SEED=$(SEED)"
	@$(TB_SIM_BIN) $(TB_RUN_ARGS) 2>&1 | tee $(TB_SIM_DIR)/sim.log
	@grep -q '^tb: PASS' $(TB_SIM_DIR)/sim.log

cosim: tb-need-program tb-build
	@test -f dv/scripts/cosim.py || { echo "cosim: dv/scripts/cosim.py is missing"; exit 1; }
	@test $(NUM_HARTS) -eq 1 || { echo "cosim: compares one hart with Spike, run it with VARIANT=st1"; exit 1; }
	@echo "cosim: $(VARIANT), ELF0=$(ELF0) SEED=$(SEED)"
	@rm -f $(TB_TRACE_LOG)
	@$(TB_SIM_BIN) $(TB_RUN_ARGS) +trace_log=$(TB_TRACE_LOG) 2>&1 | tee $(TB_SIM_DIR)/cosim.log; \
	  grep -q '^tb: PASS' $(TB_SIM_DIR)/cosim.log || echo "cosim: the testbench run failed, comparing what it committed"
	@$(PYTHON) dv/scripts/cosim.py --spike $(SPIKE) --program $(ELF0) --log $(TB_TRACE_LOG)
	@grep -q '^tb: PASS' $(TB_SIM_DIR)/cosim.log

# Self-test of the models and checkers, without the core
TB_SELFTEST_SEEDS := 1 2 3
TB_SELFTEST_ARGS := +memlat=60 +axi_jitter=20 +axi_bp=30 +axi_l2_lines=4096 \
  +axi_slverr_lo=88000000 +axi_slverr_hi=88001000 +axi_decerr_lo=10001000 \
  +axi_decerr_hi=10002000 +bi_rate=60 +bi_max_open=4 +irq_rate=300 +irq_width=40 +ops=3000
TB_SELFTEST_BIN := $(TB_BUILD)/selftest/obj/Vjc_tb_selftest

test-tb: tb-need-dpi
	@mkdir -p $(TB_BUILD)/selftest
	@echo "test-tb: building the self-test on Verilator"
	@$(VERILATOR) $(TB_VFLAGS) $(TB_OPT_SELFTEST) $(TB_PKGS) $(TB_SVA) $(TB_MODELS) $(TB_SELFTEST) \
	  --top-module jc_tb_selftest -Mdir $(TB_BUILD)/selftest/obj -o Vjc_tb_selftest \
	  > $(TB_BUILD)/selftest/verilate.log 2>&1 || { tail -30 $(TB_BUILD)/selftest/verilate.log; exit 1; }
	@$(call vlt_slim,$(TB_BUILD)/selftest/obj,Vjc_tb_selftest)
	@bash dv/tb/tests/run_selftest.sh verilator $(TB_SELFTEST_BIN) $(TB_BUILD)/selftest \
	  "$(TB_SELFTEST_SEEDS)" $(TB_SELFTEST_ARGS)
	@echo "test-tb: self-test on the simulator"
	@bash dv/tb/tests/run_selftest.sh sim "$(POPPY_SIM) $(POPPY_RANDOM_STATE) -I rtl/include \
	  $(TB_PKGS) $(TB_SVA) $(TB_MODELS) $(TB_SELFTEST) -sv_lib $(TB_DPI_LIB:.so=) --top jc_tb_selftest" \
	  $(TB_BUILD)/selftest "$(TB_SELFTEST_SEEDS)" $(TB_SELFTEST_ARGS)
