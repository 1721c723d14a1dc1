# Unit testbenches of the ingress, the allocator, the fabric element, the
# snoop multicast engine, the port-to-slice network and the slice core

UNIT_BUILD = $(or $(BUILD_DIR),build)/unit

# One test compiled and run in one step by the team simulator
UNIT_RUN = $(call team_sim,@LIST@,@TOP@,+test=@TEST@ +seed=@SEED@,@SEED@,@PARAMS@)

.PHONY: unit-test unit-test-verilator

# The team simulator runs the unit tests
unit-test:
	@UNIT=$(UNIT) UNIT_RUN='$(UNIT_RUN)' UNIT_BUILD=$(UNIT_BUILD) bash dv/unit/run_unit.sh

# The same tests built by Verilator, for coverage runs
unit-test-verilator:
	@VERILATOR=$(VERILATOR) UNIT_BUILD=$(UNIT_BUILD) bash dv/unit/run_unit.sh
