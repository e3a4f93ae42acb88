# =============================================================================
# test.mk : reference model self-test and FP16 blend cross-check
# =============================================================================

MODEL_SRC := dv/model/qm_ref.cpp dv/model/qm_pixel.cpp dv/model/qm_scene.cpp
MODEL_CXX := c++ -std=c++17 -O2 -ffp-contract=off -Wall -Wextra -Idv/model -Idv/tb -Isw

.PHONY: test-model-all test-model test-fp16-blend test-tb-selftest test-top

test-model-all: test-model test-fp16-blend test-tb-selftest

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
# The runner's known-failure verdicts are checked on fabricated runs.
test-tb-selftest:
	@mkdir -p build/unit/model
	@$(MAKE) --no-print-directory -f dv/top.mk build/unit/model/qm_sb_width.h
	$(MODEL_CXX) -Ibuild/unit/model $(MODEL_SRC) dv/unit/model/qm_tb_selftest.cpp -o build/unit/model/qm_tb_selftest
	$(MODEL_CXX) -Ibuild/unit/model -DQM_TB_MOCK $(MODEL_SRC) dv/tb/qm_top_tb.cpp -o build/unit/model/qm_top_tb_mock
	build/unit/model/qm_tb_selftest
	dv/unit/model/run_top_cases

# -----------------------------------------------------------------------------
# Top-level tests against qm_top, every test on seed 1
# -----------------------------------------------------------------------------
test-top:
	@$(MAKE) --no-print-directory -f dv/top.mk top-full SEED=1
