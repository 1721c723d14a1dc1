# Synthesis settings of the coherent build and layout of its units on ASAP7,
# outside CI

# The full build is synthesized with its ingress, egress and slice modules
# built apart, each with the ports of its text. Built flat, the build with
# its four slices ran out of memory. Paths into these modules then cross a
# border, so the unit patterns name the module's inside after a slash.
ifeq ($(SYNTH_TOP),csw_coherent)
SYNTH_KEEP := csw_ingress csw_egress csw_slice
SYNTH_UNITS := $(subst u_ingress.,u_ingress/,$(subst u_egress.,u_egress/,$(SYNTH_UNITS)))
endif

# The pooling build is built the same way, with its fabric elements apart too
ifeq ($(SYNTH_TOP),csw_pooling)
SYNTH_KEEP := csw_ingress csw_egress csw_fab_first csw_fab_elem
SYNTH_UNITS := $(subst u_ingress.,u_ingress/,$(subst u_egress.,u_egress/,$(SYNTH_UNITS)))
endif

# Each block is synthesized at the parameters below, placed and routed by the
# OpenROAD flow scripts on syn/config.mk and syn/csw.sdc, and its routed
# netlist is proved equal to the RTL. The coherent build has 2.4 million
# cells, so it is laid out unit by unit, and a unit past 40,000 cells at a
# reduced size. Every module below csw_top other than csw_fab is in a block
# of the list, and the large units are laid out both as their parts and
# whole, so that their own logic between the parts has a layout too. csw_top
# and the build wrappers have over a million cells at every size, and csw_fab
# is in no block, so the own logic of csw_top (registers and ORs between the
# units, the discard-slot turn, the tick counter) and of csw_fab (copies of
# the class weights, the age limit and the tick, the element tick counter,
# the FENCE_EMPTY logic) is timed only by make synth.

PNR_BLOCKS ?= csw_rst_sync csw_snp_mcast csw_order csw_order_queue csw_order_route \
  csw_route_compute csw_route_table csw_regs csw_err csw_alloc csw_alloc_credit csw_xbar \
  $(PNR_SLICE_PARTS) csw_slice $(PNR_INGRESS_PARTS) csw_ingress csw_egress_buf \
  csw_egress_gen csw_egress csw_coh_net $(PNR_FABRIC_PARTS) csw_fab_first csw_fab_elem \
  csw_fab_elem_out

# Parts of the fabric element and the first stage at the pooling build's
# size: the input buffer, the queue caps and their class shares, the
# registered crossbar, the allocator's matching core and the first stage's
# reservations of aged pairs
PNR_FABRIC_PARTS := csw_fab_in csw_fab_cap csw_fab_share csw_xbar_reg csw_alloc_match \
  csw_alloc_reserve

# Parts of the ingress, with the filter of the coherent build
PNR_INGRESS_PARTS := csw_ingress_rx csw_ingress_decode csw_ingress_credit csw_ingress_err \
  csw_ingress_buf csw_ingress_coh csw_ingress_voq

# Parts of the slice core. The tracker keeps its 192 entries at every size
# of the switch (144,536 cells), so alone it is laid out with fewer entries.
PNR_SLICE_PARTS := csw_slice_arb csw_sf_check csw_slice_decide csw_trk_pend csw_sf_bank csw_trk

# Module of a block, where one module is laid out at two sets of parameters
pnr_module = $(or $($(1)_PNR_MODULE),$(1))
PNR_DIR := $(BUILD_DIR)/pnr

# Last commit of the RTL that a block was laid out from, marked when rtl/ has
# changes of its own
PNR_RTL_COMMIT = $(or $(shell git log -1 --format=%h -- rtl 2>/dev/null),unknown)$(if $(shell git status --porcelain -- rtl 2>/dev/null),+changes)

# Parameters of each block, NAME=VALUE words; the module defaults are the
# coherent build's
csw_order_route_PNR_PARAMS := FILTER=1
csw_ingress_decode_PNR_PARAMS := FILTER=1

# Past 40,000 cells at 16 ports (47,945 and 77,801), so laid out at 8, the
# allocator with the flat fabric's registered grant
csw_alloc_PNR_PARAMS := NUM_IN=8 NUM_OUT=8 GNT_REG=1
csw_xbar_PNR_PARAMS := NUM_IN=8 NUM_OUT=8

# 87,821 cells at 16 ports and 47,227 at 8 ports with one VC per class, so
# laid out at 4 ports with the coherent build's two VCs per class, which
# give each completion queue 7 entries
csw_coh_net_PNR_PARAMS := NUM_PORTS=4 VCS_PER_CLASS=2

# 144,536 cells at the package's 192 entries, so laid out at a quarter of
# them, with the same third kept back from requests
csw_trk_PNR_PARAMS := ENTRIES=48 KEPT=16

# The queue caps and the input buffer at the size of a pooling middle
# element (32 egress ports), where the input buffer has 38,446 cells
csw_fab_in_PNR_PARAMS := NUM_OUT=32
csw_fab_cap_PNR_PARAMS := NUM_OUT=32

# The reservations at the first stage's 8 inputs and 4 paths
csw_alloc_reserve_PNR_PARAMS := NUM_IN=8 NUM_OUT=4

# The ingress whole at the coherent build's parameters (51,440 cells)
csw_ingress_PNR_PARAMS := FILTER=1 OFFER_PINS=0

# The slice at 8 ports with one VC per class, 256-bit flits, a 16K-entry
# filter and 4 agents, the smallest build with a filter. The 192-entry
# tracker alone has 144,536 cells, so no size of the slice is smaller than
# about 200,000. The slice core has no block of its own, because the slice
# holds it whole at the same parameters.
csw_slice_PNR_PARAMS := NUM_PORTS=8 FLIT_W=256 SF_ENTRIES=16384 NUM_AGENTS=4

# The first stage and the elements of a 16-port multistage fabric with one
# VC per class, which has the first stage's two paths per middle element and
# its reservations, the middle element's path picks and queue caps, and the
# output element's direct queues, with the buffer depths and request keeps
# that the fabric gives them. At the pooling build's size the first stage has
# 271,712 cells and a middle element 386,006 (make synth on each module), and
# at this size the three have 144,394, 228,466 and 152,370.
csw_fab_first_PNR_PARAMS := NUM_PORTS=16 NUM_MIDDLE=2 VCS_PER_CLASS=1 BUF_DEPTH=40 REQ_KEEP=10
csw_fab_elem_PNR_PARAMS := NUM_DEST=16 VCS_PER_CLASS=1 BUF_DEPTH=40 OUT_DEPTH=40 \
  OUT_REQ_KEEP=10 OUT_QUEUE_CAP=12 OUT_OUTPUT_CAP=20
csw_fab_elem_out_PNR_MODULE := csw_fab_elem
csw_fab_elem_out_PNR_PARAMS := NUM_DEST=8 VCS_PER_CLASS=1 BUF_DEPTH=40

# Core utilization in percent where a block has more port bits than the
# default floorplan has pin places for, or more hold buffers than its routing
# takes at 40 percent (the egress and the ingress VOQ)
csw_order_PNR_UTILIZATION := 25
csw_egress_PNR_UTILIZATION := 25
csw_ingress_voq_PNR_UTILIZATION := 25
csw_err_PNR_UTILIZATION := 5
csw_route_compute_PNR_UTILIZATION := 20
csw_order_route_PNR_UTILIZATION := 10
csw_xbar_PNR_UTILIZATION := 20
csw_sf_check_PNR_UTILIZATION := 25
csw_slice_decide_PNR_UTILIZATION := 15
csw_trk_pend_PNR_UTILIZATION := 25

# Flow variables of a block's own floorplan
# Register-file macros go in columns at the core edges with their pins toward
# the logic (syn/macro_edges.tcl), and rows start 4 um from them. The macro
# placer had set two of the snoop multicast engine's macros with their pin
# edges facing each other, which the router could not finish.
PNR_MACRO_EDGES := MACRO_PLACEMENT_TCL=$(CURDIR)/syn/macro_edges.tcl MACRO_ROWS_HALO_X=4
csw_snp_mcast_PNR_FLOW := $(PNR_MACRO_EDGES)
csw_trk_PNR_FLOW := $(PNR_MACRO_EDGES)
csw_trk_pend_PNR_FLOW := $(PNR_MACRO_EDGES)
csw_ingress_coh_PNR_FLOW := $(PNR_MACRO_EDGES)

# The filter bank's 32 fakeram7_256x256 stand in four parts side by side,
# one column of RAM tiles to a part, four macros on each side of the part's
# logic. On a square core with two edge columns they stood three and four
# deep, and global routing overflowed where the outer columns' wires crossed
# the inner ones. On a tall core with one column a side the clock tree took
# 840 ps to reach the far macros.
csw_sf_bank_PNR_FLOW := $(PNR_MACRO_EDGES) MACRO_EDGE_PARTS=4 CORE_ASPECT_RATIO=0.64
csw_sf_bank_PNR_UTILIZATION := 45

.PHONY: pnr $(addprefix pnr-,$(PNR_BLOCKS))
.NOTPARALLEL: pnr

# Every block runs, and the summary fails on any block that misses a check.
# PNR_RESUME=1 keeps a block's folder and netlist and lets the flow go on from
# the last stage that it finished, after a run was stopped from outside.
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	@cat $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(block)/summary.txt) > $(PNR_DIR)/summary.rpt
	@cat $(PNR_DIR)/summary.rpt
	@python3 syn/pnr_summary.py --table $(PNR_DIR)/summary.rpt > $(PNR_DIR)/summary.rst
	@if grep -qv ' pass$$' $(PNR_DIR)/summary.rpt; then \
	  echo "pnr: a block failed a check" >&2; exit 1; \
	fi

$(addprefix pnr-,$(PNR_BLOCKS)): PNR_MODULE = $(call pnr_module,$*)
$(addprefix pnr-,$(PNR_BLOCKS)): SYNTH_PARAMS = $($*_PNR_PARAMS)
$(addprefix pnr-,$(PNR_BLOCKS)): SYNTH_STAGES = $(abspath $(PNR_DIR)/$*/synth/stages)
$(addprefix pnr-,$(PNR_BLOCKS)): SYNTH_UNITS =
$(addprefix pnr-,$(PNR_BLOCKS)): SYNTH_KEEP =
$(addprefix pnr-,$(PNR_BLOCKS)): SYNTH_THREADS = $(PNR_THREADS)
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	$(call require,syn/config.mk)
	$(call require,syn/csw.sdc)
	$(if $(PNR_RESUME),,@rm -rf $(PNR_DIR)/$*)
	@mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/results/asap7/$(PNR_MODULE)/base
	$(if $(PNR_RESUME),@test -s $(PNR_DIR)/$*/synth/netlist.v,$(call team_synth,$(SYNTH_F),$(PNR_MODULE),syn/csw.sdc,$(PNR_DIR)/$*/synth) > $(PNR_DIR)/$*/synth.log 2>&1)
	$(if $(PNR_RESUME),,@cp $(PNR_DIR)/$*/synth/netlist.v $(PNR_DIR)/$*/results/asap7/$(PNR_MODULE)/base/1_2_yosys.v)
	$(if $(PNR_RESUME),,@cp syn/csw.sdc $(PNR_DIR)/$*/results/asap7/$(PNR_MODULE)/base/1_2_yosys.sdc)
	@results=$(abspath $(PNR_DIR)/$*/results/asap7/$(PNR_MODULE)/base); \
	status=0; \
	$(call team_flow,$(PNR_DIR)/$*,$(PNR_MODULE),$(if $($*_PNR_UTILIZATION),CORE_UTILIZATION=$($*_PNR_UTILIZATION)) \
	  $($*_PNR_FLOW) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then \
	  $(call team_flow,$(PNR_DIR)/$*,$(PNR_MODULE),RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report run) \
	    > $(PNR_DIR)/$*/report.log 2>&1 || status=$$?; \
	fi; \
	equiv="not run"; \
	if [ $$status -eq 0 ]; then \
	  if $(call team_equiv,$(SYNTH_F),$(PNR_MODULE),$$results/6_equiv.v,$(PNR_DIR)/$*/equiv,$(SYNTH_STAGES),$(SYNTH_PARAMS)) \
	      > $(PNR_DIR)/$*/equiv.log 2>&1; then equiv=equal; else equiv="not proved"; fi; \
	fi; \
	python3 syn/pnr_summary.py --block $(PNR_MODULE) --params "$(SYNTH_PARAMS)" \
	  --synth $(PNR_DIR)/$*/synth/summary.rpt \
	  --routed $(PNR_DIR)/$*/reports/asap7/$(PNR_MODULE)/base/pnr_summary.rpt \
	  --flow-status $$status --equiv "$$equiv" --rtl-commit "$(PNR_RTL_COMMIT)" > $(PNR_DIR)/$*/summary.txt
	@cat $(PNR_DIR)/$*/summary.txt

# Gate level: the synthesized 8-port build with its 16K-entry filter and four
# slices in the top-level testbench, from unknown register values, with the
# kit's cell models and without their timing. syn/gate/csw_top_gate.sv stands
# in for csw_top and checks that every control output is known once the
# reset is released. The slices are built apart, as in the coherent build.
GATE_DIR := $(BUILD_DIR)/gate
GATE_PARAMS := NUM_PORTS=8 VCS_PER_CLASS=1 FLIT_W=256 FABRIC=0 SF_ENTRIES=16384 NUM_AGENTS=4
GATE_KEEP := csw_slice
GATE_TEST ?= coh_flows
GATE_SEED ?= 11
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)

.PHONY: gate-test gate-synth

gate-synth: SYNTH_PARAMS = $(GATE_PARAMS)
gate-synth: SYNTH_UNITS =
gate-synth: SYNTH_KEEP = $(GATE_KEEP)
gate-synth:
	@rm -rf $(GATE_DIR)/synth
	@mkdir -p $(GATE_DIR)/synth
	$(call team_synth,$(SYNTH_F),csw_top,syn/csw.sdc,$(GATE_DIR)/synth) 2>&1 | tee $(GATE_DIR)/synth/synth.log > /dev/null
	@$(call team_synth_figures,$(GATE_DIR)/synth,csw_top) || [ $$? -eq 2 ]

gate-test:
	@if [ ! -s $(GATE_DIR)/synth/netlist.v ]; then \
	  echo "error: no netlist in $(GATE_DIR)/synth, run make gate-synth first" >&2; exit 1; \
	fi
	@if [ -z "$(GATE_CELL_MODELS)" ]; then \
	  echo "error: no ASAP7 cell models under FLOW_HOME" >&2; exit 1; \
	fi
	sed 's/^module csw_top(/module csw_top_netlist(/' $(GATE_DIR)/synth/netlist.v > $(GATE_DIR)/netlist.v
	@{ echo "+incdir+rtl/pkg"; echo "+incdir+dv/tb"; echo "+incdir+dv/tests"; \
	  echo "rtl/pkg/csw_pkg.sv"; echo "rtl/core/csw_sf_secded_pkg.sv"; \
	  sed -n 's/^\(dv\/tb\/.*\.sv\)$$/\1/p' dv/tb.f; \
	  echo "syn/gate/csw_top_gate.sv"; ls rtl/prim/models/*.sv; \
	  for model in $(GATE_CELL_MODELS); do echo $$model; done; \
	  echo "$(GATE_DIR)/netlist.v"; } > $(GATE_DIR)/gate.f
	$(call team_sim,$(GATE_DIR)/gate.f,csw_tb,+test=$(GATE_TEST) +seed=$(GATE_SEED) +build=min8 dv/tb/csw_regs_dpi.c,$(GATE_SEED),\
	  $(addprefix -G,$(GATE_PARAMS)) -I include -nospecify) 2>&1 | tee $(GATE_DIR)/$(GATE_TEST).log
