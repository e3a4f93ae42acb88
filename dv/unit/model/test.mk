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

test-tb-selftest:
	@mkdir -p build/unit/model
	$(MODEL_CXX) $(MODEL_SRC) dv/unit/model/qm_tb_selftest.cpp -o build/unit/model/qm_tb_selftest
	$(MODEL_CXX) -DQM_TB_MOCK $(MODEL_SRC) dv/tb/qm_top_tb.cpp -o build/unit/model/qm_top_tb_mock
	build/unit/model/qm_tb_selftest

# -----------------------------------------------------------------------------
# Top-level tests against qm_top
# -----------------------------------------------------------------------------
TOP_RUNS := +test=random+insts=1 +test=random+insts=2 +test=random+insts=4 \
            +test=partial+insts=4 +test=partial_ended +test=partial_additive \
            +test=window +test=window_nomarker \
            +test=reset_mid+insts=2 +test=axi_error+insts=2 +test=bad_tag \
            +test=binner_rate +test=tile_gap+insts=1 +test=frame_end+insts=1 \
            +test=frame_end+insts=4 \
            $(foreach s,$(wildcard dv/tests/cases/*.txt),+test=scene+scene=$(s))

# Unit file lists that rtl/qm.f does not already include
TOP_LISTS = $(filter-out $(shell grep -o 'rtl/[^ ]*\.f' rtl/qm.f),$(wildcard rtl/*/qm_*.f))

test-top:
	@test -f rtl/top/qm_top.v || { echo "FAILED: test-top needs rtl/top/qm_top.v"; exit 1; }
	@mkdir -p build/unit/top
	verilator --cc --exe --build -j 4 --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
	  -CFLAGS "-O1 -std=c++17 -ffp-contract=off -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw" \
	  -Irtl/include -f rtl/qm.f $(foreach f,$(TOP_LISTS),-f $(f)) \
	  dv/tb/qm_top_tb.cpp $(MODEL_SRC) --top-module qm_top -Mdir build/unit/top -o sim \
	  > build/unit/top/build.log 2>&1 || { tail -30 build/unit/top/build.log; exit 1; }
	@fail=0; for run in $(TOP_RUNS); do \
	  args=$$(echo $$run | sed 's/+/ +/g'); \
	  timeout 600 build/unit/top/sim $$args +seed=1 > build/unit/top/run.log 2>&1 || fail=1; \
	  tail -2 build/unit/top/run.log; \
	done; test $$fail -eq 0
