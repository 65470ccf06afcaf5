# Synthesis at the slow corner, unit by unit and the whole core, by one script

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(foreach g,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(g)_RVT_SS_nldm_2*.lib.gz))
SYN_MACRO_LIBS = $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib)
SYN_DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_THREADS ?= $(shell nproc)
SYN_SDC ?= syn/jc_unit.sdc

# Run the script on one top: $(call syn_run,TOP,FILE LIST,PARAMETER or -,FOLDER)
define syn_run
mkdir -p $(4); \
$(GATESYN) tools/synth.tcl $(1) $(2) $(3) $(SYN_SDC) $(4) $(SYN_THREADS) '$(SYN_DONT_USE_CELLS)' \
  $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) > $(4)/synth.log 2>&1 || { tail -20 $(4)/synth.log; exit 1; }; \
sed -n '/FLOW-040/{s/^/$(1): /p;q}' $(4)/synth.log; \
sed -n '/FLOW-042/{s/^/$(1): /p;q}' $(4)/synth.log; \
test -s $(4)/estimate.txt || { echo "$(1): no estimate report"; exit 1; }
endef

# Each unit alone, then the whole core once
SYN_UNITS = $(filter-out jc_core,$(UNITS))

.PHONY: synth synth-units synth-core
synth: synth-units
	@$(if $(filter jc_core,$(UNITS)),$(MAKE) --no-print-directory synth-core)

synth-units:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@set -e; failed=; $(foreach u,$(SYN_UNITS), \
	  echo "synth: $(u)"; \
	  $(call syn_run,$(u),$(call unit_flist,$(u)),$(if $(filter $(u),$(HARTED_UNITS)),NUM_HARTS=2,-),$(BUILD)/syn/$(u)); \
	  grep -q 'FLOW-040.*is met' $(BUILD)/syn/$(u)/synth.log || failed="$$failed $(u)";) \
	$(PYTHON) tools/port_paths.py $(BUILD)/syn $(SYN_UNITS) > $(BUILD)/syn/ports.txt || failed="$$failed ports"; \
	grep 'port groups below zero\|no report' $(BUILD)/syn/ports.txt; \
	test -z "$$failed" || { echo "synth: missed the clock:$$failed"; exit 1; }
	@echo "synth: $(words $(SYN_UNITS)) units meet the clock by the layout estimate"

# The whole core, with its latest paths by unit and by the boundary they cross
SYN_CORE_DIR = $(BUILD)/syn/jc_core_full
synth-core:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth-core: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@echo "synth-core: jc_core, NUM_HARTS=2"
	@$(call syn_run,jc_core,rtl/jc_core.f,NUM_HARTS=2,$(SYN_CORE_DIR))
	@$(PYTHON) tools/paths_by_unit.py $(SYN_CORE_DIR)/paths.txt
	@! grep -q 'FLOW-042' $(SYN_CORE_DIR)/synth.log || { echo "synth-core: the clock was relaxed"; exit 1; }
	@grep -q 'FLOW-040.*is met' $(SYN_CORE_DIR)/synth.log || { echo "synth-core: jc_core misses the clock"; exit 1; }
