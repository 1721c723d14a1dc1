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
# In the min8 build the code that runs every cycle is built with -Og and the
# rest without optimization. Without any, the build took about half the CPU
# time, but each of its runs about four times as much. With -Og the build
# took about a third less CPU time than with -O1. The unit builds, which run
# a few tests each, are built without optimization.
# Every C++ file of this build loads a precompiled header of about 9 MB,
# so the files are made three times larger than in the simulation builds.
COV_TOP_FLAGS := --output-split 60000 -CFLAGS -fno-tree-dse \
                 -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# The 8-port build with its filter reaches the crossbar, the slices, the
# ordering and error units and the registers. Its filter is set here, so the
# slices are measured whatever MIN8_SF_ENTRIES says. The 16-port multistage
# build is about 390 MB of C++ with coverage against about 140 MB for min8,
# so it joins only with COV_FABRIC=1; the fabric testbench below reaches the
# multistage fabric's files without it.
COV_FABRIC ?= 0
COV_BUILDS := min8 $(if $(filter 1,$(COV_FABRIC)),ms16)
COV_PARAMS_min8 := -GNUM_PORTS=8 -GVCS_PER_CLASS=1 -GFLIT_W=256 -GFABRIC=0 -GSF_ENTRIES=16384 \
                   -GNUM_AGENTS=4
COV_PARAMS_ms16 := $(DV_PARAMS_ms16)

# Every test of the list that runs in MIN8
COV_TESTS_min8 := $(shell awk '!/^\#/ && NF >= 3 && (NF == 3 || / min8( |$$)/) { print $$1 }' \
                    dv/tests/test_list.txt)
COV_TESTS_ms16 := smoke fab_fence_regs fab_fence_each fab_fence_stuck fab_all_pairs

# Unit testbenches that reach what the top-level runs miss cheaply: the
# fabric element, the whole multistage fabric at 16 ports, which measures
# its first stage and wiring and the fence cover point without the 16-port
# build of the switch, and the slice core's corner cases that its own
# testbench forces. Each build is named, then its top, file list and
# parameters, and its tests as name:seed, as in dv/unit/run_unit.sh.
COV_UNITS := fab2 fab16 sf8
COV_UNIT_fab2 := csw_fab_elem_tb dv/unit/fab/fab.f -GVCS_PER_CLASS=2 -GFLIT_W=256
COV_UNIT_TESTS_fab2 := random:71 stall:72 priority:73 latency:74 fair:75 reset:76
COV_UNIT_fab16 := csw_fab_tb dv/unit/fab/fabric.f -GNUM_PORTS=16 -GVCS_PER_CLASS=1 -GFLIT_W=256
COV_UNIT_TESTS_fab16 := random:301 pairs:302 fence:303 hold:304
COV_UNIT_sf8 := csw_sf_tb dv/unit/sf/sf.f -GSLICE=2 -GFLIT_W=256 -GSF_ENTRIES=16384 -GNUM_AGENTS=4
COV_UNIT_TESTS_sf8 := sweep:221 lookup:222 capacity:223 pending:224 count:225 evict:226 bcast:227 \
                      ecc:228 timeout:229 rate:230 pending_full:231 pipe:232 random:233
COV_UNIT_RUNS := $(foreach u,$(COV_UNITS),$(addprefix $(u):,$(COV_UNIT_TESTS_$(u))))
# Their names in dv/unit/run_unit.sh, which make test leaves out of unit-test
COV_UNIT_LABELS := $(foreach u,$(COV_UNITS),$(foreach t,$(COV_UNIT_TESTS_$(u)),$(u)_$(firstword $(subst :, ,$(t)))))
COV_UNIT_FLAGS := --binary --timing --assert --timescale 1ns/1ps --unroll-count 1 \
                  -Wno-fatal -Wno-SYNCASYNCNET -Wno-WIDTH -Wno-UNUSED \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Cover points that every coverage run must hit. The fabric testbench
# fences a middle element with flits inside.
COV_REQUIRED := CapacityEvictionOwnSharer RouteWriteHitsPinnedDomain \
                BackInvalidateWithRequestsFull SnoopCopyWaitsOnZeroCredit \
                FenceMiddleWithFlits
COV_ELSEWHERE :=

cov_run = $(COV_BUILD)/$(1)/csw_tb +test=@TEST@ +seed=@SEED@ +build=$(1) +verilator+seed+@SEED@ \
  +verilator+rand+reset+$(if $(filter random,$(2)),2,0) \
  +verilator+coverage+file+$(COV_BUILD)/$(1)/@LABEL@.dat
COV_RUN_ENV = $(foreach b,$(COV_BUILDS),$(foreach s,random plain,DV_RUN_$(b)_$(s)='$(call cov_run,$(b),$(s))') \
  DV_SUBSET_$(b)='$(COV_TESTS_$(b))')

.PHONY: coverage coverage-build

coverage-build: $(foreach b,$(COV_BUILDS),$(COV_BUILD)/$(b)/csw_tb) \
                $(foreach u,$(COV_UNITS),$(COV_BUILD)/$(u)/Vtb)

define cov_unit_rule
$(COV_BUILD)/$(1)/Vtb: $(call list_files,$(word 2,$(COV_UNIT_$(1)))) $(word 2,$(COV_UNIT_$(1))) \
                       $(COV_WAIVERS) $(COV_POINTS)
	@mkdir -p $(COV_BUILD)/$(1)
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(COV_UNIT_FLAGS) $(COV_FLAGS) -j $(DV_COMPILE_JOBS) \
	  --top-module $(word 1,$(COV_UNIT_$(1))) $(wordlist 3,99,$(COV_UNIT_$(1))) \
	  -f $(word 2,$(COV_UNIT_$(1))) $(COV_POINTS) -Mdir $(COV_BUILD)/$(1) -o Vtb \
	  > $(COV_BUILD)/$(1)/build.log 2>&1 || { tail -30 $(COV_BUILD)/$(1)/build.log; exit 1; }
endef
$(foreach u,$(COV_UNITS),$(eval $(call cov_unit_rule,$(u))))

$(COV_BUILD)/%/csw_tb: $(DV_SOURCES) $(COV_WAIVERS) $(COV_POINTS)
	@mkdir -p $(COV_BUILD)/$*
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(VERILATOR) $(DV_VFLAGS_BASE) $(COV_FLAGS) $(COV_TOP_FLAGS) \
	  -j $(DV_COMPILE_JOBS) $(COV_PARAMS_$*) -f dv/tb.f $(COV_POINTS) dv/tb/csw_regs_dpi.c -Mdir $(COV_BUILD)/$* -o csw_tb \
	  > $(COV_BUILD)/$*/build.log 2>&1 || { tail -30 $(COV_BUILD)/$*/build.log; exit 1; }

# Runs the tests, merges the data of the runs that passed and reports the
# figures. A test that fails, like a missed figure, fails the target.
# The four builds run side by side, because the MIN8 build spends several
# minutes in Verilator on one core. The unit testbench runs go beside the
# top-level runs, as many at a time.
coverage:
	@$(MAKE) -j4 coverage-build
	@rm -f $(COV_BUILD)/*/*.dat $(COV_BUILD)/*/*.cpu $(COV_BUILD)/merged.dat
	@status=0; \
	printf '%s\n' $(COV_UNIT_RUNS) | xargs -P $(COV_RUN_JOBS) -L 1 bash -c 'run=$$1; \
	  unit=$${run%%:*}; rest=$${run#*:}; test=$${unit}_$${rest%:*}; \
	  TIMEFORMAT="%U %S"; { time $(COV_BUILD)/$$unit/Vtb +test=$$test +seed=$${rest#*:} \
	    +verilator+coverage+file+$(COV_BUILD)/$$unit/$$test.dat > $(COV_BUILD)/$$unit/$$test.log 2>&1; } \
	    2> $(COV_BUILD)/$$unit/$$test.cpu' _ & \
	$(COV_RUN_ENV) bash dv/run_tests.sh $(COV_BUILD) $(COV_RUN_JOBS) $(COV_BUILDS) || status=1; \
	wait; \
	dats=""; \
	for run in $(COV_UNIT_RUNS); do \
	  unit=$${run%%:*}; rest=$${run#*:}; test=$${unit}_$${rest%:*}; log=$(COV_BUILD)/$$unit/$$test.log; \
	  if grep -q "^TEST PASSED $$test$$" $$log && [ -s $(COV_BUILD)/$$unit/$$test.dat ]; then \
	    echo "PASS $$test (unit testbench)"; dats="$$dats $(COV_BUILD)/$$unit/$$test.dat"; \
	  else \
	    echo "FAIL $$test (unit testbench, log in $$log)"; status=1; \
	  fi; \
	done; \
	for unit in $(COV_UNITS); do \
	  cat $(COV_BUILD)/$$unit/*.cpu 2>/dev/null | awk -v u=$$unit '{ c += $$1 + $$2; n++ } \
	    END { printf "%s: %d unit testbench runs, %d CPU seconds\n", u, n, c }'; \
	done; \
	for log in $(COV_BUILD)/runs/*.log; do \
	  run=$$(basename $$log .log); build=$${run%%.*}; label=$${run#*.}; test=$${label%%.*}; \
	  if grep -q "^TEST_RESULT PASS $$test " $$log && [ -s $(COV_BUILD)/$$build/$$label.dat ]; then \
	    dats="$$dats $(COV_BUILD)/$$build/$$label.dat"; \
	  fi; \
	done; \
	if [ -z "$$dats" ]; then echo "FAIL no coverage data from any run"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $$dats > /dev/null || status=1; \
	COV_ELSEWHERE='$(COV_ELSEWHERE)' bash dv/cov/report.sh $(COV_BUILD)/merged.dat $(RTL_F) $(COV_WAIVERS) $(COV_TARGET) \
	  $(COV_REQUIRED) | tee $(COV_BUILD)/report.txt || status=1; \
	echo "annotated sources: $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotate $(COV_BUILD)/merged.dat"; \
	exit $$status
