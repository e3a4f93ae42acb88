# =============================================================================
# gls_top.mk : top-level test on the qm_top netlist
# =============================================================================

# The glue netlist and the twelve unit netlists are linked as in sta-top and
# built into the Verilator harness of the top-level tests. The bound checkers
# refer to RTL signals, so they are left out. GLS_TOP_RTL names units that
# are taken from their RTL instead, for a mixed run. Its default is none.
GLS_TOP_RTL         ?=
GLS_TOP_JOBS        ?= 2
GLS_TOP_RUN         ?= +test=scene +scene=dv/tests/cases/reverse_return.txt +seed=1
GLS_TOP_LIMIT       ?= 36000
GLS_TOP_BLOCK_CELLS ?= 5000
GLS_TOP_MEMORY_GB   ?= 6
QM_GLS_TOP_DIR       = build/syn/gls_top
QM_GLS_TOP_SIM       = $(QM_GLS_TOP_DIR)/sim
QM_GLS_TOP_GATES     = $(filter-out $(GLS_TOP_RTL),$(QM_UNITS))
QM_MACRO_MODELS      = $(wildcard dv/models/*.v)

# Every RTL file but qm_top and the top files of the units taken as netlists
QM_GLS_TOP_RTLF  = $(if $(GLS_TOP_RTL),$(filter-out rtl/top/qm_top.v $(foreach unit,$(QM_GLS_TOP_GATES),rtl/$(unit:qm_%=%)/$(unit).v), \
                   $(shell cat rtl/qm.f $(wildcard rtl/*/qm_*.f) | sed -e 's/\#.*//' -e '/^ *[-+]/d' | awk 'NF && !seen[$$1]++ { print $$1 }')))

# The test runs a few thousand cycles, so the C++ is built without
# optimization, which takes a third less compile time than -O1.
QM_GLS_TOP_OPT  := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

qm_gls_time = sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' $(1)
qm_gls_peak = sed -n 's/.*Maximum resident set size (kbytes): //p' $(1)

.PHONY: gls-top gls-top-build gls-cells

# -----------------------------------------------------------------------------
# Two-state cell functions
# -----------------------------------------------------------------------------
# syn/gls_cells.py writes each cell of the platform models as assignments and
# flop processes. Those are compared with the platform models in Icarus
# before any build uses them.
gls-cells: qm-flow-check
	@mkdir -p $(QM_GLS_TOP_DIR)/cells
	python3 syn/gls_cells.py $(QM_CELL_MODELS) > $(QM_GLS_TOP_DIR)/cells/cells.v
	python3 syn/gls_cells.py --suffix __flat $(QM_CELL_MODELS) > $(QM_GLS_TOP_DIR)/cells/flat.v
	python3 syn/gls_cells.py --check --suffix __flat $(QM_CELL_MODELS) > $(QM_GLS_TOP_DIR)/cells/check_tb.v
	iverilog -g2012 -o $(QM_GLS_TOP_DIR)/cells/check -s qm_gls_cells_tb $(QM_GLS_TOP_DIR)/cells/check_tb.v \
	  $(QM_GLS_TOP_DIR)/cells/flat.v $(QM_CELL_MODELS) 2> $(QM_GLS_TOP_DIR)/cells/iverilog.log || \
	  { tail -20 $(QM_GLS_TOP_DIR)/cells/iverilog.log; exit 1; }
	vvp -n $(QM_GLS_TOP_DIR)/cells/check | tee $(QM_GLS_TOP_DIR)/cells/check.log
	@! grep -q "^FAIL" $(QM_GLS_TOP_DIR)/cells/check.log && grep -q "^PASS gls cells:" $(QM_GLS_TOP_DIR)/cells/check.log

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# Each unit netlist is cut into Verilator libraries, one per unit and one per
# module below it of at least GLS_TOP_BLOCK_CELLS cells, with every cell
# written out in place, and each library is verilated alone
# (syn/gls_top_blocks.py, syn/gls_blocks.mk). A Verilator run of the whole
# netlist would hold all 2.5 million cells at once. Files that did not change
# keep their time stamps, so a stopped build resumes with the libraries it has
# not finished. Every process is limited to GLS_TOP_MEMORY_GB of virtual
# memory.
gls-top-build: qm-flow-check gls-cells
	@test -z "$(filter-out $(QM_UNITS),$(GLS_TOP_RTL))" || { echo "GLS_TOP_RTL names no unit: $(filter-out $(QM_UNITS),$(GLS_TOP_RTL))"; exit 1; }
	@rm -f $(QM_GLS_TOP_DIR)/sim $(QM_GLS_TOP_DIR)/times.txt
	@for netlist in $(foreach unit,$(QM_GLS_TOP_GATES),$(call qm_unit_netlist,$(unit))); do \
	  test -f $$netlist || { echo "no netlist $$netlist, run make synth first"; exit 1; }; \
	done
	python3 syn/gls_top_blocks.py --out $(QM_GLS_TOP_DIR) --min-cells $(GLS_TOP_BLOCK_CELLS) \
	  $(foreach unit,$(QM_GLS_TOP_GATES),$(unit)=$(call qm_unit_netlist,$(unit))) --cells $(QM_CELL_MODELS)
	@test -f $(QM_TOP_GLUE) || { echo "no netlist $(QM_TOP_GLUE), run make synth first"; exit 1; }
	python3 syn/gls_top_glue.py $(QM_TOP_GLUE) dv/tb/qm_top_probe.vlt > $(QM_GLS_TOP_DIR)/qm_top.v
	@echo "netlists: qm_top glue $(QM_GLS_TOP_GATES)" | tee $(QM_GLS_TOP_DIR)/parts.txt
	@echo "RTL: $(if $(GLS_TOP_RTL),$(GLS_TOP_RTL),none)" | tee -a $(QM_GLS_TOP_DIR)/parts.txt
	@git rev-parse HEAD >> $(QM_GLS_TOP_DIR)/parts.txt
	@echo "build the libraries, log in $(QM_GLS_TOP_DIR)/libraries.log"
	@ulimit -v $$(($(GLS_TOP_MEMORY_GB) * 1048576)); \
	/usr/bin/time -v -o $(QM_GLS_TOP_DIR)/libraries_time.txt \
	$(MAKE) --no-print-directory -C $(QM_GLS_TOP_DIR) -f $(CURDIR)/syn/gls_blocks.mk -j $(GLS_TOP_JOBS) \
	  QM_GLS_MODELS="$(abspath $(QM_MACRO_MODELS))" QM_GLS_OPT="$(QM_GLS_TOP_OPT)" \
	  > $(QM_GLS_TOP_DIR)/libraries.log 2>&1 || { tail -30 $(QM_GLS_TOP_DIR)/libraries.log; exit 1; }
	@$(MAKE) --no-print-directory -f dv/top.mk $(QM_GLS_TOP_DIR)/qm_sb_width.h
	@tb_src="$$($(MAKE) --no-print-directory -f dv/top.mk print-TB_SRC)"; \
	test -n "$$tb_src" || { echo "no testbench sources from dv/top.mk"; exit 1; }; \
	libs="$$(awk '{ printf "%s/obj/%s/lib%s.a ", "$(CURDIR)/$(QM_GLS_TOP_DIR)", $$1, $$1 }' $(QM_GLS_TOP_DIR)/libraries.txt)"; \
	echo "build $(QM_GLS_TOP_SIM), log in $(QM_GLS_TOP_DIR)/build.log"; \
	ulimit -v $$(($(GLS_TOP_MEMORY_GB) * 1048576)); \
	/usr/bin/time -v -o $(QM_GLS_TOP_DIR)/build_time.txt \
	verilator --cc --exe --build -j $(GLS_TOP_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -MAKEFLAGS "$(QM_GLS_TOP_OPT)" \
	  -CFLAGS "-std=c++17 -ffp-contract=off -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw -I$(CURDIR)/$(QM_GLS_TOP_DIR)" \
	  -Irtl/include dv/tb/qm_top_probe.vlt $(QM_GLS_TOP_DIR)/cells/cells.v $(QM_MACRO_MODELS) $(QM_GLS_TOP_RTLF) \
	  $(foreach unit,$(QM_GLS_TOP_GATES),$(QM_GLS_TOP_DIR)/obj/$(unit)/$(unit).sv) $(QM_GLS_TOP_DIR)/qm_top.v \
	  $$tb_src $$libs --top-module qm_top -Mdir $(QM_GLS_TOP_DIR)/obj/qm_top -o ../../sim \
	  > $(QM_GLS_TOP_DIR)/build.log 2>&1 || { tail -30 $(QM_GLS_TOP_DIR)/build.log; exit 1; }
	@wall=$$($(call qm_gls_time,$(QM_GLS_TOP_DIR)/libraries_time.txt)); \
	peak=$$(awk '{ if ($$(NF - 1) > peak) peak = $$(NF - 1) } END { print peak }' $(QM_GLS_TOP_DIR)/times.txt); \
	top_wall=$$($(call qm_gls_time,$(QM_GLS_TOP_DIR)/build_time.txt)); \
	top_peak=$$($(call qm_gls_peak,$(QM_GLS_TOP_DIR)/build_time.txt)); \
	test -n "$$wall" && test -n "$$top_wall" && test -n "$$top_peak" || { echo "no build time in $(QM_GLS_TOP_DIR)"; exit 1; }; \
	echo "QM_GLS_TOP build libraries $$(wc -l < $(QM_GLS_TOP_DIR)/libraries.txt) wall $$wall" \
	  "peak_rss_kb $${peak:-0} top wall $$top_wall peak_rss_kb $$top_peak"

# The test's own PASS line is the result. A time-out or a crash fails.
gls-top: gls-top-build
	@echo "run $(GLS_TOP_RUN), log in $(QM_GLS_TOP_DIR)/run.log"
	@/usr/bin/time -v -o $(QM_GLS_TOP_DIR)/run_time.txt timeout $(GLS_TOP_LIMIT) $(QM_GLS_TOP_SIM) $(GLS_TOP_RUN) \
	  > $(QM_GLS_TOP_DIR)/run.log 2>&1; rc=$$?; \
	tail -4 $(QM_GLS_TOP_DIR)/run.log; \
	wall=$$($(call qm_gls_time,$(QM_GLS_TOP_DIR)/run_time.txt)); \
	peak=$$($(call qm_gls_peak,$(QM_GLS_TOP_DIR)/run_time.txt)); \
	test -n "$$wall" && test -n "$$peak" || { echo "no run time in $(QM_GLS_TOP_DIR)/run_time.txt"; exit 1; }; \
	echo "QM_GLS_TOP run rc $$rc wall $$wall peak_rss_kb $$peak"; \
	test $$rc -eq 0 && grep -Eq '^PASS qm_top [a-z_]+: 0 errors$$' $(QM_GLS_TOP_DIR)/run.log
