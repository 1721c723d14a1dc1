# Team tool commands, included by the Makefile

GATESYN ?= gatesyn
LAYPNR ?= laypnr
POPPY ?= poppy
EQCHECK ?= eqcheck
TEAM_TOOLS := $(GATESYN) $(LAYPNR) $(POPPY) $(EQCHECK)

# Simulation
#   $(call team_sim,FILELIST,TOPMODULE,PLUSARGS[,SEED[,OPTIONS]])
# compiles and runs a testbench in one step. It exits non-zero on $error,
# $fatal or a failed assertion. OPTIONS takes further simulator words, for
# example -G parameters or $(call team_sim_random_start,SEED,MODULE).
SIM_SEED ?= 1
SIM_THREADS ?= 1
SIM_FLAGS ?= --threads $(SIM_THREADS) --timescale 1ns/1ps
team_sim = bash tools/sim_run.sh $(SIM_FLAGS) --seed $(or $(strip $(4)),$(SIM_SEED)) $(5) -f $(1) --top $(2) $(3)

# Several runs of one testbench, built once
#   $(call team_sim_batch,FILELIST,TOPMODULE,ROWS,OUTDIR,JOBS,TIMEOUT[,OPTIONS])
# ROWS holds a run a line, a label and then its plusargs. Each run's output
# goes to OUTDIR/LABEL.log and its exit status to OUTDIR/LABEL.rc (124 past
# TIMEOUT seconds).
team_sim_batch = bash tools/sim_batch.sh $(3) $(4) $(5) $(6) $(SIM_FLAGS) --seed $(SIM_SEED) $(7) \
  -f $(1) --top $(2)

# Random start state of every register in MODULE, drawn from SEED
team_sim_random_start = --two-state=random:$(1) --two-state-module $(2)

# Lint-only pass of the simulator over a file list
#   $(call team_sim_lint,FILELIST,TOPMODULE[,OPTIONS])
team_sim_lint = $(POPPY) sim --lint-only --timescale 1ns/1ps $(3) -f $(1) --top $(2)

# Elaboration checks
#   $(call team_elab,FILELIST,TOPMODULE,PARAMETERS)
# refuses latches, combinational loops and undriven or multiply driven nets.
# PARAMETERS are NAME=VALUE words for the top. ELAB_BLACKBOXES names the
# modules kept as boxes (clock gate cells and RAM macros).
ELAB_BLACKBOXES ?=
ELAB_FLAGS ?= --rules chip --no-latches
team_elab = $(GATESYN) lint --top $(2) $(ELAB_FLAGS) \
  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) \
  $(addprefix -G ,$(3)) -f $(1)

# Synthesis
#   $(call team_synth,FILELIST,TOPMODULE,SDC,OUTDIR)
# writes the netlist and the summary, slack, timing, cells, estimate,
# endpoints and units reports to OUTDIR. SYNTH_UNITS lists name=pattern
# words, and the units report holds the worst path into each pattern. SYNTH_LIBS lists the slow-corner cell libraries with the macro
# libraries last, since the first library sets the time unit. The file list
# must leave out the macro models, so that macros stay library cells.
# SYNTH_KEEP names modules that are built once and keep the ports of their
# text, SYNTH_PARAMS gives NAME=VALUE words for the top, and SYNTH_STAGES a
# folder for the inner stages that guide the equivalence checker.
SYNTH_THREADS ?= 8
SYNTH_RESET ?= rst_ni
SYNTH_KEEP ?=
SYNTH_PARAMS ?=
SYNTH_STAGES ?=
# Mapping effort: empty for the default (medium). The shipped builds take
# high, which builds at medium as well and keeps the better result, in
# about five times the time (make synth passes SYNTH_BUILD_EFFORT).
SYNTH_EFFORT ?=
SYNTH_BUILD_EFFORT ?= high
team_synth = SYNTH_FILELIST=$(1) SYNTH_TOP=$(2) SYNTH_SDC=$(3) SYNTH_OUT=$(4) \
  SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_RESET=$(SYNTH_RESET) SYNTH_UNITS="$(SYNTH_UNITS)" \
  SYNTH_KEEP="$(SYNTH_KEEP)" SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_STAGES="$(SYNTH_STAGES)" \
  SYNTH_EFFORT="$(SYNTH_EFFORT)" $(GATESYN) tools/synth.tcl

# Figures of a synthesis run
#   $(call team_synth_figures,OUTDIR,TOPMODULE)
# writes OUTDIR/figures.rpt (cells, registers, area, slack by the layout
# estimate and with estimated wires, peak memory, latest paths) and prints
# it. It fails when a figure is missing and when the layout estimate misses
# the clock.
team_synth_figures = bash tools/synth_figures.sh $(1) $(2)

# Layout
#   $(call team_flow,WORKDIR,MODULE,WORDS)
# runs the OpenROAD flow scripts on syn/config.mk with laypnr in place of
# openroad, for one module in WORKDIR. WORDS are targets, variables and -o
# options of the flow's make.
PNR_THREADS ?= 3
team_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(2) WORK_HOME=$(abspath $(1)) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) $(3)

# Equivalence
#   $(call team_equiv,FILELIST,TOPMODULE,NETLIST,WORKDIR,STAGES,PARAMETERS)
# proves NETLIST equal to the RTL of TOPMODULE at PARAMETERS (NAME=VALUE
# words), guided by the synthesis stages in STAGES, and exits 0 only on a
# proof. It prints the checker's verdict line.
team_equiv = SYNTH_LIBS="$(SYNTH_LIBS)" tools/equiv.sh $(1) $(2) $(3) $(4) "$(5)" $(6)
