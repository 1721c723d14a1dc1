# Line, branch and cover-point coverage of the RTL from Verilator runs of the
# top-level testbench
#
# Included by the top Makefile after dv/dv.mk, whose builds, Verilator flags
# and run script it shares.

COV_BUILD ?= $(or $(BUILD_DIR),build)/cov
RTL_F ?= rtl/csw.f
COV_WAIVERS := dv/cov/waivers.vlt
COV_POINTS := dv/cov/csw_cov_points.sv
COV_TARGET := 90
COV_RUN_JOBS ?= 2
VERILATOR_COVERAGE ?= verilator_coverage
COV_FLAGS := --coverage-line --coverage-user $(COV_WAIVERS)

# The 8-port build with its filter reaches the crossbar, the slices, the
# ordering and error units and the registers. It takes its parameters from
# dv/dv.mk. The 16-port multistage build, which alone reaches the fabric's
# first stage and wiring, is about 40 CPU minutes of C++ with coverage, so it
# joins only with COV_FABRIC=1. The fabric element comes from its unit
# testbench, which builds in about a minute.
COV_FABRIC ?= 0
COV_BUILDS := min8f $(if $(filter 1,$(COV_FABRIC)),ms16)
COV_UNIT_FLAGS := --binary --timing --assert --timescale 1ns/1ps --unroll-count 1 \
                  -Wno-fatal -Wno-SYNCASYNCNET -Wno-WIDTH -Wno-UNUSED \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_UNIT_PARAMS := -GVCS_PER_CLASS=2 -GFLIT_W=256
COV_UNIT_TESTS := random:71 stall:72 priority:73 latency:74 fair:75 reset:76

# Tests per build, chosen for the lines they reach within the CPU budget
COV_TESTS_min8f := smoke reg_access multiflit random_heavy credit_relink route_update \
                   err_unroutable err_poison err_timeout err_no_credit err_overflow \
                   err_capture err_malformed reset_mid link_reset order_full order_timeout \
                   order_link_cut coh_random coh_capacity coh_bi_reqfull coh_zero_credit \
                   coh_timeout coh_reset coh_ecc coh_regs coh_pipe_pending_overflow
COV_TESTS_ms16 := smoke fab_fence_regs fab_fence_each fab_fence_stuck fab_all_pairs

# Cover points that every coverage run must hit
COV_REQUIRED := CapacityEvictionOwnSharer RouteWriteHitsPinnedDomain FenceMiddleWithFlits \
                BackInvalidateWithRequestsFull SnoopCopyWaitsOnZeroCredit

cov_run = $(COV_BUILD)/$(1)/csw_tb +test=@TEST@ +seed=@SEED@ +build=$(1) +verilator+seed+@SEED@ \
  +verilator+rand+reset+$(if $(filter random,$(2)),2,0) \
  +verilator+coverage+file+$(COV_BUILD)/$(1)/@TEST@.dat
COV_RUN_ENV = $(foreach b,$(COV_BUILDS),$(foreach s,random plain,DV_RUN_$(b)_$(s)='$(call cov_run,$(b),$(s))') \
  DV_SUBSET_$(b)='$(COV_TESTS_$(b))')

.PHONY: coverage coverage-build

coverage-build: $(foreach b,$(COV_BUILDS),$(COV_BUILD)/$(b)/csw_tb) $(COV_BUILD)/fab/Vtb

$(COV_BUILD)/fab/Vtb: $(shell grep -v '^+' dv/unit/fab/fab.f) $(COV_WAIVERS)
	@mkdir -p $(COV_BUILD)/fab
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(COV_UNIT_FLAGS) $(COV_FLAGS) -j $(DV_COMPILE_JOBS) \
	  --top-module csw_fab_elem_tb $(COV_UNIT_PARAMS) -f dv/unit/fab/fab.f -Mdir $(COV_BUILD)/fab -o Vtb \
	  > $(COV_BUILD)/fab/build.log 2>&1 || { tail -30 $(COV_BUILD)/fab/build.log; exit 1; }

$(COV_BUILD)/%/csw_tb: $(DV_SOURCES) $(COV_WAIVERS) $(COV_POINTS)
	@mkdir -p $(COV_BUILD)/$*
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(DV_VFLAGS) $(COV_FLAGS) -j $(DV_COMPILE_JOBS) \
	  $(DV_PARAMS_$*) -f dv/tb.f $(COV_POINTS) dv/tb/csw_regs_dpi.c -Mdir $(COV_BUILD)/$* -o csw_tb \
	  > $(COV_BUILD)/$*/build.log 2>&1 || { tail -30 $(COV_BUILD)/$*/build.log; exit 1; }

# Runs the tests, merges the data of the runs that passed and reports the
# figures. A test that fails, like a missed figure, fails the target.
coverage: coverage-build
	@rm -f $(COV_BUILD)/*/*.dat $(COV_BUILD)/merged.dat
	@status=0; \
	$(COV_RUN_ENV) bash dv/run_tests.sh $(COV_BUILD) $(COV_RUN_JOBS) $(COV_BUILDS) || status=1; \
	dats=""; \
	for run in $(COV_UNIT_TESTS); do \
	  test=fab2_$${run%:*}; log=$(COV_BUILD)/fab/$$test.log; \
	  $(COV_BUILD)/fab/Vtb +test=$$test +seed=$${run#*:} \
	    +verilator+coverage+file+$(COV_BUILD)/fab/$$test.dat > $$log 2>&1; \
	  if grep -q "^TEST PASSED $$test$$" $$log && [ -s $(COV_BUILD)/fab/$$test.dat ]; then \
	    echo "PASS $$test (fabric element unit testbench)"; dats="$$dats $(COV_BUILD)/fab/$$test.dat"; \
	  else \
	    echo "FAIL $$test (fabric element unit testbench, log in $$log)"; status=1; \
	  fi; \
	done; \
	for log in $(COV_BUILD)/runs/*.log; do \
	  run=$$(basename $$log .log); build=$${run%%.*}; test=$${run#*.}; \
	  if grep -q "^TEST_RESULT PASS $$test " $$log && [ -s $(COV_BUILD)/$$build/$$test.dat ]; then \
	    dats="$$dats $(COV_BUILD)/$$build/$$test.dat"; \
	  fi; \
	done; \
	if [ -z "$$dats" ]; then echo "FAIL no coverage data from any run"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$dats > /dev/null || status=1; \
	bash dv/cov/report.sh $(COV_BUILD)/merged.dat $(RTL_F) $(COV_WAIVERS) $(COV_TARGET) \
	  $(COV_REQUIRED) | tee $(COV_BUILD)/report.txt || status=1; \
	echo "annotated sources: $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotate $(COV_BUILD)/merged.dat"; \
	exit $$status
