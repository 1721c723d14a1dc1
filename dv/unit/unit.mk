# Unit testbenches of the ingress and the allocator

UNIT_BUILD = $(or $(BUILD_DIR),build)/unit

.PHONY: unit-test

unit-test:
	@VERILATOR=$(VERILATOR) UNIT_BUILD=$(UNIT_BUILD) bash dv/unit/run_unit.sh
