# Quamash-TBR build and check targets

SHELL       := /bin/bash
export TMPDIR := /tmp

RTL_F       := rtl/qm.f
INC         := -Irtl/include
TOP         := qm_top
LINT_TOPS   ?= $(shell cat rtl/lint_tops.txt)
UNIT_TESTS  ?= $(sort $(notdir $(patsubst %/test.conf,%,$(wildcard dv/unit/*/test.conf))))
KNOWN_LIST  := dv/known_failures.txt
JOBS        ?= $(shell n=$$(nproc); echo $$(( n > 4 ? n / 2 : n )))
TOP_JOBS    ?= $(JOBS)

# Compiler cache for every Verilator build, empty in a fresh clone
export OBJCACHE       ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR     := $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# 1: the unit tests and top-quick run on the coverage build and leave their
# counts in build/cov/data
COVERAGE    ?= 0
COV_DATA    := build/cov/data

.PHONY: all ci lint lint-v2005 test elab formal model mutants top-build top-quick top-full top-full-table coverage coverage-check clean

all: lint elab test

# -----------------------------------------------------------------------------
# Continuous integration: the README's test command
# -----------------------------------------------------------------------------
# The unit tests and top-quick run once, on the coverage build with the
# assertions on, and the coverage check reads their counts and logs. The
# stages run in three lanes side by side (dv/bin/run_ci), so that two
# processors stay busy. Every stage runs even when another fails, and the
# target fails at the end.
CI_STAGES   := lint elab test top-quick coverage-check formal mutants

ci:
	@MAKE="$(MAKE)" dv/bin/run_ci $(CI_STAGES)

-include syn/syn.mk

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped top, Verilog-2005 parsing
# -----------------------------------------------------------------------------
# File lists with their "-f" lines expanded, paths relative to the tree
QM_FLIST_ROOT :=
include syn/flist.mk
RTL_FILES    = $(call qm_flist,$(RTL_F))
RTL_COMMON   = $(call qm_common,$(RTL_F))
UNIT_LISTS   = $(filter-out rtl/top/%,$(wildcard rtl/*/qm_*.f))

# Both shipped builds of every top: the behavioural RAMs (plain), and the
# ASAP7 register-file macros with their simulation models (macros), which
# synthesis and layout take. The two Verilator runs of a top go side by side.
LINT_MODELS := dv/models/fakeregfile_64x64.v dv/models/fakeregfile_128x64.v
LINT_MACROS := -DQM_ASAP7_MACROS $(LINT_MODELS)

lint:
	@mkdir -p build/lint
	@set -e; plain=""; macros="$(LINT_MACROS)"; \
	for t in $(LINT_TOPS); do \
	  for b in plain macros; do \
	    rm -f build/lint/verilator_$${t}_$$b.rc; \
	    { rc=0; verilator --lint-only -Wall $(INC) rtl/lint_waivers.vlt $${!b} -f $(RTL_F) --top-module $$t \
	      > build/lint/verilator_$${t}_$$b.log 2>&1 || rc=$$?; echo $$rc > build/lint/verilator_$${t}_$$b.rc; } & \
	  done; \
	  wait; \
	  for b in plain macros; do \
	    echo "lint verilator $$t ($$b)"; \
	    cat build/lint/verilator_$${t}_$$b.log; \
	    test "$$(cat build/lint/verilator_$${t}_$$b.rc)" = 0 || { echo "FAILED: verilator $$t ($$b)"; exit 1; }; \
	  done; \
	  for b in plain macros; do \
	    echo "lint slang $$t ($$b)"; \
	    slang -q $(INC) $${!b} -f $(RTL_F) --top $$t; \
	  done; \
	done
	@$(MAKE) --no-print-directory lint-v2005

# Icarus elaborates every shipped top and every unit as synthesized alone,
# and Yosys parses every file with the ASAP7 macro wrappers, both without
# SystemVerilog.
lint-v2005:
	@command -v iverilog >/dev/null || { echo "FAILED: iverilog not found"; exit 1; }
	@command -v yosys >/dev/null || { echo "FAILED: yosys not found"; exit 1; }
	@mkdir -p build/lint
	@set -e; for t in $(LINT_TOPS); do \
	  echo "lint verilog-2005 $$t"; \
	  iverilog -g2005 -t null $(INC) -s $$t $(RTL_FILES); \
	done
	@set -e; for f in $(UNIT_LISTS); do \
	  t=$$(basename $$f .f); \
	  echo "lint verilog-2005 $$t"; \
	  iverilog -g2005 -t null $(INC) -s $$t $(RTL_COMMON) $$(sed -e 's/\#.*//' -e '/^ *[-+]/d' $$f); \
	done
	@echo "lint verilog-2005 QM_ASAP7_MACROS"; \
	yosys -q -l build/lint/v2005_macros.log -p "read_verilog -DQM_ASAP7_MACROS $(INC) $(RTL_FILES)" \
	  > /dev/null 2>&1 || { tail -5 build/lint/v2005_macros.log; echo "FAILED: Verilog-2005 parse with QM_ASAP7_MACROS"; exit 1; }

# -----------------------------------------------------------------------------
# Elaboration: Yosys finds no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	@mkdir -p build/elab
	@set -e; for t in $(LINT_TOPS); do \
	  echo "elab $$t"; \
	  TOPMOD=$$t yosys -q -l build/elab/$$t.log -c syn/elab.tcl >/dev/null 2>&1 || { tail -20 build/elab/$$t.log; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Tests: unit and top-level, on fixed seeds, assertions on
# -----------------------------------------------------------------------------
# Checks that are not unit tests: name and make target
EXTRA_CHECKS ?= model:test-model fp16_blend:test-fp16-blend tb_selftest:test-tb-selftest ram_1r1w:test-ram

# Queue of the unit tests and checks, those with the most CPU time first, so
# that no processor waits at the end for a long test started late
TEST_FIRST  := resolve bin_walk zs blend list_wr tb_selftest tile_sched setup axi_regs
TEST_ITEMS   = $(UNIT_TESTS) $(EXTRA_CHECKS)
TEST_QUEUE   = $(foreach n,$(TEST_FIRST),$(filter $(n) $(n):%,$(TEST_ITEMS))) \
               $(filter-out $(TEST_FIRST) $(addsuffix :%,$(TEST_FIRST)),$(TEST_ITEMS))

test:
	@mkdir -p build/unit
	@printf '%s\n' $(TEST_QUEUE) | xargs -P $(JOBS) -n 1 sh -c \
	  'case $$1 in \
	  *:*) n=$${1%%:*}; \
	    if $(MAKE) --no-print-directory -f dv/unit/model/test.mk $${1#*:} > build/unit/$$n.result 2>&1; \
	    then echo "PASSED: $$n" >> build/unit/$$n.result; echo 0 > build/unit/$$n.rc; \
	    else echo "FAILED: $$n" >> build/unit/$$n.result; echo 1 > build/unit/$$n.rc; fi ;; \
	  *) $(if $(filter 1,$(COVERAGE)),QM_COVERAGE_DIR=$(COV_DATA)/unit_$$1) dv/bin/run_unit $$1 \
	    > build/unit/$$1.result 2>&1; echo $$? > build/unit/$$1.rc ;; \
	  esac' test
	@python3 dv/tb/known_failures.py list $(KNOWN_LIST) || exit 1; \
	pass=0; fail=0; known=0; \
	for t in $(UNIT_TESTS) $(foreach c,$(EXTRA_CHECKS),$(firstword $(subst :, ,$(c)))); do \
	  tail -1 build/unit/$$t.result; \
	  rc=$$(cat build/unit/$$t.rc 2>/dev/null || echo 1); \
	  if [ "$$rc" = 0 ]; then pass=$$((pass+1)); continue; fi; \
	  result=$$(python3 dv/tb/known_failures.py check $(KNOWN_LIST) $$t $$rc build/unit/$$t.result \
	    $(if $(filter 1,$(COVERAGE)),build/cov/unit/$$t,build/unit/$$t)); \
	  why=$${result#*$$'\t'}; \
	  if [ "$${result%%$$'\t'*}" = known ]; then known=$$((known+1)); echo "KNOWN ISSUE: $$t, $$why"; \
	  else fail=$$((fail+1)); tail -30 build/unit/$$t.result; echo "FAILED: $$t, $$why"; fi; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# -----------------------------------------------------------------------------
# Top-level tests: top-quick in CI, top-full outside it
# -----------------------------------------------------------------------------
top-build top-quick top-full top-full-table:
	@$(MAKE) --no-print-directory -f dv/top.mk $@ TOP_JOBS=$(TOP_JOBS) COVERAGE=$(COVERAGE)

# -----------------------------------------------------------------------------
# Coverage: the CI runs of the unit tests and top-quick, then the check
# -----------------------------------------------------------------------------
coverage:
	@rm -rf $(COV_DATA)
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory top-quick COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-check || status=1; \
	exit $$status

coverage-check:
	@$(MAKE) --no-print-directory -k -f dv/top.mk coverage-report cover-check

# -----------------------------------------------------------------------------
# Formal proofs (SymbiYosys), one .sby per folder of dv/formal
# -----------------------------------------------------------------------------
FORMAL_RUNS := dv/formal/list_alloc/alloc.sby dv/formal/order/qm_order.sby:quick dv/formal/order/qm_order.sby:kind

formal:
	@mkdir -p build/formal
	@set -e; for r in $(FORMAL_RUNS); do \
	  f=$${r%%:*}; task=$$(echo $$r | sed -n 's/.*://p'); \
	  d=build/formal/$$(basename $$f .sby)$${task:+_$$task}; rm -rf $$d; \
	  echo "formal $$r"; \
	  sby -f $$f $$task --prefix $$d > $$d.log 2>&1 || { tail -20 $$d.log; exit 1; }; \
	  ! grep -q "DONE (FAIL\|DONE (ERROR\|DONE (UNKNOWN\|DONE (TIMEOUT" $$d.log && grep -q "DONE (PASS" $$d.log || { tail -20 $$d.log; exit 1; }; \
	  grep "DONE" $$d.log | tail -1; \
	done

# -----------------------------------------------------------------------------
# Sideband protocol model (outside CI)
# -----------------------------------------------------------------------------
model:
	@mkdir -p build/murphi
	@set -e; for m in dv/murphi/*.m; do \
	  b=build/murphi/$$(basename $$m .m); \
	  rumur --threads 1 --pack-state off --set-capacity 1073741824 --output $$b.c $$m; \
	  cc -std=c11 -O2 -mcx16 -o $$b $$b.c -lpthread; \
	  echo "model $$m"; \
	  timeout 300 $$b > $$b.log 2>&1 || { tail -40 $$b.log; exit 1; }; \
	  grep -q "No error found" $$b.log || { tail -40 $$b.log; exit 1; }; \
	  tail -4 $$b.log; \
	done

# Planted faults of the units whose own tests pass (dv/mutants/units.txt)
mutants:
	@QM_JOBS=$(JOBS) dv/bin/mutants run $$(cat dv/mutants/units.txt)

clean:
	rm -rf build
