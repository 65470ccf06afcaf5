# Layout unit by unit: gatesyn, then laypnr under the stock OpenROAD-flow-scripts, then eqcheck

PNR_CONFIG = $(abspath syn/config.mk)
PNR_CORES ?= 4
PNR_EQ_BUDGET ?= 3600
FLOW_HOME ?= /opt/orfs/flow

# A unit's folders, its flow call and its parameter
pnr_dir = $(abspath $(BUILD)/pnr/$(1))
pnr_param = $(if $(filter $(1),$(HARTED_UNITS)),NUM_HARTS=2,-)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES)

# Synthesis with the stages and the reference that the equivalence check reads
pnr-synth-%:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "pnr: no ASAP7 libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@echo "pnr: $* synthesis"
	@rm -rf $(call pnr_dir,$*) && mkdir -p $(call pnr_dir,$*)/syn
	@SYN_STAGES=$(call pnr_dir,$*)/syn/stages SYN_REFERENCE=$(call pnr_dir,$*)/syn/ref.v \
	  $(GATESYN) tools/synth.tcl $* $(call unit_flist,$*) $(call pnr_param,$*) $(SYN_SDC) \
	  $(call pnr_dir,$*)/syn $(PNR_CORES) '$(SYN_DONT_USE_CELLS)' $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
	  > $(call pnr_dir,$*)/syn/synth.log 2>&1 || { tail -20 $(call pnr_dir,$*)/syn/synth.log; exit 1; }
	@sed -n '/FLOW-040/{s/^/pnr: $*: /p;q}' $(call pnr_dir,$*)/syn/synth.log
	@cp $(call pnr_dir,$*)/syn/$*.v $(call pnr_dir,$*)/$*.v

# Place and route at both corners, the log under the unit's folder
pnr-layout-%:
	@echo "pnr: $* layout, log in $(call pnr_dir,$*)/flow.log"
	@test -s $(call pnr_dir,$*)/$*.v || { echo "pnr: $* has no netlist, run pnr-synth-$*"; exit 1; }
	@rm -rf $(addprefix $(call pnr_dir,$*)/,results logs reports objects eq xstart)
	@$(PNR_FLOW) DESIGN_NAME=$* WORK_HOME=$(call pnr_dir,$*) finish > $(call pnr_dir,$*)/flow.log 2>&1 \
	  || { tail -20 $(call pnr_dir,$*)/flow.log; echo "pnr: $* layout failed"; exit 1; }
	@echo "pnr: $* layout done"

# One proof: $(call pnr_eq_run,UNIT,FOLDER,GOLDEN,CANDIDATE,COARSE,HINTS), inputs under FOLDER/in
define pnr_eq_run
{ echo "input_paths:"; \
  echo "  - ['in/$(3)', 'in/ref.v.boxes']"; \
  echo "  - ['in/$(4)', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),'$(l)'))]"; \
  echo "report_json: eq.json"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: $(5)"; \
  echo "clock: ['clk_i']"; \
  $(if $(6),echo "hints: ['in/$(6)']";) \
  echo "threads: $(PNR_CORES)"; \
  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; } > $(2)/job.yaml; \
cd $(2) && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
status=$$?; echo $$status > $(2)/status; \
test $$status = 0 || tail -20 eq.log
endef

# The routed netlist against the unit's RTL, macros at their pins, in two proofs: the
# synthesized netlist against the RTL, guided by the inner stages, then the routed netlist
# against the synthesized one. Each proves that every power-up of its candidate acts as one of
# its golden, so the two together prove it of the routed netlist and the RTL.
pnr-eq-%:
	@echo "pnr: $* equivalence of the routed netlist, through the synthesized netlist"
	@rm -rf $(call pnr_dir,$*)/eq && mkdir -p $(call pnr_dir,$*)/eq/rtl/in $(call pnr_dir,$*)/eq/layout/in
	@cp $(call pnr_dir,$*)/syn/ref.v $(call pnr_dir,$*)/syn/ref.v.boxes $(call pnr_dir,$*)/eq/rtl/in/
	@cp $(call pnr_dir,$*)/$*.v $(call pnr_dir,$*)/eq/rtl/in/syn.v
	@cp -r $(call pnr_dir,$*)/syn/stages $(call pnr_dir,$*)/eq/rtl/in/stages
	@cp $(call pnr_dir,$*)/syn/ref.v.boxes $(call pnr_dir,$*)/eq/layout/in/
	@cp $(call pnr_dir,$*)/$*.v $(call pnr_dir,$*)/eq/layout/in/syn.v
	@cp $(call pnr_dir,$*)/results/asap7/$*/base/6_final.v $(call pnr_dir,$*)/eq/layout/in/net.v
	@echo "pnr: $* synthesized netlist against the RTL"
	@$(call pnr_eq_run,$*,$(call pnr_dir,$*)/eq/rtl,ref.v,syn.v,true,stages)
	@echo "pnr: $* routed netlist against the synthesized netlist"
	@$(call pnr_eq_run,$*,$(call pnr_dir,$*)/eq/layout,syn.v,net.v,false,)
	@first=$$(cat $(call pnr_dir,$*)/eq/rtl/status); second=$$(cat $(call pnr_dir,$*)/eq/layout/status); \
	  status=$$first; test $$first = 0 && status=$$second; echo $$status > $(call pnr_dir,$*)/eq/status; \
	  test $$status = 0 || { echo "pnr: $* is not proved equal (exits $$first and $$second)"; exit 1; }
	@echo "pnr: $* routed netlist proved equal to its RTL"

# The routed netlist from unknown state through reset, with the platform's cell models
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

pnr-xstart-%:
	@echo "pnr: $* routed netlist from unknown state through reset"
	@rm -rf $(call pnr_dir,$*)/xstart && mkdir -p $(call pnr_dir,$*)/xstart
	@$(PYTHON) dv/scripts/xstart_tb.py --netlist $(call pnr_dir,$*)/results/asap7/$*/base/6_final.v --top $* \
	  --out $(call pnr_dir,$*)/xstart/tb.sv
	@$(POPPY_SIM) -nospecify $(PNR_CELL_MODELS) $(MACRO_MODELS) $(call pnr_dir,$*)/results/asap7/$*/base/6_final.v \
	  $(call pnr_dir,$*)/xstart/tb.sv --top tb > $(call pnr_dir,$*)/xstart/sim.log 2>&1; \
	  status=$$?; echo $$status > $(call pnr_dir,$*)/xstart/status; grep 'xstart:' $(call pnr_dir,$*)/xstart/sim.log | tail -5; \
	  test $$status = 0 || { echo "pnr: $* leaves reset with control outputs unknown (exit $$status)"; exit 1; }

# The four in turn, going on past a failed step so that the reset check runs without a proof
pnr-unit-%:
	@$(MAKE) --no-print-directory -k pnr-synth-$* pnr-layout-$* pnr-eq-$* pnr-xstart-$*
