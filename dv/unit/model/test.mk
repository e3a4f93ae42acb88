# =============================================================================
# test.mk : model and testbench self-tests, FP16 and RAM checks
# =============================================================================

SHELL     := /bin/bash

MODEL_SRC := dv/model/qm_ref.cpp dv/model/qm_pixel.cpp dv/model/qm_scene.cpp
MODEL_CXX := c++ -std=c++17 -O2 -ffp-contract=off -Wall -Wextra -Idv/model -Idv/tb -Isw

.PHONY: test-model-all test-model test-fp16-blend test-tb-selftest test-ram test-top

test-model-all: test-model test-fp16-blend test-tb-selftest test-ram

test-model:
	@mkdir -p build/unit/model
	$(MODEL_CXX) $(MODEL_SRC) dv/unit/model/qm_model_test.cpp -o build/unit/model/qm_model_test
	build/unit/model/qm_model_test dv/tests/cases

test-fp16-blend:
	python3 -m pytest -q -p no:cacheprovider dv/unit/fp16_blend

build/model/qm_ref: $(MODEL_SRC) dv/model/qm_ref_main.cpp $(wildcard dv/model/*.h dv/tb/qm_shader_fn.h)
	@mkdir -p build/model
	$(MODEL_CXX) $(MODEL_SRC) dv/model/qm_ref_main.cpp -o $@

# The harness takes the sideband width from a header that dv/top.mk writes.
# The runner's known-failure verdicts and the cover-point check are checked
# on fabricated runs.
test-tb-selftest:
	@mkdir -p build/unit/model
	@$(MAKE) --no-print-directory -f dv/top.mk build/unit/model/qm_sb_width.h
	$(MODEL_CXX) -Ibuild/unit/model $(MODEL_SRC) dv/unit/model/qm_tb_selftest.cpp -o build/unit/model/qm_tb_selftest
	$(MODEL_CXX) -Ibuild/unit/model -DQM_TB_MOCK $(MODEL_SRC) dv/tb/qm_top_tb.cpp -o build/unit/model/qm_top_tb_mock
	build/unit/model/qm_tb_selftest
	dv/unit/model/run_top_cases
	dv/unit/model/cover_check_cases

# -----------------------------------------------------------------------------
# RAM wrapper in Icarus, four-state, in the macro build and the plain build
# -----------------------------------------------------------------------------
RAM_RTL    ?= rtl/common/qm_ram_1r1w.v
RAM_MODELS := dv/models/fakeregfile_64x64.v dv/models/fakeregfile_128x64.v
RAM_DIR    := build/unit/ram

test-ram:
	@command -v iverilog >/dev/null || { echo "FAILED: iverilog not found"; exit 1; }
	@mkdir -p $(RAM_DIR)
	@status=0; macros="-DQM_ASAP7_MACROS $(RAM_MODELS)"; plain=""; \
	for b in macros plain; do \
	  rm -f $(RAM_DIR)/$$b.vvp $(RAM_DIR)/$$b.log; \
	  iverilog -g2005 -Irtl/include $${!b} -s qm_ram_1r1w_tb -o $(RAM_DIR)/$$b.vvp \
	    $(RAM_RTL) dv/unit/ram/qm_ram_1r1w_tb.v > $(RAM_DIR)/$$b.log 2>&1 && \
	  vvp -n $(RAM_DIR)/$$b.vvp >> $(RAM_DIR)/$$b.log 2>&1; \
	  echo "qm_ram_1r1w, $$b build"; \
	  cat $(RAM_DIR)/$$b.log; \
	  if grep -q '^ERROR' $(RAM_DIR)/$$b.log || ! grep -q '^PASS qm_ram_1r1w' $(RAM_DIR)/$$b.log; then \
	    echo "FAILED: qm_ram_1r1w, $$b build"; status=1; fi; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Top-level tests against qm_top, every test on seed 1
# -----------------------------------------------------------------------------
test-top:
	@$(MAKE) --no-print-directory -f dv/top.mk top-full SEED=1
