# Unit testbenches of the ingress, the allocator, the fabric element, the
# whole multistage fabric, the snoop multicast engine, the port-to-slice
# network and the slice core

UNIT_BUILD = $(or $(BUILD_DIR),build)/unit

# The tests of one testbench as one batch of the team simulator, which
# builds the testbench once for all of them
UNIT_JOBS ?= 2
UNIT_BATCH = $(call team_sim_batch,@LIST@,@TOP@,@ROWS@,@OUT@,@JOBS@,@LIMIT@,@PARAMS@)

.PHONY: unit-test unit-test-verilator

# The team simulator runs the unit tests
# UNIT_SKIP names tests (build_test) that run elsewhere, such as the ones
# that the coverage part runs in its Verilator builds
UNIT_SKIP ?=
unit-test:
	@UNIT=$(UNIT) UNIT_BUILDS='$(UNIT_BUILDS)' UNIT_SKIP='$(UNIT_SKIP)' UNIT_BATCH='$(UNIT_BATCH)' UNIT_JOBS=$(UNIT_JOBS) UNIT_BUILD=$(UNIT_BUILD) \
	  bash dv/unit/run_unit.sh

# The same tests built by Verilator, for coverage runs
unit-test-verilator:
	@VERILATOR=$(VERILATOR) UNIT_BUILD=$(UNIT_BUILD) bash dv/unit/run_unit.sh
