# Cochineal-SW build and check targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-print-directory

BUILD_DIR := build
RTL_F := rtl/csw.f
# Synthesis reads the RAM macros from their libraries, not from the models
SYNTH_F := rtl/csw_synth.f

-include tools/tools.mk
-include syn/macros.mk
-include dv/dv.mk
-include dv/cov.mk
-include dv/unit/unit.mk
-include model/model.mk
-include dv/formal/formal.mk

# Builds that lint and elab read: top module and top parameters
coherent_TOP := csw_coherent
coherent_PARAMS :=
min8_TOP := csw_top
min8_PARAMS := NUM_PORTS=8 VCS_PER_CLASS=1 FLIT_W=256 FABRIC=0 SF_ENTRIES=16384 NUM_AGENTS=4
max32_TOP := csw_top
max32_PARAMS := NUM_PORTS=32 VCS_PER_CLASS=4 FLIT_W=512 FABRIC=1 SF_ENTRIES=524288 NUM_AGENTS=32

# Verilator takes several minutes on each 32-port multistage build, so
# LINT_POOLING=0 leaves the pooling build out of a quick local lint.
LINT_POOLING ?= 1
pooling_TOP := csw_pooling
pooling_PARAMS :=

LINT_BUILDS := coherent min8 max32 $(if $(filter 1,$(LINT_POOLING)),pooling)
# Verilator's -Wall pass runs on the two shipped builds. The corners are
# linted by slang: MAX32 took about 14 minutes in Verilator, and MIN8 about 4
# CPU minutes, which the coverage part's Verilator build of MIN8 repeats.
# Both were timed with the DFG pass, which lint now leaves out.
# make lint-verilator-min8 and lint-verilator-max32 still run them.
VERILATOR_LINT_BUILDS := $(filter-out max32 min8,$(LINT_BUILDS))
ELAB_BUILDS := coherent min8 pooling max32

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
SBY ?= sby
EQY ?= eqy
OPEN_TOOLS := $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(SBY) $(EQY)

LINT_WAIVERS := lint/waivers.vlt
# Verilator's DFG optimizer took about 40% of the pooling pass and only
# rewrites logic for the C++ model, which lint never builds, so lint runs
# without it. The warnings are the same, but for the synchronized reset,
# which is then reported under the names of its ports (lint/waivers.vlt).
VERILATOR_LINT_FLAGS := --lint-only -Wall --error-limit 100 -fno-dfg
SLANG_LINT_FLAGS := --error-limit 100 -Werror

# Slow-corner libraries for synthesis, RAM macros last
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_VT ?= RVT
SYNTH_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(ASAP7_VT)_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz \
  $(foreach macro,$(CSW_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Units whose worst path synthesis reports, as name=instance pattern
SYNTH_UNITS := \
  ingress_route=u_top.g_ingress*.u_ingress.u_route.* \
  ingress_voq=u_top.g_ingress*.u_ingress.u_voq.* \
  ingress_credit=u_top.g_ingress*.u_ingress.u_credit.* \
  ingress=u_top.g_ingress* \
  alloc=u_top.g_flat.u_alloc.* \
  xbar=u_top.g_flat.u_xbar.* \
  egress_buf=u_top.g_egress*.u_egress.u_buf.* \
  egress_credit=u_top.g_egress*.u_egress.u_credit.* \
  egress_arb=u_top.g_egress*.u_egress.u_arb.* \
  egress_gen=u_top.g_egress*.u_egress.u_gen.* \
  egress=u_top.g_egress* \
  regs=u_top.u_regs.* \
  route_table=u_top.g_ingress*.u_ingress.u_route_table.* \
  err=u_top.u_err.*
ELAB_BLACKBOXES = $(CSW_MACROS)

MUTANT_TABLE := dv/mutants/mutants.tsv
# make mutants runs every row of the table; MUTANT_UNITS or MUTANT_IDS
# narrows a run by hand to some units (ingress fab_in) or rows (M03,M39)
MUTANT_UNITS ?=
MUTANT_IDS ?=
MUTANT_JOBS ?= 2
# Logs of a unit-test run on this same tree (CI passes its own), whose passes
# stand for the baselines of the rows' unit tests
MUTANT_UNIT_LOGS ?=

# Fails the recipe when a file that a target depends on is missing
define require
	@if [ ! -f $(1) ]; then \
	  echo "error: $@ cannot run because $(1) is missing" >&2; exit 1; \
	fi
endef

# Targets of a fragment that is missing fail with its name
define missing_fragment
$(2):
	@echo "error: $$@ cannot run because $(1) is missing" >&2; exit 1
endef
$(if $(wildcard dv/dv.mk),,$(eval $(call missing_fragment,dv/dv.mk,dv-build dv-test dv-perf)))
$(if $(wildcard dv/unit/unit.mk),,$(eval $(call missing_fragment,dv/unit/unit.mk,unit-test)))
$(if $(wildcard model/model.mk),,$(eval $(call missing_fragment,model/model.mk,model)))

.PHONY: help lint elab test synth model mutants dv-build dv-test dv-perf unit-test \
  check-tools clean \
  $(addprefix lint-verilator-,$(LINT_BUILDS)) \
  $(addprefix lint-slang-,$(LINT_BUILDS)) \
  $(addprefix elab-,$(ELAB_BUILDS)) $(addprefix compile-,$(LINT_BUILDS)) \
  lint-pooling-note compile

help:
	@echo "make lint        Verilator -Wall and slang on every build that elaborates (MIN8 and MAX32 slang only)"
	@echo "make elab        the synthesis tool refuses latches, loops and bad nets"
	@echo "make test        unit, top-level and coverage runs, with one closing count"
	@echo "make synth       full-size synthesis of the coherent and pooling builds (not in CI)"
	@echo "make pnr         units placed, routed and proved equal to their RTL (not in CI)"
	@echo "make gate-synth  synthesis of the 8-port build for the gate-level run (not in CI)"
	@echo "make gate-test   one top-level test of that netlist from X (not in CI)"
	@echo "make model       protocol model checks (not in CI)"
	@echo "make compile     the simulator compiles the RTL of every lint build"
	@echo "make mutants     run every row of the mutant table and the proofs of its equivalent rows"
	@echo "make formal      proofs of the units at small sizes"
	@echo "make coverage    line, branch and cover-point coverage from Verilator runs"
	@echo "make check-tools checks that every tool the targets call is on PATH"
	@echo "make clean       removes $(BUILD_DIR)/"

check-tools:
	$(call require,tools/tools.mk)
	@missing=0; \
	for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  if command -v $$tool >/dev/null 2>&1; then \
	    echo "found $$tool"; \
	  else \
	    echo "error: $$tool is not on PATH" >&2; missing=1; \
	  fi; \
	done; \
	exit $$missing

# Lint
lint: $(addprefix lint-verilator-,$(VERILATOR_LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS)) \
  lint-pooling-note

lint-pooling-note:
	@if [ "$(LINT_POOLING)" != 1 ]; then \
	  echo "lint: pooling build not linted (LINT_POOLING=$(LINT_POOLING)), so this lint is incomplete"; \
	fi

$(addprefix lint-verilator-,$(LINT_BUILDS)): lint-verilator-%:
	$(call require,$(RTL_F))
	$(call require,$(LINT_WAIVERS))
	@mkdir -p $(BUILD_DIR)/lint/verilator-$*
	@if $(VERILATOR) $(VERILATOR_LINT_FLAGS) --Mdir $(BUILD_DIR)/lint/verilator-$* \
	    --top-module $($*_TOP) $(addprefix -G,$($*_PARAMS)) \
	    $(LINT_WAIVERS) -f $(RTL_F) > $(BUILD_DIR)/lint/verilator-$*.log 2>&1; then \
	  echo "lint: verilator $* clean"; \
	else \
	  cat $(BUILD_DIR)/lint/verilator-$*.log; \
	  echo "lint: verilator $* failed (log in $(BUILD_DIR)/lint/verilator-$*.log)" >&2; exit 1; \
	fi

$(addprefix lint-slang-,$(LINT_BUILDS)): lint-slang-%:
	$(call require,$(RTL_F))
	@mkdir -p $(BUILD_DIR)/lint
	@if $(SLANG) $(SLANG_LINT_FLAGS) --top $($*_TOP) $(addprefix -G ,$($*_PARAMS)) \
	    -f $(RTL_F) > $(BUILD_DIR)/lint/slang-$*.log 2>&1; then \
	  echo "lint: slang $* clean"; \
	else \
	  cat $(BUILD_DIR)/lint/slang-$*.log; \
	  echo "lint: slang $* failed (log in $(BUILD_DIR)/lint/slang-$*.log)" >&2; exit 1; \
	fi

# Elaboration checks by synthesis
elab: $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(ELAB_BUILDS)): elab-%:
	$(call require,tools/tools.mk)
	$(call require,$(RTL_F))
	@mkdir -p $(BUILD_DIR)/elab
	@if $(call team_elab,$(RTL_F),$($*_TOP),$($*_PARAMS)) > $(BUILD_DIR)/elab/$*.log 2>&1; then \
	  echo "elab: $* clean"; \
	else \
	  cat $(BUILD_DIR)/elab/$*.log; \
	  echo "elab: $* failed (log in $(BUILD_DIR)/elab/$*.log)" >&2; exit 1; \
	fi

# Tests
# Each part ends with a line "N passed, N failed" and exits non-zero when a
# test outside its known-issues list fails. The parts run side by side, and
# each log is printed whole once all have ended. A part that prints no such
# line, or counts no test, fails here. The 8-port build's list runs in the
# Verilator build of the coverage part, so the simulator runs the others, and
# the unit tests that the coverage part runs are left out of unit-test.
TEST_PARTS := unit-test dv-test dv-coh coverage
# Each part starts its runs build by build in this order. The 32-port
# batches of dv-test and dv-coh run one at a time through a shared lock, so
# dv-test starts with pooling and runs ms16 and coherent while dv-coh's
# max32 batch holds the lock, and dv-coh runs its coherent batch first.
TEST_DV_BUILDS := pooling ms16 coherent max32f16
TEST_COH_BUILDS := coherent max32

test:
	@mkdir -p $(BUILD_DIR)/test
	@for part in $(TEST_PARTS); do \
	  ( set +e; $(MAKE) $$part DV_BUILDS="$(TEST_DV_BUILDS)" DV_COH_BUILDS="$(TEST_COH_BUILDS)" \
	      UNIT_SKIP="$(COV_UNIT_LABELS)" DV_BIG_LOCK=$(abspath $(BUILD_DIR))/test/big.lock \
	      > $(BUILD_DIR)/test/$$part.log 2>&1; \
	    echo $$? > $(BUILD_DIR)/test/$$part.rc; times > $(BUILD_DIR)/test/$$part.times ) & \
	done; \
	wait; \
	passed=0; failed=0; status=0; \
	for part in $(TEST_PARTS); do \
	  log=$(BUILD_DIR)/test/$$part.log; \
	  cat $$log; \
	  part_status=$$(cat $(BUILD_DIR)/test/$$part.rc 2>/dev/null || echo 99); \
	  line=$$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 || true); \
	  if [ -z "$$line" ]; then \
	    echo "test: $$part printed no closing count" >&2; status=1; continue; \
	  fi; \
	  part_passed=$$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed.*/\2/' <<< "$$line"); \
	  part_failed=$$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<< "$$line"); \
	  if [ $$((part_passed + part_failed)) -eq 0 ]; then \
	    echo "test: $$part ran no test" >&2; status=1; \
	  fi; \
	  if [ $$part_status -ne 0 ]; then \
	    echo "test: $$part failed (exit $$part_status)" >&2; status=1; \
	  fi; \
	  passed=$$((passed + part_passed)); failed=$$((failed + part_failed)); \
	done; \
	for part in $(TEST_PARTS); do \
	  awk -v part=$$part 'NR == 2 { gsub(/[ms]/, " "); \
	    printf "test: %s took %d CPU seconds\n", part, $$1 * 60 + $$2 + $$3 * 60 + $$4 }' \
	    $(BUILD_DIR)/test/$$part.times 2>/dev/null || true; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status

# The simulator compiles the RTL of every lint build, which tells a build
# error of a mutant from a test that catches it
compile: $(addprefix compile-,$(LINT_BUILDS))

$(addprefix compile-,$(LINT_BUILDS)): compile-%:
	$(call require,tools/tools.mk)
	$(call require,$(RTL_F))
	@mkdir -p $(BUILD_DIR)/compile
	@if $(call team_sim_lint,$(RTL_F),$($*_TOP),$(addprefix -G,$($*_PARAMS))) \
	    > $(BUILD_DIR)/compile/$*.log 2>&1; then \
	  echo "compile: $* clean"; \
	else \
	  cat $(BUILD_DIR)/compile/$*.log; \
	  echo "compile: $* failed (log in $(BUILD_DIR)/compile/$*.log)" >&2; exit 1; \
	fi

# Synthesis of the shipped builds, outside CI
# make synth builds the coherent and the pooling build one after the other,
# each into a folder of its own. SYNTH_TOP=<module> builds that one top
# alone (a unit at its default parameters, which are the coherent build's).
SYNTH_BUILD_TOPS := csw_coherent csw_pooling
SYNTH_TOP ?= csw_coherent
SYNTH_DIR := $(BUILD_DIR)/synth$(if $(filter-out csw_coherent,$(SYNTH_TOP)),-$(SYNTH_TOP))
-include syn/syn.mk

.PHONY: synth-top

ifeq ($(origin SYNTH_TOP),file)
synth:
	@status=0; \
	for top in $(SYNTH_BUILD_TOPS); do \
	  $(MAKE) synth-top SYNTH_TOP=$$top SYNTH_EFFORT=$(SYNTH_BUILD_EFFORT) || status=1; \
	done; \
	for top in $(SYNTH_BUILD_TOPS); do \
	  dir=$(BUILD_DIR)/synth$$([ $$top = csw_coherent ] || echo -$$top); \
	  if [ -s $$dir/figures.rpt ]; then \
	    awk -v top=$$top '$$1 ~ /^(cells|slack_|peak_memory)/ { line = line " " $$1 "=" $$2 } \
	      END { print "synth: " top line }' $$dir/figures.rpt; \
	  else \
	    echo "synth: $$top has no figures"; \
	  fi; \
	done; \
	exit $$status
else
synth: synth-top
endif

synth-top:
	$(call require,tools/tools.mk)
	$(call require,syn/macros.mk)
	$(call require,$(SYNTH_F))
	$(call require,syn/csw.sdc)
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@for lib in $(SYNTH_LIBS); do \
	  if [ ! -f $$lib ]; then echo "error: library $$lib is missing" >&2; exit 1; fi; \
	done
	$(call team_synth,$(SYNTH_F),$(SYNTH_TOP),syn/csw.sdc,$(SYNTH_DIR)) 2>&1 | tee $(SYNTH_DIR)/synth.log > /dev/null
	@for report in summary slack timing cells estimate endpoints units; do \
	  if [ ! -s $(SYNTH_DIR)/$$report.rpt ]; then \
	    echo "error: synthesis wrote no $$report report" >&2; exit 1; \
	  fi; \
	done
	@$(call team_synth_figures,$(SYNTH_DIR),$(SYNTH_TOP))

# Mutants
mutants:
	$(call require,$(MUTANT_TABLE))
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS) \
	  --units "$(MUTANT_UNITS)" --ids "$(MUTANT_IDS)" --work $(BUILD_DIR)/mutants \
	  $(if $(MUTANT_UNIT_LOGS),--unit-logs $(MUTANT_UNIT_LOGS))

clean:
	rm -rf $(BUILD_DIR)

# One top-level test in the team simulator from a random start state:
# make top-test TEST=random SEED=16 BUILD=min8. The random start state is
# drawn from SEED unless START_SEED names another, as for a run of dv-test.
TEST ?= smoke
SEED ?= 1
START_SEED ?=
BUILD ?= coherent
.PHONY: top-test
top-test:
	$(call require,tools/tools.mk)
	$(call require,dv/dv.mk)
	$(subst @START@,$(or $(START_SEED),$(SEED)),$(subst @SEED@,$(SEED),$(subst @TEST@,$(TEST),$(call dv_run_team,$(BUILD),random))))
