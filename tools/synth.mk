# Synthesis of each unit at the slow corner

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(foreach g,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(g)_RVT_SS_nldm_2*.lib.gz))
SYN_MACRO_LIBS = $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib)
SYN_DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_DONT_USE = $(foreach c,$(SYN_DONT_USE_CELLS),'$(c)')
SYN_THREADS ?= $(shell nproc)
SYN_SDC ?= syn/jc_unit.sdc

.PHONY: synth
synth:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@mkdir -p $(BUILD)/syn
	@set -e; $(foreach u,$(filter-out jc_core,$(UNITS)), \
	  echo "synth: $(u)"; \
	  mkdir -p $(BUILD)/syn/$(u); \
	  $(GATESYN) --top $(u) $(if $(filter $(u),$(HARTED_UNITS)),-G NUM_HARTS=2) \
	    $(foreach l,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),--lib $(l)) \
	    $(foreach d,$(SYN_DONT_USE),--dont-use $(d)) --sdc $(SYN_SDC) --same-polarity \
	    --threads $(SYN_THREADS) --stat $(BUILD)/syn/$(u)/stat.txt -o $(BUILD)/syn/$(u)/$(u).v \
	    $(foreach m,$(MACRO_MODELS),--blackbox $(basename $(notdir $(m)))) \
	    -I rtl/include -F $(call unit_flist,$(u)) $(MACRO_MODELS) > $(BUILD)/syn/$(u)/synth.log 2>&1 \
	    || { tail -20 $(BUILD)/syn/$(u)/synth.log; exit 1; }; \
	  grep -h 'FLOW-040' $(BUILD)/syn/$(u)/synth.log | sed 's/^/synth: $(u): /' | head -1; \
	  grep -q 'FLOW-040.*is met' $(BUILD)/syn/$(u)/synth.log || { echo "synth: $(u) misses the clock"; exit 1; };)
	@echo "synth: $(words $(filter-out jc_core,$(UNITS))) units meet the clock by the layout estimate"
	@$(if $(filter jc_core,$(UNITS)),$(MAKE) --no-print-directory synth-core)

# Whole core at the slow corner, with its latest paths in estimate.txt
SYN_CORE_DIR = $(BUILD)/syn/jc_core_full
.PHONY: synth-core
synth-core:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth-core: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@mkdir -p $(SYN_CORE_DIR)
	@echo "synth-core: jc_core, NUM_HARTS=2"
	@$(GATESYN) tools/synth_core.tcl jc_core rtl/jc_core.f NUM_HARTS=2 $(SYN_SDC) \
	  $(SYN_CORE_DIR)/jc_core.v $(SYN_CORE_DIR)/estimate.txt $(SYN_THREADS) '$(SYN_DONT_USE_CELLS)' \
	  $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
	  > $(SYN_CORE_DIR)/synth.log 2>&1 || { tail -20 $(SYN_CORE_DIR)/synth.log; exit 1; }
	@grep -h 'FLOW-040' $(SYN_CORE_DIR)/synth.log | sed 's/^/synth-core: /' | head -1
	@test -s $(SYN_CORE_DIR)/estimate.txt || { echo "synth-core: no estimate report"; exit 1; }
	@grep -q 'FLOW-040.*is met' $(SYN_CORE_DIR)/synth.log || { echo "synth-core: jc_core misses the clock"; exit 1; }
