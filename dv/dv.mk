# Top-level testbench: builds, test list and performance runs
#
# Included by the top Makefile, or run alone from the repository root with
# make -f dv/dv.mk dv-test. DV_SIM=team runs the team simulator, through the
# functions of tools/tools.mk, and DV_SIM=verilator runs Verilator builds.

ifndef team_sim
-include tools/tools.mk
endif

DV_SIM          ?= team
DV_BUILD        ?= $(or $(BUILD_DIR),build)/dv
DV_COMPILE_JOBS ?= 2
DV_RUN_JOBS     ?= 4
DV_COH_RUN_JOBS ?= $(DV_RUN_JOBS)
VERILATOR       ?= verilator
MIN8_SF_ENTRIES ?= 16384
COHERENT_SF_ENTRIES ?= 131072
MAX32_FABRIC ?= 1
MAX32_SF_ENTRIES ?= 524288

DV_BUILDS ?= coherent min8 pooling max32 max32f16 ms16
# Builds that only serve the CI subsets, which make dv-test-full leaves out
DV_SUBSET_BUILDS := max32f16
DV_PARAMS_coherent := -GNUM_PORTS=16 -GVCS_PER_CLASS=2 -GFLIT_W=512 -GFABRIC=0 \
                      -GSF_ENTRIES=$(COHERENT_SF_ENTRIES) -GNUM_AGENTS=16
DV_PARAMS_min8 := -GNUM_PORTS=8 -GVCS_PER_CLASS=1 -GFLIT_W=256 -GFABRIC=0 \
                  -GSF_ENTRIES=$(MIN8_SF_ENTRIES) -GNUM_AGENTS=4
DV_PARAMS_max32 := -GNUM_PORTS=32 -GVCS_PER_CLASS=4 -GFLIT_W=512 -GFABRIC=$(MAX32_FABRIC) \
                   -GSF_ENTRIES=$(MAX32_SF_ENTRIES) -GNUM_AGENTS=32

# The 32-port corner with the smallest filter, for the CI runs that do not
# test the filter. The 512K-entry filter sweeps its arrays for about 4,100
# cycles after every reset, and the testbench waits for that sweep, which at
# 32 ports costs about 150 CPU seconds a run. At 16K entries the sweep takes
# 128 cycles. It takes the test list's lines of max32.
DV_PARAMS_max32f16 := -GNUM_PORTS=32 -GVCS_PER_CLASS=4 -GFLIT_W=512 -GFABRIC=$(MAX32_FABRIC) \
                      -GSF_ENTRIES=16384 -GNUM_AGENTS=32
DV_LIST_max32f16 := max32

# The builds with a filter, which also run the coherent tests
DV_COH_BUILDS := coherent min8 max32
DV_COH_TESTS := ^(coh_|perf_filter_)

# Multistage fabric: the pooling build, and 16 ports with one VC per class
DV_PARAMS_pooling := -GNUM_PORTS=32 -GVCS_PER_CLASS=2 -GFLIT_W=256 -GFABRIC=1 \
                     -GSF_ENTRIES=0 -GNUM_AGENTS=4
DV_PARAMS_ms16 := -GNUM_PORTS=16 -GVCS_PER_CLASS=1 -GFLIT_W=512 -GFABRIC=1 \
                  -GSF_ENTRIES=0 -GNUM_AGENTS=4

# Source files of a file list and the lists that it takes in with -f
list_files = $(shell awk 'function expand(list, line, word) { \
  while ((getline line < list) > 0) { \
    if (line ~ /^-f /) { split(line, word, " "); print word[2]; expand(word[2]) } \
    else if (line !~ /^[-+]/ && line != "") print line } \
  close(list) } BEGIN { expand(ARGV[1]) }' $(1))

DV_SOURCES := $(call list_files,dv/tb.f) \
              $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.c dv/tests/*.svh) \
              include/csw_regs.h dv/tb.f

# Compiler cache, used where one is installed
DV_OBJCACHE ?= $(shell command -v ccache 2>/dev/null)

# Random initial state, assertions on, timing for the testbench delays. The
# switch flattens into very large functions, so they are split for the C++
# compiler. The coverage builds share these flags but set their own
# optimization.
DV_VFLAGS_BASE := --binary --timing --assert --x-initial unique --x-assign unique \
                  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --top-module csw_tb \
                  --output-groups 0 --output-split 20000 --output-split-cfuncs 1000 \
                  -CFLAGS "-I$(abspath include)" \
                  $(if $(DV_OBJCACHE),-MAKEFLAGS OBJCACHE=$(DV_OBJCACHE))
DV_VFLAGS := $(DV_VFLAGS_BASE) -CFLAGS -O1

# Command of one run, per simulator, build (1) and start state (2). The run
# scripts put the test name and seed in place of @TEST@ and @SEED@.
dv_run_verilator = $(DV_BUILD)/$(1)/csw_tb +test=@TEST@ +seed=@SEED@ +build=$(1) +verilator+seed+@SEED@ \
  +verilator+rand+reset+$(if $(filter random,$(2)),2,0)
dv_run_team = $(call team_sim,dv/tb.f,csw_tb,+test=@TEST@ +seed=@SEED@ +build=$(1) dv/tb/csw_regs_dpi.c,@SEED@,\
  $(DV_PARAMS_$(1)) -I include $(if $(filter random,$(2)),$(call team_sim_random_start,@START@,csw_top)))
DV_RUN_ENV = $(foreach b,$(sort $(DV_BUILDS) $(DV_COH_BUILDS)),$(foreach s,random plain,\
  DV_RUN_$(b)_$(s)='$(strip $(call dv_run_$(DV_SIM),$(b),$(s)))'))

# In the team simulator the runs of one build and start kind share one
# build, which is about two thirds of a short run's CPU time. Their random
# start state is therefore one state per build, drawn from DV_START_SEED,
# and a run is repeated alone by make top-test with START_SEED set to it.
DV_START_SEED ?= 1
dv_batch_team = $(call team_sim_batch,dv/tb.f,csw_tb,@ROWS@,@OUT@,@JOBS@,@LIMIT@,\
  $(DV_PARAMS_$(1)) -I include dv/tb/csw_regs_dpi.c \
  $(if $(filter random,$(2)),$(call team_sim_random_start,$(DV_START_SEED),csw_top)))
DV_BATCH_ENV = $(if $(filter team,$(DV_SIM)),DV_START_SEED=$(DV_START_SEED) \
  $(foreach b,$(sort $(DV_BUILDS) $(DV_COH_BUILDS)),$(foreach s,random plain,\
  DV_BATCH_$(b)_$(s)='$(strip $(call dv_batch_team,$(b),$(s)))')))
DV_RUN_DEPS = $(if $(filter verilator,$(DV_SIM)),dv-build)

.PHONY: dv-build dv-test dv-coh dv-perf

dv-build: $(foreach b,$(DV_BUILDS),$(DV_BUILD)/$(b)/csw_tb)

# Verilator runs its own make with DV_COMPILE_JOBS, outside any parent
# jobserver
$(DV_BUILD)/%/csw_tb: $(DV_SOURCES)
	@mkdir -p $(DV_BUILD)/$*
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(DV_VFLAGS) -j $(DV_COMPILE_JOBS) $(DV_PARAMS_$*) \
	  -f dv/tb.f dv/tb/csw_regs_dpi.c -Mdir $(DV_BUILD)/$* -o csw_tb \
	  > $(DV_BUILD)/$*/build.log 2>&1 || { tail -30 $(DV_BUILD)/$*/build.log; exit 1; }

# The whole list in every build is past the two-core CI budget, so CI runs
# a subset outside MIN8, whose whole list runs in the Verilator build of the
# coverage part. A test leaves a build's subset when its logic is per port or
# per unit and the MIN8 run and another build's subset already reach it. A
# test stays where it depends on the build's own sizes (port count, VCs,
# flit width, filter size, fabric), measures a target there, or drives a
# corner case of the requirements. The fabric's own tests run in the 16-port
# multistage build, which costs about a third of a 32-port run. The 32-port
# corner's tests outside the filter run with a 16K-entry filter (max32f16),
# and its 512K-entry build runs coh_flows. The corner is the only build with
# four VCs per class, so it keeps the two tests that depend on the VC count
# (flit contiguity per VC and the per-VC reserve of the input buffer), and
# its reset, ordering and fence tests run in ms16 at about a third of the
# cost. doc/flow.rst lists what each
# subset leaves out, and make dv-test-full runs every test in every build.
DV_CI_TESTS_coherent := reg_access random_heavy reset_mid perf_latency perf_throughput \
                        order_random order_partial_wait order_partial_header protected_pool \
                        coh_flows coh_random coh_capacity coh_bi_reqfull coh_zero_credit \
                        coh_snoop_stall coh_late_answer_alias coh_late_snoop_newer_read \
                        reset_between_edges link_drop_between_edges perf_filter_rate \
                        perf_filter_rate_onesub class_weights_aged
DV_CI_TESTS_pooling := random_heavy perf_latency perf_throughput perf_fenced
DV_CI_TESTS_max32f16 := multiflit protected_pool
DV_CI_TESTS_max32 := coh_flows
DV_CI_TESTS_ms16 := multiflit credit_relink reset_mid link_reset order_pin order_full \
                    fab_fence_regs fab_fence_each fab_fence_stuck fab_all_pairs \
                    fab_blocked_home fab_blocked_deep protected_pool fab_fence_cycle \
                    fab_aged_wait voq_stream fab_input_fanout fab_reset_midflow \
                    fab_timeout_grant route_reset egr_class_weights fab_aged_class \
                    fab_hold_request fab_class_weights
# The 32-port builds, whose runs take up to 6.4 GB each. DV_BIG_JOBS caps
# their runs at a time, and where DV_BIG_LOCK names a lock file, the parts
# that share it run one such batch at a time (make test).
DV_BIG_BUILDS := pooling max32 max32f16
DV_BIG_JOBS ?=
DV_BIG_LOCK ?=
DV_BIG_ENV = DV_BIG_BUILDS='$(DV_BIG_BUILDS)' DV_BIG_JOBS='$(DV_BIG_JOBS)' DV_BIG_LOCK='$(DV_BIG_LOCK)'
DV_SUBSET_ENV = $(foreach b,$(sort $(DV_BUILDS) $(DV_COH_BUILDS)),$(if $(DV_CI_TESTS_$(b)),DV_SUBSET_$(b)='$(strip $(DV_CI_TESTS_$(b)))'))
DV_LIST_ENV = $(foreach b,$(sort $(DV_BUILDS) $(DV_COH_BUILDS)),$(if $(DV_LIST_$(b)),DV_LIST_$(b)=$(DV_LIST_$(b))))

.PHONY: dv-test-full

# Test list on fixed seeds in every build, with the CI subsets, leaving the
# coherent tests to dv-coh
dv-test: $(DV_RUN_DEPS)
	@$(DV_RUN_ENV) $(DV_BATCH_ENV) $(DV_SUBSET_ENV) $(DV_LIST_ENV) $(DV_BIG_ENV) DV_TEST_SKIP='$(DV_COH_TESTS)' bash dv/run_tests.sh $(DV_BUILD)/$(DV_SIM) $(DV_RUN_JOBS) $(DV_BUILDS)

# Every test of the list in every build
dv-test-full: $(DV_RUN_DEPS)
	@$(DV_RUN_ENV) $(DV_BATCH_ENV) $(DV_BIG_ENV) bash dv/run_tests.sh $(DV_BUILD)/$(DV_SIM)-full $(DV_RUN_JOBS) \
	  $(filter-out $(DV_SUBSET_BUILDS),$(DV_BUILDS))

# Coherent tests and the filter rate in the builds with a filter
dv-coh: $(DV_RUN_DEPS)
	@$(DV_RUN_ENV) $(DV_BATCH_ENV) $(DV_SUBSET_ENV) $(DV_LIST_ENV) $(DV_BIG_ENV) DV_TEST_MATCH='$(DV_COH_TESTS)' bash dv/run_tests.sh $(DV_BUILD)/$(DV_SIM)-coh \
	  $(DV_COH_RUN_JOBS) $(DV_COH_BUILDS)

# Zero-load latency and saturation throughput against the requirements,
# single-flit saturation throughput in the coherent build for information,
# and the caching-read latency and filter rate in the coherent build with its
# filter. The 32-port corner has no figure of its own.
DV_PERF_BUILDS ?= $(filter-out max32 $(DV_SUBSET_BUILDS),$(DV_BUILDS))
dv-perf: $(DV_RUN_DEPS)
	@$(DV_RUN_ENV) bash dv/run_perf.sh $(DV_BUILD)/$(DV_SIM) $(DV_PERF_BUILDS)

# Tests over a range of seeds, outside CI, with the pass and fail counts and
# the failing seeds per test and build, for example
# make dv-seeds TESTS="link_reset order_random" BUILDS="min8 coherent"
# SEED_FIRST=1000 SEED_COUNT=100. In the team simulator each build's
# testbench is built once for all its runs, so they share one random start
# state, drawn from SEED_FIRST, and a failing seed is run again alone by make
# top-test, from its own start. With DV_SIM=verilator each run draws its own
# start state from its seed, as in dv-test.
TESTS ?= link_reset
BUILDS ?= min8
SEED_FIRST ?= 1000
SEED_COUNT ?= 100
DV_SEEDS_JOBS ?= 3
DV_SEEDS_TIMEOUT ?= 1800
dv_seeds_batch = $(call team_sim_batch,dv/tb.f,csw_tb,@ROWS@,@OUT@,$(DV_SEEDS_JOBS),$(DV_SEEDS_TIMEOUT),\
  $(DV_PARAMS_$(1)) -I include dv/tb/csw_regs_dpi.c $(call team_sim_random_start,$(SEED_FIRST),csw_top))
dv_seeds_env_team = DV_SEEDS_$(1)='$(strip $(call dv_seeds_batch,$(1)))'
dv_seeds_env_verilator = DV_SEEDS_RUN_$(1)='$(strip $(call dv_run_verilator,$(1),random))'
.PHONY: dv-seeds
dv-seeds: $(if $(filter verilator,$(DV_SIM)),$(foreach b,$(BUILDS),$(DV_BUILD)/$(b)/csw_tb))
	@$(foreach b,$(BUILDS),$(call dv_seeds_env_$(DV_SIM),$(b))) \
	  DV_SEEDS_JOBS=$(DV_SEEDS_JOBS) DV_SEEDS_TIMEOUT=$(DV_SEEDS_TIMEOUT) \
	  bash dv/run_seeds.sh $(DV_BUILD)/seeds$(if $(filter verilator,$(DV_SIM)),-verilator) \
	  '$(TESTS)' $(SEED_FIRST) $(SEED_COUNT) $(BUILDS)

# One test in the Verilator build of the smallest corner, which keeps the
# testbench building in Verilator for the coverage runs
DV_SMOKE_BUILD ?= min8
.PHONY: dv-verilator-smoke
dv-verilator-smoke: $(DV_BUILD)/$(DV_SMOKE_BUILD)/csw_tb
	@log=$(DV_BUILD)/$(DV_SMOKE_BUILD)/smoke.log; \
	if $(subst @SEED@,11,$(subst @TEST@,smoke,$(call dv_run_verilator,$(DV_SMOKE_BUILD),random))) \
	    > $$log 2>&1 && grep -q '^TEST_RESULT PASS smoke ' $$log; then \
	  echo "PASS smoke $(DV_SMOKE_BUILD) in Verilator"; \
	  echo "dv-verilator: 1 passed, 0 failed"; \
	else \
	  tail -20 $$log; \
	  echo "FAIL smoke $(DV_SMOKE_BUILD) in Verilator (log in $$log)"; \
	  echo "dv-verilator: 0 passed, 1 failed"; exit 1; \
	fi
