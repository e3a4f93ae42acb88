# =============================================================================
# top.mk : top-level qm_top test tiers
# =============================================================================

SHELL       := /bin/bash
SEED        ?= 1
TOP_DIR     := build/top2
TOP_SIM     := $(TOP_DIR)/sim
TOP_JOBS    ?= $(shell n=$$(nproc); echo $$(( n > 2 ? n / 2 : 1 )))
TOP_TIMEOUT ?= 1800
VL_JOBS     ?= 4
export VL_JOBS

# Cold code (constructors, initial and settle) runs once, so it is built at
# -O0, which halves its compile time. The levels go in OPT_*, because a -O in
# the C flags would come after them and override every one.
# GCC spends most of an -O1 compile of the evaluation code walking aliases
# for value numbering, so the walk is limited to 100 queries per access. The
# logs are the same, and each of the two builds of the fast code takes about
# a quarter less.
O1          := -O1 --param=sccvn-max-alias-queries-per-access=100
TOP_OPT     := OPT_SLOW=-O0 OPT_GLOBAL="$(O1)"

# -----------------------------------------------------------------------------
# Profile-guided build of the fast code
# -----------------------------------------------------------------------------
# The evaluation code is too large for the instruction caches, so its speed
# depends on the layout of hot and cold branches rather than on the -O level.
# The fast code and the testbench are built instrumented, run once on a short
# random scene, and built again at -O1 from the profile. The training run is
# no test, so its result is only kept in train.log, and code that it never
# reaches is built for size. Old profiles are removed before the instrumented
# build, because GCC rejects a profile of other code.
PGO_TRAIN   := +test=random +tris=300 +insts=2 +seed=1
PGO_GEN     := $(O1) -fprofile-generate -fprofile-update=single
PGO_USE     := $(O1) -fprofile-use -Wno-missing-profile

# Build folder, make variables. Every fast object is removed before each of
# the two builds, so none is left from an earlier build with other flags. The
# instrumented binary is renamed at once, so a stopped build never leaves it
# behind as the simulator.
pgo_clean = rm -f $(1)/*.fast.gch; find $(1) -maxdepth 1 -name '*.o' ! -name '*Slow*' ! -name 'verilated*' -delete

define pgo_build
rm -f $(1)/*.gcda $(1)/sim $(1)/train; \
$(call pgo_clean,$(1)); \
make -C $(1) -f Vqm_top.mk -j $(VL_JOBS) $(2) OPT_FAST="$(PGO_GEN)" LINK="c++ -fprofile-generate" sim \
  >> $(1)/build.log 2>&1 || { tail -30 $(1)/build.log; exit 1; }; \
mv $(1)/sim $(1)/train; \
env -u QM_COVERAGE_DIR $(1)/train $(PGO_TRAIN) > $(1)/train.log 2>&1; \
rm -f $(1)/train; \
$(call pgo_clean,$(1)); \
make -C $(1) -f Vqm_top.mk -j $(VL_JOBS) $(2) OPT_FAST="$(PGO_USE)" sim \
  >> $(1)/build.log 2>&1 || { tail -30 $(1)/build.log; exit 1; }
endef

MODEL_SRC   := dv/model/qm_ref.cpp dv/model/qm_pixel.cpp dv/model/qm_scene.cpp
TB_SRC      := dv/tb/qm_top_tb.cpp $(MODEL_SRC)
TB_HDR      := $(wildcard dv/model/*.h dv/tb/*.h sw/*.h)
TB_VLT      := dv/tb/qm_top_probe.vlt

# Unit file lists that rtl/qm.f does not already include
TOP_LISTS    = $(filter-out $(shell grep -o 'rtl/[^ ]*\.f' rtl/qm.f),$(wildcard rtl/*/qm_*.f))
TOP_RTL      = $(wildcard rtl/*/*.v rtl/*/*.f rtl/qm.f rtl/include/*.vh)

# Checkers first, binds last
SVA_LIB     := dv/sva/qm_hs_sva.sv
SVA_UNIT     = $(filter-out $(SVA_LIB),$(sort $(wildcard dv/sva/qm_*_sva.sv)))
SVA_BIND     = $(sort $(wildcard dv/sva/qm_*_bind.sv))

# -----------------------------------------------------------------------------
# Test lists, one run per word, arguments joined by +
# -----------------------------------------------------------------------------
# Random scenes large enough to exhaust the tags, rotate the contexts and
# slots, evict from the tail cache and chain list blocks (+cover=1 fails the
# run when one of these is not reached). Two instances on seed 1 stay one
# quad short of 256 at the shader with +hot=4, so a run with +hot=2 is added.
# The quick run of four instances must also move a list entry past the bytes
# left in a block (+straddle=1), which the scene of seed 1 does three times.
RANDOM_BIG   = +test=random+tris=1500+target=384x384+guard=16+hot=4+cover=1
AXI_CLASSES  = 0 1 2 3 4 5
QUICK_AXI    = 0 1 2 4 5

# The lockstep streams of partial_sync on a short scene, so that all four
# binners raise stop in one cycle within the CI time
SYNC_SHORT   = +test=partial_sync+tris=160+target=128x96

# Jobs that change ring_size without a reset, shortened for the quick tier,
# and a reset of one instance with its bundle captured mixed by the others
RESIZE_SHORT = +test=ring_resize+insts=2+tris=60+target=64x64+format=rgba8
RESIZE_RUNS  = $(foreach n,1 2 4,+test=ring_resize+insts=$(n)) $(RESIZE_SHORT)
MIX_RUNS     = $(foreach a,render bin cut after_cut,+test=reset_mix+at=$(a)) +test=reset_mix+at=render+sb_mix=frozen \
               +test=reset_mix+at=cut+sb_mix=frozen +test=reset_mix+at=cut+sb_mix=phase +test=reset_mix+at=render+seed=2
MIX_QUICK    = +test=reset_mix+at=limit +test=reset_mix+at=start +test=reset_mix+at=start+sb_mix=owe+seed=3 \
               +test=reset_mix+at=later
MIX_RUNS    += $(foreach s,1 2,+test=reset_mix+at=limit+seed=$(s) +test=reset_mix+at=later+seed=$(s)) \
               $(foreach s,1 2 3 4 5 6,+test=reset_mix+at=start+seed=$(s) +test=reset_mix+at=start+sb_mix=owe+seed=$(s))

QUICK_RUNS  := $(foreach n,1 2,$(RANDOM_BIG)+insts=$(n)) $(RANDOM_BIG)+insts=4+straddle=1 \
               $(subst +hot=4,+hot=2,$(RANDOM_BIG))+insts=2 \
               +test=scene+scene=dv/tests/cases/reverse_return.txt \
               +test=scene+scene=dv/tests/cases/tile_corners.txt \
               +test=scene+scene=dv/tests/cases/guard_band.txt \
               +test=watertight+insts=4 \
               +test=partial+insts=4 $(SYNC_SHORT) \
               $(foreach c,$(QUICK_AXI),+test=axi_error+insts=2+class=$(c)) \
               +test=abort_full+insts=2 +test=abort_late +test=slot_wait \
               +test=binner_rate \
               +test=tile_gap+insts=1 +test=sparse+insts=4 \
               +test=frame_end+insts=1 +test=frame_end+insts=1+shape=last2 \
               +test=blend_latency+format=rgba8 +test=blend_latency+format=rgba16f \
               +test=counters+insts=2 \
               +test=read_depth+target=128x96 \
               +test=abort_writes+insts=1+at=prim +test=stale_tag +test=abort_restart+at=0 \
               +test=input_rules+insts=4 +test=state_count+insts=2+count=300 +test=seq_top+insts=4 \
               +test=error_codes+insts=2 +test=error_codes+insts=2+race=1 +test=job_repeat+insts=2 \
               +test=late_pair+insts=4 \
               $(RESIZE_SHORT) +test=reset_mix+at=render +test=reset_mix+at=cut $(MIX_QUICK) \
               +test=fetch_order+shape=even

# Measurement matrices: seeds, instances, formats and shader latency. The
# runs with +late=1 add states that fail the late test.
BLEND_RUNS   = $(foreach f,rgba8 rgba16f,$(foreach l,short long,$(foreach n,1 4,$(foreach s,1 2 3 4 5,\
               +test=blend_latency+format=$(f)+shader=$(l)+insts=$(n)+seed=$(s)))) \
               $(foreach n,1 4,+test=blend_latency+format=$(f)+late=1+insts=$(n)))
FRAME_RUNS   = $(foreach n,1 2 4,$(foreach s,1 2 3 4 5 6 7 8 9 10,+test=frame_end+insts=$(n)+seed=$(s)) \
               +test=frame_end+insts=$(n)+shape=last2 +test=frame_end+insts=$(n)+stores=all)
COUNTER_RUNS = $(foreach n,1 2 4,$(foreach s,1 2 3 4,+test=counters+insts=$(n)+seed=$(s)))

# Reset at one activity per seed, on one, two and four instances. The abort
# is drawn over the whole job on seeds 8 to 12, and from the stores after the
# last return on seeds 13 and 14. Each pair in SWEEP_ONE (instances+seed)
# resets one instance alone.
SWEEP_AT     = any bin fetch load shade store partial abort abort abort abort abort abort_end abort_end
SWEEP_ONE    = 2+2 2+4 2+6 2+8 4+1 4+3 4+5 4+7 2+10 4+11 4+13
SWEEP_RUNS   = $(foreach s,1 2 3 4 5 6 7 8 9 10 11 12 13 14,$(foreach n,1 2 4,+test=reset_sweep+insts=$(n)+at=$(word $(s),$(SWEEP_AT))$(if \
               $(filter $(n)+$(s),$(SWEEP_ONE)),+scope=one)+seed=$(s)))

# Software abort with the reads of one activity outstanding at a fixed
# latency of 200 to 400 cycles, so their responses arrive after it. On four
# instances the odd seeds abort one instance alone.
STALE_AT     = fetch load desc fetch load desc
STALE_RUNS   = $(foreach s,1 2 3 4 5 6,$(foreach n,1 4,+test=abort_stale+insts=$(n)+at=$(word $(s),$(STALE_AT))$(if \
               $(filter 4+1 4+3 4+5,$(n)+$(s)),+scope=one)+seed=$(s)))

# Seed 7 under heavy backpressure drew its abort point past the end of the
# second pass, which ran shorter than the first
STALE_RUNS  += +test=abort_stale+insts=4+at=fetch+seed=7+backpressure=0.8

# Software abort with the writes of one kind outstanding at a fixed B delay
# of 200 to 400 cycles by seed. On four instances the odd seeds abort one
# instance alone.
WRITES_AT    = store bin prim
WRITES_RUNS  = $(foreach a,$(WRITES_AT),$(foreach s,1 2 3 4 5 6,$(foreach n,1 4,+test=abort_writes+insts=$(n)+at=$(a)$(if \
               $(filter 4+1 4+3 4+5,$(n)+$(s)),+scope=one)+seed=$(s))))
STALE_TAG_RUNS = $(foreach s,1 2 3 4,+test=stale_tag+seed=$(s))

# A job start on instance 0 in cycle F, F + 1 or F + 2 (+at), F the first
# cycle in which STATUS of instance 1 reads BUSY low at the end of its remote
# abort, and then a late start of instance 1 under the same tag
RESTART_RUNS = $(foreach s,1 2,$(foreach a,0 1 2,+test=abort_restart+at=$(a)+seed=$(s)))

# Input errors between valid beats, full state tables, sequence numbers at
# the top of the range and across 2^31, reserve, instance count and
# out-of-memory aborts, the same checks against a remote abort placed to the
# cycle (+race=1), and the same job again after job done and after aborts
GAP_RUNS     = $(foreach n,1 2 4,+test=input_rules+insts=$(n)) +test=input_rules+insts=2+seed=2 \
               $(foreach c,256 300 512,+test=state_count+insts=2+count=$(c)) +test=state_count+insts=2+reserved=1 \
               +test=seq_top+insts=4 +test=seq_top+insts=2+seed=2 +test=seq_top+insts=4+at=sign \
               $(foreach s,1 2 3,+test=error_codes+insts=4+seed=$(s)) +test=error_codes+insts=2 \
               $(foreach n,2 4,+test=error_codes+insts=$(n)+race=1) \
               $(foreach s,1 2,+test=job_repeat+insts=2+seed=$(s)) +test=job_repeat+insts=4+seed=4

# Ten seeds of each instance count, in the default memory and shader modes,
# with a fixed read latency of 200, with 50% backpressure and with reverse
# returns
FULL_SEEDS  := 1 2 3 4 5 6 7 8 9 10
FULL_MODES  := +order=random +latency=200 +backpressure=0.5 +order=reverse
FULL_RANDOM := $(foreach m,$(FULL_MODES),$(foreach n,1 2 4,$(foreach s,$(FULL_SEEDS),$(RANDOM_BIG)+insts=$(n)$(m)+seed=$(s))))

# The scenes of review rows 4 and 5 again on seeds 2 and 3, and the HiZ pairs
# with a shader latency of 20 to 40 cycles on seeds 1 to 3
REVIEW_SCENES = hiz_less_greater untouched_stored
SCENE_SEEDS := $(foreach s,2 3,$(foreach c,$(REVIEW_SCENES),+test=scene+scene=dv/tests/cases/$(c).txt+seed=$(s))) \
               $(foreach s,1 2 3,+test=scene+scene=dv/tests/cases/hiz_less_greater.txt+shader_max=40+seed=$(s))

# Fetch priority on two heavy tiles, and on even tiles with the AR channel
# pacing the fetch, so that the ports show room for every primitive block
FETCH_RUNS  := $(foreach s,1 2 3,+test=fetch_order+seed=$(s) +test=fetch_order+shape=even+seed=$(s))

# store_fair with B responses so slow that a copy store waits well over
# 16,384 cycles for its turn. The progress checkers of qm_resolve count only
# the cycles in which the store port can take a burst, so they must hold. The
# run goes on past a checker failure, so that the job still ends and is
# checked against the model.
FAIR_SLOW   := +test=store_fair+target=64x64+bdelay=4000+max_cycles=20000000+error_limit=1000000000+limit=7200

# Seed 6 with four instances is run again with +hot=2. It was added when the
# scene of that seed, before the runs of shared vertices, listed at most 53
# references in tile (1, 1) per binner, which fit in one block
FULL_LIST   := $(FULL_RANDOM) \
               $(subst +hot=4,+hot=2,$(RANDOM_BIG))+insts=4+seed=6 \
               +test=random+insts=4+tris=1500+target=256x256+seed=5 \
               +test=read_depth+target=128x96 +test=read_depth+insts=4+tris=1500+target=256x256 \
               +test=read_depth+target=128x96+fetch_only=1 \
               $(foreach n,1 2 4,+test=partial+insts=$(n)) +test=partial_ended +test=partial_additive \
               +test=partial_marker+insts=2 +test=partial_marker+insts=4 +test=partial_sync+limit=7200 \
               +test=watertight+insts=1 +test=watertight+insts=4 \
               +test=watertight_blend+insts=2 +test=watertight_blend+insts=4 \
               +test=window +test=window_nomarker \
               +test=reset_mid+insts=2 $(SWEEP_RUNS) \
               $(foreach c,$(AXI_CLASSES),+test=axi_error+insts=4+class=$(c)) \
               +test=abort_full+insts=4 +test=slot_wait \
               +test=abort_start+insts=2+when=fetch +test=abort_start+insts=2+when=shown +test=abort_late \
               +test=abort_stop \
               +test=bad_tag +test=binner_rate +test=tile_gap+insts=1 \
               +test=regs +test=regs_capture +test=regs_capture+seed=2 +test=abort_fetch $(STALE_RUNS) \
               $(WRITES_RUNS) $(STALE_TAG_RUNS) $(RESTART_RUNS) $(GAP_RUNS) \
               $(FRAME_RUNS) $(BLEND_RUNS) $(COUNTER_RUNS) \
               $(foreach s,$(sort $(wildcard dv/tests/cases/*.txt)),+test=scene+scene=$(s)) $(SCENE_SEEDS) \
               $(foreach s,1 2 3,+test=store_fair+seed=$(s)) $(FAIR_SLOW) \
               +test=sparse+insts=1 +test=sparse+insts=4 \
               +test=partial_8k+limit=14400 +test=partial_8k+insts=1+limit=7200 \
               $(foreach n,1 4,$(foreach s,1 2 3,+test=late_pair+insts=$(n)+seed=$(s))) \
               $(FETCH_RUNS) \
               $(RESIZE_RUNS) $(MIX_RUNS)

# Error capture to the burst in every class but the re-miss reads, read
# errors on a later beat of their burst, counters read during the job
# against the port events three cycles before, and STATUS.PHASE read in
# every second cycle of a job with partial renders, IRQ_CLEAR in and after
# the cycle of an IRQ_STATUS set, and beats of the next frame offered
# behind TLAST
CAPTURE_RUNS  = $(foreach n,1 2 4,+test=error_capture+insts=$(n) +test=irq_clear+insts=$(n) +test=next_frame+insts=$(n))
TIMING_RUNS   = $(foreach n,1 2 4,+test=counter_timing+insts=$(n) +test=status_phase+insts=$(n))
FULL_LIST    += $(CAPTURE_RUNS) $(TIMING_RUNS)

# Catch-up after a stop on the least reserve of each side: the primitive
# case on one, two and four instances in the memory and shader modes of the
# random runs, the list case, and four instances that reach the watermark
# together on drawn seeds. The primitive case on one and four instances and
# the list case on one are also in top-quick.
RESERVE_QUICK = +test=reserve_catchup +test=reserve_catchup+insts=4 +test=reserve_catchup+side=list
RESERVE_RUNS  = $(foreach n,1 2 4,$(foreach m,$(FULL_MODES),+test=reserve_catchup+insts=$(n)$(m))) \
                $(foreach n,1 2 4,+test=reserve_catchup+side=list+insts=$(n)) \
                +test=reserve_catchup+side=list+backpressure=0.5 \
                $(foreach s,1 2 3 4 5 6,+test=reserve_catchup+random=1+seed=$(s) +test=reserve_catchup+side=list+random=1+seed=$(s))
QUICK_RUNS   += $(RESERVE_QUICK)
FULL_LIST    += $(RESERVE_RUNS)

# Stop, hold and catch-up bounds at the ports, single-tile strips and
# multi-tile slivers on small and large rooms above the watermarks, one and
# two instances. The short runs on small rooms are also in top-quick.
STOP_RUNS     = $(foreach s,single multi,$(foreach r,small large,$(foreach n,1 2,+test=stop_bound+shape=$(s)+room=$(r)+insts=$(n))))
STOP_QUICK    = $(filter %+room=small+insts=1 +test=stop_bound+shape=single+room=small+insts=2,$(STOP_RUNS))
QUICK_RUNS   += $(STOP_QUICK)
FULL_LIST    += $(STOP_RUNS)

# Job starts timed to F, the first cycle in which STATUS.BUSY of another
# instance reads low after job done or after an abort, or to the reset of
# another instance, each under a new tag and under the tag of the job before
PROBE_RUNS    = $(foreach c,done_abort done_late,$(foreach a,0 1 2,+test=start_probe+case=$(c)+at=$(a) \
                +test=start_probe+case=$(c)+at=$(a)+tag=same)) \
                $(foreach a,0 1,+test=start_probe+case=self_abort+at=$(a) +test=start_probe+case=self_abort+at=$(a)+tag=same) \
                $(foreach a,0 1 2,+test=start_probe+case=four_abort+at=$(a)) +test=start_probe+case=four_abort+at=0+tag=same \
                $(foreach a,-2 -1 0 1 2 3,+test=start_probe+case=reset_start+at=$(a))
QUICK_RUNS   += +test=start_probe+case=done_abort+at=0
FULL_LIST    += $(PROBE_RUNS)

# Tile stores against completion, with the first quad of some tiles held
# back so that later tiles complete first. The slow surfaces hold their
# quads longer, because their stores pace the tiles.
ORDER_QUICK   = +test=store_order+insts=1+format=rgba16f+stores=color +test=store_order+insts=4+format=rgba8+stores=color \
                +test=store_order+insts=1+format=rgba8+stores=copies
ORDER_RUNS    = $(foreach n,1 4,$(foreach f,rgba8 rgba16f,$(foreach k,color copies all,\
                +test=store_order+insts=$(n)+format=$(f)+stores=$(k)))) \
                +test=store_order+insts=4+format=rgba8+slow=samples+hold=120000 \
                +test=store_order+insts=4+format=rgba16f+slow=color+hold=40000 \
                +test=store_order+insts=1+format=rgba8+bdelay=360+hold=40000
QUICK_RUNS   += $(ORDER_QUICK)
FULL_LIST    += $(ORDER_RUNS)

# Reset during binning, then 200 cycles with no job before the next start.
# Ops left waiting in the list writer's banks at the reset must not reach the
# memory port, which the harness holds quiet from reset to the first write of
# DESC_LO. One run in top-quick, one and two instances on seeds 1 to 4 in
# top-full.
IDLE_RUNS     = $(foreach n,1 2,$(foreach s,1 2 3 4,+test=reset_sweep+insts=$(n)+at=bin+idle=200+seed=$(s)))
QUICK_RUNS   += +test=reset_sweep+insts=2+at=bin+idle=200
FULL_LIST    += $(IDLE_RUNS)

# Queue: the classes not yet run on the current RTL first, the short
# matrices ahead of the random modes, which go seed by seed so that every
# mode gets some seeds before the tier is stopped
FULL_FIRST  := $(FRAME_RUNS) $(COUNTER_RUNS) \
               $(foreach s,$(FULL_SEEDS),$(foreach n,1 2 4,$(foreach m,$(wordlist 2,4,$(FULL_MODES)),\
               $(RANDOM_BIG)+insts=$(n)$(m)+seed=$(s))))
FULL_RUNS   := $(FULL_FIRST) $(filter-out $(FULL_FIRST),$(FULL_LIST))

# Queue of top-quick: partial with four instances takes a fifth of the CPU
# time of the tier, so it starts first and never runs alone at the end
QUICK_FIRST := +test=partial+insts=4
QUICK_QUEUE  = $(filter $(QUICK_FIRST),$(QUICK_RUNS)) $(filter-out $(QUICK_FIRST),$(QUICK_RUNS))

.PHONY: top-build top-quick top-full top-full-table coverage-report cover-check

# -----------------------------------------------------------------------------
# Sideband width for the testbench, from the RTL include
# -----------------------------------------------------------------------------
# Written into each build folder and never committed. The rule fails when
# the include has no such localparam.
SB_DEFS     := rtl/include/qm_defs.vh

%/qm_sb_width.h: $(SB_DEFS)
	@mkdir -p $(@D)
	@sed -n 's/^localparam integer QM_SB_W *= *\([0-9][0-9]*\);.*/#define QM_SB_W \1/p' $(SB_DEFS) > $@; \
	  grep -q '^#define QM_SB_W [0-9]' $@ || { echo "FAILED: no QM_SB_W in $(SB_DEFS)"; rm -f $@; exit 1; }

# -----------------------------------------------------------------------------
# Verilated qm_top with the bound checkers
# -----------------------------------------------------------------------------
$(TOP_SIM): $(TOP_RTL) $(wildcard dv/sva/*.sv) $(TB_SRC) $(TB_HDR) $(TB_VLT) $(TOP_DIR)/qm_sb_width.h
	@test -f rtl/top/qm_top.v || { echo "FAILED: the top-level tests need rtl/top/qm_top.v"; exit 1; }
	@mkdir -p $(TOP_DIR)
	@echo "build $(TOP_SIM)"
	@verilator --cc --exe -j $(VL_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
	  -CFLAGS "-std=c++17 -ffp-contract=off -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw -I$(CURDIR)/$(TOP_DIR)" \
	  -Irtl/include $(TB_VLT) -f rtl/qm.f $(foreach f,$(TOP_LISTS),-f $(f)) \
	  $(SVA_LIB) $(SVA_UNIT) $(SVA_BIND) \
	  $(TB_SRC) --top-module qm_top -Mdir $(TOP_DIR) -o sim \
	  > $(TOP_DIR)/build.log 2>&1 || { tail -30 $(TOP_DIR)/build.log; exit 1; }
	@$(call pgo_build,$(TOP_DIR),$(TOP_OPT))

# -----------------------------------------------------------------------------
# Coverage build: the same with line and branch points
# -----------------------------------------------------------------------------
COV_DIR     := build/cov
COV_SIM     := $(COV_DIR)/top/sim
COV_LISTS    = rtl/qm.f $(TOP_LISTS)
COV_EXCLUDE := dv/cov/exclusions.txt

# The cold code holds one call per coverage point, and at -O1 the compiler
# spends most of an hour on it, so it is built at -O0
COV_OPT     := OPT_GLOBAL="$(O1)" OPT_SLOW=-O0

$(COV_SIM): $(TOP_RTL) $(wildcard dv/sva/*.sv) $(TB_SRC) $(TB_HDR) $(TB_VLT) $(COV_DIR)/top/qm_sb_width.h
	@test -f rtl/top/qm_top.v || { echo "FAILED: the coverage build needs rtl/top/qm_top.v"; exit 1; }
	@mkdir -p $(COV_DIR)/top
	@echo "build $(COV_SIM)"
	@verilator --cc --exe -j $(VL_JOBS) --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style -O2 \
	  -CFLAGS "-std=c++17 -ffp-contract=off -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw -I$(CURDIR)/$(COV_DIR)/top" \
	  -Irtl/include $(TB_VLT) -f rtl/qm.f $(foreach f,$(TOP_LISTS),-f $(f)) \
	  $(SVA_LIB) $(SVA_UNIT) $(SVA_BIND) \
	  $(TB_SRC) --top-module qm_top -Mdir $(COV_DIR)/top -o sim \
	  > $(COV_DIR)/top/build.log 2>&1 || { tail -30 $(COV_DIR)/top/build.log; exit 1; }
	@$(call pgo_build,$(COV_DIR)/top,$(COV_OPT))

# -----------------------------------------------------------------------------
# Tiers: top-quick in CI, top-full outside it
# -----------------------------------------------------------------------------
# With COVERAGE=1 top-quick runs on the coverage build, which also holds the
# checkers, and each run writes its counts into build/cov/data/top
COVERAGE    ?= 0
ifeq ($(COVERAGE),1)
QUICK_SIM   := $(COV_SIM)
QUICK_DIR   := $(COV_DIR)/quick_s$(SEED)
QUICK_ENV   := QM_COVERAGE_DIR=$(CURDIR)/$(COV_DIR)/data/top
else
QUICK_SIM   := $(TOP_SIM)
QUICK_DIR   := $(TOP_DIR)/quick_s$(SEED)
QUICK_ENV   :=
endif

top-build: $(QUICK_SIM)

top-quick: $(QUICK_SIM)
	@$(if $(QUICK_ENV),rm -rf $(COV_DIR)/data/top; mkdir -p $(COV_DIR)/data/top)
	@$(QUICK_ENV) dv/tb/run_top $(QUICK_SIM) $(QUICK_DIR) $(SEED) $(TOP_JOBS) $(TOP_TIMEOUT) $(QUICK_QUEUE)

# top-full records every result in FULL_RESULTS under the hash of the
# simulator's sources (and of the scene file), and skips the runs that passed
# on the same hash, so a stopped tier goes on where it was
FULL_RESULTS := $(TOP_DIR)/full_results.tsv
FULL_SOURCES  = $(sort $(TOP_RTL) $(wildcard dv/sva/*.sv) $(TB_SRC) $(TB_HDR) $(TB_VLT))
FULL_HASH     = $(shell sha1sum $(FULL_SOURCES) | sha1sum | cut -c1-12)
FULL_COMMIT   = $(shell git log -1 --format=%h -- $(FULL_SOURCES))$(shell git status --porcelain -- $(FULL_SOURCES) | grep -q . && echo +)

top-full: $(TOP_SIM)
	@QM_RESULTS=$(FULL_RESULTS) QM_HASH=$(FULL_HASH) QM_COMMIT=$(FULL_COMMIT) \
	  dv/tb/run_top $(TOP_SIM) $(TOP_DIR)/full_s$(SEED)/$(FULL_HASH) $(SEED) $(TOP_JOBS) $(TOP_TIMEOUT) $(FULL_RUNS)

top-full-table:
	@python3 dv/tb/full_table.py $(FULL_RESULTS) $(FULL_HASH) $(SEED) dv/known_failures.txt \
	  $(TOP_DIR)/full_s$(SEED)/$(FULL_HASH) $(FULL_RUNS)

# -----------------------------------------------------------------------------
# Coverage check on the counts and logs of the CI runs
# -----------------------------------------------------------------------------
# Line, branch and toggle figures per module of the file lists, then the
# cover points of the verification plan in the top-quick logs
coverage-report:
	@files=$$(find $(COV_DIR)/data -name '*.dat' 2>/dev/null | sort); \
	test -n "$$files" || { echo "FAILED: no coverage files in $(COV_DIR)/data"; exit 1; }; \
	test -n "$$(find $(COV_DIR)/data/top -name '*.dat' 2>/dev/null)" || { echo "FAILED: no top-level coverage file"; exit 1; }; \
	rm -rf $(COV_DIR)/annotated; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$files || exit 1; \
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-all --annotate-min 1 \
	  $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 || { cat $(COV_DIR)/annotate.log; exit 1; }; \
	echo "annotated sources in $(COV_DIR)/annotated, points never reached marked with %"; \
	python3 dv/cov/cov_report.py $(COV_DIR)/merged.dat $(COV_EXCLUDE) $(COV_DIR)/uncovered.txt $(COV_LISTS) \
	  > $(COV_DIR)/report.txt; status=$$?; \
	grep -v '^FAILED: .* has no coverage point' $(COV_DIR)/report.txt | grep -E '^(overall|[0-9]+ points|no cover|FAILED|TARGET|modules below|PASSED)'; \
	grep '^FAILED: .* has no coverage point' $(COV_DIR)/report.txt; \
	echo "report per module in $(COV_DIR)/report.txt"; \
	exit $$status

cover-check:
	@python3 dv/cov/cover_check.py $(COV_DIR)/quick_s$(SEED) build/unit/model.result dv/known_failures.txt \
	  --seed $(SEED) | tee $(COV_DIR)/cover.txt; \
	exit $${PIPESTATUS[0]}

print-%:
	@echo $($*)
