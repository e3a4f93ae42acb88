# =============================================================================
# gls_top.mk : top-level test on the qm_top netlist
# =============================================================================

# The glue netlist and the twelve unit netlists are linked as in sta-top and
# built into the Verilator harness of the top-level tests, with the
# platform's cell models and the macro models. The bound checkers refer to
# RTL signals, so they are left out. GLS_TOP_RTL names units that are taken
# from their RTL instead, for a mixed run. Its default is none.
GLS_TOP_RTL     ?=
GLS_TOP_JOBS    ?= 3
GLS_TOP_RUN     ?= +test=scene +scene=dv/tests/cases/reverse_return.txt +seed=1
GLS_TOP_LIMIT   ?= 36000
QM_GLS_TOP_DIR   = build/syn/gls_top
QM_GLS_TOP_SIM   = $(QM_GLS_TOP_DIR)/sim
QM_GLS_TOP_GATES = $(filter-out $(GLS_TOP_RTL),$(QM_UNITS))

# Every RTL file but qm_top and the top files of the units taken as netlists
QM_GLS_TOP_RTLF  = $(if $(GLS_TOP_RTL),$(filter-out rtl/top/qm_top.v $(foreach unit,$(QM_GLS_TOP_GATES),rtl/$(unit:qm_%=%)/$(unit).v), \
                   $(shell cat rtl/qm.f $(wildcard rtl/*/qm_*.f) | sed -e 's/\#.*//' -e '/^ *[-+]/d' | awk 'NF && !seen[$$1]++ { print $$1 }')))

# The generated code of 2.6 million cells is too large for the optimizer to
# pay back, so only the per-cycle code is built at -O1.
QM_GLS_TOP_OPT  := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

qm_gls_time = sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' $(1)
qm_gls_peak = sed -n 's/.*Maximum resident set size (kbytes): //p' $(1)

.PHONY: gls-top gls-top-build

gls-top-build: qm-flow-check
	@test -z "$(filter-out $(QM_UNITS),$(GLS_TOP_RTL))" || { echo "GLS_TOP_RTL names no unit: $(filter-out $(QM_UNITS),$(GLS_TOP_RTL))"; exit 1; }
	@rm -rf $(QM_GLS_TOP_DIR)
	@mkdir -p $(QM_GLS_TOP_DIR)/netlist
	@set -e; for part in $(foreach unit,$(QM_GLS_TOP_GATES),$(unit)=$(call qm_unit_netlist,$(unit))); do \
	  unit=$${part%%=*}; netlist=$${part#*=}; \
	  test -f $$netlist || { echo "no netlist $$netlist, run make synth first"; exit 1; }; \
	  awk -v unit=$$unit -f syn/unit_netlist.awk $$netlist $$netlist > $(QM_GLS_TOP_DIR)/netlist/$$unit.v; \
	done
	@test -f $(QM_TOP_GLUE) || { echo "no netlist $(QM_TOP_GLUE), run make synth first"; exit 1; }
	python3 syn/gls_top_glue.py $(QM_TOP_GLUE) dv/tb/qm_top_probe.vlt > $(QM_GLS_TOP_DIR)/netlist/qm_top.v
	@echo "netlists: qm_top glue $(QM_GLS_TOP_GATES)" | tee $(QM_GLS_TOP_DIR)/parts.txt
	@echo "RTL: $(if $(GLS_TOP_RTL),$(GLS_TOP_RTL),none)" | tee -a $(QM_GLS_TOP_DIR)/parts.txt
	@git rev-parse HEAD >> $(QM_GLS_TOP_DIR)/parts.txt
	@tb_src="$$($(MAKE) --no-print-directory -f dv/top.mk print-TB_SRC)"; \
	test -n "$$tb_src" || { echo "no testbench sources from dv/top.mk"; exit 1; }; \
	echo "build $(QM_GLS_TOP_SIM), log in $(QM_GLS_TOP_DIR)/build.log"; \
	/usr/bin/time -v -o $(QM_GLS_TOP_DIR)/build_time.txt \
	verilator --cc --exe --build -j $(GLS_TOP_JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  -MAKEFLAGS "$(QM_GLS_TOP_OPT)" \
	  -CFLAGS "-std=c++17 -ffp-contract=off -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw" \
	  -Irtl/include dv/tb/qm_top_probe.vlt $(QM_CELL_MODELS) $(wildcard dv/models/*.v) $(QM_GLS_TOP_RTLF) \
	  $(addprefix $(QM_GLS_TOP_DIR)/netlist/,$(addsuffix .v,qm_top $(QM_GLS_TOP_GATES))) \
	  $$tb_src --top-module qm_top -Mdir $(QM_GLS_TOP_DIR)/obj -o ../sim \
	  > $(QM_GLS_TOP_DIR)/build.log 2>&1 || { tail -30 $(QM_GLS_TOP_DIR)/build.log; exit 1; }
	@wall=$$($(call qm_gls_time,$(QM_GLS_TOP_DIR)/build_time.txt)); \
	peak=$$($(call qm_gls_peak,$(QM_GLS_TOP_DIR)/build_time.txt)); \
	test -n "$$wall" && test -n "$$peak" || { echo "no build time in $(QM_GLS_TOP_DIR)/build_time.txt"; exit 1; }; \
	echo "QM_GLS_TOP build wall $$wall peak_rss_kb $$peak"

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
