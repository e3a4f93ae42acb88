# =============================================================================
# syn.mk : synthesis, place and route and gate-level targets
# =============================================================================

UNIT        ?=
QM_DESIGN    = $(if $(UNIT),$(UNIT),qm_top)
QM_UNITS     = $(filter-out qm_top,$(foreach dir,$(notdir $(wildcard rtl/*)),$(if \
               $(wildcard rtl/$(dir)/qm_$(dir).f),qm_$(dir))))

# Run the flow for design $(1) in build/$(2)
qm_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN=$(1) WORK_HOME=$(CURDIR)/build/$(2)

QM_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                 $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
QM_RESULTS     = build/syn/results/asap7
QM_GLS_DIR     = build/syn/gls/$(QM_DESIGN)
QM_NETLIST     = $(QM_RESULTS)/$(QM_DESIGN)/base/1_2_yosys.v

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

# A layout block below that size would be flattened into its unit, and the
# port budgets would then count its logic to the block around it and find no
# pins on its ports. The blocks of qm_raster_stamp, every block module of
# qm_zs, and qm_setup_edge_mac, which was flattened although its cells are
# above that size, therefore stay modules through syn/synth_keep.tcl. They are
# set here and not in syn/config.mk, which enters the netlist key of every
# layout block.
QM_SYNTH_KEEP_qm_raster = qm_raster_stamp qm_raster_edge qm_raster_term qm_raster_sample
QM_SYNTH_KEEP_qm_setup  = qm_setup_edge_mac
QM_SYNTH_KEEP_qm_zs     = qm_zs_bank qm_zs_early qm_zs_quad qm_zs_late qm_zs_pick qm_zs_out qm_zs_range \
                          qm_zs_hiz qm_zs_pend qm_zs_pend_ctx
QM_SYNTH_KEEP           = $(if $(QM_SYNTH_KEEP_$(QM_DESIGN)),'QM_SYNTH_KEEP=$(QM_SYNTH_KEEP_$(QM_DESIGN))' \
                          SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/synth_keep.tcl)

ifneq ($(UNIT),)
synth: qm-flow-check
	$(call qm_orfs,$(QM_DESIGN),syn) $(QM_SYNTH_HIER) $(QM_SYNTH_KEEP) synth
	$(call qm_orfs,$(QM_DESIGN),syn) $(QM_SYNTH_HIER) $(QM_SYNTH_KEEP) run \
	  RUN_SCRIPT=$(CURDIR)/syn/synth_report.tcl RUN_LOG_NAME_STEM=qm_synth_report
else
synth: synth-top
endif

# -----------------------------------------------------------------------------
# qm_top, bottom-up
# -----------------------------------------------------------------------------
# Every unit has its own netlist, and qm_top maps only the logic around the
# units. A unit netlist of this tree is synthesized again when it is missing
# or older than the unit's RTL. SYN_RESULTS names another results folder, and
# NETLIST_<unit> a single netlist. Netlists found there are used as they are.
SYN_RESULTS ?= $(QM_RESULTS)
STA         ?= sta
QM_TOP_DIR   = build/syn/top
QM_TOP_LOG   = $(QM_TOP_DIR)/qm_top_sta.log
QM_TOP_TIME  = $(QM_TOP_DIR)/qm_top_sta_time.txt
QM_TOP_GLUE  = $(QM_RESULTS)/qm_top/base/1_2_yosys.v

qm_unit_netlist = $(or $(NETLIST_$(1)),$(SYN_RESULTS)/$(1)/base/1_2_yosys.v)
QM_TOP_PARTS    = $(foreach unit,$(QM_UNITS),$(unit)=$(call qm_unit_netlist,$(unit)))

# Result lines of the timing run
QM_NUM          = -?[0-9]+(\.[0-9]+)?
QM_TOP_UNIT_RE  = ^QM_TOP_UNIT +[^ ]+ +[^ ]+ +cells +[0-9]+ +flops +[0-9]+ +logic +[0-9]+ +macros +[0-9]+$$
QM_TOP_PATH_RE  = ^QM_TOP_PATH +[^ ]+ +slack_ps +$(QM_NUM) +from +[^ ]+ +to +[^ ]+$$
QM_TOP_RE       = ^QM_TOP qm_top cells [0-9]+ flops [0-9]+ macros [0-9]+ wc_setup_slack_ps $(QM_NUM) wc_tns_ps $(QM_NUM) (MET|VIOLATED)$$

.PHONY: synth-top synth-top-units synth-top-glue sta-top

synth-top: synth-top-units synth-top-glue
	@$(MAKE) --no-print-directory sta-top

# Unit netlists
synth-top-units: qm-flow-check
	@set -e; for unit in $(QM_UNITS); do \
	  if grep -Eq "^ *$$unit +#" rtl/top/qm_top.v; then \
	    echo "$$unit takes parameters in qm_top, so its own netlist does not fit"; exit 1; \
	  fi; \
	done
	@set -e; for part in $(QM_TOP_PARTS); do \
	  unit=$${part%%=*}; netlist=$${part#*=}; \
	  if [ "$$netlist" != "$(QM_RESULTS)/$$unit/base/1_2_yosys.v" ]; then \
	    test -f $$netlist || { echo "no netlist $$netlist"; exit 1; }; \
	    echo "synth $$unit from $$netlist"; \
	  elif [ -f $$netlist ] && [ -z "$$(find rtl/$${unit#qm_} rtl/common rtl/include rtl/qm.f \
	         -newer $$netlist -print -quit)" ]; then \
	    echo "synth $$unit up to date"; \
	  else \
	    echo "synth $$unit"; \
	    $(MAKE) --no-print-directory synth UNIT=$$unit; \
	  fi; \
	done

# Logic outside the units, which stay black boxes. It takes seconds, so it is
# always run again to pick up a change in the black box list.
synth-top-glue: qm-flow-check
	rm -f $(QM_RESULTS)/qm_top/base/1_*
	$(call qm_orfs,qm_top,syn) SYNTH_HIERARCHICAL=0 $(CURDIR)/$(QM_TOP_GLUE)

# Setup timing of the linked netlists at WC. The OpenSTA reader takes no
# parameter list on an instance, so the black box parameters that Yosys
# writes into the glue netlist are dropped.
sta-top: qm-flow-check
	@mkdir -p $(QM_TOP_DIR)
	@set -e; for part in $(QM_TOP_PARTS); do \
	  unit=$${part%%=*}; netlist=$${part#*=}; \
	  test -f $$netlist || { echo "no netlist $$netlist"; exit 1; }; \
	  awk -v unit=$$unit -f syn/unit_netlist.awk $$netlist $$netlist > $(QM_TOP_DIR)/$$unit.v; \
	done
	@test -f $(QM_TOP_GLUE) || { echo "no netlist $(QM_TOP_GLUE), run make synth-top-glue"; exit 1; }
	@awk '/^  [^ ]+ #\($$/ { type = $$1; params = 1; next } \
	  params && /^  \) / { sub(/^  \) /, "  " type " "); params = 0 } \
	  !params' $(QM_TOP_GLUE) > $(QM_TOP_DIR)/qm_top.v
	@libs="$$($(call qm_orfs,qm_top,syn) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	test -n "$$libs" || { echo "no WC Liberty files"; exit 1; }; \
	echo "sta qm_top, log in $(QM_TOP_LOG)"; \
	QM_STA_LIBS="$$libs" QM_STA_SDC=syn/constraint.sdc QM_STA_UNITS="$(QM_UNITS)" \
	QM_STA_NETLISTS="$(addprefix $(QM_TOP_DIR)/,$(addsuffix .v,qm_top $(QM_UNITS)))" \
	  /usr/bin/time -v -o $(QM_TOP_TIME) $(STA) -no_init -no_splash -exit syn/top_sta.tcl \
	  > $(QM_TOP_LOG) 2>&1 || { tail -20 $(QM_TOP_LOG); exit 1; }
	@! grep -E '^Warning [0-9]+: .*\.(v|sdc) line' $(QM_TOP_LOG) || \
	  { echo "netlist or constraint warnings in $(QM_TOP_LOG)"; exit 1; }
	@units=$(words $(QM_UNITS)); log=$(QM_TOP_LOG); \
	test $$(grep -Ec '$(QM_TOP_UNIT_RE)' $$log) -eq $$((units + 1)) || { echo "unit lines missing in $$log"; exit 1; }; \
	test $$(grep -Ec '$(QM_TOP_PATH_RE)' $$log) -eq $$((units + 4)) || { echo "path lines missing in $$log"; exit 1; }; \
	test $$(grep -Ec '$(QM_TOP_RE)' $$log) -eq 1 || { echo "no result line in $$log"; exit 1; }; \
	test $$(grep -c '^QM_TOP' $$log) -eq $$((2 * units + 6)) || { echo "unparsed result line in $$log"; exit 1; }; \
	for unit in $(QM_UNITS); do \
	  grep -Eq "^QM_TOP_UNIT +[^ ]+ +$$unit " $$log || { echo "no cell count of $$unit"; exit 1; }; \
	done; \
	grep '^QM_TOP' $$log
	@seconds=$$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' $(QM_TOP_TIME)); \
	peak=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(QM_TOP_TIME)); \
	test -n "$$seconds" && test -n "$$peak" || { echo "no run time in $(QM_TOP_TIME)"; exit 1; }; \
	echo "QM_TOP_STA wall $$seconds peak_rss_kb $$peak"

# -----------------------------------------------------------------------------
# Port budgets on the cut boundaries of a unit
# -----------------------------------------------------------------------------
# The unit is elaborated again and written out before any cleanup, so that
# its wires carry the names that syn/pnr_cut.tcl gives the ports of a cut.
# Its netlist from make synth is then timed at every hierarchical pin.
QM_BUDGET_DIR = build/budgets/$(UNIT)
QM_BUDGET_RTL = rtl/$(patsubst qm_%,%,$(UNIT)) rtl/common rtl/include rtl/qm.f

.PHONY: port-budgets

port-budgets: qm-flow-check
	@test -n "$(UNIT)" || { echo "port-budgets needs UNIT"; exit 1; }
	@test -f $(QM_NETLIST) || { echo "no netlist $(QM_NETLIST), run make synth UNIT=$(UNIT)"; exit 1; }
	@test -z "$$(find $(QM_BUDGET_RTL) -newer $(QM_NETLIST) -print -quit)" || \
	  { echo "$(QM_NETLIST) is older than its RTL, run make synth UNIT=$(UNIT)"; exit 1; }
	@mkdir -p $(QM_BUDGET_DIR)
	@echo 'write_rtlil $$::env(QM_BUDGET_RTLIL)' > $(QM_BUDGET_DIR)/write_rtlil.tcl
	QM_BUDGET_RTLIL=$(CURDIR)/$(QM_BUDGET_DIR)/$(UNIT).rtlil $(call qm_orfs,$(UNIT),budgets/$(UNIT)) \
	  SYNTH_CANONICALIZE_TCL=$(CURDIR)/$(QM_BUDGET_DIR)/write_rtlil.tcl do-yosys-canonicalize \
	  > $(QM_BUDGET_DIR)/elaborate.log 2>&1 || { tail -20 $(QM_BUDGET_DIR)/elaborate.log; exit 1; }
	@libs="$$($(call qm_orfs,$(UNIT),syn) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	test -n "$$libs" || { echo "no WC Liberty files"; exit 1; }; \
	echo "sta $(UNIT), log in $(QM_BUDGET_DIR)/timing.log"; \
	QM_UNIT=$(UNIT) QM_NETLIST=$(QM_NETLIST) QM_STA_SDC=syn/constraint.sdc QM_STA_LIBS="$$libs" \
	  $(STA) -no_init -no_splash -exit syn/port_budgets.tcl > $(QM_BUDGET_DIR)/timing.log 2>&1 || \
	  { tail -20 $(QM_BUDGET_DIR)/timing.log; exit 1; }
	@! grep -E '^Error' $(QM_BUDGET_DIR)/timing.log || exit 1
	@commit=$$(git log -1 --format=%h -- $(QM_BUDGET_RTL)); \
	git diff --quiet HEAD -- $(QM_BUDGET_RTL) || commit="$$commit with local changes"; \
	mkdir -p syn/budgets; \
	python3 syn/port_budgets.py $(UNIT) $(QM_BUDGET_DIR)/$(UNIT).rtlil $(QM_BUDGET_DIR)/timing.log \
	  syn/pnr_blocks.txt "$$commit" syn/budgets/$(UNIT).txt

# -----------------------------------------------------------------------------
# Place and route of the layout blocks
# -----------------------------------------------------------------------------
# BLOCK names one block of syn/pnr_blocks.txt. Without it the queue lays out
# every block of that list, or of PNR_BLOCKS, two at a time within
# PNR_MEMORY_GB, and skips a block whose last run passed on the same sources.
# A block whose estimate is above PNR_MEMORY_GB runs alone on PNR_ALONE_CORES.
BLOCK         ?=
PNR_BLOCKS    ?=
PNR_JOBS      ?= 2
PNR_MEMORY_GB ?= 14

.PHONY: pnr-table pnr-report

pnr: qm-flow-check
ifneq ($(BLOCK),)
	NUM_CORES=$(or $(NUM_CORES),2) syn/pnr_block.sh $(BLOCK)
else
	NUM_CORES=$(or $(NUM_CORES),2) PNR_JOBS=$(PNR_JOBS) PNR_MEMORY_GB=$(PNR_MEMORY_GB) \
	  syn/pnr_queue.sh $(PNR_BLOCKS)
endif

# Report of a finished layout again, without a new run
pnr-report: qm-flow-check
	NUM_CORES=$(or $(NUM_CORES),2) syn/pnr_block.sh $(BLOCK) report

# Table of every block from the results of its last run
PNR_RESULTS ?= build/pnr/results/asap7

pnr-table:
	@syn/pnr_table.sh $(PNR_RESULTS)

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

# Top-level test on the qm_top netlist
include syn/gls_top.mk
