# Proofs of the units at small sizes, run by SymbiYosys

FORMAL_BUILD = $(or $(BUILD_DIR),build)/formal
FORMAL_PROOFS ?= csw_fifo csw_rr_arb csw_order csw_egress_buf csw_alloc csw_ingress_credit \
  csw_ingress_buf csw_fab_in csw_fab_first csw_fab_elem csw_snp_mcast csw_trk
FORMAL_JOBS ?= 2
# Proofs over the CI budget of about 150 CPU seconds each, outside CI
FORMAL_SLOW_PROOFS := csw_alloc_reserve csw_fab_elem_deep csw_ingress_credit_vcs2

.PHONY: formal formal-full

formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh $(FORMAL_BUILD) $(FORMAL_PROOFS)

formal-full:
	@FORMAL_JOBS=$(FORMAL_JOBS) bash dv/formal/run.sh $(FORMAL_BUILD) $(FORMAL_PROOFS) $(FORMAL_SLOW_PROOFS)
