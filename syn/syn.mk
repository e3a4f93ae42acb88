# =============================================================================
# syn.mk : synthesis, place and route and gate-level targets
# =============================================================================

UNIT        ?=
QM_DESIGN    = $(if $(UNIT),$(UNIT),qm_top)
QM_UNITS     = $(filter-out qm_top,$(foreach dir,$(notdir $(wildcard rtl/*)),$(if \
               $(wildcard rtl/$(dir)/qm_$(dir).f),qm_$(dir))))
PNR_DESIGNS ?= $(if $(UNIT),$(UNIT),$(QM_UNITS))

# Run the flow for design $(1) in build/$(2)
qm_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN=$(1) WORK_HOME=$(CURDIR)/build/$(2)

QM_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
QM_GLS_DIR     = build/syn/gls/$(QM_DESIGN)
QM_NETLIST     = build/syn/results/asap7/$(QM_DESIGN)/base/1_2_yosys.v

.PHONY: synth pnr gls qm-flow-check

qm-flow-check:
	@test -n "$(FLOW_HOME)" && test -f $(FLOW_HOME)/Makefile || \
	  { echo "FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }

# -----------------------------------------------------------------------------
# Synthesis and timing of the synthesized netlist
# -----------------------------------------------------------------------------
# Modules above about 20,000 NAND2 equivalents keep their hierarchy, so the
# report can give cells per module. Smaller ones, such as the adder trees
# whose unused inputs are tied to zero, are flattened into their parent.
# qm_blend and its lanes are synthesized flat instead, because the flow's
# hierarchical branch runs its first coarse pass without SYNTH_ARGS and so
# without -noshare. The blend lanes stay modules through SYNTH_KEEP_MODULES.
QM_BLEND_DESIGNS = qm_blend qm_blend_f16 qm_blend_u8
QM_SYNTH_HIER    = $(if $(filter $(QM_BLEND_DESIGNS),$(QM_DESIGN)),SYNTH_HIERARCHICAL=0,SYNTH_HIERARCHICAL=1 \
                   SYNTH_MINIMUM_KEEP_SIZE=20000)

synth: qm-flow-check
	$(call qm_orfs,$(QM_DESIGN),syn) $(QM_SYNTH_HIER) synth
	$(call qm_orfs,$(QM_DESIGN),syn) $(QM_SYNTH_HIER) run \
	  RUN_SCRIPT=$(CURDIR)/syn/synth_report.tcl RUN_LOG_NAME_STEM=qm_synth_report

# -----------------------------------------------------------------------------
# Place and route, one design after another
# -----------------------------------------------------------------------------
pnr: qm-flow-check
	@set -e; for design in $(PNR_DESIGNS); do \
	  echo "pnr $$design"; \
	  $(call qm_orfs,$$design,pnr) finish; \
	  $(call qm_orfs,$$design,pnr) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=qm_pnr_report; \
	done

# -----------------------------------------------------------------------------
# Gate-level reset check in Icarus
# -----------------------------------------------------------------------------
gls: qm-flow-check
	@test -f $(QM_NETLIST) || { echo "no netlist $(QM_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(QM_GLS_DIR)
	python3 syn/gls_tb.py $(QM_NETLIST) $(QM_DESIGN) > $(QM_GLS_DIR)/qm_gls_tb.v
	iverilog -g2012 -o $(QM_GLS_DIR)/sim -s qm_gls_tb $(QM_GLS_DIR)/qm_gls_tb.v \
	  $(QM_NETLIST) $(QM_CELL_MODELS) $(wildcard dv/models/*.v)
	vvp -n $(QM_GLS_DIR)/sim | tee $(QM_GLS_DIR)/gls.log
	@! grep -q "^FAIL" $(QM_GLS_DIR)/gls.log && grep -q "^PASS gls $(QM_DESIGN):" $(QM_GLS_DIR)/gls.log
